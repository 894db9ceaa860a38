rtl/acq/erd_acq_pkg.sv
rtl/acq/erd_acq_timer.sv
rtl/acq/erd_acq_verify.sv
rtl/acq/erd_acq_sleep.sv
rtl/acq/erd_acq_slip.sv
rtl/acq/erd_acq_mon.sv
rtl/acq/erd_acq_scan.sv
rtl/acq/erd_acq_corr.sv
rtl/acq/erd_acq_flow.sv
rtl/acq/erd_acq_break.sv
rtl/acq/erd_acq_seq.sv
rtl/acq/erd_acq_win.sv
rtl/acq/erd_acq.sv
