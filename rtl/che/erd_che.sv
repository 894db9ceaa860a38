module erd_che
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  cfg_bank_t   [              1:0]   i_bank,
    input  logic                              i_clear,
    // Scattered pilots of each symbol, ascending carrier order
    input  logic                              i_sp_valid,
    input  car_beat_t                         i_sp,
    input  sym_tag_t                          i_sp_tag,
    // Common phase change of each data symbol against the previous one
    input  logic                              i_cpe_valid,
    input  logic signed [      ANGLE_W-1:0]   i_cpe,
    // Estimate for the symbol that pass 2 is sending
    input  logic                              i_est_start,
    input  sym_tag_t                          i_est_tag,
    output logic                              o_h_valid,
    input  logic                              i_h_ready,
    output car_beat_t                         o_h,
    // Interpolator coefficients, one clock after the address
    output logic        [              1:0]   o_coef_set,
    output logic        [              1:0]   o_coef_phase,
    output logic        [              2:0]   o_coef_tap,
    input  logic signed [       COEF_W-1:0]   i_coef
);
endmodule
