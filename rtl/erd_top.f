rtl/common/erd_pkg.sv
rtl/common/erd_ram_sp.sv
rtl/common/erd_ram_1r1w.sv
rtl/common/erd_sync.sv
rtl/common/erd_cordic_vec.sv
rtl/common/erd_conj_mult.sv
rtl/common/erd_cordic_rot.sv
rtl/common/erd_sincos_rom.sv
rtl/common/erd_sincos.sv
rtl/cfg/erd_cfg_pkg.sv
rtl/cfg/erd_cfg_coef.sv
rtl/cfg/erd_cfg_map.sv
rtl/cfg/erd_cfg_shadow.sv
rtl/cfg/erd_cfg_commit.sv
rtl/cfg/erd_cfg_irq.sv
rtl/cfg/erd_cfg.sv
rtl/rsmp/erd_rsmp_dc.sv
rtl/rsmp/erd_rsmp_nco.sv
rtl/rsmp/erd_rsmp_farrow.sv
rtl/rsmp/erd_rsmp_hb.sv
rtl/rsmp/erd_rsmp_rot.sv
rtl/rsmp/erd_rsmp_slip.sv
rtl/rsmp/erd_rsmp.sv
rtl/cpc/erd_cpc_lag.sv
rtl/cpc/erd_cpc_sum.sv
rtl/cpc/erd_cpc_lowpass.sv
rtl/cpc/erd_cpc_track.sv
rtl/cpc/erd_cpc_detect.sv
rtl/cpc/erd_cpc_peak.sv
rtl/cpc/erd_cpc.sv
rtl/acq/erd_acq_pkg.sv
rtl/acq/erd_acq_timer.sv
rtl/acq/erd_acq_verify.sv
rtl/acq/erd_acq_sleep.sv
rtl/acq/erd_acq_slip.sv
rtl/acq/erd_acq_mon.sv
rtl/acq/erd_acq_scan.sv
rtl/acq/erd_acq_corr.sv
rtl/acq/erd_acq_flow.sv
rtl/acq/erd_acq_break.sv
rtl/acq/erd_acq_seq.sv
rtl/acq/erd_acq_win.sv
rtl/acq/erd_acq.sv
rtl/fft/erd_fft_twiddle_rom.sv
rtl/fft/erd_fft_twiddle.sv
rtl/fft/erd_fft_lane.sv
rtl/fft/erd_fft_butterfly.sv
rtl/fft/erd_fft_defer.sv
rtl/fft/erd_fft_engine.sv
rtl/fft/erd_fft.sv
rtl/che/erd_che_grid.sv
rtl/che/erd_che_time.sv
rtl/che/erd_che_ramp.sv
rtl/che/erd_che_fir.sv
rtl/che/erd_che_delay.sv
rtl/che/erd_che.sv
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
rtl/plt/erd_plt_cplist.sv
rtl/plt/erd_plt_band.sv
rtl/plt/erd_plt_cpe.sv
rtl/plt/erd_plt_int.sv
rtl/plt/erd_plt_seed.sv
rtl/plt/erd_plt_phase.sv
rtl/plt/erd_plt_walk.sv
rtl/plt/erd_plt.sv
rtl/top/erd_est.sv
rtl/sbm/erd_sbm_fifo.sv
rtl/sbm/erd_sbm_pwr.sv
rtl/sbm/erd_sbm.sv
rtl/eqz/erd_eqz_recip.sv
rtl/eqz/erd_eqz.sv
rtl/out/erd_out.sv
rtl/top/erd_top.sv
