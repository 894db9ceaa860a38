// Sleep completion and no window while asleep, with the surroundings that
// the small build of the sequencer relies on
module erd_acq_sleep_props
  import erd_pkg::*;
#(
    parameter int unsigned IDLE_MAX = 4,
    parameter int unsigned TICK_GAP = 2,
    parameter int unsigned DRAIN_MAX = 4,
    parameter int unsigned PWR_MAX = 4,
    parameter int unsigned WAKE_MAX = 8,
    parameter int unsigned TAKE_MAX = 30,
    parameter int unsigned SETTLE_MAX = 40
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_sleep,
    input logic                       i_enable,
    input logic                       i_rate_valid,
    input logic                       i_ev_dropout,
    input logic                       i_restart,
    input logic                       i_fft_overrun,
    input logic                       i_epoch_drain,
    input logic                       i_run,
    input logic                       i_tick,
    input logic                       i_dropout,
    input logic                       i_data_start,
    input logic                       i_flush,
    input logic                       i_lock_valid,
    input logic                       i_sleep_warm,
    input logic                       i_settling,
    input logic                       i_fft_idle,
    input logic                       i_drain,
    input logic                       i_drain_done,
    input logic                       i_pwr_sleep,
    input logic                       i_pwr_down,
    input logic                       i_pwr_ready,
    input acq_state_e                 i_state,
    input logic                       i_asleep,
    input logic                       i_waking,
    input logic                       i_coasting,
    input logic                       i_coast_start,
    input logic                       i_verify_start,
    input logic                       i_win_start,
    input logic                       i_win_valid,
    input logic       [SYM_IDX_W-1:0] i_win_index,
    input logic                       i_win_gap
);

  localparam int unsigned WAIT_W = 8;
  localparam int unsigned BOUND = WAKE_MAX + TAKE_MAX + SETTLE_MAX;
  localparam int unsigned BOUND_W = $clog2(BOUND + 1);

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Clocks since the last tick while the timer runs
  logic [WAIT_W-1:0] tick_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || i_tick) begin
      tick_wait_r <= '0;
    end else if (tick_wait_r != '1) begin
      tick_wait_r <= tick_wait_r + 1'b1;
    end
  end

  // Data windows whose lock report is still to come. A flush drops them
  // from the pipeline, and their reports with them.
  localparam int unsigned OWED_W = 3;

  logic [OWED_W-1:0] reports_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      reports_owed_r <= '0;
    end else if (i_data_start && !i_lock_valid && reports_owed_r != '1) begin
      reports_owed_r <= reports_owed_r + 1'b1;
    end else if (i_lock_valid && !i_data_start && reports_owed_r != '0) begin
      reports_owed_r <= reports_owed_r - 1'b1;
    end
  end

  // Drain in progress and its age
  logic draining_r;
  logic [WAIT_W-1:0] drain_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_drain_done) begin
      draining_r   <= 1'b0;
      drain_wait_r <= '0;
    end else begin
      if (i_drain) begin
        draining_r <= 1'b1;
      end
      if (draining_r && drain_wait_r != '1) begin
        drain_wait_r <= drain_wait_r + 1'b1;
      end
    end
  end

  // Clocks the sleep unit has waited for the FFT to empty
  logic [WAIT_W-1:0] idle_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_settling) begin
      idle_wait_r <= '0;
    end else if (idle_wait_r != '1) begin
      idle_wait_r <= idle_wait_r + 1'b1;
    end
  end

  // A drain since the sleep state was entered
  logic drain_seen_r;
  logic sleep_state_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_state != ACQ_SLEEP) begin
      drain_seen_r <= 1'b0;
    end else if (i_drain) begin
      drain_seen_r <= 1'b1;
    end
    sleep_state_r <= i_rst_n && i_state == ACQ_SLEEP;
  end

  // Clocks the SRAM power request has stayed where it is
  logic pwr_sleep_r;
  logic [WAIT_W-1:0] pwr_wait_r;

  always_ff @(posedge i_clk) begin
    pwr_sleep_r <= i_pwr_sleep;
    if (!i_rst_n || i_pwr_sleep != pwr_sleep_r) begin
      pwr_wait_r <= '0;
    end else if (pwr_wait_r != '1) begin
      pwr_wait_r <= pwr_wait_r + 1'b1;
    end
  end

  // Clocks since the sleep request, saturating at the bound
  logic [BOUND_W-1:0] sleep_clocks_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_sleep) begin
      sleep_clocks_r <= '0;
    end else if (sleep_clocks_r != BOUND_W'(BOUND)) begin
      sleep_clocks_r <= sleep_clocks_r + 1'b1;
    end
  end

  // Legs of a held request: a wake that was still running, the sequencer
  // taking the sleep, and the drain and power-down up to asleep
  localparam int unsigned LEG_W = 8;

  logic waking;
  logic taking;
  logic settling;
  logic [LEG_W-1:0] waking_r;
  logic [LEG_W-1:0] taking_r;
  logic [LEG_W-1:0] settling_r;
  logic taking_last_r;
  logic settling_last_r;
  logic asleep_last_r;
  logic leg_back;

  assign waking   = i_rst_n && i_sleep && i_state == ACQ_SLEEP && i_waking;
  assign taking   = i_rst_n && i_sleep && i_state != ACQ_SLEEP;
  assign settling = i_rst_n && i_sleep && i_state == ACQ_SLEEP && !i_waking && !i_asleep;

  always_ff @(posedge i_clk) begin
    waking_r <= (waking && waking_r != '1) ? waking_r + 1'b1 : waking ? waking_r : '0;
    taking_r <= (taking && taking_r != '1) ? taking_r + 1'b1 : taking ? taking_r : '0;
    settling_r <= (settling && settling_r != '1) ? settling_r + 1'b1 : settling ? settling_r : '0;
    taking_last_r <= taking;
    settling_last_r <= settling;
    asleep_last_r <= i_rst_n && i_sleep && i_asleep;
  end

  // A held request never goes back to an earlier leg
  assign leg_back = i_rst_n && i_sleep && ((taking_last_r && waking)
      || (settling_last_r && (waking || taking)) || (asleep_last_r && !i_asleep));

  // A warm sleep request, which takes over a dropout verdict as the end of
  // the burst. The event comes one clock after the verdict.
  logic warm_request_r;

  always_ff @(posedge i_clk) begin
    warm_request_r <= i_rst_n && i_sleep && i_enable && i_rate_valid
        && i_state inside {ACQ_TRACK, ACQ_LOCKED, ACQ_VERIFY};
  end

  // A restart drain that nothing cold has broken into, which keeps its held
  // symbols even when the input stops
  logic restart_kept_r;

  always_ff @(posedge i_clk) begin
    restart_kept_r <= i_rst_n && i_epoch_drain && i_enable && !i_restart && !i_fft_overrun
        && !i_sleep;
  end

  // Index of the last window, for the gap flag. The low four bits are
  // enough to see a skipped window and keep the proof quick.
  localparam int unsigned INDEX_BITS = 4;

  logic index_seen_r;
  logic [INDEX_BITS-1:0] index_last_r;
  logic index_skipped;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_seen_r <= 1'b0;
    end else if (i_win_start) begin
      index_seen_r <= 1'b1;
      index_last_r <= i_win_index[INDEX_BITS-1:0];
    end
  end

  assign index_skipped = i_win_start && index_seen_r
      && i_win_index[INDEX_BITS-1:0] != index_last_r + 1'b1 && !i_win_gap;

  // Rules of the surroundings
  logic report_stray;
  logic tick_late;
  logic drain_late;
  logic drain_stray;
  logic down_late;
  logic ready_late;
  logic idle_late;
  logic warm_flush;
  logic warm_undrained;

  assign report_stray = i_rst_n && i_lock_valid && reports_owed_r == '0;
  // The input may stop for good, but only under a dropout verdict. Virtual
  // ticks of a coast never stop.
  assign tick_late = i_rst_n && i_run && 32'(tick_wait_r) >= TICK_GAP - 1 && !i_tick
      && (i_coasting || !i_dropout);
  assign drain_late = i_rst_n && draining_r && 32'(drain_wait_r) >= DRAIN_MAX - 1 && !i_drain_done;
  assign drain_stray = i_rst_n && i_drain_done && !draining_r;
  assign down_late = i_rst_n && i_pwr_sleep && pwr_sleep_r && 32'(pwr_wait_r) >= PWR_MAX - 1
      && !i_pwr_down;
  assign ready_late = i_rst_n && !i_pwr_sleep && !pwr_sleep_r && 32'(pwr_wait_r) >= PWR_MAX - 1
      && !(i_pwr_ready && !i_pwr_down);
  assign idle_late = i_rst_n && i_settling && 32'(idle_wait_r) >= IDLE_MAX - 1 && !i_fft_idle;

  // A warm sleep keeps its held symbols for the drain, also when the input
  // stops in the wait, and powers down only after that drain. The first
  // clock is left out, because a drift or a failed AUTO lock test decided
  // with the sleep start flushes there.
  assign warm_flush = i_rst_n && sleep_state_r && i_state == ACQ_SLEEP && i_sleep_warm && i_flush;
  assign warm_undrained = i_rst_n && i_state == ACQ_SLEEP && i_sleep_warm && i_pwr_sleep
      && !pwr_sleep_r && !drain_seen_r;

`ifdef FORMAL
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (!report_stray);
    assume (!tick_late);
    assume (!drain_late);
    assume (!drain_stray);
    assume (!down_late);
    assume (!ready_late);
    assume (!idle_late);
  end

  a_warm_sleep_no_flush :
  assert property (@(posedge i_clk) !warm_flush);

  a_warm_sleep_drained :
  assert property (@(posedge i_clk) !warm_undrained);

  a_sleep_takes_dropout :
  assert property (@(posedge i_clk) !(i_rst_n && warm_request_r && i_ev_dropout));

  a_restart_drain_kept :
  assert property (@(posedge i_clk) !(i_rst_n && restart_kept_r && i_flush));

  a_sleep_woken :
  assert property (@(posedge i_clk) !i_rst_n || 32'(waking_r) < WAKE_MAX);

  a_sleep_taken :
  assert property (@(posedge i_clk) !i_rst_n || 32'(taking_r) < TAKE_MAX);

  a_sleep_settled :
  assert property (@(posedge i_clk) !i_rst_n || 32'(settling_r) < SETTLE_MAX);

  a_sleep_forward :
  assert property (@(posedge i_clk) !leg_back);

  a_no_window_start_asleep :
  assert property (@(posedge i_clk) !(i_rst_n && i_state == ACQ_SLEEP && i_win_start));

  a_no_window_asleep :
  assert property (@(posedge i_clk) !(i_rst_n && i_asleep && i_win_valid));

  a_verify_with_input :
  assert property (@(posedge i_clk) !(i_rst_n && i_verify_start && (i_coasting || i_coast_start)));

  a_gap_after_skip :
  assert property (@(posedge i_clk) !(i_rst_n && index_skipped));
`else
  a_env_report :
  assert property (@(posedge i_clk) !report_stray)
  else $error("erd_acq_sleep_props: lock report without a data window");

  a_env_tick :
  assert property (@(posedge i_clk) !tick_late)
  else $error("erd_acq_sleep_props: no tick for %0d clocks without a dropout", TICK_GAP);

  a_env_drain :
  assert property (@(posedge i_clk) !drain_late && !drain_stray)
  else $error("erd_acq_sleep_props: drain late or ended without a start");

  a_env_power :
  assert property (@(posedge i_clk) !down_late && !ready_late)
  else $error("erd_acq_sleep_props: power acknowledge later than %0d clocks", PWR_MAX);

  a_env_idle :
  assert property (@(posedge i_clk) !idle_late)
  else $error("erd_acq_sleep_props: FFT not idle %0d clocks after the abort", IDLE_MAX);

  a_warm_sleep_no_flush :
  assert property (@(posedge i_clk) !warm_flush)
  else $error("erd_acq_sleep_props: held symbols flushed in a warm sleep");

  a_warm_sleep_drained :
  assert property (@(posedge i_clk) !warm_undrained)
  else $error("erd_acq_sleep_props: warm sleep powered down without a drain");

  a_sleep_takes_dropout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) warm_request_r |-> !i_ev_dropout)
  else $error("erd_acq_sleep_props: tracking dropout under a warm sleep request");

  a_restart_drain_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart_kept_r |-> !i_flush)
  else $error("erd_acq_sleep_props: held symbols of a restart drain flushed");

  a_sleep_woken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(waking_r) < WAKE_MAX)
  else $error("erd_acq_sleep_props: wake under a sleep request longer than %0d clocks", WAKE_MAX);

  a_sleep_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(taking_r) < TAKE_MAX)
  else $error("erd_acq_sleep_props: sleep not taken within %0d clocks", TAKE_MAX);

  a_sleep_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(settling_r) < SETTLE_MAX)
  else $error("erd_acq_sleep_props: not asleep %0d clocks after the sleep was taken", SETTLE_MAX);

  a_sleep_forward :
  assert property (@(posedge i_clk) !leg_back)
  else $error("erd_acq_sleep_props: held sleep request went back a leg");

  a_sleep_completes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sleep_clocks_r == BOUND_W'(BOUND) |-> i_asleep)
  else $error("erd_acq_sleep_props: not asleep %0d clocks after the sleep request", BOUND);

  a_no_window_start_asleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_state == ACQ_SLEEP |-> !i_win_start)
  else $error("erd_acq_sleep_props: window opened in the sleep state");

  a_no_window_asleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_asleep |-> !i_win_valid)
  else $error("erd_acq_sleep_props: window sample while asleep");

  a_verify_with_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_verify_start |-> !i_coasting && !i_coast_start)
  else $error("erd_acq_sleep_props: warm verify started while the timer coasts");

  a_gap_after_skip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_win_start && index_seen_r
      && i_win_index[INDEX_BITS-1:0] != index_last_r + 1'b1 |-> i_win_gap)
  else
    $error(
        "erd_acq_sleep_props: window index %0d after %0d without the gap flag",
        i_win_index,
        index_last_r
    );
`endif

endmodule
