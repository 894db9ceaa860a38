# Stream stability only, unbounded, with the purge driven freely. The order and
# free-count assertions need the bounded run in erd_out_order.sby, so they are
# removed here.

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -G PURGE=1 erd_pkg.sv erd_ram_sp.sv erd_out.sv erd_out_props.sv erd_out_formal.sv --top erd_out_formal
prep -top erd_out_formal
chformal -remove -assert */*a_header_in_order */*a_carrier_framed */*a_queue_bound */*a_hold_kept */*a_free_bound */*a_free_admission

[files]
rtl/common/erd_pkg.sv
rtl/common/erd_ram_sp.sv
rtl/out/erd_out.sv
formal/erd_out_props.sv
formal/erd_out_formal.sv
