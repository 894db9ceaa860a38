// Synchronizer. The symbol timer counts 1x samples modulo the symbol period
// and coasts through gaps, the sequencer runs cold acquisition, tracking and
// warm starts, and the window unit cuts one FFT window per planned symbol
// with its tag. The correlator serves cold acquisition, blind detection, the
// tracking monitor and warm verify. Frequency changes, slips and the symbol
// plan act only at symbol boundaries, so no window sees a change inside it.
// Scan contexts park the branch's state while it acquires another channel.
module erd_acq
  import erd_pkg::*;
  import erd_acq_pkg::*;
#(
    parameter int unsigned NMAX = 8192
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_enable,
    input  logic                        i_pwr_ready,
    // Front-end sample taken, for the dropout watch
    input  logic                        i_in_valid,
    // Elementary-rate samples
    input  logic                        i_valid,
    input  cplx_t                       i_data,
    // Configuration
    input  cfg_bank_t   [          1:0] i_bank,
    input  cfg_sel_t                    i_sel,
    input  logic                        i_restart,
    output logic                        o_boundary,
    output logic                        o_timing_valid,
    // FFT windows
    output logic                        o_win_valid,
    output logic                        o_win_first,
    output cplx_t                       o_win_data,
    output sym_tag_t                    o_win_tag,
    input  logic                        i_fft_overrun,
    input  logic                        i_fft_idle,
    output logic                        o_flush,
    output logic                        o_capture_abort,
    // Resampler control
    output logic signed [  PHASE_W-1:0] o_freq_acq,
    output logic                        o_slip_valid,
    output logic signed [          3:0] o_slip_count,
    input  logic                        i_slip_busy,
    // Window drift from the tracking loops
    input  logic                        i_slip_req_valid,
    input  logic signed [   SLIP_W-1:0] i_slip_req_count,
    input  logic                        i_drift,
    // Sleep, drain and SRAM power
    input  logic                        i_sleep,
    input  logic                        i_pwr_off,
    output logic                        o_drain,
    input  logic                        i_drain_done,
    input  logic                        i_out_empty,
    output logic                        o_pwr_sleep,
    input  logic                        i_pwr_down,
    // Pilot results
    input  logic                        i_int_done,
    input  logic                        i_int_ok,
    input  logic signed [INT_OFS_W-1:0] i_int_offset,
    input  logic                        i_phase_done,
    input  logic        [          1:0] i_phase,
    input  logic                        i_lock_valid,
    input  logic        [         31:0] i_lock_corr,
    input  logic        [         31:0] i_lock_energy,
    // The lock test of a tracked symbol failed
    output logic                        o_lock_miss,
    // Tracking control
    output logic                        o_track_en,
    output logic                        o_est_clear,
    output logic                        o_loop_reset,
    // Scan contexts and the tuner
    input  logic                        i_scan_park,
    input  logic                        i_scan_restore,
    input  logic                        i_scan_slot,
    output logic                        o_scan_ready,
    output logic                        o_scan_busy,
    output logic        [          1:0] o_scan_valid,
    output logic                        o_scan_last_slot,
    output logic                        o_retune_req,
    input  logic                        i_retune_ack,
    // Tracking loop words and the output hold of the SCO pull-in, saved on a
    // park and loaded on a restore
    input  logic signed [  PHASE_W-1:0] i_freq_trk,
    input  trk_status_t                 i_trk_status,
    input  logic                        i_data_held,
    output logic                        o_ctx_load,
    output logic signed [  PHASE_W-1:0] o_ctx_freq,
    output logic signed [  RATIO_W-1:0] o_ctx_ratio,
    output logic                        o_ctx_gear,
    output logic                        o_ctx_sco_batch,
    output logic                        o_ctx_data_held,
    // A retune, a restart commit or a disable ends a kept SCO word. The retune
    // is taken at the tuner acknowledge of a park, after the slot has been saved
    output logic                        o_sco_forget,
    // Status
    output acq_status_t                 o_status,
    output event_t                      o_events
);

  localparam int unsigned POS_W = $clog2(NMAX + NMAX / 4);
  localparam int unsigned METRIC_W = 17 + $clog2(NMAX / 4);

  // Fields of the current bank, of which the synchronizer reads a few
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_bank_t current;
  /* verilator lint_on UNUSEDSIGNAL */

  assign current = i_bank[i_sel.bank];

  // Sequencer outputs
  acq_state_e state;
  logic launch;
  logic relaunch;
  logic run;
  logic setup;
  logic timing_valid;
  logic lock;
  logic track_en;
  logic win_plan;
  sym_kind_e kind;
  logic gap;
  logic [SYM_IDX_W-1:0] index;
  logic signed [3:0] shift;
  logic signed [PHASE_W-1:0] freq;
  logic signed [INT_OFS_W-1:0] int_offset;
  logic auto_mode;
  logic detected;
  logic detect_take;
  logic cfo_start_seq;
  logic measure;
  logic measure_restart;
  logic coast_start;
  logic resume;
  logic jump;
  logic watch;
  logic verify_start;
  logic verify_abort;
  logic sleep_start;
  logic sleep_warm;
  logic seq_est_clear;

  // Acquisition settings, held from launch to the next cold start
  mode_e mode_r;
  guard_e guard_r;
  logic [7:0] rho_r;
  logic [3:0] l_fine_r;
  logic [POS_W-1:0] fft_size;
  logic [POS_W-1:0] guard_size;
  logic [POS_W-1:0] period;
  logic [5:0] frac_shift;
  logic [5:0] int_shift;

  assign fft_size = POS_W'(fft_n(mode_r));
  assign guard_size = POS_W'(guard_len(mode_r, guard_r));
  assign period = fft_size + guard_size;
  assign frac_shift = 6'(PHASE_W - ANGLE_W - log2_n(mode_r));
  assign int_shift = 6'(PHASE_W - log2_n(mode_r));

  // Correlator outputs
  logic cpc_coarse_valid;
  logic cpc_fine_valid;
  logic [POS_W-1:0] cpc_fine_pos;
  logic cpc_cfo_valid;
  logic signed [ANGLE_W-1:0] cpc_cfo_angle;
  logic cpc_metric_valid;
  logic [POS_W-1:0] cpc_metric_pos;
  logic signed [METRIC_W-1:0] cpc_metric;
  logic cpc_detect_valid;
  mode_e cpc_detect_mode;
  guard_e cpc_detect_guard;
  logic cpc_theta_valid;
  logic round_valid;
  logic round_differs;

  // Scan context outputs
  logic scan_restored;
  logic restore_load;
  logic timer_load;
  mode_e load_mode;
  guard_e load_guard;
  logic [POS_W-1:0] load_theta;
  logic [POS_W-1:0] load_pos;
  logic [23:0] load_clocks8;

  // A cold start after a failed restore stays in the parked mode
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r   <= MODE_2K;
      guard_r  <= GUARD_1_32;
      rho_r    <= '0;
      l_fine_r <= '0;
    end else if (launch) begin
      mode_r   <= scan_restored ? load_mode : fit_mode(current.mode, NMAX);
      guard_r  <= scan_restored ? load_guard : current.guard;
      rho_r    <= current.rho;
      l_fine_r <= current.l_fine;
    end else if (restore_load) begin
      mode_r  <= load_mode;
      guard_r <= load_guard;
    end else if (detect_take) begin
      mode_r  <= fit_mode(cpc_detect_mode, NMAX);
      guard_r <= cpc_detect_guard;
    end
  end

  // Symbol timer
  logic sample;
  logic [POS_W-1:0] pos;
  logic at_boundary;
  logic coasting;
  logic coast_end;
  logic behind;
  logic rate_valid;
  logic dropout;
  logic sleep_watch;
  logic sleep_dropout;
  logic scan_watch;
  logic scan_dropout;
  logic [POS_W-1:0] theta_r;
  logic [POS_W-1:0] jump_pos;
  logic jump_back;
  logic [23:0] clocks8;

  erd_acq_timer #(
      .NMAX(NMAX)
  ) u_timer (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_run            (run),
      .i_rebase         (relaunch),
      .i_mode           (mode_r),
      .i_guard          (guard_r),
      .i_period         (period),
      .i_theta          (theta_r),
      .i_timing_valid   (timing_valid),
      .i_valid          (i_valid),
      .i_in_valid       (i_in_valid),
      .i_measure        (measure),
      .i_measure_restart(measure_restart),
      .i_coast_start    (coast_start),
      .i_resume         (resume),
      .i_jump           (jump),
      .i_jump_pos       (jump_pos),
      .i_jump_back      (jump_back),
      .i_watch          (watch || sleep_watch || scan_watch),
      .i_load           (timer_load),
      .i_load_pos       (load_pos),
      .i_load_clocks8   (load_clocks8),
      .o_sample         (sample),
      .o_pos            (pos),
      .o_boundary       (at_boundary),
      .o_coasting       (coasting),
      .o_coast_end      (coast_end),
      .o_behind         (behind),
      .o_rate_valid     (rate_valid),
      .o_clocks8        (clocks8),
      .o_dropout        (dropout)
  );

  logic at_win_start;

  // The estimate is readable in TIMING_EST, so it is reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      theta_r <= '0;
    end else if (state == ACQ_FINE && cpc_fine_valid) begin
      theta_r <= cpc_fine_pos;
    end else if (restore_load) begin
      theta_r <= load_theta;
    end
  end

  // Correlator
  logic drained;
  logic asleep;
  logic woken;
  logic verifying;
  logic cfo_start_verify;

  assign verifying = state == ACQ_VERIFY;

  // Every break that aborts a verify also drops the correlator's frequency
  // estimate, which would otherwise stay open across a sleep, park or dropout
  // and close over relabelled samples after it
  erd_acq_corr #(
      .NMAX(NMAX)
  ) u_corr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_run          (run),
      .i_timing_valid (timing_valid),
      .i_verifying    (verifying),
      .i_sleep_start  (sleep_start),
      .i_pwr_off      (i_pwr_off),
      .i_woken        (woken),
      .i_restore_load (restore_load),
      .i_mode         (mode_r),
      .i_guard        (guard_r),
      .i_rho          (rho_r),
      .i_l_fine       (l_fine_r),
      .i_l_det        (current.l_det),
      .i_auto         (auto_mode),
      .i_sample       (sample),
      .i_data         (i_data),
      .i_pos          (pos),
      .i_theta        (theta_r),
      .i_cfo_start    (cfo_start_seq || cfo_start_verify),
      .i_cfo_abort    (verify_abort),
      .o_coarse_valid (cpc_coarse_valid),
      .o_fine_valid   (cpc_fine_valid),
      .o_fine_pos     (cpc_fine_pos),
      .o_theta_valid  (cpc_theta_valid),
      .o_cfo_valid    (cpc_cfo_valid),
      .o_cfo_angle    (cpc_cfo_angle),
      .o_detect_valid (cpc_detect_valid),
      .o_detect_mode  (cpc_detect_mode),
      .o_detect_guard (cpc_detect_guard),
      .o_round_valid  (round_valid),
      .o_round_differs(round_differs),
      .o_metric_valid (cpc_metric_valid),
      .o_metric_pos   (cpc_metric_pos),
      .o_metric       (cpc_metric)
  );

  // Warm verify
  logic verify_done;
  logic verify_pass;

  erd_acq_verify #(
      .NMAX(NMAX)
  ) u_verify (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_run         (run),
      .i_start       (verify_start),
      .i_abort       (verify_abort),
      .i_sample      (sample),
      .i_boundary    (at_boundary),
      .i_period      (period),
      .i_theta       (theta_r),
      .i_guard_size  (guard_size),
      .i_metric_valid(cpc_metric_valid),
      .i_metric_pos  (cpc_metric_pos),
      .i_metric      (cpc_metric),
      .o_cfo_start   (cfo_start_verify),
      .i_cfo_ready   (cpc_theta_valid),
      .i_cfo_valid   (cpc_cfo_valid),
      .o_done        (verify_done),
      .o_pass        (verify_pass),
      .o_jump_pos    (jump_pos),
      .o_jump_back   (jump_back)
  );

  // Sleep and wake

  logic sleep_drain;

  logic drain_start;
  logic drain_abort;
  logic restart_drained;
  logic restart_drain;

  erd_acq_sleep u_sleep (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (sleep_start),
      .i_warm           (sleep_warm),
      .i_sleep          (i_sleep),
      .i_boundary       (at_boundary),
      .o_watch          (sleep_watch),
      .i_dropout        (dropout),
      .o_dropped        (sleep_dropout),
      .i_fft_idle       (i_fft_idle),
      .i_restart_start  (drain_start),
      .i_restart_abort  (drain_abort),
      .o_restart_drained(restart_drained),
      .o_drain          (sleep_drain),
      .i_drain_done     (i_drain_done),
      .o_pwr_sleep      (o_pwr_sleep),
      .i_pwr_down       (i_pwr_down),
      .i_pwr_ready      (i_pwr_ready),
      .o_drained        (drained),
      .o_asleep         (asleep),
      .o_woken          (woken)
  );

  // Scan contexts
  logic scan_drain;
  logic retune_timeout;
  logic park_start;
  logic park_drained;
  logic park_stopped;
  logic parking;
  logic tuner_wait;
  logic sleep_over_tuner;
  logic scan_cold;
  logic restore_start;
  logic tracking_steady;
  logic signed [PHASE_W-1:0] load_freq_acq;
  logic [SYM_IDX_W-1:0] load_index;

  // A park needs 8 tracked periods after a cold start, since the rate saved
  // with the slot must come from the tracked channel. A restore brings its own.
  localparam int unsigned TRACKED_PERIODS = 8;

  logic [3:0] tracked_periods_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run && !restore_load) begin
      tracked_periods_r <= '0;
    end else if (restore_load) begin
      tracked_periods_r <= 4'(TRACKED_PERIODS);
    end else if (at_boundary && (state == ACQ_TRACK || state == ACQ_LOCKED)
                 && tracked_periods_r != 4'(TRACKED_PERIODS)) begin
      tracked_periods_r <= tracked_periods_r + 1'b1;
    end
  end

  // A sleep overtakes a park or restore waiting for the tuner, because the
  // tuner may never answer. The handshake then goes on by itself. A restore
  // whose acknowledge meets a disable loads nothing, as the sequencer then
  // goes idle and would leave the slot consumed.
  assign sleep_over_tuner = i_sleep && tuner_wait;

  assign tracking_steady = (state == ACQ_TRACK || state == ACQ_LOCKED) && rate_valid
      && tracked_periods_r == 4'(TRACKED_PERIODS) && i_enable && !i_sleep && !i_restart;

  // A park drain ends only once the output buffer is empty as well. We hold
  // the retune request until the drained symbols have left, so that no header
  // of the parked channel follows the request. A sink that takes nothing for
  // 2^17 clocks does not hold the park any longer, as in the sleep drain.
  localparam int unsigned OUT_WAIT_CLKS = 1 << 17;
  localparam int unsigned OUT_WAIT_W = $clog2(OUT_WAIT_CLKS + 1);

  logic park_draining_r;
  logic park_passes_done_r;
  logic park_coast_r;
  logic [OUT_WAIT_W-1:0] out_wait_r;
  logic park_drain_done;

  // The timer coasts from a dropout in the park wait or from the drain start.
  // The slot is saved only once the coast has paid the ticks owed since the
  // last sample, because the slot timer starts from the position saved with it.
  assign park_drain_done = (park_passes_done_r || (park_draining_r && i_drain_done))
      && (i_out_empty || out_wait_r == OUT_WAIT_W'(OUT_WAIT_CLKS))
      && (!park_coast_r || coasting && !behind);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || park_drain_done || park_stopped) begin
      park_draining_r    <= 1'b0;
      park_passes_done_r <= 1'b0;
      park_coast_r       <= 1'b0;
      out_wait_r         <= '0;
    end else begin
      if (scan_drain) begin
        park_draining_r <= 1'b1;
      end
      if (park_draining_r && i_drain_done) begin
        park_passes_done_r <= 1'b1;
      end
      if (scan_dropout || scan_drain) begin
        park_coast_r <= 1'b1;
      end
      if (park_passes_done_r) begin
        out_wait_r <= out_wait_r + 1'b1;
      end
    end
  end

  erd_acq_scan #(
      .NMAX(NMAX)
  ) u_scan (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_park             (i_scan_park),
      .i_restore          (i_scan_restore && state != ACQ_SLEEP && !i_sleep),
      .i_slot             (i_scan_slot),
      .i_stop             (!i_enable),
      .i_tracking         (tracking_steady),
      .i_parked           (state == ACQ_SCAN && !sleep_over_tuner && i_enable),
      .i_boundary         (at_boundary),
      .o_watch            (scan_watch),
      .i_dropout          (dropout),
      .o_dropped          (scan_dropout),
      .i_fft_idle         (i_fft_idle),
      .o_drain            (scan_drain),
      .i_drain_done       (park_drain_done),
      .o_retune_req       (o_retune_req),
      .i_retune_ack       (i_retune_ack),
      .i_freq_acq         (freq),
      .i_freq_trk         (i_freq_trk),
      .i_ratio_adj        (i_trk_status.ratio_adj),
      .i_gear             (i_trk_status.gear),
      .i_sco_batch        (i_trk_status.sco_batch),
      .i_data_held        (i_data_held),
      .i_mode             (mode_r),
      .i_guard            (guard_r),
      .i_theta            (theta_r),
      .i_pos              (pos),
      .i_clocks8          (clocks8),
      .i_index            (index),
      .o_park_start       (park_start),
      .o_park_drained     (park_drained),
      .o_park_stopped     (park_stopped),
      .o_parking          (parking),
      .o_scan_cold        (scan_cold),
      .o_restore_start    (restore_start),
      .o_restore_load     (restore_load),
      .o_timer_load       (timer_load),
      .o_tuner_wait       (tuner_wait),
      .o_load_freq_acq    (load_freq_acq),
      .o_load_freq_trk    (o_ctx_freq),
      .o_load_ratio_adj   (o_ctx_ratio),
      .o_load_gear        (o_ctx_gear),
      .o_load_sco_batch   (o_ctx_sco_batch),
      .o_load_data_held   (o_ctx_data_held),
      .o_load_mode        (load_mode),
      .o_load_guard       (load_guard),
      .o_load_theta       (load_theta),
      .o_load_pos         (load_pos),
      .o_load_clocks8     (load_clocks8),
      .o_load_index       (load_index),
      .o_restored         (scan_restored),
      .o_ready            (o_scan_ready),
      .o_busy             (o_scan_busy),
      .o_valid            (o_scan_valid),
      .o_last_slot        (o_scan_last_slot),
      .o_ev_retune_timeout(retune_timeout)
  );

  assign o_drain = sleep_drain || scan_drain;

  // The sequencer flushes nothing when it leaves a scan, because a park that
  // has drained leaves nothing in flight. A park that a disable ends before
  // its drain has, so we flush it here, in the clock the sequencer's own
  // flush would come.
  logic park_flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_flush_r <= 1'b0;
    end else begin
      park_flush_r <= park_stopped;
    end
  end

  // A held symbol has pilots of all four phases only once four data windows
  // have been captured whole since the estimator was cleared. A drain before
  // that flushes the held symbols instead, since none of them could be
  // estimated. We count at the last sample, because a window abandoned in the
  // sleep wait never reaches pass 1.
  localparam int unsigned PILOT_PHASES = 4;

  logic [2:0] data_windows_r;
  logic win_last;
  logic seq_flush;
  logic drain_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_est_clear || o_flush) begin
      data_windows_r <= '0;
    end else if (o_win_valid && win_last && o_win_tag.kind == KIND_DATA
                 && data_windows_r != 3'(PILOT_PHASES)) begin
      data_windows_r <= data_windows_r + 1'b1;
    end
  end

  assign drain_flush = o_drain && data_windows_r != 3'(PILOT_PHASES);
  assign o_flush = seq_flush || drain_flush || park_flush_r;
  assign o_est_clear = seq_est_clear || park_flush_r;

  // The dropout verdict of a warm sleep or park wait drops only the window
  // being captured, in the window unit and at the FFT input. We register it to
  // keep the idle count compare off the capture paths. A sample that comes
  // back in that clock is dropped by the abort as well.
  logic capture_abort_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_abort_r <= 1'b0;
    end else begin
      capture_abort_r <= sleep_dropout || scan_dropout;
    end
  end

  assign o_capture_abort = capture_abort_r;

  // The smoothed channel delay and the SCO batch pulses are not part of a context
  logic unused_delay;
  assign unused_delay = ^{i_trk_status.delay, i_trk_status.sco_steady, i_trk_status.sco_update,
      i_trk_status.sco_reject};
  assign o_ctx_load = restore_load;
  assign o_sco_forget = i_restart || !i_enable || scan_cold;

  // Frequency steps: -angle/2**16 carriers from the correlator, and the
  // integer offset from the pilot search, both scaled by 2**32/N
  logic signed [PHASE_W-1:0] frac_step;
  logic signed [PHASE_W-1:0] int_step;

  assign frac_step = -(PHASE_W'(cpc_cfo_angle) <<< frac_shift);
  assign int_step  = PHASE_W'(i_int_offset) <<< int_shift;

  // Sequencer
  event_t seq_events;

  erd_acq_seq u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (i_enable),
      .i_sleep          (i_sleep),
      .i_restart        (i_restart),
      .i_fft_overrun    (i_fft_overrun),
      .i_auto_mode      (current.auto_mode && !scan_restored),
      .i_mode           (mode_r),
      .i_guard          (guard_r),
      .i_mon_periods    (current.mon_periods),
      .i_n_loss         (current.n_loss),
      .i_lock_frac      (current.lock_frac),
      .i_boundary       (at_boundary),
      .i_win_start      (at_win_start),
      .i_in_valid       (i_in_valid),
      .i_rate_valid     (rate_valid),
      .i_coasting       (coasting),
      .i_coast_end      (coast_end),
      .i_dropout        (dropout && !sleep_watch && !scan_watch),
      .o_measure        (measure),
      .o_measure_restart(measure_restart),
      .o_coast_start    (coast_start),
      .o_resume         (resume),
      .o_jump           (jump),
      .o_watch          (watch),
      .i_coarse_valid   (cpc_coarse_valid),
      .i_fine_valid     (cpc_fine_valid),
      .i_cfo_valid      (cpc_cfo_valid),
      .i_frac_step      (frac_step),
      .i_detect_valid   (cpc_detect_valid),
      .i_round_valid    (round_valid),
      .i_round_differs  (round_differs),
      .o_detect_take    (detect_take),
      .o_cfo_start      (cfo_start_seq),
      .o_auto           (auto_mode),
      .o_detected       (detected),
      .i_int_done       (i_int_done),
      .i_int_ok         (i_int_ok),
      .i_int_offset     (i_int_offset),
      .i_int_step       (int_step),
      .i_phase_done     (i_phase_done),
      .i_phase          (i_phase),
      .i_lock_valid     (i_lock_valid),
      .i_lock_corr      (i_lock_corr),
      .i_lock_energy    (i_lock_energy),
      .o_lock_miss      (o_lock_miss),
      .i_verify_done    (verify_done),
      .i_verify_pass    (verify_pass),
      .o_verify_start   (verify_start),
      .o_verify_abort   (verify_abort),
      .i_drain          (o_drain),
      .i_drained        (drained),
      .i_sleep_dropout  (sleep_dropout),
      .i_woken          (woken),
      .o_sleep_start    (sleep_start),
      .o_sleep_warm     (sleep_warm),
      .i_restart_drained(restart_drained),
      .o_drain_start    (drain_start),
      .o_drain_abort    (drain_abort),
      .o_restart_drain  (restart_drain),
      .i_park_start     (park_start),
      .i_park_drained   (park_drained),
      .i_scan_dropout   (scan_dropout),
      .i_sleep_over_tuner(sleep_over_tuner),
      .i_scan_cold      (scan_cold),
      .i_restore_start  (restore_start),
      .i_restore_load   (restore_load),
      .i_load_freq      (load_freq_acq),
      .i_load_index     (load_index),
      .i_park_slot      (o_scan_last_slot),
      .i_restore_slot   (i_scan_slot),
      .i_slip_req_valid (i_slip_req_valid),
      .i_slip_req_count (i_slip_req_count),
      .i_slip_busy      (i_slip_busy),
      .i_drift          (i_drift),
      .o_slip_valid     (o_slip_valid),
      .o_slip_count     (o_slip_count),
      .o_state          (state),
      .o_launch         (launch),
      .o_relaunch       (relaunch),
      .o_run            (run),
      .o_setup          (setup),
      .o_timing_valid   (timing_valid),
      .o_lock           (lock),
      .o_track_en       (track_en),
      .o_est_clear      (seq_est_clear),
      .o_loop_reset     (o_loop_reset),
      .o_flush          (seq_flush),
      .o_win_plan       (win_plan),
      .o_kind           (kind),
      .o_gap            (gap),
      .o_index          (index),
      .o_shift          (shift),
      .o_freq           (freq),
      .o_int_offset     (int_offset),
      .o_events         (seq_events)
  );

  // Window and tag
  logic boundary_r;

  erd_acq_win #(
      .NMAX(NMAX)
  ) u_win (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run       (run),
      .i_abort     (o_flush || capture_abort_r),
      .i_valid     (sample),
      .i_data      (i_data),
      .i_setup     (setup),
      .i_plan      (win_plan && timing_valid),
      .i_pos       (pos),
      .i_theta     (theta_r),
      .i_guard_size(guard_size),
      .i_period    (period),
      .o_start     (at_win_start),
      .i_fft_size  (fft_size),
      .i_boundary  (at_boundary),
      .o_boundary  (boundary_r),
      .i_sel       (i_sel),
      .i_mode      (mode_r),
      .i_guard     (guard_r),
      .i_index     (index),
      .i_kind      (kind),
      .i_gap       (gap),
      .i_shift     (shift),
      .o_win_valid (o_win_valid),
      .o_win_first (o_win_first),
      .o_win_last  (win_last),
      .o_win_data  (o_win_data),
      .o_win_tag   (o_win_tag)
  );

  assign o_boundary = boundary_r && timing_valid;
  assign o_timing_valid = timing_valid;
  assign o_freq_acq = freq;
  assign o_track_en = track_en;

  always_comb begin
    o_events = seq_events;
    o_events.retune_timeout = retune_timeout;
  end

  always_comb begin
    o_status = '0;
    o_status.state = state;
    o_status.lock = lock;
    o_status.timing_valid = timing_valid;
    o_status.timing = (BIN_W + 1)'(theta_r);
    o_status.freq = freq;
    o_status.int_offset = int_offset;
    o_status.mode = mode_r;
    o_status.guard = guard_r;
    o_status.detected = detected;
    o_status.asleep = asleep;
  end

