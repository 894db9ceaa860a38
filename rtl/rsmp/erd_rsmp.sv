// Front-end sample conditioning: DC removal, Farrow resampling to twice the
// elementary rate, half-band decimation, derotation and slip or stuff.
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
  logic clear;
  logic signed [PHASE_W-1:0] freq_r;

  // Disabling clears every filter, the NCO and the phase, so a new run starts clean
  assign clear = !i_rst_n || !i_enable;

  always_ff @(posedge i_clk) begin
    freq_r <= i_freq_acq + i_freq_trk;
  end

  logic dc_valid;
  cplx_t dc_data;
  logic mu_req;
  logic [MANT_W-1:0] mu;
  logic twice_valid;
  cplx_t twice_data;
  logic once_valid;
  cplx_t once_data;
  logic rot_valid;
  cplx_t rot_data;

  erd_rsmp_dc u_dc (
      .i_clk  (i_clk),
      .i_clear(clear),
      .i_valid(i_in_valid && i_enable),
      .i_data (i_in_data),
      .i_shift(i_dc_shift),
      .o_valid(dc_valid),
      .o_data (dc_data)
  );

  erd_rsmp_nco u_nco (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_step (dc_valid),
      .i_ratio(i_ratio),
      .i_recip(i_recip),
      .o_req  (mu_req),
      .o_mu   (mu)
  );

  erd_rsmp_farrow u_farrow (
      .i_clk  (i_clk),
      .i_clear(clear),
      .i_valid(dc_valid),
      .i_data (dc_data),
      .i_req  (mu_req),
      .i_mu   (mu),
      .o_valid(twice_valid),
      .o_data (twice_data)
  );

  erd_rsmp_hb u_hb (
      .i_clk  (i_clk),
      .i_clear(clear),
      .i_valid(twice_valid),
      .i_data (twice_data),
      .o_valid(once_valid),
      .o_data (once_data)
  );

  erd_rsmp_rot u_rot (
      .i_clk  (i_clk),
      .i_clear(clear),
      .i_valid(once_valid),
      .i_data (once_data),
      .i_freq (freq_r),
      .o_valid(rot_valid),
      .o_data (rot_data)
  );

  erd_rsmp_slip u_slip (
      .i_clk       (i_clk),
      .i_clear     (clear),
      .i_valid     (rot_valid),
      .i_data      (rot_data),
      .i_slip_valid(i_slip_valid && i_enable),
      .i_slip_count(i_slip_count),
      .o_slip_busy (o_slip_busy),
      .o_valid     (o_valid),
      .o_data      (o_data)
  );

`ifndef SYNTHESIS
  a_input_spacing :
  assert property (@(posedge i_clk) disable iff (clear) i_in_valid |=> !i_in_valid [* 7])
  else $error("erd_rsmp: input samples closer than 8 clocks");
`endif

endmodule
