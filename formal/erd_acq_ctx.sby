# The retune timeout is cut to 16 clocks so that pdr converges quickly.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -G TIMEOUT_CLKS=16 erd_pkg.sv erd_sync.sv erd_acq_scan.sv erd_acq_ctx_props.sv erd_acq_ctx_formal.sv --top erd_acq_ctx_formal
prep -top erd_acq_ctx_formal

[files]
rtl/common/erd_pkg.sv
rtl/common/erd_sync.sv
rtl/acq/erd_acq_scan.sv
formal/erd_acq_ctx_props.sv
formal/erd_acq_ctx_formal.sv
