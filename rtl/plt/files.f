rtl/plt/erd_plt_cplist.sv
rtl/plt/erd_plt_band.sv
rtl/plt/erd_plt_cpe.sv
rtl/plt/erd_plt_int.sv
rtl/plt/erd_plt_seed.sv
rtl/plt/erd_plt_phase.sv
rtl/plt/erd_plt_walk.sv
rtl/plt/erd_plt.sv
rtl/top/erd_est.sv
