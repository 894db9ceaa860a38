// SRAM power sequencer. Every group is walked to the target state (on when
// awake, retention or off in sleep) one at a time in pipeline order (cpc,
// fft, est, sbm, out), each step waiting for the acknowledge of the group
// before. A move between on and off stops at retention until that is
// acknowledged, so outside reset every change of a request is one bit. A new
// target restarts the walk at group 0, and a request only moves while the
// synchronized acknowledge equals it. A wait in which nothing moves
// for PWR_TIMEOUT_CLKS is reported once and then continues. The output group
// leaves on only once the last symbol has left the output buffer. A sink that
// takes nothing for OUT_WAIT_CLKS gets one purge, which drops the symbols it
// has not seen, and the sleep then counts as complete with the output group
// held on until the symbol on the stream has been taken.
module erd_sbm_pwr
  import erd_pkg::*;
#(
    parameter int unsigned PWR_TIMEOUT_CLKS = 4096,
    parameter int unsigned OUT_WAIT_CLKS    = 1 << 17
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_sleep,
    input  logic                       i_off,
    input  logic                       i_out_empty,
    input  logic                       i_out_taken,
    output logic [PWR_GROUPS-1:0][1:0] o_pwr_req,
    input  logic [PWR_GROUPS-1:0][1:0] i_pwr_ack,
    output logic                       o_pwr_ready,
    output logic                       o_pwr_down,
    output logic                       o_sbm_on,
    output logic                       o_out_purge,
    output logic                       o_out_held,
    output logic                       o_ev_pwr_timeout
);

  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned GROUP_W = $clog2(PWR_GROUPS);
  localparam int unsigned TIMER_W = $clog2(PWR_TIMEOUT_CLKS + 1);
  localparam int unsigned SETTLE_W = $clog2(SYNC_STAGES + 1);
  localparam int unsigned OUT_WAIT_W = $clog2(OUT_WAIT_CLKS + 1);

  typedef enum logic [1:0] {
    SEQ_SETTLE,
    SEQ_REQUEST,
    SEQ_WAIT_ACK,
    SEQ_DONE
  } seq_state_e;

  seq_state_e state_r;
  seq_state_e state_nxt;
  logic [GROUP_W-1:0] group_r;
  logic [GROUP_W-1:0] group_nxt;
  pwr_state_e target_r;
  pwr_state_e walk_target_r;
  pwr_state_e walk_target_nxt;
  pwr_state_e [PWR_GROUPS-1:0] req_r;
  pwr_state_e [PWR_GROUPS-1:0] req_nxt;
  logic [SETTLE_W-1:0] settle_r;
  logic [TIMER_W-1:0] timer_r;
  logic [TIMER_W-1:0] timer_nxt;
  logic timeout_nxt;
  logic moved;
  logic ready_r;
  logic down_r;
  logic [PWR_GROUPS-1:0][1:0] ack_sync;
  logic [PWR_GROUPS-1:0][1:0] ack_last_r;
  pwr_state_e ack_group;
  pwr_state_e req_group;
  logic group_settled;
  logic ahead_settled;
  logic last_group;
  logic waiting;
  logic [PWR_GROUPS-1:0] group_on;
  logic [PWR_GROUPS-1:0] group_asleep;
  logic [PWR_GROUPS-1:0] group_rested;
  logic [OUT_WAIT_W-1:0] out_wait_r;
  logic out_due;
  logic out_expire;
  logic out_expired_r;
  logic out_settled;
  logic [PWR_GROUPS-1:0] group_down;
  logic out_purge_r;

  // Acknowledge synchronizer
  erd_sync #(
      .WIDTH      (2 * PWR_GROUPS),
      .RESET_VALUE({PWR_GROUPS{PWR_OFF}})
  ) u_ack_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_pwr_ack),
      .o_sync (ack_sync)
  );

  // Next request on the way to a target. On and off are two bits apart, so a
  // move between them takes retention as its first step.
  function automatic pwr_state_e step_toward(pwr_state_e from, pwr_state_e to);
    if ((from == PWR_ON && to == PWR_OFF) || (from == PWR_OFF && to == PWR_ON)) begin
      return PWR_RET;
    end
    return to;
  endfunction

  assign ack_group = pwr_state_e'(ack_sync[group_r]);
  assign req_group = req_r[group_r];
  assign group_settled = ack_group == req_group;
  assign ahead_settled = group_r == '0
      || (req_r[group_r-1'b1] == walk_target_r && ack_sync[group_r-1'b1] == walk_target_r);
  assign last_group = 32'(group_r) == PWR_GROUPS - 1;
  assign waiting = (state_r == SEQ_REQUEST || state_r == SEQ_WAIT_ACK) && !group_settled;

  // Output buffer ahead of the output group's power-down
  assign out_due = state_r == SEQ_REQUEST && 32'(group_r) == PWR_GRP_OUT && req_group == PWR_ON
      && walk_target_r != PWR_ON;
  assign out_expire = out_due && 32'(out_wait_r) == OUT_WAIT_CLKS && target_r == walk_target_r
      && !out_expired_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !out_due || i_out_taken) begin
      out_wait_r <= '0;
    end else if (32'(out_wait_r) < OUT_WAIT_CLKS) begin
      out_wait_r <= out_wait_r + 1'b1;
    end
  end

  // Held output group, from the purge up to the wake. The flag stays set while
  // the group finally goes down, so that the sleep does not flicker.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || target_r == PWR_ON) begin
      out_expired_r <= 1'b0;
    end else if (out_expire) begin
      out_expired_r <= 1'b1;
    end
  end

  assign out_settled = group_rested[PWR_GRP_OUT] || out_expired_r;

  // Target, registered from the sleep controls
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_r <= PWR_ON;
    end else if (!i_sleep) begin
      target_r <= PWR_ON;
    end else begin
      target_r <= i_off ? PWR_OFF : PWR_RET;
    end
  end

  // Walk
  always_comb begin
    state_nxt       = state_r;
    group_nxt       = group_r;
    req_nxt         = req_r;
    walk_target_nxt = walk_target_r;

    case (state_r)
      SEQ_SETTLE: begin
        if (32'(settle_r) == SYNC_STAGES) begin
          state_nxt       = SEQ_REQUEST;
          group_nxt       = '0;
          walk_target_nxt = target_r;
        end
      end

      SEQ_REQUEST: begin
        if (group_settled) begin
          if (req_group != walk_target_r) begin
            // The group ahead is checked again, because its acknowledge may
            // have moved since the walk left it.
            if (ahead_settled && !(out_due && !i_out_empty)) begin
              req_nxt[group_r] = step_toward(req_group, walk_target_r);
              state_nxt = SEQ_WAIT_ACK;
            end
          end else if (last_group) begin
            state_nxt = SEQ_DONE;
          end else begin
            group_nxt = group_r + 1'b1;
          end
        end
      end

      SEQ_WAIT_ACK: begin
        if (group_settled) begin
          if (req_group != walk_target_r) begin
            state_nxt = SEQ_REQUEST;
          end else if (last_group) begin
            state_nxt = SEQ_DONE;
          end else begin
            group_nxt = group_r + 1'b1;
            state_nxt = SEQ_REQUEST;
          end
        end
      end

      default: ;
    endcase

    // A new target restarts the walk. A group left waiting is picked up
    // again when the walk reaches it, and its request still only moves once
    // its acknowledge has caught up.
    if (state_r != SEQ_SETTLE && target_r != walk_target_r) begin
      state_nxt       = SEQ_REQUEST;
      group_nxt       = '0;
      req_nxt         = req_r;
      walk_target_nxt = target_r;
    end
  end

  // Acknowledge timeout. A wait ends only when a request or a synchronized
  // acknowledge moves, so a restart of the walk alone never re-arms it.
  assign moved = req_nxt != req_r || ack_sync != ack_last_r;

  always_comb begin
    timer_nxt   = timer_r;
    timeout_nxt = 1'b0;
    if (moved) begin
      timer_nxt = '0;
    end else if (waiting && 32'(timer_r) < PWR_TIMEOUT_CLKS) begin
      timer_nxt   = timer_r + 1'b1;
      timeout_nxt = 32'(timer_r) == PWR_TIMEOUT_CLKS - 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= SEQ_SETTLE;
      group_r          <= '0;
      walk_target_r    <= PWR_ON;
      req_r            <= {PWR_GROUPS{PWR_OFF}};
      settle_r         <= '0;
      timer_r          <= '0;
      ack_last_r       <= {PWR_GROUPS{PWR_OFF}};
      o_ev_pwr_timeout <= 1'b0;
      ready_r          <= 1'b0;
      down_r           <= 1'b0;
      out_purge_r      <= 1'b0;
    end else begin
      state_r          <= state_nxt;
      group_r          <= group_nxt;
      walk_target_r    <= walk_target_nxt;
      req_r            <= req_nxt;
      timer_r          <= timer_nxt;
      ack_last_r       <= ack_sync;
      o_ev_pwr_timeout <= timeout_nxt;
      if (state_r == SEQ_SETTLE) begin
        settle_r <= settle_r + 1'b1;
      end
      ready_r <= &group_on;
      down_r <= walk_target_r != PWR_ON && target_r == walk_target_r && (&group_down);
      out_purge_r <= out_expire;
    end
  end

  // Both sides must read the same state before a group counts as on or asleep.
  // A group that rests in retention on its way to off does not count as down.
  always_comb begin
    for (int group = 0; group < PWR_GROUPS; group++) begin
      o_pwr_req[group] = req_r[group];
      group_on[group] = req_r[group] == PWR_ON && pwr_state_e'(ack_sync[group]) == PWR_ON;
      group_asleep[group] = req_r[group] != PWR_ON && ack_sync[group] == req_r[group];
      group_rested[group] = group_asleep[group]
          && !(req_r[group] == PWR_RET && walk_target_r == PWR_OFF);
      group_down[group] = group_rested[group];
    end
    group_down[PWR_GRP_OUT] = out_settled;
  end

  assign o_pwr_ready = ready_r && (&group_on);
  assign o_pwr_down  = down_r && (&group_down);
  assign o_sbm_on    = group_on[PWR_GRP_SBM];
  assign o_out_purge = out_purge_r;
  assign o_out_held  = out_expired_r && req_r[PWR_GRP_OUT] == PWR_ON;

`ifndef SYNTHESIS
  // Checks that look one clock back start in the second clock after reset, so
  // that a reset of one clock is not compared with the state before it
  for (genvar group = 0; group < PWR_GROUPS; group++) begin : g_handshake
    a_req_moves_on_ack :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && req_r[group] != $past(
        req_r[group]
    ) |-> $past(
        ack_sync[group]
    ) == $past(
        req_r[group]
    ))
    else $error("erd_sbm_pwr: request of group %0d moved before its acknowledge", group);

    a_req_one_bit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && req_r[group] != $past(
        req_r[group]
    ) |-> $onehot(
        req_r[group] ^ $past(req_r[group])
    ))
    else $error("erd_sbm_pwr: request of group %0d changed more than one bit", group);

    a_req_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     req_r[group] inside {PWR_OFF, PWR_RET, PWR_ON})
    else $error("erd_sbm_pwr: undefined request on group %0d", group);
  end

  a_reset_off :
  assert property (@(posedge i_clk) !i_rst_n |=> o_pwr_req == {PWR_GROUPS{PWR_OFF}} && !o_pwr_ready)
  else $error("erd_sbm_pwr: requests not off after reset");

  a_ready_all_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pwr_ready |-> &group_on)
  else $error("erd_sbm_pwr: ready while a group is not on");

  a_down_all_asleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_pwr_down |-> &group_asleep[PWR_GRP_OUT-1:0] && out_settled)
  else $error("erd_sbm_pwr: down while a group is on or unacknowledged");

  a_down_at_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pwr_down && walk_target_r == PWR_OFF
                   |-> req_r[PWR_GRP_OUT-1:0] == {PWR_GRP_OUT{PWR_OFF}})
  else $error("erd_sbm_pwr: down on the way to off while a group is not off");

  a_ready_or_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_pwr_ready && o_pwr_down))
  else $error("erd_sbm_pwr: ready and down together");

  // Pipeline order, on the way up and on the way down
  for (genvar group = 1; group < PWR_GROUPS; group++) begin : g_order
    a_wake_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && req_r[group] == PWR_ON && $past(
        req_r[group] != PWR_ON
    ) |-> $past(
        group_on[group-1]
    ))
    else $error("erd_sbm_pwr: group %0d raised before the group ahead of it was on", group);

    a_sleep_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && req_r[group] != PWR_ON && $past(
        req_r[group] == PWR_ON
    ) |-> $past(
        group_asleep[group-1]
    ))
    else $error("erd_sbm_pwr: group %0d left on before the group ahead of it was asleep", group);
  end

  a_out_down_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && req_r[PWR_GRP_OUT] != PWR_ON && $past(
      req_r[PWR_GRP_OUT] == PWR_ON
  ) |-> $past(
      i_out_empty
  ))
  else $error("erd_sbm_pwr: output group left on with words in the output buffer");

  a_out_purge_after_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_out_purge |-> $past(
      out_due && 32'(out_wait_r) == OUT_WAIT_CLKS
  ) && out_expired_r)
  else $error("erd_sbm_pwr: output purge without a stopped sink");

  a_timeout_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_pwr_timeout |=> !o_ev_pwr_timeout)
  else $error("erd_sbm_pwr: timeout event longer than one clock");
`endif

endmodule
