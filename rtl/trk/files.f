rtl/trk/erd_trk.sv
