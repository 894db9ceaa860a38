// Power-handshake safety of erd_sbm_pwr, checked from its ports. The model
// sees the acknowledge through the same number of synchronizer stages as the
// block, so "the acknowledge" below is the value the block can act on.
module erd_sbm_pwr_props
  import erd_pkg::*;
#(
    parameter int unsigned SYNC_STAGES   = 2,
    parameter int unsigned OUT_WAIT_CLKS = 1 << 17
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_sleep,
    input logic                       i_off,
    input logic                       i_out_empty,
    input logic                       i_out_taken,
    input logic [PWR_GROUPS-1:0][1:0] i_pwr_req,
    input logic [PWR_GROUPS-1:0][1:0] i_pwr_ack,
    input logic                       i_pwr_ready,
    input logic                       i_pwr_down,
    input logic                       i_out_purge,
    input logic                       i_out_held,
    input logic                       i_ev_pwr_timeout
);

  // Synchronized acknowledge
  logic [SYNC_STAGES-1:0][PWR_GROUPS-1:0][1:0] ack_pipe_r;
  logic [PWR_GROUPS-1:0][1:0] ack_seen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_pipe_r <= {SYNC_STAGES{{PWR_GROUPS{PWR_OFF}}}};
    end else begin
      ack_pipe_r <= {ack_pipe_r[SYNC_STAGES-2:0], i_pwr_ack};
    end
  end

  assign ack_seen = ack_pipe_r[SYNC_STAGES-1];

  // Previous clock
  logic started_r = 1'b0;
  logic run_r;
  logic [PWR_GROUPS-1:0][1:0] req_r;
  logic [PWR_GROUPS-1:0][1:0] ack_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    run_r     <= i_rst_n;
    req_r     <= i_pwr_req;
    ack_r     <= ack_seen;
  end

  // State the sleep controls asked for two clocks ago
  logic [1:0][1:0] target_pipe_r;

  always_ff @(posedge i_clk) begin
    target_pipe_r <= {target_pipe_r[0], !i_sleep ? 2'(PWR_ON) : i_off ? 2'(PWR_OFF) : 2'(PWR_RET)};
  end

  logic after_reset;
  logic after_run;

  assign after_reset = started_r && !run_r;
  assign after_run   = started_r && run_r;

  // Groups that have read on since their request went on, and groups whose
  // retention or off request has been acknowledged since it was last set
  logic [PWR_GROUPS-1:0] acked_r;
  logic [PWR_GROUPS-1:0] slept_r;

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < PWR_GROUPS; group++) begin
      if (!i_rst_n) begin
        acked_r[group] <= 1'b0;
        slept_r[group] <= 1'b0;
      end else begin
        acked_r[group] <= i_pwr_req[group] == 2'(PWR_ON) &&
            (acked_r[group] || ack_seen[group] == 2'(PWR_ON));
        slept_r[group] <= i_pwr_req[group] != 2'(PWR_ON) && (ack_seen[group] == i_pwr_req[group]
            || (slept_r[group] && i_pwr_req[group] == req_r[group]));
      end
    end
  end

  // Per-group rules. A request moves to the asked state, or to retention when
  // it goes between on and off, and every move is a change of one bit (odd
  // parity of the change, for two bits).
  logic [PWR_GROUPS-1:0] moved_early;
  logic [PWR_GROUPS-1:0] moved_astray;
  logic [PWR_GROUPS-1:0] moved_far;
  logic [PWR_GROUPS-1:0] undefined;
  logic [PWR_GROUPS-1:0] via_retention;
  logic [PWR_GROUPS-1:0] raised_early;
  logic [PWR_GROUPS-1:0] lowered_early;
  logic [PWR_GROUPS-1:0] not_on;
  logic [PWR_GROUPS-1:0] not_asleep;

  always_comb begin
    for (int group = 0; group < PWR_GROUPS; group++) begin
      moved_early[group] = i_pwr_req[group] != req_r[group] && ack_r[group] != req_r[group];
      via_retention[group] = i_pwr_req[group] == 2'(PWR_RET) && req_r[group] != 2'(PWR_RET)
          && target_pipe_r[1] != 2'(PWR_RET) && req_r[group] != target_pipe_r[1];
      moved_astray[group] = i_pwr_req[group] != req_r[group] && i_pwr_req[group] != target_pipe_r[1]
          && !via_retention[group];
      moved_far[group] = i_pwr_req[group] != req_r[group] && !(^(i_pwr_req[group] ^ req_r[group]));
      undefined[group] = !(i_pwr_req[group] inside {PWR_OFF, PWR_RET, PWR_ON});
      not_on[group] = i_pwr_req[group] != 2'(PWR_ON) || ack_seen[group] != 2'(PWR_ON);
      not_asleep[group] = i_pwr_req[group] == 2'(PWR_ON) || ack_seen[group] != i_pwr_req[group];
      raised_early[group] = 1'b0;
      lowered_early[group] = 1'b0;
      if (group > 0) begin
        raised_early[group] = i_pwr_req[group] == 2'(PWR_ON) && req_r[group] != 2'(PWR_ON) &&
            !acked_r[group-1];
        lowered_early[group] = i_pwr_req[group] != 2'(PWR_ON) && req_r[group] == 2'(PWR_ON) &&
            !slept_r[group-1];
      end
    end
  end

  // Clocks since the sink last took a beat, saturating, and the buffer state
  // the block acted on in the clock before
  localparam int unsigned OUT_WAIT_W = $clog2(OUT_WAIT_CLKS + 1);

  logic [OUT_WAIT_W-1:0] idle_r;
  logic [OUT_WAIT_W-1:0] idle_last_r;
  logic empty_last_r;
  logic out_lowered_early;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_out_taken) begin
      idle_r <= '0;
    end else if (32'(idle_r) < OUT_WAIT_CLKS) begin
      idle_r <= idle_r + 1'b1;
    end
    idle_last_r  <= idle_r;
    empty_last_r <= i_out_empty;
  end

  assign out_lowered_early = i_pwr_req[PWR_GRP_OUT] != 2'(PWR_ON)
      && req_r[PWR_GRP_OUT] == 2'(PWR_ON) && !empty_last_r;

  // One purge per sleep, once the sink has taken nothing for OUT_WAIT_CLKS
  // with the output group still on. From the purge to the wake the output group
  // counts as settled for the sleep, and it is held while its request stays on.
  logic expired;
  logic expired_r;
  logic purge_early;
  logic held_wrong;

  assign expired = i_out_purge || expired_r;

  always_ff @(posedge i_clk) begin
    expired_r <= i_rst_n && expired && target_pipe_r[0] != 2'(PWR_ON);
  end

  assign purge_early = i_out_purge && (expired_r || 32'(idle_last_r) < OUT_WAIT_CLKS
      || req_r[PWR_GRP_OUT] != 2'(PWR_ON) || target_pipe_r[1] == 2'(PWR_ON));
  assign held_wrong = i_out_held != (expired && i_pwr_req[PWR_GRP_OUT] == 2'(PWR_ON));

  // One timeout per wait. A wait ends when a request or an acknowledge
  // moves, and the registered event of a clock belongs to the wait of the
  // clock before, so the boundary is delayed by one clock to match it.
  logic wait_moved_r;
  logic timed_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_moved_r <= 1'b1;
      timed_out_r  <= 1'b0;
    end else begin
      wait_moved_r <= i_pwr_req != req_r || ack_seen != ack_r;
      timed_out_r  <= i_ev_pwr_timeout || (timed_out_r && !wait_moved_r);
    end
  end

`ifdef FORMAL
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  a_reset_off :
  assert property (@(posedge i_clk)
      !after_reset || (i_pwr_req == {PWR_GROUPS{PWR_OFF}} && !i_pwr_ready));

  a_req_moves_on_ack :
  assert property (@(posedge i_clk) !after_run || moved_early == '0);

  a_ready_all_on :
  assert property (@(posedge i_clk) !(i_rst_n && i_pwr_ready) || not_on == '0);

  a_req_follows_target :
  assert property (@(posedge i_clk) !after_run || moved_astray == '0);

  a_req_one_bit :
  assert property (@(posedge i_clk) !after_run || moved_far == '0);

  a_req_defined :
  assert property (@(posedge i_clk) !started_r || undefined == '0);

  a_down_all_asleep :
  assert property (@(posedge i_clk)
      !(i_rst_n && i_pwr_down) || (not_asleep[PWR_GRP_OUT-1:0] == '0 &&
      (!not_asleep[PWR_GRP_OUT] || expired)));

  a_raise_after_previous :
  assert property (@(posedge i_clk) !after_run || raised_early == '0);

  a_lower_after_previous :
  assert property (@(posedge i_clk) !after_run || lowered_early == '0);

  a_out_after_buffer :
  assert property (@(posedge i_clk) !after_run || !out_lowered_early);

  a_out_purge :
  assert property (@(posedge i_clk) !after_run || !purge_early);

  a_out_held :
  assert property (@(posedge i_clk) !(started_r && i_rst_n) || !held_wrong);

  a_timeout_once :
  assert property (@(posedge i_clk)
      !(after_run && i_rst_n && i_ev_pwr_timeout && !wait_moved_r) || !timed_out_r);
`else
  a_reset_off :
  assert property (@(posedge i_clk)
      after_reset |-> i_pwr_req == {PWR_GROUPS{PWR_OFF}} && !i_pwr_ready)
  else $error("erd_sbm_pwr_props: requests not off after reset");

  a_req_moves_on_ack :
  assert property (@(posedge i_clk) after_run |-> moved_early == '0)
  else $error("erd_sbm_pwr_props: request moved before its acknowledge (%b)", moved_early);

  a_ready_all_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pwr_ready |-> not_on == '0)
  else $error("erd_sbm_pwr_props: ready while a group is not on (%b)", not_on);

  a_req_follows_target :
  assert property (@(posedge i_clk) after_run |-> moved_astray == '0)
  else $error("erd_sbm_pwr_props: request moved away from the asked state (%b)", moved_astray);

  a_req_one_bit :
  assert property (@(posedge i_clk) after_run |-> moved_far == '0)
  else $error("erd_sbm_pwr_props: request changed more than one bit (%b)", moved_far);

  a_req_defined :
  assert property (@(posedge i_clk) started_r |-> undefined == '0)
  else $error("erd_sbm_pwr_props: undefined request (%b)", undefined);

  a_down_all_asleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pwr_down |-> not_asleep[PWR_GRP_OUT-1:0] == '0 && (!not_asleep[PWR_GRP_OUT] || expired))
  else $error("erd_sbm_pwr_props: down while a group is not asleep (%b)", not_asleep);

  a_raise_after_previous :
  assert property (@(posedge i_clk) after_run |-> raised_early == '0)
  else $error("erd_sbm_pwr_props: group raised before the previous one acknowledged");

  a_lower_after_previous :
  assert property (@(posedge i_clk) after_run |-> lowered_early == '0)
  else $error("erd_sbm_pwr_props: group left on before the previous one acknowledged its sleep");

  a_out_after_buffer :
  assert property (@(posedge i_clk) after_run |-> !out_lowered_early)
  else $error("erd_sbm_pwr_props: output group left on with a symbol in the buffer");

  a_out_purge :
  assert property (@(posedge i_clk) after_run |-> !purge_early)
  else $error("erd_sbm_pwr_props: output purge repeated, awake or before the sink wait");

  a_out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !held_wrong)
  else $error("erd_sbm_pwr_props: OUT_HELD %0d outside the held output group", i_out_held);

  a_timeout_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      after_run && i_ev_pwr_timeout && !wait_moved_r |-> !timed_out_r)
  else $error("erd_sbm_pwr_props: second timeout in one wait");
`endif

endmodule
