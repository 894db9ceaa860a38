# Routed timing of one unit at both corners, with the extracted parasitics
source $::env(SCRIPTS_DIR)/load.tcl
# The flow writes no 6_final.sdc, so the constraints of the fill step are read
load_design 6_final.odb 6_1_fill.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set out [open $::env(ERD_PNR_OUT).tmp w]
puts $out "unit $::env(DESIGN_NAME)"

# Logic cells and macros, without taps and fillers
set cells 0
set cell_area 0.0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if { $type == "BLOCK" } {
    incr macros
  } elseif { $type in {CORE CORE_TIEHIGH CORE_TIELOW} } {
    incr cells
    set cell_area [expr { $cell_area + [$master getWidth] * [$master getHeight] }]
  }
}
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "cell_area %.1f" [expr { $cell_area / $dbu / $dbu }]]

# Nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] ni {SIGNAL CLOCK RESET SCAN TIEOFF ANALOG} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $out "signal_nets $signal_nets"
puts $out "unrouted_nets $unrouted"
puts $out "design_is_routed [design_is_routed]"

# Slack per corner, setup and hold
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set wns [worst_slack -corner $corner -$delay]
    set tns [total_negative_slack -corner $corner -$delay]
    set failing [llength [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
      -group_path_count 100000 -endpoint_path_count 1]]
    puts $out [format "%s %s wns %.1f tns %.1f failing %d" $corner $check $wns $tns $failing]
  }
}

close $out

report_checks -path_delay max -corner WC -group_path_count 5 -digits 1 \
  > $::env(ERD_PNR_OUT).setup.rpt
report_checks -path_delay min -corner BC -group_path_count 5 -digits 1 \
  > $::env(ERD_PNR_OUT).hold.rpt
file rename -force $::env(ERD_PNR_OUT).tmp $::env(ERD_PNR_OUT)
