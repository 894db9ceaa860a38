// SRAM power sequencer. After reset every group is requested off, and the
// groups are then brought up one at a time in pipeline order (cpc, fft, est,
// sbm, out), each waiting for its own acknowledge. A request only moves while
// the synchronized acknowledge equals it, and a wait that runs past
// PWR_TIMEOUT_CLKS is reported once and then continues.
module erd_sbm_pwr
  import erd_pkg::*;
#(
    parameter int unsigned PWR_TIMEOUT_CLKS = 4096
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    output logic [PWR_GROUPS-1:0][1:0] o_pwr_req,
    input  logic [PWR_GROUPS-1:0][1:0] i_pwr_ack,
    output logic                       o_pwr_ready,
    output logic                       o_sbm_on,
    output logic                       o_ev_pwr_timeout
);

  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned GROUP_W = $clog2(PWR_GROUPS);
  localparam int unsigned TIMER_W = $clog2(PWR_TIMEOUT_CLKS + 1);
  localparam int unsigned SETTLE_W = $clog2(SYNC_STAGES + 1);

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
  pwr_state_e [PWR_GROUPS-1:0] req_r;
  pwr_state_e [PWR_GROUPS-1:0] req_nxt;
  logic [SETTLE_W-1:0] settle_r;
  logic [TIMER_W-1:0] timer_r;
  logic [TIMER_W-1:0] timer_nxt;
  logic timeout_nxt;
  logic ready_r;
  logic [PWR_GROUPS-1:0][1:0] ack_sync;
  pwr_state_e ack_group;
  pwr_state_e req_group;
  logic waiting;
  logic [PWR_GROUPS-1:0] group_on;

  // Acknowledge synchronizer
  erd_sync #(
      .WIDTH      (2 * PWR_GROUPS),
      .RESET_VALUE('0)
  ) u_ack_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_pwr_ack),
      .o_sync (ack_sync)
  );

  assign ack_group = pwr_state_e'(ack_sync[group_r]);
  assign req_group = req_r[group_r];
  assign waiting   = (state_r == SEQ_REQUEST || state_r == SEQ_WAIT_ACK) && ack_group != req_group;

  // Sequencer
  always_comb begin
    state_nxt = state_r;
    group_nxt = group_r;
    req_nxt   = req_r;

    case (state_r)
      SEQ_SETTLE: begin
        if (32'(settle_r) == SYNC_STAGES) begin
          state_nxt = SEQ_REQUEST;
        end
      end

      SEQ_REQUEST: begin
        if (ack_group == req_group) begin
          req_nxt[group_r] = PWR_ON;
          state_nxt = SEQ_WAIT_ACK;
        end
      end

      SEQ_WAIT_ACK: begin
        if (ack_group == PWR_ON) begin
          if (32'(group_r) == PWR_GROUPS - 1) begin
            state_nxt = SEQ_DONE;
          end else begin
            group_nxt = group_r + 1'b1;
            state_nxt = SEQ_REQUEST;
          end
        end
      end

      default: ;
    endcase
  end

  // Acknowledge timeout
  always_comb begin
    timer_nxt   = '0;
    timeout_nxt = 1'b0;
    if (waiting && state_nxt == state_r && group_nxt == group_r) begin
      if (32'(timer_r) < PWR_TIMEOUT_CLKS) begin
        timer_nxt = timer_r + 1'b1;
      end else begin
        timer_nxt = timer_r;
      end
      timeout_nxt = 32'(timer_r) == PWR_TIMEOUT_CLKS - 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= SEQ_SETTLE;
      group_r          <= '0;
      req_r            <= {PWR_GROUPS{PWR_OFF}};
      settle_r         <= '0;
      timer_r          <= '0;
      o_ev_pwr_timeout <= 1'b0;
      ready_r          <= 1'b0;
    end else begin
      state_r          <= state_nxt;
      group_r          <= group_nxt;
      req_r            <= req_nxt;
      timer_r          <= timer_nxt;
      o_ev_pwr_timeout <= timeout_nxt;
      if (state_r == SEQ_SETTLE) begin
        settle_r <= settle_r + 1'b1;
      end
      ready_r <= &group_on;
    end
  end

  // Both sides must read on before a group is used
  always_comb begin
    for (int group = 0; group < PWR_GROUPS; group++) begin
      o_pwr_req[group] = req_r[group];
      group_on[group]  = req_r[group] == PWR_ON && pwr_state_e'(ack_sync[group]) == PWR_ON;
    end
  end

  assign o_pwr_ready = ready_r && (&group_on);
  assign o_sbm_on = group_on[PWR_GRP_SBM];

`ifndef SYNTHESIS
  for (genvar group = 0; group < PWR_GROUPS; group++) begin : g_handshake
    a_req_moves_on_ack :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r[group] != $past(
        req_r[group]
    ) |-> $past(
        ack_sync[group]
    ) == $past(
        req_r[group]
    ))
    else $error("erd_sbm_pwr: request of group %0d moved before its acknowledge", group);

    a_req_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) req_r[group] != 2'd3)
    else $error("erd_sbm_pwr: illegal request encoding on group %0d", group);
  end

  a_reset_off :
  assert property (@(posedge i_clk) !i_rst_n |=> o_pwr_req == '0 && !o_pwr_ready)
  else $error("erd_sbm_pwr: requests not off after reset");

  a_ready_all_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pwr_ready |-> &group_on)
  else $error("erd_sbm_pwr: ready while a group is not on");

  for (genvar group = 1; group < PWR_GROUPS; group++) begin : g_order
    a_pipeline_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     req_r[group] == PWR_ON |-> req_r[group-1] == PWR_ON)
    else $error("erd_sbm_pwr: group %0d raised before the group ahead of it", group);
  end

  a_timeout_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_pwr_timeout |=> !o_ev_pwr_timeout)
  else $error("erd_sbm_pwr: timeout event longer than one clock");
`endif

endmodule
