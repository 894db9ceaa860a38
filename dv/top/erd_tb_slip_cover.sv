// Slip and stuff commands by size and direction, bound into erd_rsmp_slip
module erd_tb_slip_cover (
    input logic              i_clk,
    input logic              i_clear,
    input logic              i_slip_valid,
    input logic signed [3:0] i_slip_count
);

  covergroup cg_slip @(posedge i_clk iff (!i_clear && i_slip_valid && i_slip_count != 0));
    cp_direction: coverpoint i_slip_count > 0 {bins stuff = {0}; bins slip = {1};}
    cp_size: coverpoint i_slip_count < 0 ? -i_slip_count : i_slip_count {
      bins size_1 = {1}; bins size_2 = {2}; bins size_3 = {3}; bins size_4 = {4};
    }
    x_shift: cross cp_direction, cp_size;
  endgroup

  cg_slip slip_cover = new();

endmodule

`ifndef ERD_TB_GATE
bind erd_rsmp_slip erd_tb_slip_cover u_slip_cover (
    .i_clk       (i_clk),
    .i_clear     (i_clear),
    .i_slip_valid(i_slip_valid),
    .i_slip_count(i_slip_count)
);
`endif
