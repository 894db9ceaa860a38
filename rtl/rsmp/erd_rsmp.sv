module erd_rsmp
  import erd_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_enable,
    // Front-end samples at about twice the elementary rate
    input  logic                      i_in_valid,
    input  cplx_in_t                  i_in_data,
    // Settings
    input  logic        [        3:0] i_dc_shift,
    input  logic        [RATIO_W-1:0] i_ratio,
    input  logic        [RATIO_W-1:0] i_recip,
    input  logic signed [PHASE_W-1:0] i_freq_acq,
    input  logic signed [PHASE_W-1:0] i_freq_trk,
    // Slip (positive count) or stuff (negative count)
    input  logic                      i_slip_valid,
    input  logic signed [        3:0] i_slip_count,
    output logic                      o_slip_busy,
    // Elementary-rate samples
    output logic                      o_valid,
    output cplx_t                     o_data
);
endmodule
