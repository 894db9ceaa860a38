rtl/rsmp/erd_rsmp_dc.sv
rtl/rsmp/erd_rsmp_nco.sv
rtl/rsmp/erd_rsmp_farrow.sv
rtl/rsmp/erd_rsmp_hb.sv
rtl/rsmp/erd_rsmp_rot.sv
rtl/rsmp/erd_rsmp_slip.sv
rtl/rsmp/erd_rsmp.sv
