// Radix-4 butterfly, or two radix-2 butterflies, with convergent rounding
// of the FRAC_W extra fraction bits and saturation to 16 bits, two clocks
module erd_fft_butterfly
  import erd_pkg::*;
#(
    parameter int unsigned FRAC_W = 3,
    parameter int unsigned LANE_W = MANT_W + FRAC_W
) (
    input  logic                          i_clk,
    input  logic                          i_radix2,
    input  logic signed [3:0][LANE_W-1:0] i_re,
    input  logic signed [3:0][LANE_W-1:0] i_im,
    output cplx_t       [3:0]             o_data
);

  localparam int unsigned SUM_W = LANE_W + 2;
  localparam logic signed [SUM_W-2:0] MANT_MAX = (SUM_W - 1)'(32767);
  localparam logic signed [SUM_W-2:0] MANT_MIN = -(SUM_W - 1)'(32768);

  logic signed [3:0][SUM_W-1:0] re;
  logic signed [3:0][SUM_W-1:0] im;
  logic signed [3:0][SUM_W-1:0] sum_re_r;
  logic signed [3:0][SUM_W-1:0] sum_im_r;
  logic signed [SUM_W-1:0] even_sum_re;
  logic signed [SUM_W-1:0] even_sum_im;
  logic signed [SUM_W-1:0] even_diff_re;
  logic signed [SUM_W-1:0] even_diff_im;
  logic signed [SUM_W-1:0] odd_sum_re;
  logic signed [SUM_W-1:0] odd_sum_im;
  logic signed [SUM_W-1:0] odd_diff_re;
  logic signed [SUM_W-1:0] odd_diff_im;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      re[lane] = SUM_W'($signed(i_re[lane]));
      im[lane] = SUM_W'($signed(i_im[lane]));
    end
  end

  // First level
  assign even_sum_re  = re[0] + re[2];
  assign even_sum_im  = im[0] + im[2];
  assign even_diff_re = re[0] - re[2];
  assign even_diff_im = im[0] - im[2];
  assign odd_sum_re   = re[1] + re[3];
  assign odd_sum_im   = im[1] + im[3];
  assign odd_diff_re  = re[1] - re[3];
  assign odd_diff_im  = im[1] - im[3];

  // Second level. Output m of the radix-4 butterfly goes back to lane m.
  always_ff @(posedge i_clk) begin
    if (i_radix2) begin
      sum_re_r[0] <= re[0] + re[1];
      sum_im_r[0] <= im[0] + im[1];
      sum_re_r[1] <= re[0] - re[1];
      sum_im_r[1] <= im[0] - im[1];
      sum_re_r[2] <= re[2] + re[3];
      sum_im_r[2] <= im[2] + im[3];
      sum_re_r[3] <= re[2] - re[3];
      sum_im_r[3] <= im[2] - im[3];
    end else begin
      sum_re_r[0] <= even_sum_re + odd_sum_re;
      sum_im_r[0] <= even_sum_im + odd_sum_im;
      sum_re_r[1] <= even_diff_re + odd_diff_im;
      sum_im_r[1] <= even_diff_im - odd_diff_re;
      sum_re_r[2] <= even_sum_re - odd_sum_re;
      sum_im_r[2] <= even_sum_im - odd_sum_im;
      sum_re_r[3] <= even_diff_re - odd_diff_im;
      sum_im_r[3] <= even_diff_im + odd_diff_re;
    end
  end

  // Round half to even, so no bias builds up in one bin
  function automatic mant_t round_even(logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-2:0] whole;
    logic                    up;
    whole = (SUM_W - 1)'($signed(value[SUM_W-1:FRAC_W]));
    up = value[FRAC_W-1] & ((|value[FRAC_W-2:0]) | whole[0]);
    whole = whole + (SUM_W - 1)'(up);
    if (whole > MANT_MAX) begin
      return MANT_MAX[MANT_W-1:0];
    end else if (whole < MANT_MIN) begin
      return MANT_MIN[MANT_W-1:0];
    end
    return whole[MANT_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 4; lane++) begin
      o_data[lane].re <= round_even(sum_re_r[lane]);
      o_data[lane].im <= round_even(sum_im_r[lane]);
    end
  end

endmodule