`ifndef SYNTHESIS
  // Checker state
  logic window_seen_r;
  logic index_seen_r;
  logic [SYM_IDX_W-1:0] index_last_r;
  logic slip_fresh_r;
  logic slip_flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_flush) begin
      window_seen_r <= 1'b0;
    end else begin
      if (o_boundary) begin
        window_seen_r <= 1'b0;
      end
      if (o_win_first) begin
        window_seen_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_seen_r <= 1'b0;
    end else if (o_win_first) begin
      index_seen_r <= 1'b1;
      index_last_r <= o_win_tag.index;
    end
  end

  // A slip is in flight from its command until the resampler is idle again
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slip_fresh_r  <= 1'b0;
      slip_flight_r <= 1'b0;
    end else begin
      slip_fresh_r <= o_slip_valid;
      if (o_slip_valid) begin
        slip_flight_r <= 1'b1;
      end else if (!slip_fresh_r && !i_slip_busy) begin
        slip_flight_r <= 1'b0;
      end
    end
  end

  // Boundaries since the B window of an integer search opened
  logic [1:0] int_boundaries_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_boundaries_r <= 2'd3;
    end else if (o_win_first && o_win_tag.kind == KIND_INT_B) begin
      int_boundaries_r <= '0;
    end else if (at_boundary && int_boundaries_r != 2'd3) begin
      int_boundaries_r <= int_boundaries_r + 1'b1;
    end
  end

  a_one_window_per_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_first |-> !window_seen_r)
  else $error("erd_acq: two windows in one symbol period");

  a_index_increasing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_win_first && index_seen_r |-> o_win_tag.index - index_last_r inside {[1 : (1 << (SYM_IDX_W - 1)) - 1]})
  else $error("erd_acq: tag index %0d after %0d", o_win_tag.index, index_last_r);

  a_gap_after_break :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_win_first && index_seen_r && o_win_tag.index != index_last_r + 1'b1 |-> o_win_tag.gap)
  else $error("erd_acq: index skips without the gap flag");

  a_freq_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      o_freq_acq
  ) |-> o_boundary || !o_timing_valid || !$past(
      o_timing_valid
  ))
  else $error("erd_acq: frequency changed away from a boundary");

  a_window_with_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_valid |-> o_timing_valid)
  else $error("erd_acq: window without valid timing");

  a_one_slip_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slip_valid |-> !slip_flight_r && !i_slip_busy)
  else $error("erd_acq: slip while another is in flight");

  a_slip_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slip_valid |-> o_boundary && o_track_en)
  else $error("erd_acq: slip away from a tracking boundary");

  a_no_window_start_asleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_first |-> state != ACQ_SLEEP && !coasting)
  else $error("erd_acq: window opened in sleep or while coasting");

  a_no_window_asleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_valid |-> !asleep && !coasting)
  else $error("erd_acq: window sample while asleep or coasting");

  a_one_watch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(watch && sleep_watch) && !(watch && scan_watch) && !(sleep_watch && scan_watch))
  else $error("erd_acq: dropout watched by more than one of the sequencer, the sleep wait and the park wait");

  a_sleep_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sleep_drain && !restart_drain || o_pwr_sleep) |-> state == ACQ_SLEEP)
  else $error("erd_acq: drain or power request outside sleep");

  a_no_window_in_restart_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      restart_drain |-> !at_win_start && !win_plan && state == ACQ_DETECT)
  else $error("erd_acq: window planned while the old epoch drains");

  a_park_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scan_drain |-> state == ACQ_SCAN)
  else $error("erd_acq: park drain outside a scan");

  // A cold start that left a park waiting would drain into the next channel
  a_park_while_scanning :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) parking |-> state == ACQ_SCAN)
  else $error("erd_acq: park still waiting after the sequencer left the scan");

  a_park_at_measured_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      park_start |-> rate_valid && (state == ACQ_TRACK || state == ACQ_LOCKED))
  else $error("erd_acq: park started without tracking at a measured rate");

  // A later answer would put the INT_FAIL retries four boundaries apart
  a_int_answer_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_int_done && state == ACQ_INT |-> int_boundaries_r < 2'd2)
  else $error("erd_acq: integer answer %0d boundaries after its B window opened", int_boundaries_r);

  a_verify_single_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cfo_start_verify |-> verifying)
  else $error("erd_acq: verify estimate outside warm verify");
`endif

endmodule
