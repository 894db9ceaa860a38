# Slow-corner timing of the synthesized netlist, before placement
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set out_dir $::env(ERD_SYN_OUT)
set corner WC

proc unit_of { pin_name } {
  set name [string map {\\ ""} $pin_name]
  set slash [string last "/" $name]
  if { $slash < 0 } {
    return "port"
  }
  set parts [split [string range $name 0 [expr { $slash - 1 }]] "."]
  if { [llength $parts] < 2 } {
    return "top"
  }
  set unit [lindex $parts 0]
  set inner [lindex $parts 1]
  if { $unit in {u_est u_acq} && $inner in {u_plt u_trk u_che u_cpc} } {
    set unit $inner
  }
  return [string range $unit 2 end]
}

proc instance_of { pin_name } {
  set slash [string last "/" $pin_name]
  if { $slash < 0 } {
    return $pin_name
  }
  return [string range $pin_name 0 [expr { $slash - 1 }]]
}

proc path_line { path_end } {
  set points [get_property $path_end points]
  set start [get_full_name [get_property [lindex $points 0] pin]]
  set end [get_full_name [get_property [lindex $points end] pin]]
  set cells {}
  foreach point [lrange $points 1 end-1] {
    set instance [instance_of [get_full_name [get_property $point pin]]]
    if { $instance ni $cells } {
      lappend cells $instance
    }
  }
  set end_instance [instance_of $end]
  set depth [llength [lsearch -all -inline -not -exact $cells $end_instance]]
  set slack [format "%.0f" [get_property $path_end slack]]
  return [list $slack $depth $start $end]
}

set summary [open $out_dir/sta_summary.txt w]

# Resets have no buffer tree before placement, so reset paths are kept out of
# the figures below and reported on their own line.
set reset_ends [find_timing_paths -from [get_ports i_rst_n] -path_delay max \
  -corner $corner -group_path_count 1]
if { [llength $reset_ends] > 0 } {
  lassign [path_line [lindex $reset_ends 0]] slack depth start end
  puts $summary "reset $slack $depth $end"
}
set_false_path -from [get_ports i_rst_n]

# Totals
puts $summary "corner $corner"
puts $summary "wns [format %.0f [worst_slack -corner $corner -max]]"
puts $summary "tns [format %.0f [total_negative_slack -corner $corner -max]]"
set violating [llength [find_timing_paths -path_delay max -corner $corner -slack_max 0 \
  -group_path_count 1000000 -endpoint_path_count 1]]
puts $summary "violating_endpoints $violating"

# Worst path into every unit, and the ten worst distinct register pairs
set seen_units {}
set seen_pairs {}
set worst_pairs {}
foreach path_end [find_timing_paths -path_delay max -corner $corner -group_path_count 200000 \
  -endpoint_path_count 1 -sort_by_slack] {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set unit [unit_of $end]
  if { $unit ni $seen_units } {
    lappend seen_units $unit
    lassign [path_line $path_end] slack depth
    puts $summary "unit $unit $slack $depth [unit_of $start] $start $end"
  }
  set pair [regsub -all {\[[0-9]+\]} "$start $end" {[*]}]
  if { [llength $seen_pairs] < 10 && $pair ni $seen_pairs } {
    lappend seen_pairs $pair
    lappend worst_pairs [list $start $end]
    lassign [path_line $path_end] slack depth
    puts $summary "path $slack $depth [unit_of $start] $unit $start $end"
  }
}
close $summary

proc pin_or_port { name } {
  if { [string first "/" $name] < 0 } {
    return [get_ports $name]
  }
  return [get_pins $name]
}

# Full reports for the designers
set report $out_dir/sta_worst_paths.txt
file delete -force $report
foreach pair $worst_pairs {
  lassign $pair start end
  report_checks -path_delay max -corner $corner -from [pin_or_port $start] \
    -to [pin_or_port $end] -fields {fanout cap slew} -digits 0 >> $report
}
report_checks -path_delay min -corner BC -group_path_count 10 -endpoint_path_count 1 \
  -digits 0 > $out_dir/sta_hold_paths.txt
