// Synchronizer sequencer. It runs cold acquisition (blind detection when the
// bank asks for it, timing, fractional, integer and again fractional
// frequency, with the scattered-pilot phase in between), plans one window per
// symbol while tracking and judges lock from the pilot correlation. Gaps in
// tracking (drift past the guard, a dropout, sleep) keep timing and the loop
// words and end in a warm verify; a second failed verify falls back to cold
// acquisition. A parked scan context is restored like a warm start once the
// tuner is back. Frequency steps, slips and the symbol plan act only at
// boundaries.
module erd_acq_seq
  import erd_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_enable,
    input  logic                        i_sleep,
    input  logic                        i_restart,
    input  logic                        i_fft_overrun,
    // Bank fields
    input  logic                        i_auto_mode,
    input  logic        [          3:0] i_mon_periods,
    input  logic        [          3:0] i_n_loss,
    // Symbol timer
    input  logic                        i_boundary,
    input  logic                        i_win_start,
    input  logic                        i_in_valid,
    input  logic                        i_rate_valid,
    input  logic                        i_coasting,
    input  logic                        i_coast_end,
    input  logic                        i_dropout,
    output logic                        o_measure,
    output logic                        o_measure_restart,
    output logic                        o_coast_start,
    output logic                        o_resume,
    output logic                        o_jump,
    output logic                        o_watch,
    // Correlator
    input  logic                        i_coarse_valid,
    input  logic                        i_fine_valid,
    input  logic                        i_cfo_valid,
    input  logic signed [  PHASE_W-1:0] i_frac_step,
    input  logic                        i_detect_valid,
    input  logic                        i_round_valid,
    input  logic                        i_round_differs,
    output logic                        o_detect_take,
    output logic                        o_cfo_start,
    output logic                        o_auto,
    output logic                        o_detected,
    // Pilot answers
    input  logic                        i_int_done,
    input  logic                        i_int_ok,
    input  logic signed [INT_OFS_W-1:0] i_int_offset,
    input  logic signed [  PHASE_W-1:0] i_int_step,
    input  logic                        i_phase_done,
    input  logic        [          1:0] i_phase,
    input  logic                        i_lock_eval,
    input  logic                        i_lock_pass,
    // Warm verify
    input  logic                        i_verify_done,
    input  logic                        i_verify_pass,
    output logic                        o_verify_start,
    output logic                        o_verify_abort,
    // Sleep
    input  logic                        i_drained,
    input  logic                        i_woken,
    output logic                        o_sleep_start,
    output logic                        o_sleep_warm,
    // Scan contexts
    input  logic                        i_park_start,
    input  logic                        i_park_drained,
    input  logic                        i_scan_cold,
    input  logic                        i_restore_start,
    input  logic                        i_restore_load,
    input  logic signed [  PHASE_W-1:0] i_load_freq,
    input  logic        [SYM_IDX_W-1:0] i_load_index,
    // Window drift
    input  logic                        i_slip_req_valid,
    input  logic signed [   SLIP_W-1:0] i_slip_req_count,
    input  logic                        i_slip_busy,
    input  logic                        i_drift,
    output logic                        o_slip_valid,
    output logic signed [          3:0] o_slip_count,
    // Control and plan
    output acq_state_e                  o_state,
    output logic                        o_launch,
    output logic                        o_run,
    output logic                        o_setup,
    output logic                        o_timing_valid,
    output logic                        o_lock,
    output logic                        o_track_en,
    output logic                        o_est_clear,
    output logic                        o_loop_reset,
    output logic                        o_flush,
    output logic                        o_win_plan,
    output sym_kind_e                   o_kind,
    output logic                        o_gap,
    output logic        [SYM_IDX_W-1:0] o_index,
    output logic signed [          3:0] o_shift,
    output logic signed [  PHASE_W-1:0] o_freq,
    output logic signed [INT_OFS_W-1:0] o_int_offset,
    // Events
    output logic                        o_ev_lock_acquired,
    output logic                        o_ev_lock_lost,
    output logic                        o_ev_int_fail,
    output logic                        o_ev_slip,
    output logic                        o_ev_drift,
    output logic                        o_ev_dropout,
    output logic                        o_ev_mode_change,
    output logic                        o_ev_warm_fail
);

  // Integer search tries before cold restart, and symbol periods to wait for
  // an answer from erd_plt before giving up on the step
  localparam int unsigned INT_TRIES = 4;
  localparam int unsigned ANSWER_SYMBOLS = 8;

  // STEP_WAIT of ACQ_VERIFY waits for the predicted boundary of a restore
  typedef enum logic [1:0] {
    STEP_A,
    STEP_B,
    STEP_WAIT
  } step_e;

  // Control state
  acq_state_e state_r;
  acq_state_e state_nxt;
  step_e step_r;
  step_e step_nxt;
  logic launch_r;
  logic launch_nxt;
  logic relaunch_r;
  logic relaunch_nxt;
  logic run_r;
  logic run_nxt;
  logic timing_valid_r;
  logic timing_valid_nxt;
  logic setup_r;
  logic setup_nxt;
  logic reload_r;
  logic lock_r;
  logic lock_nxt;
  logic track_en_r;
  logic track_en_nxt;
  logic gap_r;
  logic gap_nxt;
  logic auto_r;
  logic detected_r;
  logic detected_nxt;
  logic warm_check_r;
  logic warm_check_nxt;
  logic warm_failed_r;
  logic warm_failed_nxt;
  logic sleep_warm_r;
  logic sleep_warm_nxt;
  logic wake_cold_r;
  logic wake_cold_nxt;
  logic resume_r;
  logic resume_nxt;
  logic signed [PHASE_W-1:0] freq_r;
  logic signed [PHASE_W-1:0] freq_nxt;
  logic signed [PHASE_W-1:0] freq_delta_r;
  logic signed [PHASE_W-1:0] freq_delta_nxt;
  logic freq_pending_r;
  logic freq_pending_nxt;
  logic int_ok_r;
  logic int_ok_nxt;
  logic int_retry_r;
  logic int_retry_nxt;
  logic [1:0] int_fails_r;
  logic [1:0] int_fails_nxt;
  logic signed [INT_OFS_W-1:0] int_offset_r;
  logic signed [INT_OFS_W-1:0] int_offset_nxt;
  logic [2:0] wait_count_r;
  logic [2:0] wait_count_nxt;
  logic [SYM_IDX_W-1:0] index_r;
  logic [SYM_IDX_W-1:0] index_nxt;
  logic [1:0] index_shift_r;
  logic [1:0] index_shift_nxt;
  logic [1:0] phase_a_index_r;
  logic win_plan_r;
  logic win_plan_nxt;
  sym_kind_e kind_r;
  sym_kind_e kind_nxt;
  logic signed [3:0] shift_r;
  logic signed [3:0] shift_nxt;

  // Pulses
  logic flush_nxt;
  logic est_clear_nxt;
  logic cfo_start_nxt;
  logic verify_start_nxt;
  logic verify_abort_nxt;
  logic coast_start_nxt;
  logic measure_restart_nxt;
  logic sleep_start_nxt;
  logic ev_lock_acquired_nxt;
  logic ev_lock_lost_nxt;
  logic ev_int_fail_nxt;
  logic ev_drift_nxt;
  logic ev_dropout_nxt;
  logic ev_mode_change_nxt;
  logic ev_warm_fail_nxt;

  // Conditions
  logic tracking;
  logic scanning;
  logic warm_ok;
  logic verify_wait;
  logic detect_take;
  logic tracking_start;
  logic cold;
  logic go_cold;
  logic warm_gap;
  logic verify_fail;
  logic sleep_enter;

  assign tracking = state_r == ACQ_TRACK || state_r == ACQ_LOCKED;
  assign scanning = state_r == ACQ_SCAN;
  assign warm_ok = i_rate_valid && (tracking || state_r == ACQ_VERIFY);
  assign verify_wait = state_r == ACQ_VERIFY && step_r == STEP_A;
  assign detect_take = state_r == ACQ_DETECT && auto_r && !detected_r && run_r && !relaunch_r
      && i_detect_valid;
  assign sleep_enter = i_sleep && !scanning && state_r != ACQ_SLEEP;

  // Slip handshake
  logic slip_issue;
  logic slip_cancel;
  logic slip_valid_r;
  logic ev_slip_r;

  assign slip_cancel = warm_gap || sleep_enter || go_cold || i_park_start || i_restore_start;

  erd_acq_slip u_slip (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_tracking (tracking),
      .i_boundary (i_boundary),
      .i_cancel   (slip_cancel),
      .i_req_valid(i_slip_req_valid),
      .i_req_count(i_slip_req_count),
      .i_busy     (i_slip_busy),
      .o_issue    (slip_issue),
      .o_count    (o_slip_count)
  );

  // Lock and monitor verdicts
  logic lock_gained;
  logic check_failed;
  logic lock_loss;
  logic mode_change;

  erd_acq_mon u_mon (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tracking     (tracking),
      .i_locked       (state_r == ACQ_LOCKED),
      .i_warm_check   (warm_check_r),
      .i_clear        (tracking_start || go_cold),
      .i_n_loss       (i_n_loss),
      .i_mon_periods  (i_mon_periods),
      .i_auto         (auto_r),
      .i_lock_eval    (i_lock_eval),
      .i_lock_pass    (i_lock_pass),
      .i_round_valid  (i_round_valid),
      .i_round_differs(i_round_differs),
      .o_lock_gained  (lock_gained),
      .o_check_failed (check_failed),
      .o_lock_lost    (lock_loss),
      .o_mode_change  (mode_change)
  );

  always_comb begin
    state_nxt = state_r;
    step_nxt = step_r;
    launch_nxt = 1'b0;
    relaunch_nxt = 1'b0;
    run_nxt = run_r;
    timing_valid_nxt = timing_valid_r;
    setup_nxt = 1'b0;
    lock_nxt = lock_r;
    track_en_nxt = track_en_r;
    gap_nxt = gap_r;
    detected_nxt = detected_r;
    warm_check_nxt = warm_check_r;
    warm_failed_nxt = warm_failed_r;
    sleep_warm_nxt = sleep_warm_r;
    wake_cold_nxt = wake_cold_r;
    resume_nxt = resume_r;
    freq_nxt = freq_r;
    freq_delta_nxt = freq_delta_r;
    freq_pending_nxt = freq_pending_r;
    int_ok_nxt = int_ok_r;
    int_retry_nxt = int_retry_r;
    int_fails_nxt = int_fails_r;
    int_offset_nxt = int_offset_r;
    wait_count_nxt = wait_count_r;
    index_nxt = index_r;
    index_shift_nxt = index_shift_r;
    win_plan_nxt = win_plan_r;
    kind_nxt = kind_r;
    shift_nxt = shift_r;
    flush_nxt = 1'b0;
    est_clear_nxt = 1'b0;
    cfo_start_nxt = 1'b0;
    verify_start_nxt = 1'b0;
    verify_abort_nxt = 1'b0;
    coast_start_nxt = 1'b0;
    measure_restart_nxt = 1'b0;
    sleep_start_nxt = 1'b0;
    ev_lock_acquired_nxt = 1'b0;
    ev_lock_lost_nxt = 1'b0;
    ev_int_fail_nxt = 1'b0;
    ev_drift_nxt = 1'b0;
    ev_dropout_nxt = 1'b0;
    ev_mode_change_nxt = 1'b0;
    ev_warm_fail_nxt = 1'b0;
    tracking_start = 1'b0;
    cold = 1'b0;
    go_cold = 1'b0;
    warm_gap = 1'b0;
    verify_fail = 1'b0;

    if (i_win_start) begin
      win_plan_nxt = 1'b0;
      shift_nxt = '0;
      if (kind_r == KIND_DATA) begin
        gap_nxt = 1'b0;
      end
    end

    // Blind detection: the winner restarts the correlator in its own mode
    if (detect_take) begin
      detected_nxt = 1'b1;
      run_nxt = 1'b0;
      relaunch_nxt = 1'b1;
    end

    // Timing found: boundaries start, then the first fractional estimate
    if (state_r == ACQ_FINE && i_fine_valid) begin
      state_nxt = ACQ_FRAC;
      setup_nxt = 1'b1;
    end
    if (setup_r) begin
      timing_valid_nxt = 1'b1;
      cfo_start_nxt = 1'b1;
    end

    // Symbol plan at the boundary
    if (i_boundary) begin
      index_nxt = index_r + 1'b1 + SYM_IDX_W'(index_shift_r);
      index_shift_nxt = '0;
      win_plan_nxt = 1'b0;
      case (state_r)
        ACQ_FRAC: begin
          if (freq_pending_r) begin
            state_nxt = ACQ_INT;
            step_nxt = STEP_A;
            win_plan_nxt = 1'b1;
            kind_nxt = KIND_INT_A;
          end
        end
        ACQ_INT: begin
          case (step_r)
            STEP_A: begin
              step_nxt = STEP_B;
              win_plan_nxt = 1'b1;
              kind_nxt = KIND_INT_B;
              wait_count_nxt = '0;
            end
            STEP_B: step_nxt = STEP_WAIT;
            default: begin
              if (int_ok_r) begin
                state_nxt = ACQ_PHASE;
                step_nxt = STEP_A;
                win_plan_nxt = 1'b1;
                kind_nxt = KIND_PHASE_A;
                int_ok_nxt = 1'b0;
              end else if (int_retry_r) begin
                step_nxt = STEP_A;
                win_plan_nxt = 1'b1;
                kind_nxt = KIND_INT_A;
                int_retry_nxt = 1'b0;
              end else begin
                wait_count_nxt = wait_count_r + 1'b1;
                cold = wait_count_r == 3'(ANSWER_SYMBOLS - 1);
              end
            end
          endcase
        end
        ACQ_PHASE: begin
          case (step_r)
            STEP_A: begin
              step_nxt = STEP_B;
              win_plan_nxt = 1'b1;
              kind_nxt = KIND_PHASE_B;
              wait_count_nxt = '0;
            end
            STEP_B: step_nxt = STEP_WAIT;
            default: begin
              wait_count_nxt = wait_count_r + 1'b1;
              cold = wait_count_r == 3'(ANSWER_SYMBOLS - 1);
            end
          endcase
        end
        ACQ_FRAC2: begin
          if (freq_pending_r) begin
            state_nxt = ACQ_TRACK;
            win_plan_nxt = 1'b1;
            kind_nxt = KIND_DATA;
            track_en_nxt = 1'b1;
            est_clear_nxt = 1'b1;
            tracking_start = 1'b1;
          end
        end
        ACQ_TRACK, ACQ_LOCKED: begin
          win_plan_nxt = 1'b1;
          kind_nxt = KIND_DATA;
          if (slip_issue) begin
            shift_nxt = o_slip_count;
            measure_restart_nxt = 1'b1;
          end
        end
        ACQ_VERIFY: begin
          if (step_r == STEP_WAIT) begin
            step_nxt = STEP_B;
            verify_start_nxt = 1'b1;
          end
          if (step_r == STEP_B && i_verify_done) begin
            if (i_verify_pass) begin
              state_nxt = ACQ_TRACK;
              win_plan_nxt = 1'b1;
              kind_nxt = KIND_DATA;
              track_en_nxt = 1'b1;
              est_clear_nxt = 1'b1;
              warm_check_nxt = 1'b1;
              tracking_start = 1'b1;
              measure_restart_nxt = 1'b1;
            end else begin
              verify_fail = 1'b1;
            end
          end
        end
        default: ;
      endcase
      if (freq_pending_r && (state_r == ACQ_FRAC || state_r == ACQ_FRAC2
                             || (state_r == ACQ_INT && step_r == STEP_WAIT && int_ok_r)
                             || (state_r == ACQ_VERIFY && step_r == STEP_B && i_verify_done
                                 && i_verify_pass))) begin
        freq_nxt = freq_r + freq_delta_r;
        freq_pending_nxt = 1'b0;
      end
    end

    // Answers, acted on at the next boundary
    if ((state_r == ACQ_FRAC || state_r == ACQ_FRAC2 || state_r == ACQ_VERIFY) && i_cfo_valid) begin
      freq_delta_nxt   = i_frac_step;
      freq_pending_nxt = 1'b1;
    end
    if (state_r == ACQ_INT && step_r != STEP_A && i_int_done && !int_ok_r && !int_retry_r) begin
      if (i_int_ok) begin
        int_ok_nxt = 1'b1;
        int_offset_nxt = i_int_offset;
        freq_delta_nxt = i_int_step;
        freq_pending_nxt = 1'b1;
      end else begin
        ev_int_fail_nxt = 1'b1;
        int_fails_nxt   = int_fails_r + 1'b1;
        if (int_fails_r == 2'(INT_TRIES - 1)) begin
          cold = 1'b1;
        end else begin
          int_retry_nxt = 1'b1;
        end
      end
    end
    if (state_r == ACQ_PHASE && step_r != STEP_A && i_phase_done) begin
      index_shift_nxt = i_phase - phase_a_index_r;
      state_nxt = ACQ_FRAC2;
      cfo_start_nxt = 1'b1;
    end

    // Lock, loss of lock, the pilot check of a warm start, and the monitor
    if (lock_gained) begin
      state_nxt = ACQ_LOCKED;
      lock_nxt = 1'b1;
      ev_lock_acquired_nxt = 1'b1;
      warm_check_nxt = 1'b0;
      warm_failed_nxt = 1'b0;
    end
    if (check_failed) begin
      verify_fail = 1'b1;
      warm_gap = 1'b1;
    end
    if (lock_loss) begin
      cold = 1'b1;
      ev_lock_lost_nxt = state_r == ACQ_LOCKED;
    end
    if (mode_change) begin
      ev_mode_change_nxt = 1'b1;
      cold = 1'b1;
    end

    // Drift past the guard
    if (i_drift && tracking) begin
      ev_drift_nxt = 1'b1;
      warm_gap = 1'b1;
      state_nxt = ACQ_VERIFY;
      step_nxt = STEP_B;
      verify_start_nxt = 1'b1;
      warm_failed_nxt = 1'b0;
    end

    // Dropout, and the input coming back
    if (i_dropout) begin
      ev_dropout_nxt = 1'b1;
      if (warm_ok) begin
        warm_gap = 1'b1;
        state_nxt = ACQ_VERIFY;
        step_nxt = STEP_A;
        coast_start_nxt = 1'b1;
        verify_abort_nxt = 1'b1;
        resume_nxt = 1'b0;
        if (tracking) begin
          warm_failed_nxt = 1'b0;
        end
      end else begin
        cold = 1'b1;
      end
    end
    if (verify_wait && i_in_valid && !i_coast_end) begin
      resume_nxt = 1'b1;
    end
    if (verify_wait && i_coast_end) begin
      step_nxt = STEP_B;
      verify_start_nxt = 1'b1;
      resume_nxt = 1'b0;
    end

    // A failed verify retries once, the second falls back to cold
    if (verify_fail) begin
      if (warm_failed_r) begin
        ev_warm_fail_nxt = 1'b1;
        cold = 1'b1;
      end else begin
        warm_failed_nxt = 1'b1;
        state_nxt = ACQ_VERIFY;
        step_nxt = STEP_B;
        verify_start_nxt = 1'b1;
      end
    end

    // Symbols in flight are dropped, timing and the loop words stay
    if (warm_gap) begin
      flush_nxt = 1'b1;
      est_clear_nxt = 1'b1;
      gap_nxt = 1'b1;
      lock_nxt = 1'b0;
      track_en_nxt = 1'b0;
      warm_check_nxt = 1'b0;
      win_plan_nxt = 1'b0;
      shift_nxt = '0;
      freq_pending_nxt = 1'b0;
    end

    // Sequence breaks
    if (timing_valid_r && i_fft_overrun) begin
      cold = 1'b1;
    end
    if (i_restart) begin
      cold = 1'b1;
    end
    if (state_r == ACQ_IDLE) begin
      cold = i_enable;
    end

    // Scan, sleep, drain and wake
    if (scanning) begin
      state_nxt = ACQ_SCAN;
      step_nxt  = STEP_A;
      if (i_park_drained) begin
        track_en_nxt  = 1'b0;
        est_clear_nxt = 1'b1;
      end
      go_cold = !i_enable || i_scan_cold;
      if (i_restore_load && i_enable) begin
        state_nxt = ACQ_VERIFY;
        step_nxt = STEP_WAIT;
        run_nxt = 1'b1;
        timing_valid_nxt = 1'b1;
        freq_nxt = i_load_freq;
        index_nxt = i_load_index;
        index_shift_nxt = '0;
        warm_failed_nxt = 1'b0;
        gap_nxt = 1'b1;
      end
    end else if (state_r == ACQ_SLEEP) begin
      state_nxt = ACQ_SLEEP;
      if (cold || !i_enable) begin
        wake_cold_nxt = 1'b1;
      end
      if (i_drained) begin
        track_en_nxt = 1'b0;
        est_clear_nxt = 1'b1;
        coast_start_nxt = !i_coasting;
      end
      if (i_woken) begin
        if (sleep_warm_r && !wake_cold_r && !cold && i_enable) begin
          state_nxt  = ACQ_VERIFY;
          step_nxt   = STEP_A;
          resume_nxt = 1'b0;
        end else begin
          go_cold = 1'b1;
        end
      end
    end else if (i_sleep) begin
      state_nxt = ACQ_SLEEP;
      sleep_start_nxt = 1'b1;
      wake_cold_nxt = 1'b0;
      sleep_warm_nxt = warm_ok && !cold && i_enable;
      verify_abort_nxt = 1'b1;
      verify_start_nxt = 1'b0;
      lock_nxt = 1'b0;
      gap_nxt = 1'b1;
      warm_check_nxt = 1'b0;
      warm_failed_nxt = 1'b0;
      freq_pending_nxt = 1'b0;
      if (!(warm_ok && !cold && i_enable)) begin
        // Cold sleep: everything stops now
        flush_nxt = state_r != ACQ_IDLE;
        est_clear_nxt = state_r != ACQ_IDLE;
        run_nxt = 1'b0;
        timing_valid_nxt = 1'b0;
        setup_nxt = 1'b0;
        track_en_nxt = 1'b0;
        win_plan_nxt = 1'b0;
        cfo_start_nxt = 1'b0;
        coast_start_nxt = 1'b0;
      end
    end else if (i_park_start) begin
      // Park: the current window finishes, then the held symbols drain
      state_nxt = ACQ_SCAN;
      step_nxt = STEP_A;
      verify_abort_nxt = 1'b1;
      verify_start_nxt = 1'b0;
      lock_nxt = 1'b0;
      gap_nxt = 1'b1;
      warm_check_nxt = 1'b0;
      warm_failed_nxt = 1'b0;
      freq_pending_nxt = 1'b0;
    end else begin
      go_cold = !i_enable || cold;
    end

    // Restore: nothing runs until the tuner acknowledges, so the scanned
    // channel never reaches the output as the restored service
    if (i_restore_start) begin
      state_nxt = ACQ_SCAN;
      step_nxt = STEP_A;
      go_cold = 1'b0;
      flush_nxt = state_r != ACQ_IDLE;
      est_clear_nxt = state_r != ACQ_IDLE;
      run_nxt = 1'b0;
      relaunch_nxt = 1'b0;
      timing_valid_nxt = 1'b0;
      setup_nxt = 1'b0;
      lock_nxt = 1'b0;
      track_en_nxt = 1'b0;
      gap_nxt = 1'b1;
      warm_check_nxt = 1'b0;
      warm_failed_nxt = 1'b0;
      win_plan_nxt = 1'b0;
      shift_nxt = '0;
      cfo_start_nxt = 1'b0;
      freq_pending_nxt = 1'b0;
      verify_start_nxt = 1'b0;
      verify_abort_nxt = 1'b1;
      coast_start_nxt = 1'b0;
      sleep_start_nxt = 1'b0;
    end

    // Launch a cold acquisition, or go idle
    if (go_cold) begin
      flush_nxt = state_r != ACQ_IDLE && state_r != ACQ_SLEEP && state_r != ACQ_SCAN;
      est_clear_nxt = flush_nxt;
      state_nxt = i_enable ? ACQ_DETECT : ACQ_IDLE;
      step_nxt = STEP_A;
      launch_nxt = i_enable;
      relaunch_nxt = 1'b0;
      run_nxt = 1'b0;
      timing_valid_nxt = 1'b0;
      setup_nxt = 1'b0;
      lock_nxt = 1'b0;
      track_en_nxt = 1'b0;
      gap_nxt = 1'b1;
      detected_nxt = 1'b0;
      warm_check_nxt = 1'b0;
      warm_failed_nxt = 1'b0;
      wake_cold_nxt = 1'b0;
      resume_nxt = 1'b0;
      cfo_start_nxt = 1'b0;
      freq_nxt = '0;
      freq_pending_nxt = 1'b0;
      int_ok_nxt = 1'b0;
      int_retry_nxt = 1'b0;
      int_fails_nxt = '0;
      wait_count_nxt = '0;
      index_shift_nxt = '0;
      win_plan_nxt = 1'b0;
      shift_nxt = '0;
      verify_start_nxt = 1'b0;
      verify_abort_nxt = 1'b1;
      coast_start_nxt = 1'b0;
    end else if (launch_r || relaunch_r) begin
      run_nxt = 1'b1;
    end
    if (state_r == ACQ_DETECT && i_coarse_valid && (!auto_r || detected_r) && !relaunch_r
        && !go_cold && !i_sleep && !i_restore_start) begin
      state_nxt = ACQ_FINE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ACQ_IDLE;
      step_r         <= STEP_A;
      launch_r       <= 1'b0;
      relaunch_r     <= 1'b0;
      run_r          <= 1'b0;
      timing_valid_r <= 1'b0;
      setup_r        <= 1'b0;
      reload_r       <= 1'b0;
      lock_r         <= 1'b0;
      track_en_r     <= 1'b0;
      gap_r          <= 1'b1;
      auto_r         <= 1'b0;
      detected_r     <= 1'b0;
      warm_check_r   <= 1'b0;
      warm_failed_r  <= 1'b0;
      sleep_warm_r   <= 1'b0;
      wake_cold_r    <= 1'b0;
      resume_r       <= 1'b0;
      freq_r         <= '0;
      freq_pending_r <= 1'b0;
      int_ok_r       <= 1'b0;
      int_retry_r    <= 1'b0;
      int_fails_r    <= '0;
      int_offset_r   <= '0;
      wait_count_r   <= '0;
      index_r        <= '0;
      index_shift_r  <= '0;
      win_plan_r     <= 1'b0;
      kind_r         <= KIND_DATA;
      shift_r        <= '0;
    end else begin
      state_r        <= state_nxt;
      step_r         <= step_nxt;
      launch_r       <= launch_nxt;
      relaunch_r     <= relaunch_nxt;
      run_r          <= run_nxt;
      timing_valid_r <= timing_valid_nxt;
      setup_r        <= setup_nxt;
      reload_r       <= scanning && i_restore_load && i_enable;
      lock_r         <= lock_nxt;
      track_en_r     <= track_en_nxt;
      gap_r          <= gap_nxt;
      detected_r     <= detected_nxt;
      warm_check_r   <= warm_check_nxt;
      warm_failed_r  <= warm_failed_nxt;
      sleep_warm_r   <= sleep_warm_nxt;
      wake_cold_r    <= wake_cold_nxt;
      resume_r       <= resume_nxt;
      freq_r         <= freq_nxt;
      freq_pending_r <= freq_pending_nxt;
      int_ok_r       <= int_ok_nxt;
      int_retry_r    <= int_retry_nxt;
      int_fails_r    <= int_fails_nxt;
      int_offset_r   <= int_offset_nxt;
      wait_count_r   <= wait_count_nxt;
      index_r        <= index_nxt;
      index_shift_r  <= index_shift_nxt;
      win_plan_r     <= win_plan_nxt;
      kind_r         <= kind_nxt;
      shift_r        <= shift_nxt;
      if (launch_r) begin
        auto_r <= i_auto_mode;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    freq_delta_r <= freq_delta_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (i_win_start && kind_r == KIND_PHASE_A) begin
      phase_a_index_r <= index_r[1:0];
    end
  end

  // Registered pulses
  logic flush_r;
  logic est_clear_r;
  logic cfo_start_r;
  logic verify_start_r;
  logic verify_abort_r;
  logic coast_start_r;
  logic measure_restart_r;
  logic sleep_start_r;
  logic ev_lock_acquired_r;
  logic ev_lock_lost_r;
  logic ev_int_fail_r;
  logic ev_drift_r;
  logic ev_dropout_r;
  logic ev_mode_change_r;
  logic ev_warm_fail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r            <= 1'b0;
      est_clear_r        <= 1'b0;
      cfo_start_r        <= 1'b0;
      slip_valid_r       <= 1'b0;
      verify_start_r     <= 1'b0;
      verify_abort_r     <= 1'b0;
      coast_start_r      <= 1'b0;
      measure_restart_r  <= 1'b0;
      sleep_start_r      <= 1'b0;
      ev_lock_acquired_r <= 1'b0;
      ev_lock_lost_r     <= 1'b0;
      ev_int_fail_r      <= 1'b0;
      ev_slip_r          <= 1'b0;
      ev_drift_r         <= 1'b0;
      ev_dropout_r       <= 1'b0;
      ev_mode_change_r   <= 1'b0;
      ev_warm_fail_r     <= 1'b0;
    end else begin
      flush_r            <= flush_nxt;
      est_clear_r        <= est_clear_nxt;
      cfo_start_r        <= cfo_start_nxt;
      slip_valid_r       <= slip_issue;
      verify_start_r     <= verify_start_nxt;
      verify_abort_r     <= verify_abort_nxt && !verify_start_nxt;
      coast_start_r      <= coast_start_nxt;
      measure_restart_r  <= measure_restart_nxt;
      sleep_start_r      <= sleep_start_nxt;
      ev_lock_acquired_r <= ev_lock_acquired_nxt;
      ev_lock_lost_r     <= ev_lock_lost_nxt;
      ev_int_fail_r      <= ev_int_fail_nxt;
      ev_slip_r          <= slip_issue;
      ev_drift_r         <= ev_drift_nxt;
      ev_dropout_r       <= ev_dropout_nxt;
      ev_mode_change_r   <= ev_mode_change_nxt;
      ev_warm_fail_r     <= ev_warm_fail_nxt;
    end
  end

  assign o_measure = timing_valid_r;
  assign o_measure_restart = measure_restart_r;
  assign o_coast_start = coast_start_r;
  assign o_resume = verify_wait && (resume_r || i_in_valid);
  assign o_jump = state_r == ACQ_VERIFY && step_r == STEP_B && i_verify_done && i_verify_pass;
  assign o_watch = timing_valid_r && !i_coasting && !coast_start_r && state_r != ACQ_SLEEP
      && !scanning && !verify_wait;
  assign o_detect_take = detect_take;
  assign o_cfo_start = cfo_start_r;
  assign o_auto = auto_r;
  assign o_detected = detected_r;
  assign o_verify_start = verify_start_r;
  assign o_verify_abort = verify_abort_r;
  assign o_sleep_start = sleep_start_r;
  assign o_sleep_warm = sleep_warm_r;
  assign o_slip_valid = slip_valid_r;
  assign o_state = state_r;
  assign o_launch = launch_r;
  assign o_run = run_r;
  assign o_setup = setup_r || reload_r;
  assign o_timing_valid = timing_valid_r;
  assign o_lock = lock_r;
  assign o_track_en = track_en_r;
  assign o_est_clear = est_clear_r;
  assign o_loop_reset = launch_r;
  assign o_flush = flush_r;
  assign o_win_plan = win_plan_r;
  assign o_kind = kind_r;
  assign o_gap = gap_r;
  assign o_index = index_r;
  assign o_shift = shift_r;
  assign o_freq = freq_r;
  assign o_int_offset = int_offset_r;
  assign o_ev_lock_acquired = ev_lock_acquired_r;
  assign o_ev_lock_lost = ev_lock_lost_r;
  assign o_ev_int_fail = ev_int_fail_r;
  assign o_ev_slip = ev_slip_r;
  assign o_ev_drift = ev_drift_r;
  assign o_ev_dropout = ev_dropout_r;
  assign o_ev_mode_change = ev_mode_change_r;
  assign o_ev_warm_fail = ev_warm_fail_r;

`ifndef SYNTHESIS
  a_verify_start_in_verify :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_verify_start |-> state_r == ACQ_VERIFY)
  else $error("erd_acq_seq: warm verify started outside the verify state");

  a_fsm_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {[ACQ_IDLE : ACQ_SCAN]}
      && (state_r == $past(
      state_r
  ) || state_r inside {ACQ_IDLE, ACQ_DETECT, ACQ_SLEEP, ACQ_SCAN} ||
      (state_r <= ACQ_LOCKED && state_r == acq_state_e'($past(
      state_r
  ) + 1'b1)) || (state_r == ACQ_VERIFY && $past(
      state_r
  ) inside {ACQ_TRACK, ACQ_LOCKED, ACQ_SLEEP, ACQ_SCAN}) || (state_r == ACQ_TRACK && $past(
      state_r
  ) == ACQ_VERIFY)))
  else $error("erd_acq_seq: illegal state change %0d to %0d", $past(state_r), state_r);

  a_step_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r inside {STEP_A, STEP_B, STEP_WAIT})
  else $error("erd_acq_seq: illegal step");

  a_slip_while_tracking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slip_issue |-> i_boundary && tracking)
  else $error("erd_acq_seq: slip away from a tracking boundary");

  a_no_plan_asleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ACQ_SLEEP || i_coasting |-> !win_plan_nxt || win_plan_r)
  else $error("erd_acq_seq: window planned while asleep or coasting");

  a_no_plan_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scanning |-> !win_plan_nxt || win_plan_r)
  else $error("erd_acq_seq: window planned while parked");

  a_warm_keeps_loops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loop_reset |-> state_r == ACQ_DETECT)
  else $error("erd_acq_seq: loop reset outside a cold start");

  a_coast_from_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      coast_start_r |-> state_r inside {ACQ_VERIFY, ACQ_SLEEP} && timing_valid_r)
  else $error("erd_acq_seq: coast outside a warm gap");

  a_restore_stops_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restore_start |=> !run_r && !track_en_r)
  else $error("erd_acq_seq: still running after a restore request");
`endif

endmodule
