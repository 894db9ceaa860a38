rtl/cpc/erd_cpc_lag.sv
rtl/cpc/erd_cpc_sum.sv
rtl/cpc/erd_cpc_lowpass.sv
rtl/cpc/erd_cpc_track.sv
rtl/cpc/erd_cpc_detect.sv
rtl/cpc/erd_cpc_peak.sv
rtl/cpc/erd_cpc.sv
