rtl/common/erd_pkg.sv
rtl/common/erd_ram_sp.sv
rtl/common/erd_ram_1r1w.sv
rtl/common/erd_sync.sv
rtl/common/erd_cordic_vec.sv
rtl/cfg/erd_cfg.sv
rtl/rsmp/erd_rsmp.sv
rtl/acq/erd_acq.sv
rtl/fft/erd_fft.sv
rtl/che/erd_che.sv
rtl/top/erd_est.sv
rtl/sbm/erd_sbm.sv
rtl/eqz/erd_eqz.sv
rtl/out/erd_out.sv
rtl/top/erd_top.sv
