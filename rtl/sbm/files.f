rtl/sbm/erd_sbm_fifo.sv
rtl/sbm/erd_sbm_pwr.sv
rtl/sbm/erd_sbm.sv
