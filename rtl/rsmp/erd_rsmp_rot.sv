// Carrier derotator. A 32-bit phase accumulator advances by the frequency
// word on every sample, erd_sincos turns the phase into 16-bit sine and
// cosine words, and a complex multiply takes the sample back by that phase.
// A new frequency word only changes the step, so the phase never jumps.
module erd_rsmp_rot
  import erd_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_clear,
    input  logic                      i_valid,
    input  cplx_t                     i_data,
    input  logic signed [PHASE_W-1:0] i_freq,
    output logic                      o_valid,
    output cplx_t                     o_data
);

  localparam int unsigned SINCOS_LAT = 4;
  localparam int unsigned DATA_LAT = SINCOS_LAT + 1;
  localparam int unsigned PROD_W = 2 * MANT_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  // Sine and cosine carry 2**15 for 1.0
  localparam int unsigned SCALE_SHIFT = MANT_W - 1;

  // Phase accumulator, including the sample's own step
  logic [PHASE_W-1:0] phase_r;
  logic               phase_valid_r;

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      phase_r       <= '0;
      phase_valid_r <= 1'b0;
    end else begin
      phase_valid_r <= i_valid;
      if (i_valid) begin
        phase_r <= phase_r + i_freq;
      end
    end
  end

  logic                     trig_valid;
  logic signed [MANT_W-1:0] sin_value;
  logic signed [MANT_W-1:0] cos_value;

  erd_sincos u_sincos (
      .i_clk  (i_clk),
      .i_rst_n(!i_clear),
      .i_valid(phase_valid_r),
      .i_phase(phase_r),
      .o_valid(trig_valid),
      .o_sin  (sin_value),
      .o_cos  (cos_value)
  );

  // The sample waits for its sine and cosine
  cplx_t data_dly_r[DATA_LAT];

  always_ff @(posedge i_clk) begin
    data_dly_r[0] <= i_data;
    for (int i = 1; i < DATA_LAT; i++) begin
      data_dly_r[i] <= data_dly_r[i-1];
    end
  end

  // Products of x * (cos - j sin)
  logic                     prod_valid_r;
  logic signed [PROD_W-1:0] re_cos_r;
  logic signed [PROD_W-1:0] im_sin_r;
  logic signed [PROD_W-1:0] im_cos_r;
  logic signed [PROD_W-1:0] re_sin_r;

  always_ff @(posedge i_clk) begin
    re_cos_r <= data_dly_r[DATA_LAT-1].re * cos_value;
    im_sin_r <= data_dly_r[DATA_LAT-1].im * sin_value;
    im_cos_r <= data_dly_r[DATA_LAT-1].im * cos_value;
    re_sin_r <= data_dly_r[DATA_LAT-1].re * sin_value;
  end

  // Sums
  logic                    sum_valid_r;
  logic signed [SUM_W-1:0] re_sum_r;
  logic signed [SUM_W-1:0] im_sum_r;

  always_ff @(posedge i_clk) begin
    re_sum_r <= SUM_W'(re_cos_r) + SUM_W'(im_sin_r);
    im_sum_r <= SUM_W'(im_cos_r) - SUM_W'(re_sin_r);
  end

  // Rounding and saturation
  logic signed [SUM_W-1:0] round_bias;
  logic signed [SUM_W-1:0] re_rounded;
  logic signed [SUM_W-1:0] im_rounded;

  assign round_bias = SUM_W'(1) <<< (SCALE_SHIFT - 1);
  assign re_rounded = (re_sum_r + round_bias) >>> SCALE_SHIFT;
  assign im_rounded = (im_sum_r + round_bias) >>> SCALE_SHIFT;

  function automatic mant_t saturate(logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(32767)) return 16'sh7FFF;
    if (value < -SUM_W'(32768)) return 16'sh8000;
    return MANT_W'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    if (sum_valid_r) begin
      o_data.re <= saturate(re_rounded);
      o_data.im <= saturate(im_rounded);
    end
  end

  logic out_valid_r;

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      prod_valid_r <= 1'b0;
      sum_valid_r  <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      prod_valid_r <= trig_valid;
      sum_valid_r  <= prod_valid_r;
      out_valid_r  <= sum_valid_r;
    end
  end

  assign o_valid = out_valid_r;

`ifndef SYNTHESIS
  // A frequency change moves only the step: the phase always continues from
  // where it was, whatever word arrives
  a_phase_step :
  assert property (@(posedge i_clk) disable iff (i_clear) i_valid |=> phase_r == $past(
      phase_r
  ) + $past(
      i_freq
  ))
  else $error("erd_rsmp_rot: phase did not advance by exactly the frequency word");

  a_phase_hold :
  assert property (@(posedge i_clk) disable iff (i_clear) !i_valid |=> $stable(phase_r))
  else $error("erd_rsmp_rot: phase moved without a sample");

  a_trig_aligned :
  assert property (@(posedge i_clk) disable iff (i_clear) phase_valid_r |-> ##SINCOS_LAT trig_valid)
  else $error("erd_rsmp_rot: sine and cosine out of step with the sample");
`endif

endmodule
