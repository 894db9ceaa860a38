# Power handshake at the design timeout of 4096 clocks, by k-induction with
# the strengthening assertions of erd_sbm_pwr_formal.sv

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS erd_pkg.sv erd_sync.sv erd_sbm_pwr.sv erd_sbm_pwr_props.sv erd_sbm_pwr_formal.sv --top erd_sbm_pwr_formal
prep -top erd_sbm_pwr_formal

[files]
rtl/common/erd_pkg.sv
rtl/common/erd_sync.sv
rtl/sbm/erd_sbm_pwr.sv
formal/erd_sbm_pwr_props.sv
formal/erd_sbm_pwr_formal.sv
