# Reads the whole design and fails on latches, loops, undriven or multiply driven nets
yosys -import
set nmax $::env(NMAX)
set files [list]
foreach line [split [read [open $::env(TOP_F)]] "\n"] {
  if {[string trim $line] ne ""} { lappend files [string trim $line] }
}
read_slang -D SYNTHESIS -G NMAX=$nmax --top erd_top {*}$files
hierarchy -check -top erd_top
proc
flatten
opt_clean
check -assert -noinit -mapped
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
