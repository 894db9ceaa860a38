rtl/cfg/erd_cfg_pkg.sv
rtl/cfg/erd_cfg_coef.sv
rtl/cfg/erd_cfg_map.sv
rtl/cfg/erd_cfg_shadow.sv
rtl/cfg/erd_cfg_commit.sv
rtl/cfg/erd_cfg_irq.sv
rtl/cfg/erd_cfg.sv
