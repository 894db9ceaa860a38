rtl/out/erd_out.sv
