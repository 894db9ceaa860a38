// Conjugate product a b* in two register stages, four products and then the sums
module erd_conj_mult
  import erd_pkg::*;
#(
    localparam int unsigned PROD_W = 2 * MANT_W,
    localparam int unsigned VEC_W  = PROD_W + 1
) (
    input  logic                    i_clk,
    input  logic                    i_product_en,
    input  cplx_t                   i_a,
    input  cplx_t                   i_b,
    input  logic                    i_sum_en,
    output logic signed [VEC_W-1:0] o_re,
    output logic signed [VEC_W-1:0] o_im
);

  // Products
  logic signed [PROD_W-1:0] rr_r;
  logic signed [PROD_W-1:0] ii_r;
  logic signed [PROD_W-1:0] ir_r;
  logic signed [PROD_W-1:0] ri_r;

  always_ff @(posedge i_clk) begin
    if (i_product_en) begin
      rr_r <= i_a.re * i_b.re;
      ii_r <= i_a.im * i_b.im;
      ir_r <= i_a.im * i_b.re;
      ri_r <= i_a.re * i_b.im;
    end
  end

  // Sums
  logic signed [VEC_W-1:0] re_r;
  logic signed [VEC_W-1:0] im_r;

  always_ff @(posedge i_clk) begin
    if (i_sum_en) begin
      re_r <= VEC_W'(rr_r) + VEC_W'(ii_r);
      im_r <= VEC_W'(ir_r) - VEC_W'(ri_r);
    end
  end

  assign o_re = re_r;
  assign o_im = im_r;

endmodule
