dv/top/erd_tb_if.sv
dv/top/erd_tb_pkg.sv
dv/top/erd_tb_slip_cover.sv
dv/top/erd_tb_top.sv
