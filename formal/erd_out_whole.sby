# Small build of erd_out: 7, 11 and 15 carriers for 2K, 4K and 8K in a
# 16-word buffer. The package comes from formal.mk with only the carrier
# counts changed.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -D SYNTHESIS erd_pkg.sv erd_ram_sp.sv erd_out.sv erd_out_props.sv erd_out_small_formal.sv --top erd_out_small_formal
prove: prep -top erd_out_small_formal
cover: read_slang -D FORMAL -D SYNTHESIS -G NMAX=16 -G TAGGED=1 -G PURGE=1 erd_pkg.sv erd_ram_sp.sv erd_out.sv erd_out_props.sv erd_out_formal.sv --top erd_out_formal
cover: prep -top erd_out_formal

[files]
erd_pkg.sv ${ERD_SMALL_PKG}
rtl/common/erd_ram_sp.sv
rtl/out/erd_out.sv
formal/erd_out_props.sv
formal/erd_out_small_formal.sv
formal/erd_out_formal.sv
