# Own logic of a split unit
# The child pieces are removed and their pins become ports, so the pieces add
# up to the block. We drop the child's clock pin rather than make it an output,
# because every piece gets i_clk from the block's clock tree and a clock on an
# output port would be timed as data.
proc erd_remove_children { top children } {
  set cells [split [string trim [tee -q -s result.string select -list $top/c:*]] "\n"]
  foreach child $children {
    if { "$top/$child" ni $cells } {
      error "ERD_REMOVE: no instance $child in $top"
    }
    set name [string trim [regsub -all {[^A-Za-z0-9_]+} $child _] _]
    if { $name ne $child } {
      yosys cd $top
      yosys rename $child $name
      yosys cd
    }
    yosys expose -evert -sep _ $top/c:$name
    yosys delete -port $top/w:${name}_i_clk
  }
}
