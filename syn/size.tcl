# Generic gate count of every module below one unit, macro mapping on, without ABC
yosys -import
set files [list]
set list [open $::env(TOP_F)]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line ne ""} { lappend files $line }
}
close $list

foreach lib $::env(MACRO_LIBS) {
  yosys read_liberty -lib $lib
}
set params [list]
if { $::env(UNIT_NMAX) ne "" } {
  set params [list -G NMAX=$::env(UNIT_NMAX)]
}

# Every instance becomes a module of its own, named by its path, so the stat
# report gives the own logic of each instance and the tree below it
yosys read_slang --keep-hierarchy -D SYNTHESIS -D ERD_MACROS {*}$params --top $::env(UNIT) {*}$files
yosys hierarchy -top $::env(UNIT)
yosys synth -noabc -top $::env(UNIT)
yosys tee -o $::env(STAT_FILE) stat
