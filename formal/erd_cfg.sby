[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS erd_pkg.sv erd_ram_1r1w.sv erd_cfg_pkg.sv erd_cfg_coef.sv erd_cfg_map.sv erd_cfg_shadow.sv erd_cfg_commit.sv erd_cfg_irq.sv erd_cfg.sv erd_cfg_props.sv erd_cfg_formal.sv --top erd_cfg_formal
prep -top erd_cfg_formal

[files]
rtl/common/erd_pkg.sv
rtl/common/erd_ram_1r1w.sv
rtl/cfg/erd_cfg_pkg.sv
rtl/cfg/erd_cfg_coef.sv
rtl/cfg/erd_cfg_map.sv
rtl/cfg/erd_cfg_shadow.sv
rtl/cfg/erd_cfg_commit.sv
rtl/cfg/erd_cfg_irq.sv
rtl/cfg/erd_cfg.sv
formal/erd_cfg_props.sv
formal/erd_cfg_formal.sv
