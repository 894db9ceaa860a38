// Interpolator NCO. The register eta is stepped down by W once per input
// sample, and every underflow asks for one output at the fractional interval
// mu = eta * xi0 * (2 - xi0 * W). Eta keeps one integer bit of headroom, so a
// ratio above 1 can ask for two outputs in one step, the second at mu + xi.
module erd_rsmp_nco
  import erd_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_step,
    input  logic [RATIO_W-1:0] i_ratio,
    input  logic [RATIO_W-1:0] i_recip,
    output logic               o_req,
    output logic [ MANT_W-1:0] o_mu
);

  localparam int unsigned ETA_W = RATIO_W - 2;
  localparam int unsigned HI_W = 18;
  localparam int unsigned XI_W = 16;
  localparam int unsigned MU_W = 16;

  // Reciprocal factor xi = xi0 * (2 - xi0 * W), Q2.14. It changes only with
  // W, so it runs as a free pipeline on the top 18 bits of both words.
  logic [HI_W-1:0] ratio_hi;
  logic [HI_W-1:0] recip_hi;
  logic [2*HI_W-1:0] product_r;
  logic [HI_W-1:0] recip_hold_r;
  logic [HI_W-1:0] recip_hold2_r;
  logic [HI_W-1:0] correction_r;
  logic [2*HI_W-1:0] factor_r;
  logic [XI_W-1:0] xi_r;
  logic [2*HI_W:0] correction_full;
  logic [3:0] xi_ready_r;

  assign ratio_hi = i_ratio[RATIO_W-1-:HI_W];
  assign recip_hi = i_recip[RATIO_W-1-:HI_W];

  // Q2.16 times Q2.16 is Q4.32, and 2 - p is taken back to Q2.16
  assign correction_full = ((2 * HI_W + 1)'(2) << (2 * (HI_W - 2))) - (2 * HI_W + 1)'(product_r);

  always_ff @(posedge i_clk) begin
    product_r <= recip_hi * ratio_hi;
    recip_hold_r <= recip_hi;
    if (correction_full[2*HI_W-:3] != '0) begin
      correction_r <= '0;
    end else begin
      correction_r <= correction_full[2*HI_W-3-:HI_W];
    end
    recip_hold2_r <= recip_hold_r;
    factor_r <= recip_hold2_r * correction_r;
    if (factor_r[2*HI_W-1-:2] != '0) begin
      xi_r <= '1;
    end else begin
      xi_r <= factor_r[2*HI_W-3-:XI_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xi_ready_r <= '0;
    end else begin
      xi_ready_r <= {xi_ready_r[2:0], 1'b1};
    end
  end

  // Eta step
  logic [ETA_W-1:0] eta_r;
  logic signed [RATIO_W:0] eta_next;
  logic [1:0] owed;
  logic [MU_W-1:0] eta_hold_r;
  logic [1:0] owed_r;

  assign eta_next = (RATIO_W + 1)'(eta_r) - (RATIO_W + 1)'(i_ratio);

  always_comb begin
    if (!eta_next[RATIO_W]) begin
      owed = 2'd0;
    end else if (eta_next[RATIO_W-:3] == 3'b111) begin
      owed = 2'd1;
    end else begin
      owed = 2'd2;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      eta_r  <= '0;
      owed_r <= '0;
    end else begin
      owed_r <= i_step ? owed : 2'd0;
      if (i_step) begin
        eta_r <= eta_next[ETA_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step) begin
      eta_hold_r <= eta_r[ETA_W-1-:MU_W];
    end
  end

  // Fractional intervals, Q0.16, the second one xi later
  logic [MU_W+XI_W-1:0] mu_product_r;
  logic [MU_W+XI_W:0] mu_second;
  logic [1:0] owed2_r;
  logic [MU_W-1:0] mu_first_r;
  logic [MU_W-1:0] mu_second_r;
  logic [1:0] owed3_r;

  assign mu_second = (MU_W + XI_W + 1)'(mu_product_r) + ((MU_W + XI_W + 1)'(xi_r) << MU_W);

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      owed2_r <= '0;
      owed3_r <= '0;
    end else begin
      owed2_r <= owed_r;
      owed3_r <= owed2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mu_product_r <= eta_hold_r * xi_r;
    if (mu_product_r[MU_W+XI_W-1-:2] != '0) begin
      mu_first_r <= '1;
    end else begin
      mu_first_r <= mu_product_r[MU_W+XI_W-3-:MU_W];
    end
    if (mu_second[MU_W+XI_W-:3] != '0) begin
      mu_second_r <= '1;
    end else begin
      mu_second_r <= mu_second[MU_W+XI_W-3-:MU_W];
    end
  end

  // Requests: the first output three clocks after the step, the second one later
  logic second_due_r;

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      second_due_r <= 1'b0;
    end else begin
      second_due_r <= owed3_r == 2'd2;
    end
  end

  assign o_req = owed3_r != 2'd0 || second_due_r;
  assign o_mu  = second_due_r ? mu_second_r : mu_first_r;

  // Bits below the precision that mu needs
  logic unused_low_bits;
  assign unused_low_bits = ^{
    i_recip[RATIO_W-HI_W-1:0],
    factor_r[2*HI_W-3-XI_W:0],
    correction_full[2*HI_W-3-HI_W:0],
    mu_second[MU_W+XI_W-3-MU_W:0]
  };

`ifndef SYNTHESIS
  a_ratio_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |->
      i_ratio >= RATIO_W'(32'h2000_0000) && i_ratio < RATIO_W'(32'h8000_0000))
  else $error("erd_rsmp_nco: ratio %h outside 0.5 to 2", i_ratio);

  a_step_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |=> !i_step [* 7])
  else $error("erd_rsmp_nco: input steps closer than 8 clocks");

  a_factor_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |-> xi_ready_r[3])
  else $error("erd_rsmp_nco: input before the reciprocal factor settled");
`endif

endmodule
