# Own logic of a split unit
# The child pieces are removed and their pins become ports, so the pieces add
# up to the block. We drop the child's clock pin rather than make it an output,
# because every piece gets i_clk from the block's clock tree and a clock on an
# output port would be timed as data.
if { [info exists ::env(ERD_REMOVE)] && [string trim $::env(ERD_REMOVE)] ne "" } {
  set top $::env(DESIGN_NAME)
  set cells [split [string trim [tee -q -s result.string select -list $top/c:*]] "\n"]
  foreach child $::env(ERD_REMOVE) {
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
  yosys hierarchy -top $top
  yosys opt_clean -purge
}

# Map read-only memories to logic here. The FFT twiddle tables are case
# statements of 4096 x 16 bits that the frontend turns into ROMs, and those
# would trip the flow's memory size limit, which is meant for RAMs. The fine
# stage of synthesis would map them to the same logic later.
yosys memory_collect
yosys memory_map t:\$mem_v2 r:WR_PORTS=0 %i
