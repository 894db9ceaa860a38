rtl/cfg/erd_cfg_coef.sv
rtl/cfg/erd_cfg_map.sv
rtl/cfg/erd_cfg.sv
