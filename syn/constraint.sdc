# 320 MHz on ASAP7, times in ps
create_clock -name i_clk -period 3125 [get_ports i_clk]

# The reset is synchronous, so it is timed as an ordinary data input
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock i_clk -max 625 $data_inputs
set_input_delay -clock i_clk -min 50 $data_inputs
set_output_delay -clock i_clk -max 625 [all_outputs]
set_output_delay -clock i_clk -min 20 [all_outputs]

# The power and retune acknowledges come from other clock domains and enter
# two-flop synchronizers, so no path from them is timed. A unit laid out on its
# own may not have these ports.
set async_inputs [get_ports -quiet {i_pwr_ack* i_retune_ack}]
if { [llength $async_inputs] > 0 } {
  set_false_path -from $async_inputs
}
