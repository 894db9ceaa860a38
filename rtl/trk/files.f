rtl/trk/erd_trk_pkg.sv
rtl/common/erd_recip.sv
rtl/trk/erd_trk_mac.sv
rtl/trk/erd_trk_pair.sv
rtl/trk/erd_trk_pilot.sv
rtl/trk/erd_trk_fit.sv
rtl/trk/erd_trk_sco_sum.sv
rtl/trk/erd_trk_sco_hist.sv
rtl/trk/erd_trk_sco.sv
rtl/trk/erd_trk_loop.sv
rtl/trk/erd_trk_drift.sv
rtl/trk/erd_trk.sv
