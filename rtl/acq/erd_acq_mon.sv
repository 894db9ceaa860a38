// Lock and tracking monitor. The lock test is 256*corr >= LOCK_FRAC*energy on
// every pilot report while tracking. Failed tests count consecutively
// against N_LOSS, and with blind detection every monitor round that names
// another mode or guard counts against MON_PERIODS. The first pilot check of
// a warm start is judged on its own, since one failure there fails the verify.
// We also keep the pair last tracked, so that a change which only showed up
// as a loss of lock is counted when cold acquisition tracks in another pair.
module erd_acq_mon
  import erd_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_tracking,
    input  logic          i_locked,
    input  logic          i_warm_check,
    input  logic          i_clear,
    // Bank fields
    input  logic   [ 3:0] i_n_loss,
    input  logic   [ 3:0] i_mon_periods,
    input  logic          i_auto,
    // Reports
    input  logic          i_track_en,
    input  logic   [ 7:0] i_lock_frac,
    input  logic          i_lock_valid,
    input  logic   [31:0] i_lock_corr,
    input  logic   [31:0] i_lock_energy,
    input  logic          i_round_valid,
    input  logic          i_round_differs,
    // Pair in use
    input  mode_e         i_mode,
    input  guard_e        i_guard,
    input  logic          i_tracking_start,
    input  logic          i_cold_tracking,
    input  logic          i_forget,
    // Verdicts
    output logic          o_lock_gained,
    output logic          o_check_failed,
    output logic          o_lock_fail,
    output logic          o_lock_lost,
    output logic          o_mode_change,
    output logic          o_pair_changed
);

  localparam int unsigned LOCK_W = 40;

  // Lock test
  logic lock_valid_r;
  logic [LOCK_W-1:0] lock_corr_r;
  logic [LOCK_W-1:0] lock_energy_r;
  logic lock_eval_r;
  logic lock_pass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_valid_r <= 1'b0;
      lock_eval_r  <= 1'b0;
    end else begin
      lock_valid_r <= i_lock_valid && i_track_en;
      lock_eval_r  <= lock_valid_r && i_track_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lock_valid) begin
      lock_corr_r   <= {i_lock_corr, 8'd0};
      lock_energy_r <= LOCK_W'(i_lock_frac) * LOCK_W'(i_lock_energy);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_pass_r <= 1'b0;
    end else if (lock_valid_r) begin
      lock_pass_r <= lock_corr_r >= lock_energy_r;
    end
  end

  // Verdicts
  logic [3:0] loss_count_r;
  logic [3:0] mon_count_r;
  logic [3:0] loss_limit;
  logic [3:0] mon_limit;
  logic lock_eval;
  logic round_eval;

  assign loss_limit = (i_n_loss == '0) ? 4'd1 : i_n_loss;
  assign mon_limit = (i_mon_periods == '0) ? 4'd1 : i_mon_periods;
  assign lock_eval = lock_eval_r && i_tracking;
  assign round_eval = i_round_valid && i_tracking && i_auto;

  assign o_lock_gained = lock_eval && lock_pass_r && !i_locked;
  assign o_check_failed = lock_eval && !lock_pass_r && i_warm_check;
  assign o_lock_fail = lock_eval && !lock_pass_r && !i_warm_check;
  assign o_lock_lost = lock_eval && !lock_pass_r && !i_warm_check
      && loss_count_r + 1'b1 >= loss_limit;
  assign o_mode_change = round_eval && i_round_differs && mon_count_r + 1'b1 >= mon_limit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      loss_count_r <= '0;
      mon_count_r  <= '0;
    end else begin
      if (lock_eval && !i_warm_check) begin
        loss_count_r <= lock_pass_r ? '0 : loss_count_r + 1'b1;
      end else if (lock_eval && lock_pass_r) begin
        loss_count_r <= '0;
      end
      if (round_eval) begin
        mon_count_r <= i_round_differs ? mon_count_r + 1'b1 : '0;
      end
    end
  end

  // Pair last tracked. Firmware breaks and a monitor verdict drop it, the
  // latter because that change has been counted already.
  mode_e  kept_mode_r;
  guard_e kept_guard_r;
  logic   kept_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_forget || o_mode_change) begin
      kept_valid_r <= 1'b0;
    end else if (i_tracking_start) begin
      kept_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_mode_r  <= MODE_2K;
      kept_guard_r <= GUARD_1_32;
    end else if (i_tracking_start) begin
      kept_mode_r  <= i_mode;
      kept_guard_r <= i_guard;
    end
  end

  assign o_pair_changed = i_tracking_start && i_cold_tracking && i_auto && kept_valid_r
      && (i_mode != kept_mode_r || i_guard != kept_guard_r);

`ifndef SYNTHESIS
  a_one_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_lock_gained && (o_check_failed || o_lock_lost)))
  else $error("erd_acq_mon: lock gained and lost in one report");

  a_pair_change_counted_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pair_changed && !i_forget |=> kept_valid_r && kept_mode_r == $past(
      i_mode
  ) && kept_guard_r == $past(
      i_guard
  ))
  else $error("erd_acq_mon: mode change not taken as the new pair");

  a_pair_change_from_cold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pair_changed |-> i_tracking_start && !i_tracking && !o_mode_change)
  else $error("erd_acq_mon: pair change outside the start of tracking");
`endif

endmodule
