// Sleep and wake. A warm sleep lets the last window finish and leave pass 1
// (two boundaries), drains the held symbols, then asks for SRAM sleep. A cold
// sleep asks for it at once. If the input stops while we wait for the
// boundaries, the dropout verdict abandons the window being captured, and we
// drain once the FFT has no window left, since a drain needs no input. Wake
// lowers the request and ends once every group is on again. A restart commit
// runs the same wait, dropout watch and drain and then returns to idle
// without touching the SRAM power.
module erd_acq_sleep (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_start,
    input  logic i_warm,
    input  logic i_sleep,
    input  logic i_boundary,
    // Dropout watch while a warm sleep waits
    output logic o_watch,
    input  logic i_dropout,
    output logic o_dropped,
    input  logic i_fft_idle,
    // Drain of a restart commit
    input  logic i_restart_start,
    input  logic i_restart_abort,
    output logic o_restart_drained,
    // Drain and SRAM power
    output logic o_drain,
    input  logic i_drain_done,
    output logic o_pwr_sleep,
    input  logic i_pwr_down,
    input  logic i_pwr_ready,
    // Progress
    output logic o_drained,
    output logic o_asleep,
    output logic o_woken
);

  typedef enum logic [2:0] {
    SLP_IDLE,
    SLP_WAIT,
    SLP_SETTLE,
    SLP_DRAIN,
    SLP_DOWN,
    SLP_ASLEEP,
    SLP_WAKE
  } slp_state_e;

  slp_state_e state_r;
  logic [1:0] boundaries_r;
  logic drain_r;
  logic drained_r;
  logic woken_r;
  logic restart_r;
  logic restart_drained_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= SLP_IDLE;
      boundaries_r      <= '0;
      drain_r           <= 1'b0;
      drained_r         <= 1'b0;
      woken_r           <= 1'b0;
      restart_r         <= 1'b0;
      restart_drained_r <= 1'b0;
    end else begin
      drain_r <= 1'b0;
      drained_r <= 1'b0;
      woken_r <= 1'b0;
      restart_drained_r <= 1'b0;
      case (state_r)
        SLP_IDLE: begin
          if (i_start) begin
            state_r <= i_warm ? SLP_WAIT : SLP_DOWN;
            boundaries_r <= '0;
          end else if (i_restart_start) begin
            state_r <= SLP_WAIT;
            boundaries_r <= '0;
            restart_r <= 1'b1;
          end
        end
        SLP_WAIT: begin
          if (o_dropped) begin
            state_r <= SLP_SETTLE;
          end else if (i_boundary) begin
            boundaries_r <= boundaries_r + 1'b1;
            if (boundaries_r == 2'd1) begin
              state_r <= SLP_DRAIN;
              drain_r <= 1'b1;
            end
          end
        end
        SLP_SETTLE: begin
          if (i_fft_idle) begin
            state_r <= SLP_DRAIN;
            drain_r <= 1'b1;
          end
        end
        SLP_DRAIN: begin
          if (i_drain_done && restart_r) begin
            state_r <= SLP_IDLE;
            restart_r <= 1'b0;
            restart_drained_r <= 1'b1;
          end else if (i_drain_done) begin
            state_r   <= SLP_DOWN;
            drained_r <= 1'b1;
          end
        end
        SLP_DOWN: begin
          if (i_pwr_down) begin
            state_r <= SLP_ASLEEP;
          end
        end
        SLP_ASLEEP: begin
          if (!i_sleep) begin
            state_r <= SLP_WAKE;
          end
        end
        SLP_WAKE: begin
          if (i_pwr_ready && !i_pwr_down) begin
            state_r <= SLP_IDLE;
            woken_r <= 1'b1;
          end
        end
        default: state_r <= SLP_IDLE;
      endcase

      // A restart drain gives way to a cold start, a sleep or a restore
      if (restart_r && (i_restart_abort || i_start)) begin
        restart_r <= 1'b0;
        state_r <= i_start ? (i_warm ? SLP_WAIT : SLP_DOWN) : SLP_IDLE;
        boundaries_r <= '0;
        drain_r <= 1'b0;
        restart_drained_r <= 1'b0;
      end
    end
  end

  // The boundaries come from input samples, so without this watch a burst
  // that ends with the sleep write would leave us waiting for ever
  assign o_watch = state_r == SLP_WAIT;
  assign o_dropped = o_watch && i_dropout;

  assign o_drain = drain_r;
  assign o_pwr_sleep = state_r == SLP_DOWN || state_r == SLP_ASLEEP;
  assign o_drained = drained_r;
  assign o_asleep = state_r == SLP_ASLEEP;
  assign o_woken = woken_r;
  assign o_restart_drained = restart_drained_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == SLP_IDLE || restart_r)
  else $error("erd_acq_sleep: sleep started twice");

  a_restart_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart_start |-> state_r == SLP_IDLE)
  else $error("erd_acq_sleep: restart drain started while busy");

  a_restart_no_power :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart_r |-> !o_pwr_sleep)
  else $error("erd_acq_sleep: SRAM sleep requested for a restart drain");

  // A cold sleep that cuts a restart drain short comes with a flush of the
  // held symbols, so it powers down at once
  a_power_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $rose(
      o_pwr_sleep
  ) |-> $past(
      state_r
  ) == SLP_DRAIN || $past(
      state_r
  ) == SLP_IDLE || $past(
      restart_r && i_start && !i_warm
  ))
  else $error("erd_acq_sleep: power down before the drain ended");

  a_dropout_settles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dropped |=> state_r == SLP_SETTLE && !o_pwr_sleep)
  else $error("erd_acq_sleep: dropout in the sleep wait did not wait for the FFT");

  a_drain_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drain |-> state_r == SLP_DRAIN)
  else $error("erd_acq_sleep: drain outside the drain step");
`endif

endmodule
