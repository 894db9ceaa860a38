// Cubic Lagrange interpolator in Farrow form. Each input sample updates four
// taps and the polynomial coefficients, and each request from the NCO
// evaluates y = v0 + mu/6 * (w1 + mu * (3*w2 + mu * w3)) by Horner's rule,
// where 6*v1, 2*v2 and 6*v3 are kept as the integers w1, w2 and w3.
module erd_rsmp_farrow
  import erd_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_clear,
    input  logic               i_valid,
    input  cplx_t              i_data,
    input  logic               i_req,
    input  logic  [MANT_W-1:0] i_mu,
    output logic               o_valid,
    output cplx_t              o_data
);

  localparam int unsigned PAIR_W = MANT_W + 1;
  localparam int unsigned POLY_W = MANT_W + 5;
  localparam int unsigned ACC_W = MANT_W + 6;
  localparam int unsigned MU_W = 17;
  // 1/6 in Q0.18
  localparam logic [MANT_W-1:0] SIXTH = 16'd43691;

  // Requests through the Horner stages, with mu and mu/6 alongside
  logic [7:1] req_r;
  logic signed [MU_W-1:0] mu1_r;
  logic signed [MU_W-1:0] mu2_r;
  logic signed [MU_W-1:0] mu3_r;
  logic [2*MANT_W-1:0] sixth_product_r;
  logic signed [5:2][MU_W-1:0] sixth_r;

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      req_r <= '0;
    end else begin
      req_r <= {req_r[6:1], i_req};
    end
  end

  always_ff @(posedge i_clk) begin
    mu1_r <= MU_W'(i_mu);
    mu2_r <= mu1_r;
    mu3_r <= mu2_r;
    sixth_product_r <= i_mu * SIXTH;
    sixth_r <= {sixth_r[4:2], MU_W'(sixth_product_r[2*MANT_W-1-:MANT_W])};
  end

  logic signed [1:0][MANT_W-1:0] sample;

  assign sample = {i_data.im, i_data.re};

  for (genvar rail = 0; rail < 2; rail++) begin : g_rail
    // Taps x(n-3) .. x(n), cleared so that a new run starts from silence
    logic signed [MANT_W-1:0] tap_r[4];

    always_ff @(posedge i_clk) begin
      if (i_clear) begin
        for (int t = 0; t < 4; t++) begin
          tap_r[t] <= '0;
        end
      end else if (i_valid) begin
        tap_r[0] <= tap_r[1];
        tap_r[1] <= tap_r[2];
        tap_r[2] <= tap_r[3];
        tap_r[3] <= sample[rail];
      end
    end

    // Coefficients in two steps of pairwise sums
    logic signed [PAIR_W-1:0] sum_m1_p1_r;
    logic signed [PAIR_W-1:0] d0_1_r;
    logic signed [PAIR_W-1:0] d2_m1_r;
    logic signed [PAIR_W-1:0] d1_2_r;
    logic signed [PAIR_W-1:0] d1_m1_r;
    logic signed [MANT_W-1:0] x0_r;
    logic signed [POLY_W-1:0] w3_r;
    logic signed [POLY_W-1:0] w2x3_r;
    logic signed [POLY_W-1:0] w1_r;
    logic signed [MANT_W-1:0] v0_r;

    always_ff @(posedge i_clk) begin
      sum_m1_p1_r <= PAIR_W'(tap_r[0]) + PAIR_W'(tap_r[2]);
      d0_1_r <= PAIR_W'(tap_r[1]) - PAIR_W'(tap_r[2]);
      d2_m1_r <= PAIR_W'(tap_r[3]) - PAIR_W'(tap_r[0]);
      d1_2_r <= PAIR_W'(tap_r[2]) - PAIR_W'(tap_r[3]);
      d1_m1_r <= PAIR_W'(tap_r[2]) - PAIR_W'(tap_r[0]);
      x0_r <= tap_r[1];
      w3_r <= POLY_W'(d2_m1_r) + (POLY_W'(d0_1_r) + (POLY_W'(d0_1_r) <<< 1));
      w2x3_r <= (POLY_W'(sum_m1_p1_r) + (POLY_W'(sum_m1_p1_r) <<< 1)) -
          ((POLY_W'(x0_r) <<< 2) + (POLY_W'(x0_r) <<< 1));
      w1_r <= (POLY_W'(d1_2_r) + (POLY_W'(d1_m1_r) <<< 1)) -
          (POLY_W'(d0_1_r) + (POLY_W'(d0_1_r) <<< 1));
      v0_r <= x0_r;
    end

    // Horner's rule, one multiply or one add per stage
    logic signed [POLY_W+MU_W-1:0] h1_r;
    logic signed [ACC_W-1:0] h2_r;
    logic signed [ACC_W+MU_W-1:0] h3_r;
    logic signed [ACC_W-1:0] h4_r;
    logic signed [ACC_W+MU_W-1:0] h5_r;
    logic signed [ACC_W+MU_W-1:0] rounded;
    logic signed [MANT_W-1:0] result_r;

    // mu/6 keeps 18 fractional bits, so the last product drops 18
    assign rounded = (h5_r + (ACC_W + MU_W)'(1 << 17)) >>> 18;

    always_ff @(posedge i_clk) begin
      h1_r <= w3_r * mu1_r;
      h2_r <= ACC_W'(w2x3_r) + ACC_W'(h1_r >>> 16);
      h3_r <= h2_r * mu3_r;
      h4_r <= ACC_W'(w1_r) + ACC_W'(h3_r >>> 16);
      h5_r <= h4_r * $signed(sixth_r[5]);
      if (req_r[6]) begin
        if (rounded + (ACC_W + MU_W)'(v0_r) > (ACC_W + MU_W)'(32767)) begin
          result_r <= 16'sh7FFF;
        end else if (rounded + (ACC_W + MU_W)'(v0_r) < -(ACC_W + MU_W)'(32768)) begin
          result_r <= 16'sh8000;
        end else begin
          result_r <= MANT_W'(rounded + (ACC_W + MU_W)'(v0_r));
        end
      end
    end
  end

  logic unused_low_bits;
  assign unused_low_bits = ^sixth_product_r[MANT_W-1:0];

  assign o_valid = req_r[7];
  assign o_data.re = g_rail[0].result_r;
  assign o_data.im = g_rail[1].result_r;

endmodule
