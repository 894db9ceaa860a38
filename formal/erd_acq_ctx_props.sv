// Bounded restore and tuner handshake of the scan contexts, checked from the
// ports of erd_acq_scan. The acknowledge is seen through the same two
// synchronizer stages as in the block. A restore whose acknowledge comes
// after the branch stopped being parked (a sleep taken in the tuner wait)
// loads nothing. A stop ends a park whose drain has not ended within
// STOP_CLKS, and busy falls only once the handshake of a raised request has
// ended. A restore loads the output hold and the batch flag that the park of
// its slot saved.
module erd_acq_ctx_props #(
    parameter int unsigned RESTORE_CLKS = 2,
    parameter int unsigned STOP_CLKS    = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_parked,
    input logic i_stop,
    input logic i_park_start,
    input logic i_park_drained,
    input logic i_restore_start,
    input logic i_tuner_wait,
    input logic i_busy,
    input logic [1:0] i_valid,
    input logic i_retune_req,
    input logic i_retune_ack,
    input logic i_restore_load,
    input logic i_timer_load,
    input logic i_ev_timeout,
    input logic i_slot,
    input logic i_sco_batch,
    input logic i_data_held,
    input logic i_load_sco_batch,
    input logic i_load_data_held
);

  // Synchronized acknowledge
  logic [1:0] ack_pipe_r;
  logic ack_seen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_pipe_r <= '0;
    end else begin
      ack_pipe_r <= {ack_pipe_r[0], i_retune_ack};
    end
  end

  assign ack_seen = ack_pipe_r[1];

  // Previous clock
  logic started_r = 1'b0;
  logic reset_seen_r = 1'b0;
  logic run_r;
  logic req_r;
  logic ack_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      reset_seen_r <= 1'b1;
    end
    run_r <= i_rst_n;
    req_r <= i_retune_req;
    ack_r <= ack_seen;
  end

  logic after_run;
  assign after_run = started_r && reset_seen_r && run_r && i_rst_n;

  // Restore in progress, and clocks since the block saw the acknowledge
  logic restoring_r;
  logic acked_r;
  logic [3:0] since_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restoring_r <= 1'b0;
      acked_r     <= 1'b0;
      since_r     <= '0;
    end else begin
      if (restoring_r && i_retune_req && ack_seen) begin
        acked_r <= i_parked;
        restoring_r <= i_parked;
      end
      if (acked_r && since_r != '1) begin
        since_r <= since_r + 1'b1;
      end
      if (i_timer_load) begin
        restoring_r <= 1'b0;
        acked_r     <= 1'b0;
        since_r     <= '0;
      end
      if (i_restore_start) begin
        restoring_r <= 1'b1;
      end
    end
  end

  // Requests since the last park or restore, and the steps before the park
  // drain ends. The handshake has ended once the branch is busy in neither.
  logic [1:0] requests_r;
  logic before_save_r;
  logic handshake_over;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_park_start || i_restore_start) begin
      requests_r <= '0;
    end else if (i_retune_req && !req_r && requests_r != 2'd3) begin
      requests_r <= requests_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_park_drained) begin
      before_save_r <= 1'b0;
    end else if (i_park_start) begin
      before_save_r <= 1'b1;
    end else if (i_stop) begin
      before_save_r <= 1'b0;
    end
  end

  assign handshake_over = i_busy && !i_tuner_wait && !before_save_r;

  // Clocks a stopped park has stayed busy, the slots it found, and whether
  // the acknowledge was seen with the request up since the command
  localparam int unsigned STOP_W = $clog2(STOP_CLKS + 2);

  logic [STOP_W-1:0] stop_busy_r;
  logic [1:0] valid_at_stop_r;
  logic stopped_r;
  logic acked_high_r;
  logic busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_busy_r     <= '0;
      valid_at_stop_r <= '0;
      stopped_r       <= 1'b0;
    end else begin
      stopped_r <= before_save_r && i_stop;
      if (before_save_r && i_stop) begin
        stop_busy_r     <= STOP_W'(1);
        valid_at_stop_r <= i_valid;
      end else if (!i_busy) begin
        stop_busy_r <= '0;
      end else if (stop_busy_r != '0 && stop_busy_r != STOP_W'(STOP_CLKS + 1)) begin
        stop_busy_r <= stop_busy_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_park_start || i_restore_start) begin
      acked_high_r <= 1'b0;
    end else if (i_retune_req && ack_seen) begin
      acked_high_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= i_busy;
    end
  end

  // Hold and batch flag saved per slot
  logic park_slot_r;
  logic restore_slot_r;
  logic [1:0] saved_held_r;
  logic [1:0] saved_batch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_slot_r    <= 1'b0;
      restore_slot_r <= 1'b0;
      saved_held_r   <= '0;
      saved_batch_r  <= '0;
    end else begin
      if (i_park_start) begin
        park_slot_r <= i_slot;
      end
      if (i_restore_start) begin
        restore_slot_r <= i_slot;
      end
      if (i_park_drained) begin
        saved_held_r[park_slot_r]  <= i_data_held;
        saved_batch_r[park_slot_r] <= i_sco_batch;
      end
    end
  end

  // Rules
  logic late_restore;
  logic early_load;
  logic early_raise;
  logic early_drop;
  logic second_request;
  logic drop_without_request;

  assign late_restore = acked_r && since_r >= 4'(RESTORE_CLKS);
  assign early_load   = i_restore_load && !(ack_seen && i_retune_req && restoring_r && i_parked);
  assign early_raise  = i_retune_req && !req_r && ack_r;
  assign early_drop   = !i_retune_req && req_r && !ack_r;
  assign second_request = i_retune_req && !req_r && !(requests_r == '0 && i_tuner_wait);
  assign drop_without_request = handshake_over && requests_r != 2'd1;

  logic wrong_load;

  assign wrong_load = i_restore_load && (i_load_data_held != saved_held_r[restore_slot_r]
      || i_load_sco_batch != saved_batch_r[restore_slot_r]);

  // A stopped park is idle within STOP_CLKS, writes no slot and asks nothing.
  // Otherwise busy falls only after the acknowledge rose with the request up
  // and then read low with the request down.
  logic late_stop;
  logic stop_saved;
  logic stop_request;
  logic early_idle;

  assign late_stop = stop_busy_r >= STOP_W'(STOP_CLKS) && i_busy;
  assign stop_saved = before_save_r && i_stop && i_park_drained
      || stopped_r && i_valid != valid_at_stop_r;
  assign stop_request = stopped_r && (i_retune_req || requests_r != '0);
  assign early_idle = busy_r && !i_busy
      && !(stopped_r && requests_r == '0 || requests_r == 2'd1 && acked_high_r && !ack_r && !req_r);

`ifdef FORMAL
  a_bounded_restore :
  assert property (@(posedge i_clk) !after_run || !late_restore);

  a_load_after_ack :
  assert property (@(posedge i_clk) !after_run || !early_load);

  a_raise_after_ack_low :
  assert property (@(posedge i_clk) !after_run || !early_raise);

  a_drop_after_ack :
  assert property (@(posedge i_clk) !after_run || !early_drop);

  a_one_request_per_command :
  assert property (@(posedge i_clk) !after_run || !second_request);

  a_request_before_drop :
  assert property (@(posedge i_clk) !after_run || !drop_without_request);

  a_stop_ends_park :
  assert property (@(posedge i_clk) !after_run || !late_stop);

  a_stop_keeps_slots :
  assert property (@(posedge i_clk) !after_run || !stop_saved);

  a_stop_asks_nothing :
  assert property (@(posedge i_clk) !after_run || !stop_request);

  a_busy_until_handshake_end :
  assert property (@(posedge i_clk) !after_run || !early_idle);

  a_restore_loads_saved :
  assert property (@(posedge i_clk) !after_run || !wrong_load);
`else
  a_bounded_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      restoring_r && i_retune_req && ack_seen && i_parked |-> ##[1:RESTORE_CLKS] i_timer_load)
  else $error("erd_acq_ctx_props: restore not done %0d clocks after the acknowledge", RESTORE_CLKS);

  a_load_after_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore_load |-> ack_seen && i_retune_req && restoring_r && i_parked)
  else $error("erd_acq_ctx_props: context loaded before the acknowledge");

  a_raise_after_ack_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !after_run)
      i_retune_req && !req_r |-> !ack_r)
  else $error("erd_acq_ctx_props: request raised while the acknowledge was high");

  a_drop_after_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !after_run)
      !i_retune_req && req_r |-> ack_r)
  else $error("erd_acq_ctx_props: request dropped without an acknowledge or a timeout");

  a_one_request_per_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !after_run)
      i_retune_req && !req_r |-> requests_r == '0 && i_tuner_wait)
  else $error("erd_acq_ctx_props: second retune request for one park or restore");

  a_request_before_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !after_run)
      handshake_over |-> requests_r == 2'd1)
  else $error("erd_acq_ctx_props: handshake ended without exactly one request");

  a_stop_ends_park :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !after_run)
      before_save_r && i_stop |-> ##[1:STOP_CLKS] !i_busy)
  else $error("erd_acq_ctx_props: park still busy %0d clocks after a stop", STOP_CLKS);

  a_stop_keeps_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !after_run) !stop_saved)
  else $error("erd_acq_ctx_props: stopped park wrote its slot");

  a_stop_asks_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !after_run) !stop_request)
  else $error("erd_acq_ctx_props: stopped park raised a retune request");

  a_busy_until_handshake_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !after_run) !early_idle)
  else $error("erd_acq_ctx_props: scan idle before the handshake of its request ended");

  a_restore_loads_saved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !after_run) !wrong_load)
  else $error("erd_acq_ctx_props: restore loaded hold %0d batch %0d, its park saved %0d and %0d",
              i_load_data_held, i_load_sco_batch, saved_held_r[restore_slot_r],
              saved_batch_r[restore_slot_r]);
`endif

endmodule
