// One butterfly input: twiddle multiply, block scaling and rounding to FRAC_W
// extra fraction bits, three clocks
module erd_fft_lane
  import erd_pkg::*;
#(
    parameter bit          MULTIPLY = 1'b1,
    parameter int unsigned FRAC_W   = 3,
    parameter int unsigned LANE_W   = MANT_W + FRAC_W
) (
    input  logic                     i_clk,
    input  cplx_t                    i_data,
    input  logic        [      15:0] i_mag_cos,
    input  logic        [      15:0] i_mag_sin,
    input  logic                     i_neg_cos,
    input  logic                     i_neg_sin,
    input  logic        [       4:0] i_shift,
    output logic signed [LANE_W-1:0] o_re,
    output logic signed [LANE_W-1:0] o_im
);

  localparam int unsigned PRODUCT_W = MANT_W + 17;
  localparam int unsigned PRODUCT_FRAC_W = 15;
  localparam int unsigned SHIFT_BASE = 13;
  localparam int unsigned SUM_FRAC_W = SHIFT_BASE + FRAC_W;
  localparam int unsigned ALIGN_BITS = SUM_FRAC_W - PRODUCT_FRAC_W;
  localparam int unsigned SUM_W = PRODUCT_W + 2 + ALIGN_BITS;

  logic signed [SUM_W-1:0] sum_re_r;
  logic signed [SUM_W-1:0] sum_im_r;
  logic signed [SUM_W-1:0] half;

  // Products carry 15 fraction bits and are moved up to 13 + FRAC_W. The
  // shift drops 13 bits plus the stage scaling, and half of its last dropped
  // bit rounds the result.
  assign half = (i_shift == 5'd0) ? '0 : SUM_W'(1) <<< (i_shift - 5'd1);

  if (MULTIPLY) begin : g_multiply
    logic signed [PRODUCT_W-1:0] re_cos_r;
    logic signed [PRODUCT_W-1:0] im_sin_r;
    logic signed [PRODUCT_W-1:0] im_cos_r;
    logic signed [PRODUCT_W-1:0] re_sin_r;
    logic                        neg_cos_r;
    logic                        neg_sin_r;
    logic signed [    SUM_W-1:0] re_cos;
    logic signed [    SUM_W-1:0] im_sin;
    logic signed [    SUM_W-1:0] im_cos;
    logic signed [    SUM_W-1:0] re_sin;
    logic signed [    SUM_W-1:0] term_re_cos;
    logic signed [    SUM_W-1:0] term_im_sin;
    logic signed [    SUM_W-1:0] term_im_cos;
    logic signed [    SUM_W-1:0] term_re_sin;

    // Real products
    always_ff @(posedge i_clk) begin
      re_cos_r  <= i_data.re * $signed({1'b0, i_mag_cos});
      im_sin_r  <= i_data.im * $signed({1'b0, i_mag_sin});
      im_cos_r  <= i_data.im * $signed({1'b0, i_mag_cos});
      re_sin_r  <= i_data.re * $signed({1'b0, i_mag_sin});
      neg_cos_r <= i_neg_cos;
      neg_sin_r <= i_neg_sin;
    end

    // Align to the sum fraction
    assign re_cos = SUM_W'(re_cos_r) <<< ALIGN_BITS;
    assign im_sin = SUM_W'(im_sin_r) <<< ALIGN_BITS;
    assign im_cos = SUM_W'(im_cos_r) <<< ALIGN_BITS;
    assign re_sin = SUM_W'(re_sin_r) <<< ALIGN_BITS;

    // (re + j*im) * (cos - j*sin)
    assign term_re_cos = neg_cos_r ? -re_cos : re_cos;
    assign term_im_sin = neg_sin_r ? -im_sin : im_sin;
    assign term_im_cos = neg_cos_r ? -im_cos : im_cos;
    assign term_re_sin = neg_sin_r ? re_sin : -re_sin;

    always_ff @(posedge i_clk) begin
      sum_re_r <= term_re_cos + term_im_sin + half;
      sum_im_r <= term_im_cos + term_re_sin + half;
    end
  end else begin : g_direct
    cplx_t data_r;

    always_ff @(posedge i_clk) begin
      data_r <= i_data;
    end

    always_ff @(posedge i_clk) begin
      sum_re_r <= (SUM_W'(data_r.re) <<< SUM_FRAC_W) + half;
      sum_im_r <= (SUM_W'(data_r.im) <<< SUM_FRAC_W) + half;
    end

    // Twiddle inputs are unused on the direct lane.
    logic unused;
    assign unused = ^{i_mag_cos, i_mag_sin, i_neg_cos, i_neg_sin};
  end

  // Block scaling
  always_ff @(posedge i_clk) begin
    o_re <= LANE_W'(sum_re_r >>> i_shift);
    o_im <= LANE_W'(sum_im_r >>> i_shift);
  end

endmodule
