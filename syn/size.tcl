# Generic gate count of one unit with the macro mapping on, without ABC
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
yosys read_slang -D SYNTHESIS -D ERD_MACROS {*}$params --top $::env(UNIT) {*}$files
yosys hierarchy -top $::env(UNIT)
yosys synth -flatten -noabc -top $::env(UNIT)
yosys tee -o $::env(STAT_FILE) stat
