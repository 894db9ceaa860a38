module erd_eqz
  import erd_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  cfg_bank_t [       1:0] i_bank,
    // Data carriers from pass 2
    input  logic                   i_y_valid,
    output logic                   o_y_ready,
    input  car_beat_t              i_y,
    input  sym_tag_t               i_y_tag,
    // Channel estimate
    input  logic                   i_h_valid,
    output logic                   o_h_ready,
    input  car_beat_t              i_h,
    // Equalized carriers
    output logic                   o_valid,
    output eq_beat_t               o_beat,
    output sym_tag_t               o_tag,
    output hold_t                  o_hold
);
endmodule
