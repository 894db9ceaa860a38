rtl/cpc/erd_cpc_sum.sv
rtl/cpc/erd_cpc_peak.sv
rtl/cpc/erd_cpc.sv
