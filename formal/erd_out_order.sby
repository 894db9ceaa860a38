# Bounded run at the real carrier counts. A symbol is read out only once its
# last carrier is in, and a 2K symbol needs 1706 input clocks, so no beat
# leaves within depth 16 and the run covers only the writes of the first
# symbol. The covers of the output side belong to the small build in
# erd_out_whole.sby.

[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS erd_pkg.sv erd_ram_sp.sv erd_out.sv erd_out_props.sv erd_out_formal.sv --top erd_out_formal
prep -top erd_out_formal
chformal -remove -cover */*c_header_out */*c_carriers_out */*c_symbol_out */*c_drop */*c_purge_kept */*c_kept_symbol_out

[files]
rtl/common/erd_pkg.sv
rtl/common/erd_ram_sp.sv
rtl/out/erd_out.sv
formal/erd_out_props.sv
formal/erd_out_formal.sv
