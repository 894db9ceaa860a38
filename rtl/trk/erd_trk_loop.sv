// Proportional-integral loop filter (KP + KI z^-1) / (1 - z^-1) of one
// tracking loop. Each update adds KP e(n) + KI e(n-1), negated on request and
// held within +/- step limit when one is given, to the loop word u, which
// carries 16 fraction bits below its integer part and is held within +/-
// limit. Only u accumulates, so new gains never step it.
module erd_trk_loop
  import erd_pkg::*;
#(
    parameter int unsigned ERR_W = 24
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_clear,
    input  logic                     i_reset,
    input  logic                     i_load,
    input  logic signed [      31:0] i_load_u,
    input  logic                     i_valid,
    input  logic                     i_fresh,
    input  logic signed [ ERR_W-1:0] i_err,
    input  logic        [GAIN_W-1:0] i_kp,
    input  logic        [GAIN_W-1:0] i_ki,
    input  logic                     i_negate,
    input  logic        [      31:0] i_limit,
    input  logic        [      31:0] i_step_limit,
    output logic signed [      31:0] o_u,
    output logic                     o_busy
);

  localparam int unsigned ERR_LO_W = 16;
  localparam int unsigned ERR_HI_W = ERR_W - ERR_LO_W;
  localparam int unsigned PART_W = GAIN_W + ERR_LO_W;
  localparam int unsigned HIGH_W = GAIN_W + ERR_HI_W + 1;
  localparam int unsigned STEP_W = GAIN_W + ERR_W + 2;
  localparam int unsigned U_W = 32 + GAIN_W;

  // Error and gains
  logic t1_valid_r;
  logic signed [ERR_W-1:0] err_r;
  logic signed [ERR_W-1:0] err_prev_r;
  logic signed [ERR_W-1:0] err_used_prev_r;
  logic [GAIN_W-1:0] kp_r;
  logic [GAIN_W-1:0] ki_r;
  logic negate_r;
  logic signed [U_W:0] limit_r;
  logic signed [STEP_W-1:0] step_limit_r;
  logic step_clamp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_prev_r <= '0;
    end else if (i_clear) begin
      err_prev_r <= '0;
    end else if (i_valid) begin
      err_prev_r <= i_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      err_r <= i_err;
      err_used_prev_r <= i_fresh ? '0 : err_prev_r;
      kp_r <= i_kp;
      ki_r <= i_ki;
      negate_r <= i_negate;
      limit_r <= (U_W + 1)'({1'b0, i_limit}) <<< GAIN_W;
      step_limit_r <= STEP_W'({1'b0, i_step_limit}) <<< GAIN_W;
      step_clamp_r <= i_step_limit != '0;
    end
  end

  // Split products
  logic t2_valid_r;
  logic signed [PART_W:0] kp_lo_r;
  logic signed [HIGH_W-1:0] kp_hi_r;
  logic signed [PART_W:0] ki_lo_r;
  logic signed [HIGH_W-1:0] ki_hi_r;

  always_ff @(posedge i_clk) begin
    if (t1_valid_r) begin
      kp_lo_r <= $signed({1'b0, PART_W'(kp_r) * PART_W'(err_r[ERR_LO_W-1:0])});
      kp_hi_r <= $signed({1'b0, kp_r}) * $signed(err_r[ERR_W-1:ERR_LO_W]);
      ki_lo_r <= $signed({1'b0, PART_W'(ki_r) * PART_W'(err_used_prev_r[ERR_LO_W-1:0])});
      ki_hi_r <= $signed({1'b0, ki_r}) * $signed(err_used_prev_r[ERR_W-1:ERR_LO_W]);
    end
  end

  // Terms, then the signed step
  logic t3_valid_r;
  logic signed [STEP_W-1:0] kp_term_r;
  logic signed [STEP_W-1:0] ki_term_r;
  logic t4_valid_r;
  logic signed [STEP_W-1:0] step_r;

  always_ff @(posedge i_clk) begin
    if (t2_valid_r) begin
      kp_term_r <= (STEP_W'(kp_hi_r) <<< ERR_LO_W) + STEP_W'(kp_lo_r);
      ki_term_r <= (STEP_W'(ki_hi_r) <<< ERR_LO_W) + STEP_W'(ki_lo_r);
    end
    if (t3_valid_r) begin
      step_r <= negate_r ? -(kp_term_r + ki_term_r) : kp_term_r + ki_term_r;
    end
  end

  // Step clamp, then accumulate and hold within the limit
  logic t5_valid_r;
  logic t6_valid_r;
  logic signed [STEP_W-1:0] step_held_r;
  logic signed [U_W:0] sum_r;
  logic signed [U_W-1:0] u_r;

  always_ff @(posedge i_clk) begin
    if (t4_valid_r) begin
      if (step_clamp_r && step_r > step_limit_r) begin
        step_held_r <= step_limit_r;
      end else if (step_clamp_r && step_r < -step_limit_r) begin
        step_held_r <= -step_limit_r;
      end else begin
        step_held_r <= step_r;
      end
    end
    if (t5_valid_r) begin
      sum_r <= (U_W + 1)'(u_r) + (U_W + 1)'(step_held_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      t1_valid_r <= 1'b0;
      t2_valid_r <= 1'b0;
      t3_valid_r <= 1'b0;
      t4_valid_r <= 1'b0;
      t5_valid_r <= 1'b0;
      t6_valid_r <= 1'b0;
    end else begin
      t1_valid_r <= i_valid;
      t2_valid_r <= t1_valid_r;
      t3_valid_r <= t2_valid_r;
      t4_valid_r <= t3_valid_r;
      t5_valid_r <= t4_valid_r;
      t6_valid_r <= t5_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset) begin
      u_r <= '0;
    end else if (i_load) begin
      u_r <= {i_load_u, GAIN_W'(0)};
    end else if (t6_valid_r && !i_clear) begin
      if (sum_r > limit_r) begin
        u_r <= U_W'(limit_r);
      end else if (sum_r < -limit_r) begin
        u_r <= U_W'(-limit_r);
      end else begin
        u_r <= U_W'(sum_r);
      end
    end
  end

  assign o_u = u_r[U_W-1:GAIN_W];
  assign o_busy = t1_valid_r || t2_valid_r || t3_valid_r || t4_valid_r || t5_valid_r || t6_valid_r;

`ifndef SYNTHESIS
  a_one_update_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !o_busy)
  else $error("erd_trk_loop: update while the previous one is in flight");

  // u moves only by the filter increment (held at the limit), a reset or a load
  a_no_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_reset && !i_load && !(t6_valid_r && !i_clear) |=>
      $stable(
      u_r
  ))
  else $error("erd_trk_loop: u stepped outside an update");

  a_increment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t6_valid_r && !i_clear && !i_reset && !i_load
      && sum_r <= limit_r
      && sum_r >= -limit_r |=> u_r == $past(
      u_r
  ) + U_W'($past(
      step_held_r
  )))
  else $error("erd_trk_loop: u changed by other than KP e(n) + KI e(n-1)");

  a_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t6_valid_r && !i_clear && !i_reset && !i_load |=>
      (U_W + 1)'(u_r) <= limit_r && (U_W + 1)'(u_r) >= -limit_r)
  else $error("erd_trk_loop: u beyond its limit");
`endif

endmodule
