# Reads the whole design and fails on latches, loops, undriven or multiply driven nets
yosys -import
set nmax $::env(NMAX)
set files [list]
set list [open $::env(TOP_F)]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line ne ""} { lappend files $line }
}
close $list
yosys read_slang -D SYNTHESIS -G NMAX=$nmax --top erd_top {*}$files
yosys hierarchy -check -top erd_top
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert -noinit
yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr}
