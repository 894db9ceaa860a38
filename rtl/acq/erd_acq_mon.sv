// Lock and tracking monitor. Pilot lock reports count consecutive failures
// against N_LOSS, and with blind detection every monitor round that names
// another mode or guard counts against MON_PERIODS. The first pilot check of
// a warm start is judged on its own, since one failure there fails the verify.
module erd_acq_mon (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_tracking,
    input  logic       i_locked,
    input  logic       i_warm_check,
    input  logic       i_clear,
    // Bank fields
    input  logic [3:0] i_n_loss,
    input  logic [3:0] i_mon_periods,
    input  logic       i_auto,
    // Reports
    input  logic       i_lock_eval,
    input  logic       i_lock_pass,
    input  logic       i_round_valid,
    input  logic       i_round_differs,
    // Verdicts
    output logic       o_lock_gained,
    output logic       o_check_failed,
    output logic       o_lock_lost,
    output logic       o_mode_change
);

  logic [3:0] loss_count_r;
  logic [3:0] mon_count_r;
  logic [3:0] loss_limit;
  logic [3:0] mon_limit;
  logic lock_eval;
  logic round_eval;

  assign loss_limit = (i_n_loss == '0) ? 4'd1 : i_n_loss;
  assign mon_limit = (i_mon_periods == '0) ? 4'd1 : i_mon_periods;
  assign lock_eval = i_lock_eval && i_tracking;
  assign round_eval = i_round_valid && i_tracking && i_auto;

  assign o_lock_gained = lock_eval && i_lock_pass && !i_locked;
  assign o_check_failed = lock_eval && !i_lock_pass && i_warm_check;
  assign o_lock_lost = lock_eval && !i_lock_pass && !i_warm_check
      && loss_count_r + 1'b1 >= loss_limit;
  assign o_mode_change = round_eval && i_round_differs && mon_count_r + 1'b1 >= mon_limit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      loss_count_r <= '0;
      mon_count_r  <= '0;
    end else begin
      if (lock_eval && !i_warm_check) begin
        loss_count_r <= i_lock_pass ? '0 : loss_count_r + 1'b1;
      end else if (lock_eval && i_lock_pass) begin
        loss_count_r <= '0;
      end
      if (round_eval) begin
        mon_count_r <= i_round_differs ? mon_count_r + 1'b1 : '0;
      end
    end
  end

`ifndef SYNTHESIS
  a_one_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_lock_gained && (o_check_failed || o_lock_lost)))
  else $error("erd_acq_mon: lock gained and lost in one report");
`endif

endmodule
