`verilator_config
// Testbench code is not reported and only slows the simulation
coverage_off -file "dv/*"
