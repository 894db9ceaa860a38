// Scan contexts. A park drains the held symbols as for sleep, saves the
// branch's context into one of two slots and asks the tuner to retune with a
// four-phase request and acknowledge. Each parked slot runs its own copy of
// the symbol timer at the measured rate, so a restore knows where the parked
// channel's boundaries and symbol index have got to. A restore asks the
// tuner back and loads the slot two clocks after the acknowledge. When the
// input stops while a park waits for its boundaries, the dropout verdict ends
// the wait, and we drain once the FFT has no window left, as a sleep does.
// A disable ends a park whose drain has not ended, and a request once raised
// always completes its handshake.
module erd_acq_scan
  import erd_pkg::*;
#(
    parameter  int unsigned NMAX         = 8192,
    parameter  int unsigned TIMEOUT_CLKS = RETUNE_TIMEOUT_CLKS,
    localparam int unsigned POS_W        = $clog2(NMAX + NMAX / 4),
    localparam int unsigned CLK_W        = 24
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Commands from the SCAN register
    input  logic                        i_park,
    input  logic                        i_restore,
    input  logic                        i_slot,
    // Branch state
    input  logic                        i_stop,
    input  logic                        i_tracking,
    input  logic                        i_parked,
    input  logic                        i_boundary,
    // Dropout watch while a park waits for its boundaries
    output logic                        o_watch,
    input  logic                        i_dropout,
    output logic                        o_dropped,
    input  logic                        i_fft_idle,
    // Drain
    output logic                        o_drain,
    input  logic                        i_drain_done,
    // Tuner
    output logic                        o_retune_req,
    input  logic                        i_retune_ack,
    // Live context
    input  logic signed [  PHASE_W-1:0] i_freq_acq,
    input  logic signed [  PHASE_W-1:0] i_freq_trk,
    input  logic signed [  RATIO_W-1:0] i_ratio_adj,
    input  logic                        i_gear,
    input  logic                        i_sco_batch,
    input  logic                        i_data_held,
    input  mode_e                       i_mode,
    input  guard_e                      i_guard,
    input  logic        [    POS_W-1:0] i_theta,
    input  logic        [    POS_W-1:0] i_pos,
    input  logic        [    CLK_W-1:0] i_clocks8,
    input  logic        [SYM_IDX_W-1:0] i_index,
    // Steps of the sequencer
    output logic                        o_park_start,
    output logic                        o_park_drained,
    output logic                        o_park_stopped,
    output logic                        o_parking,
    output logic                        o_scan_cold,
    output logic                        o_restore_start,
    output logic                        o_restore_load,
    output logic                        o_timer_load,
    output logic                        o_tuner_wait,
    // Context being restored
    output logic signed [  PHASE_W-1:0] o_load_freq_acq,
    output logic signed [  PHASE_W-1:0] o_load_freq_trk,
    output logic signed [  RATIO_W-1:0] o_load_ratio_adj,
    output logic                        o_load_gear,
    output logic                        o_load_sco_batch,
    output logic                        o_load_data_held,
    output mode_e                       o_load_mode,
    output guard_e                      o_load_guard,
    output logic        [    POS_W-1:0] o_load_theta,
    output logic        [    POS_W-1:0] o_load_pos,
    output logic        [    CLK_W-1:0] o_load_clocks8,
    output logic        [SYM_IDX_W-1:0] o_load_index,
    output logic                        o_restored,
    // Status
    output logic                        o_ready,
    output logic                        o_busy,
    output logic        [          1:0] o_valid,
    output logic                        o_last_slot,
    output logic                        o_ev_retune_timeout
);

  localparam int unsigned TIMEOUT_W = $clog2(TIMEOUT_CLKS + 1);

  typedef enum logic [2:0] {
    SCN_IDLE,
    SCN_WAIT,
    SCN_SETTLE,
    SCN_DRAIN,
    SCN_PARK_REQ,
    SCN_PARK_DROP,
    SCN_RESTORE_REQ,
    SCN_RESTORE_DROP
  } scn_state_e;

  typedef struct packed {
    logic signed [PHASE_W-1:0] freq_acq;
    logic signed [PHASE_W-1:0] freq_trk;
    logic signed [RATIO_W-1:0] ratio_adj;
    logic                      gear;
    logic                      sco_batch;
    logic                      data_held;
    mode_e                     mode;
    guard_e                    guard;
    logic [POS_W-1:0]          theta;
    logic [CLK_W-1:0]          clocks8;
  } slot_t;

  // Acknowledge from the tuner's clock domain
  logic ack;

  erd_sync u_ack_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_retune_ack),
      .o_sync (ack)
  );

  // Handshake
  scn_state_e state_r;
  logic slot_r;
  logic last_slot_r;
  logic req_r;
  logic [1:0] boundaries_r;
  logic [TIMEOUT_W-1:0] wait_r;
  logic waiting;
  logic wait_end;
  logic timeout;
  logic park_go;
  logic parking;
  logic park_stop;
  logic restore_go;
  logic save;
  logic load;
  logic abandon;
  logic timer_load_r;
  logic drain_r;
  logic restored_r;
  logic ev_timeout_r;
  logic [1:0] valid_r;

  assign waiting = state_r inside {SCN_PARK_REQ, SCN_PARK_DROP, SCN_RESTORE_REQ, SCN_RESTORE_DROP};
  // An acknowledge that ends the wait in its last clock came in time, and
  // no timeout is raised for it
  assign wait_end = (state_r inside {SCN_PARK_REQ, SCN_RESTORE_REQ} && req_r) ? ack : !ack;
  assign timeout = waiting && wait_r == TIMEOUT_W'(TIMEOUT_CLKS - 1) && !wait_end;
  assign park_go = state_r == SCN_IDLE && i_park && i_tracking && !i_stop;
  assign restore_go = state_r == SCN_IDLE && !park_go && i_restore && valid_r[i_slot];

  // The slot is written only by a drain that ends before the stop
  assign parking = state_r inside {SCN_WAIT, SCN_SETTLE, SCN_DRAIN};
  assign park_stop = parking && i_stop;
  assign save = state_r == SCN_DRAIN && i_drain_done && !i_stop;
  // A restore that a sleep has overtaken loads nothing, and the slot stays
  // valid for a later restore
  assign load = state_r == SCN_RESTORE_REQ && req_r && ack && i_parked;
  assign abandon = state_r == SCN_RESTORE_REQ && req_r && ack && !i_parked;
  assign o_ready = state_r == SCN_IDLE && i_tracking;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= SCN_IDLE;
      slot_r       <= 1'b0;
      last_slot_r  <= 1'b0;
      req_r        <= 1'b0;
      boundaries_r <= '0;
      wait_r       <= '0;
      drain_r      <= 1'b0;
      timer_load_r <= 1'b0;
      restored_r   <= 1'b0;
      ev_timeout_r <= 1'b0;
      valid_r      <= '0;
    end else begin
      drain_r      <= 1'b0;
      timer_load_r <= load;
      // A late acknowledge raises RETUNE_TIMEOUT once and the request stays
      // up, so the branch stays parked until the tuner answers
      if (waiting && wait_r != TIMEOUT_W'(TIMEOUT_CLKS)) begin
        wait_r <= wait_r + 1'b1;
      end
      ev_timeout_r <= timeout;
      if (i_tracking) begin
        restored_r <= 1'b0;
      end
      case (state_r)
        SCN_IDLE: begin
          if (park_go) begin
            state_r      <= SCN_WAIT;
            slot_r       <= i_slot;
            last_slot_r  <= i_slot;
            boundaries_r <= '0;
            restored_r   <= 1'b0;
          end else if (restore_go) begin
            state_r    <= SCN_RESTORE_REQ;
            slot_r     <= i_slot;
            wait_r     <= '0;
            restored_r <= 1'b0;
          end
        end
        SCN_WAIT: begin
          // The window in flight finishes pass 1 within two boundaries
          if (i_stop) begin
            state_r <= SCN_IDLE;
          end else if (o_dropped) begin
            state_r <= SCN_SETTLE;
          end else if (i_boundary) begin
            boundaries_r <= boundaries_r + 1'b1;
            if (boundaries_r == 2'd1) begin
              state_r <= SCN_DRAIN;
              drain_r <= 1'b1;
            end
          end
        end
        SCN_SETTLE: begin
          if (i_stop) begin
            state_r <= SCN_IDLE;
          end else if (i_fft_idle) begin
            state_r <= SCN_DRAIN;
            drain_r <= 1'b1;
          end
        end
        SCN_DRAIN: begin
          if (i_stop) begin
            state_r <= SCN_IDLE;
          end else if (i_drain_done) begin
            state_r <= SCN_PARK_REQ;
            valid_r[slot_r] <= 1'b1;
            wait_r <= '0;
          end
        end
        SCN_PARK_REQ: begin
          if (!req_r && !ack) begin
            req_r  <= 1'b1;
            wait_r <= '0;
          end
          if (req_r && ack) begin
            state_r <= SCN_PARK_DROP;
            req_r   <= 1'b0;
            wait_r  <= '0;
          end
        end
        SCN_RESTORE_REQ: begin
          if (!req_r && !ack) begin
            req_r  <= 1'b1;
            wait_r <= '0;
          end
          if (load) begin
            state_r <= SCN_RESTORE_DROP;
            req_r <= 1'b0;
            wait_r <= '0;
            valid_r[slot_r] <= 1'b0;
            restored_r <= 1'b1;
          end else if (abandon) begin
            state_r <= SCN_RESTORE_DROP;
            req_r   <= 1'b0;
            wait_r  <= '0;
          end
        end
        default: begin
          if (!ack) begin
            state_r <= SCN_IDLE;
          end
        end
      endcase
    end
  end

  // Slots, each with its own coasting symbol timer
  slot_t slot_q[2];
  logic [POS_W-1:0] pos_q[2];
  logic [CLK_W-1:0] acc_q[2];
  logic [SYM_IDX_W-1:0] index_q[2];

  for (genvar s = 0; s < 2; s++) begin : g_slot
    logic [POS_W-1:0] period;
    logic [CLK_W:0] acc_sum;
    logic [CLK_W:0] acc_over;
    logic tick;
    logic take;

    assign period = POS_W'(fft_n(
        slot_q[s].mode
    )) + POS_W'(guard_len(
        slot_q[s].mode, slot_q[s].guard
    ));
    assign acc_sum = (CLK_W + 1)'(acc_q[s]) + (CLK_W + 1)'({period, 3'b000});
    assign acc_over = acc_sum - (CLK_W + 1)'(slot_q[s].clocks8);
    assign tick = !acc_over[CLK_W];
    assign take = save && slot_r == 1'(s);

    always_ff @(posedge i_clk) begin
      if (take) begin
        slot_q[s].freq_acq  <= i_freq_acq;
        slot_q[s].freq_trk  <= i_freq_trk;
        slot_q[s].ratio_adj <= i_ratio_adj;
        slot_q[s].gear      <= i_gear;
        slot_q[s].sco_batch <= i_sco_batch;
        slot_q[s].data_held <= i_data_held;
        slot_q[s].mode      <= i_mode;
        slot_q[s].guard     <= i_guard;
        slot_q[s].theta     <= i_theta;
        slot_q[s].clocks8   <= i_clocks8;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pos_q[s]   <= '0;
        acc_q[s]   <= '0;
        index_q[s] <= '0;
      end else if (take) begin
        pos_q[s]   <= i_pos;
        acc_q[s]   <= '0;
        index_q[s] <= i_index;
      end else if (valid_r[s]) begin
        acc_q[s] <= tick ? CLK_W'(acc_over) : CLK_W'(acc_sum);
        if (tick) begin
          pos_q[s] <= (pos_q[s] == period - 1'b1) ? '0 : pos_q[s] + 1'b1;
          if (pos_q[s] == slot_q[s].theta) begin
            index_q[s] <= index_q[s] + 1'b1;
          end
        end
      end
    end
  end

  // The boundaries come from input samples, as in the sleep wait
  assign o_watch = state_r == SCN_WAIT;
  assign o_dropped = o_watch && i_dropout && !i_stop;

  assign o_drain = drain_r;
  assign o_retune_req = req_r;
  assign o_park_start = park_go;
  assign o_park_drained = save;
  assign o_park_stopped = park_stop;
  assign o_parking = parking;
  assign o_scan_cold = state_r == SCN_PARK_REQ && req_r && ack;
  assign o_restore_start = restore_go;
  assign o_restore_load = load;
  assign o_timer_load = timer_load_r;
  assign o_tuner_wait = state_r == SCN_PARK_REQ || state_r == SCN_RESTORE_REQ;
  assign o_load_freq_acq = slot_q[slot_r].freq_acq;
  assign o_load_freq_trk = slot_q[slot_r].freq_trk;
  assign o_load_ratio_adj = slot_q[slot_r].ratio_adj;
  assign o_load_gear = slot_q[slot_r].gear;
  assign o_load_sco_batch = slot_q[slot_r].sco_batch;
  assign o_load_data_held = slot_q[slot_r].data_held;
  assign o_load_mode = slot_q[slot_r].mode;
  assign o_load_guard = slot_q[slot_r].guard;
  assign o_load_theta = slot_q[slot_r].theta;
  assign o_load_pos = pos_q[slot_r];
  assign o_load_clocks8 = slot_q[slot_r].clocks8;
  assign o_load_index = index_q[slot_r];
  assign o_restored = restored_r;
  assign o_busy = state_r != SCN_IDLE;
  assign o_valid = valid_r;
  assign o_last_slot = last_slot_r;
  assign o_ev_retune_timeout = ev_timeout_r;

`ifndef SYNTHESIS
  a_req_four_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $rose(
      req_r
  ) |-> !$past(
      ack
  ))
  else $error("erd_acq_scan: request raised before the last acknowledge fell");

  a_req_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $fell(
      req_r
  ) |-> $past(
      ack
  ))
  else $error("erd_acq_scan: request dropped without an acknowledge");

  a_timeout_keeps_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n && req_r
  ) && ev_timeout_r |-> req_r || $past(
      ack
  ))
  else $error("erd_acq_scan: request dropped at a retune timeout");

  a_timeout_stays_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && ev_timeout_r |-> $past(
      waiting
  ))
  else $error("erd_acq_scan: retune timeout outside a handshake");

  // One timeout per edge of the handshake
  logic req_q;
  scn_state_e state_q;
  logic raised_r;
  logic moved;

  assign moved = req_r != req_q || state_r != state_q;

  always_ff @(posedge i_clk) begin
    req_q   <= req_r;
    state_q <= state_r;
    if (!i_rst_n) begin
      raised_r <= 1'b0;
    end else if (ev_timeout_r) begin
      raised_r <= 1'b1;
    end else if (moved) begin
      raised_r <= 1'b0;
    end
  end

  a_timeout_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ev_timeout_r |-> !raised_r || moved)
  else $error("erd_acq_scan: retune timeout raised twice for one edge");

  // One request per park or restore
  logic [1:0] requests_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || park_go || restore_go) begin
      requests_r <= '0;
    end else if (req_r && !req_q && requests_r != 2'd3) begin
      requests_r <= requests_r + 1'b1;
    end
  end

  a_one_request_per_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $rose(
      req_r
  ) |-> requests_r == '0 && state_r inside {SCN_PARK_REQ, SCN_RESTORE_REQ})
  else $error("erd_acq_scan: second retune request for one park or restore");

  a_request_before_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {SCN_PARK_DROP, SCN_RESTORE_DROP} |-> requests_r == 2'd1)
  else $error("erd_acq_scan: handshake ended without exactly one request");

  a_park_needs_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_park_start |-> i_tracking)
  else $error("erd_acq_scan: park accepted without tracking at a measured rate");

  a_load_after_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_restore_load |-> ack && req_r)
  else $error("erd_acq_scan: context loaded before the tuner acknowledged");

  a_timer_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_restore_load |=> o_timer_load)
  else $error("erd_acq_scan: symbol timer not loaded in the clock after the context");

  a_dropout_settles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dropped |=> state_r == SCN_SETTLE && !drain_r)
  else $error("erd_acq_scan: dropout in the park wait did not wait for the FFT");

  a_stop_ends_park :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park_stop |=> state_r == SCN_IDLE && !req_r && !drain_r)
  else $error("erd_acq_scan: park still running after the branch stopped");

  a_stop_keeps_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park_stop |=> valid_r == $past(valid_r))
  else $error("erd_acq_scan: stopped park wrote its slot");

  a_abandon_keeps_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abandon |=> valid_r[slot_r] && !restored_r)
  else $error("erd_acq_scan: restore overtaken by a sleep consumed its slot");

  a_restore_valid_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_restore_start |-> valid_r[i_slot])
  else $error("erd_acq_scan: restore of an empty slot");
`endif

endmodule
