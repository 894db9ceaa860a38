`verilator_config
// The report covers rtl/ only, so testbench lines are not counted
coverage_off -file "dv/*"
