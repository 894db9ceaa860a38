# The timeout is cut to 16 clocks so that pdr converges quickly.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -G PWR_TIMEOUT_CLKS=16 erd_pkg.sv erd_sync.sv erd_sbm_pwr.sv erd_sbm_pwr_props.sv erd_sbm_pwr_formal.sv --top erd_sbm_pwr_formal
prep -top erd_sbm_pwr_formal

[files]
rtl/common/erd_pkg.sv
rtl/common/erd_sync.sv
rtl/sbm/erd_sbm_pwr.sv
formal/erd_sbm_pwr_props.sv
formal/erd_sbm_pwr_formal.sv
