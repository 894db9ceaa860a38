# Sleep completion and no window asleep, in the small build of the sequencer

[tasks]
prove

[options]
mode prove

[engines]
# scorr merges the registers that agree in every reachable state before PDR starts
abc scorr; pdr

[script]
read_slang -D FORMAL -D SYNTHESIS erd_pkg.sv erd_acq_pkg.sv erd_acq_slip.sv erd_acq_mon.sv erd_acq_flow.sv erd_acq_break.sv erd_acq_seq.sv erd_acq_sleep.sv erd_acq_win.sv erd_acq_sleep_props.sv erd_acq_sleep_formal.sv --top erd_acq_sleep_formal
prep -top erd_acq_sleep_formal

[files]
rtl/common/erd_pkg.sv
rtl/acq/erd_acq_pkg.sv
rtl/acq/erd_acq_slip.sv
rtl/acq/erd_acq_mon.sv
rtl/acq/erd_acq_flow.sv
rtl/acq/erd_acq_break.sv
rtl/acq/erd_acq_seq.sv
rtl/acq/erd_acq_sleep.sv
rtl/acq/erd_acq_win.sv
formal/erd_acq_sleep_props.sv
formal/erd_acq_sleep_formal.sv
