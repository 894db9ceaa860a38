# Own logic of a split unit
if { [info exists ::env(ERD_REMOVE)] && [string trim $::env(ERD_REMOVE)] ne "" } {
  source [file join [file dirname [info script]] remove_children.tcl]
  erd_remove_children $::env(DESIGN_NAME) $::env(ERD_REMOVE)
  yosys hierarchy -top $::env(DESIGN_NAME)
  yosys opt_clean -purge
}

# Map read-only memories to logic here. The FFT twiddle tables are case
# statements of 4096 x 16 bits that the frontend turns into ROMs, and those
# would trip the flow's memory size limit, which is meant for RAMs. The fine
# stage of synthesis would map them to the same logic later.
yosys memory_collect
yosys memory_map t:\$mem_v2 r:WR_PORTS=0 %i
