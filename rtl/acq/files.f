rtl/acq/erd_acq_win.sv
rtl/acq/erd_acq.sv
