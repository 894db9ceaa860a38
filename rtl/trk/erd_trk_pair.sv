// Phase sums of one pair (s, r) at the pilot rate. Each pilot of s is
// multiplied by the conjugate of the stored pilot of r, the CORDIC gives the
// angle, the steps between neighbouring pilots are taken into +/- pi, and the
// ramp of the net tagged shift is removed before the sums of p and x p.
module erd_trk_pair
  import erd_pkg::*;
  import erd_trk_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_clear,
    input  logic                    i_valid,
    input  logic                    i_first,
    input  logic                    i_last,
    input  logic signed [  X_W-1:0] i_x,
    input  mode_e                   i_mode,
    input  logic signed [CUM_W-1:0] i_shift,
    input  cplx_t                   i_new,
    input  cplx_t                   i_ref,
    output logic                    o_done,
    output logic signed [ SP_W-1:0] o_sum_p,
    output logic signed [SXP_W-1:0] o_sum_xp,
    output logic                    o_busy
);

  localparam int unsigned CORDIC_STAGES = 16;
  localparam int unsigned CORDIC_LAT = CORDIC_STAGES + 1;
  localparam int unsigned PROD_W = 2 * MANT_W;
  localparam int unsigned VEC_W = PROD_W + 1;
  localparam int unsigned RAMP_W = X_W + CUM_W;
  localparam int unsigned HALF_W = SXP_W - 16;

  // Four products of Y(s) Y*(r)
  logic p1_valid_r;
  logic p1_first_r;
  logic p1_last_r;
  logic signed [X_W-1:0] p1_x_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      p1_first_r <= i_first;
      p1_last_r <= i_last;
      p1_x_r <= i_x;
    end
  end

  // CORDIC input
  logic p2_valid_r;
  logic p2_first_r;
  logic p2_last_r;
  logic signed [X_W-1:0] p2_x_r;
  logic signed [VEC_W-1:0] vec_re;
  logic signed [VEC_W-1:0] vec_im;

  always_ff @(posedge i_clk) begin
    if (p1_valid_r) begin
      p2_first_r <= p1_first_r;
      p2_last_r <= p1_last_r;
      p2_x_r <= p1_x_r;
    end
  end

  erd_conj_mult u_conj (
      .i_clk       (i_clk),
      .i_product_en(i_valid),
      .i_a         (i_new),
      .i_b         (i_ref),
      .i_sum_en    (p1_valid_r),
      .o_re        (vec_re),
      .o_im        (vec_im)
  );

  logic cordic_valid;
  logic signed [ANGLE_W-1:0] cordic_angle;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [VEC_W+1:0] magnitude;
  /* verilator lint_on UNUSEDSIGNAL */

  erd_cordic_vec #(
      .IN_W   (VEC_W),
      .ANGLE_W(ANGLE_W),
      .STAGES (CORDIC_STAGES)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(p2_valid_r),
      .i_re   (vec_re),
      .i_im   (vec_im),
      .o_valid(cordic_valid),
      .o_angle(cordic_angle),
      .o_mag  (magnitude)
  );

  // Side data delayed with the CORDIC
  logic [CORDIC_LAT-1:0] side_valid_r;
  logic [CORDIC_LAT-1:0] side_first_r;
  logic [CORDIC_LAT-1:0] side_last_r;
  logic [CORDIC_LAT-1:0][X_W-1:0] side_x_r;
  logic side_out_first;
  logic signed [X_W-1:0] side_out_x;

  always_ff @(posedge i_clk) begin
    side_first_r <= {side_first_r[CORDIC_LAT-2:0], p2_first_r};
    side_last_r  <= {side_last_r[CORDIC_LAT-2:0], p2_last_r};
    side_x_r     <= {side_x_r[CORDIC_LAT-2:0], p2_x_r};
  end

  assign side_out_first = side_first_r[CORDIC_LAT-1];
  assign side_out_x = $signed(side_x_r[CORDIC_LAT-1]);

  // Unwrap: each step between neighbouring pilots is taken into +/- pi
  logic u1_valid_r;
  logic u1_last_r;
  logic u1_first_r;
  logic signed [X_W-1:0] u1_x_r;
  logic signed [ANGLE_W-1:0] angle_prev_r;
  logic signed [P_W-1:0] unwrapped_r;
  logic signed [RAMP_W-1:0] ramp_r;
  logic signed [ANGLE_W-1:0] step;

  assign step = cordic_angle - angle_prev_r;

  always_ff @(posedge i_clk) begin
    if (cordic_valid) begin
      u1_first_r <= side_out_first;
      u1_last_r <= side_last_r[CORDIC_LAT-1];
      u1_x_r <= side_out_x;
      angle_prev_r <= cordic_angle;
      unwrapped_r <= side_out_first ? P_W'(cordic_angle) : unwrapped_r + P_W'(step);
      ramp_r <= side_out_x * i_shift;
    end
  end

  // Remove the ramp 2 pi (k - kc) shift / N, full turn = 2**16
  logic u2_valid_r;
  logic u2_first_r;
  logic u2_last_r;
  logic signed [X_W-1:0] u2_x_r;
  logic signed [P_W-1:0] phase_r;

  always_ff @(posedge i_clk) begin
    if (u1_valid_r) begin
      u2_first_r <= u1_first_r;
      u2_last_r <= u1_last_r;
      u2_x_r <= u1_x_r;
      phase_r <= unwrapped_r - (P_W'(ramp_r) <<< (5 - int'(i_mode)));
    end
  end

  // x p in two halves
  logic u3_valid_r;
  logic u3_first_r;
  logic u3_last_r;
  logic signed [P_W-1:0] u3_phase_r;
  logic signed [X_W+16:0] xp_low_r;
  logic signed [X_W+15:0] xp_high_r;

  always_ff @(posedge i_clk) begin
    if (u2_valid_r) begin
      u3_first_r <= u2_first_r;
      u3_last_r  <= u2_last_r;
      u3_phase_r <= phase_r;
      xp_low_r   <= u2_x_r * $signed({1'b0, phase_r[15:0]});
      xp_high_r  <= u2_x_r * $signed(phase_r[P_W-1:16]);
    end
  end

  // Sums
  logic u4_valid_r;
  logic u4_last_r;
  logic signed [HALF_W-1:0] sum_xp_low_r;
  logic signed [HALF_W-1:0] sum_xp_high_r;

  always_ff @(posedge i_clk) begin
    if (u3_valid_r) begin
      u4_last_r <= u3_last_r;
      if (u3_first_r) begin
        o_sum_p <= SP_W'(u3_phase_r);
        sum_xp_low_r <= HALF_W'(xp_low_r);
        sum_xp_high_r <= HALF_W'(xp_high_r);
      end else begin
        o_sum_p <= o_sum_p + SP_W'(u3_phase_r);
        sum_xp_low_r <= sum_xp_low_r + HALF_W'(xp_low_r);
        sum_xp_high_r <= sum_xp_high_r + HALF_W'(xp_high_r);
      end
    end
    if (u4_valid_r && u4_last_r) begin
      o_sum_xp <= (SXP_W'(sum_xp_high_r) <<< 16) + SXP_W'(sum_xp_low_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      p1_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
      side_valid_r <= '0;
      u1_valid_r <= 1'b0;
      u2_valid_r <= 1'b0;
      u3_valid_r <= 1'b0;
      u4_valid_r <= 1'b0;
      o_done <= 1'b0;
    end else begin
      p1_valid_r <= i_valid;
      p2_valid_r <= p1_valid_r;
      side_valid_r <= {side_valid_r[CORDIC_LAT-2:0], p2_valid_r};
      u1_valid_r <= cordic_valid && side_valid_r[CORDIC_LAT-1];
      u2_valid_r <= u1_valid_r;
      u3_valid_r <= u2_valid_r;
      u4_valid_r <= u3_valid_r;
      o_done <= u4_valid_r && u4_last_r;
    end
  end

  assign o_busy = p1_valid_r || p2_valid_r || side_valid_r != '0 || u1_valid_r || u2_valid_r || u3_valid_r
      || u4_valid_r || o_done;

`ifndef SYNTHESIS
  // A clear empties the side data but not the CORDIC, whose late outputs
  // are then dropped
  a_cordic_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) side_valid_r[CORDIC_LAT-1] |-> cordic_valid)
  else $error("erd_trk_pair: CORDIC and side data out of step");

  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u1_valid_r |-> i_shift >= -16'sd1024 && i_shift <= 16'sd1024)
  else $error("erd_trk_pair: net shift %0d out of range", i_shift);

  // The unwrapped phase stays within 4096 turns, which keeps every sum and
  // fit product inside its width
  a_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u3_valid_r |-> u3_phase_r >= -(32'sd1 <<< 28)
      && u3_phase_r <= (32'sd1 <<< 28))
  else $error("erd_trk_pair: unwrapped phase out of range");
`endif

endmodule
