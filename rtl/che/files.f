rtl/che/erd_che_grid.sv
rtl/che/erd_che_time.sv
rtl/che/erd_che_ramp.sv
rtl/che/erd_che_fir.sv
rtl/che/erd_che_delay.sv
rtl/che/erd_che.sv
