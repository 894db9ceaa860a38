// Normal progress of the sequencer for one clock: the cold acquisition steps
// at symbol boundaries and the pilot answers that drive them, lock and loss
// of lock, and the warm gaps after drift, a dropout or a failed check. It only
// proposes the next register values, and erd_acq_break may still override
// them for sleep, scan and cold restarts.
module erd_acq_flow
  import erd_pkg::*;
  import erd_acq_pkg::*;
(
    input  seq_ctl_t                    i_ctl,
    input  logic                        i_auto,
    input  logic        [          1:0] i_phase_a_index,
    // Symbol timer
    input  logic                        i_boundary,
    input  logic                        i_win_start,
    input  logic                        i_in_valid,
    input  logic                        i_rate_valid,
    input  logic                        i_coast_end,
    input  logic                        i_dropout,
    input  logic                        i_drift,
    // Correlator
    input  logic                        i_fine_valid,
    input  logic                        i_cfo_valid,
    input  logic signed [  PHASE_W-1:0] i_frac_step,
    input  logic                        i_detect_valid,
    // Pilot answers
    input  logic                        i_int_done,
    input  logic                        i_int_ok,
    input  logic signed [INT_OFS_W-1:0] i_int_offset,
    input  logic signed [  PHASE_W-1:0] i_int_step,
    input  logic                        i_phase_done,
    input  logic        [          1:0] i_phase,
    // Warm verify
    input  logic                        i_verify_done,
    input  logic                        i_verify_pass,
    // Slip and monitor verdicts
    input  logic                        i_slip_issue,
    input  logic signed [          3:0] i_slip_count,
    input  logic                        i_lock_gained,
    input  logic                        i_check_failed,
    input  logic                        i_lock_fail,
    input  logic                        i_lock_loss,
    input  logic                        i_mode_change,
    // Proposal
    output seq_ctl_t                    o_ctl,
    output seq_pulse_t                  o_pulse,
    output event_t                      o_events,
    output logic                        o_detect_take,
    output logic                        o_tracking_start,
    output logic                        o_warm_gap,
    output logic                        o_cold
);

  // Integer search tries before cold restart, and symbol periods to wait for
  // an answer from erd_plt before giving up on the step
  localparam int unsigned INT_TRIES = 4;
  localparam int unsigned ANSWER_SYMBOLS = 8;

  logic tracking;
  logic warm_ok;
  logic verify_wait;
  logic detect_take;

  assign tracking = i_ctl.state == ACQ_TRACK || i_ctl.state == ACQ_LOCKED;
  assign warm_ok = i_rate_valid && (tracking || i_ctl.state == ACQ_VERIFY);
  assign verify_wait = i_ctl.state == ACQ_VERIFY && i_ctl.step == STEP_A;
  assign detect_take = i_ctl.state == ACQ_DETECT && i_auto && !i_ctl.detected && i_ctl.run
      && !i_ctl.relaunch && !i_ctl.restart_drain && i_detect_valid;

  seq_ctl_t ctl;
  seq_pulse_t pulse;
  event_t events;
  logic tracking_start;
  logic warm_gap;
  logic cold;
  logic verify_fail;

  always_comb begin
    ctl = i_ctl;
    ctl.launch = 1'b0;
    ctl.relaunch = 1'b0;
    ctl.setup = 1'b0;
    pulse = '0;
    events = '0;
    tracking_start = 1'b0;
    warm_gap = 1'b0;
    cold = 1'b0;
    verify_fail = 1'b0;

    if (i_win_start) begin
      ctl.win_plan = 1'b0;
      ctl.shift = '0;
      if (i_ctl.kind == KIND_DATA) begin
        ctl.gap = 1'b0;
      end
    end

    // Blind detection: the winner restarts the correlator in its own mode
    if (detect_take) begin
      ctl.detected = 1'b1;
      ctl.run = 1'b0;
      ctl.relaunch = 1'b1;
    end

    // Timing found: boundaries start, then the first fractional estimate
    if (i_ctl.state == ACQ_FINE && i_fine_valid) begin
      ctl.state = ACQ_FRAC;
      ctl.setup = 1'b1;
    end
    if (i_ctl.setup) begin
      ctl.timing_valid = 1'b1;
      pulse.cfo_start  = 1'b1;
    end

    // Symbol plan at the boundary
    if (i_boundary) begin
      ctl.index = i_ctl.index + 1'b1 + SYM_IDX_W'(i_ctl.index_shift);
      ctl.index_shift = '0;
      ctl.win_plan = 1'b0;
      case (i_ctl.state)
        ACQ_FRAC: begin
          if (i_ctl.freq_pending) begin
            ctl.state = ACQ_INT;
            ctl.step = STEP_A;
            ctl.win_plan = 1'b1;
            ctl.kind = KIND_INT_A;
          end
        end
        ACQ_INT: begin
          case (i_ctl.step)
            STEP_A: begin
              ctl.step = STEP_B;
              ctl.win_plan = 1'b1;
              ctl.kind = KIND_INT_B;
              ctl.wait_count = '0;
            end
            STEP_B: ctl.step = STEP_WAIT;
            default: begin
              if (i_ctl.int_ok) begin
                ctl.state = ACQ_PHASE;
                ctl.step = STEP_A;
                ctl.win_plan = 1'b1;
                ctl.kind = KIND_PHASE_A;
                ctl.int_ok = 1'b0;
              end else if (i_ctl.int_retry) begin
                ctl.step = STEP_A;
                ctl.win_plan = 1'b1;
                ctl.kind = KIND_INT_A;
                ctl.int_retry = 1'b0;
              end else begin
                ctl.wait_count = i_ctl.wait_count + 1'b1;
                cold = i_ctl.wait_count == 3'(ANSWER_SYMBOLS - 1);
              end
            end
          endcase
        end
        ACQ_PHASE: begin
          case (i_ctl.step)
            STEP_A: begin
              ctl.step = STEP_B;
              ctl.win_plan = 1'b1;
              ctl.kind = KIND_PHASE_B;
              ctl.wait_count = '0;
            end
            STEP_B: ctl.step = STEP_WAIT;
            default: begin
              ctl.wait_count = i_ctl.wait_count + 1'b1;
              cold = i_ctl.wait_count == 3'(ANSWER_SYMBOLS - 1);
            end
          endcase
        end
        ACQ_FRAC2: begin
          if (i_ctl.freq_pending) begin
            ctl.state = ACQ_TRACK;
            ctl.win_plan = 1'b1;
            ctl.kind = KIND_DATA;
            ctl.track_en = 1'b1;
            pulse.est_clear = 1'b1;
            tracking_start = 1'b1;
          end
        end
        ACQ_TRACK, ACQ_LOCKED: begin
          ctl.win_plan = 1'b1;
          ctl.kind = KIND_DATA;
          if (i_slip_issue) begin
            ctl.shift = i_slip_count;
            pulse.measure_restart = 1'b1;
          end
        end
        ACQ_VERIFY: begin
          if (i_ctl.step == STEP_WAIT) begin
            ctl.step = STEP_B;
            pulse.verify_start = 1'b1;
          end
          if (i_ctl.step == STEP_B && i_verify_done) begin
            if (i_verify_pass) begin
              ctl.state = ACQ_TRACK;
              ctl.win_plan = 1'b1;
              ctl.kind = KIND_DATA;
              ctl.track_en = 1'b1;
              pulse.est_clear = 1'b1;
              ctl.warm_check = 1'b1;
              tracking_start = 1'b1;
              pulse.measure_restart = 1'b1;
            end else begin
              verify_fail = 1'b1;
            end
          end
        end
        default: ;
      endcase
      if (i_ctl.freq_pending && (i_ctl.state == ACQ_FRAC || i_ctl.state == ACQ_FRAC2
                             || (i_ctl.state == ACQ_INT && i_ctl.step == STEP_WAIT && i_ctl.int_ok)
                             || (i_ctl.state == ACQ_VERIFY && i_ctl.step == STEP_B && i_verify_done
                                 && i_verify_pass))) begin
        ctl.freq = i_ctl.freq + i_ctl.freq_delta;
        ctl.freq_pending = 1'b0;
      end
    end

    // Answers, acted on at the next boundary
    if ((i_ctl.state == ACQ_FRAC || i_ctl.state == ACQ_FRAC2 || i_ctl.state == ACQ_VERIFY) && i_cfo_valid) begin
      ctl.freq_delta   = i_frac_step;
      ctl.freq_pending = 1'b1;
    end
    if (i_ctl.state == ACQ_INT && i_ctl.step != STEP_A && i_int_done && !i_ctl.int_ok && !i_ctl.int_retry) begin
      if (i_int_ok) begin
        ctl.int_ok = 1'b1;
        ctl.int_offset = i_int_offset;
        ctl.freq_delta = i_int_step;
        ctl.freq_pending = 1'b1;
      end else begin
        events.int_fail = 1'b1;
        ctl.int_fails   = i_ctl.int_fails + 1'b1;
        if (i_ctl.int_fails == 2'(INT_TRIES - 1)) begin
          cold = 1'b1;
        end else begin
          ctl.int_retry = 1'b1;
        end
      end
    end
    if (i_ctl.state == ACQ_PHASE && i_ctl.step != STEP_A && i_phase_done) begin
      ctl.index_shift = i_phase - i_phase_a_index;
      ctl.state = ACQ_FRAC2;
      pulse.cfo_start = 1'b1;
    end

    // Lock, loss of lock, the pilot check of a warm start, and the monitor
    if (i_lock_gained) begin
      ctl.state = ACQ_LOCKED;
      ctl.lock = 1'b1;
      events.lock_acquired = 1'b1;
      ctl.warm_check = 1'b0;
      ctl.warm_failed = 1'b0;
    end
    if (i_check_failed) begin
      verify_fail = 1'b1;
      warm_gap = 1'b1;
    end
    // Loss of lock counts from the first tracked symbol, locked or not, and a
    // monitor verdict in the same clock already accounts for the restart
    if (i_lock_loss) begin
      cold = 1'b1;
      events.lock_lost = !i_mode_change;
    end
    if (i_mode_change) begin
      events.mode_change = 1'b1;
      cold = 1'b1;
    end

    // With AUTO a failed lock test may be the first sign of a transmitter
    // change. We flush what is in flight, since the held symbols would be
    // estimated from the failing one's pilots, and keep tracking until N_LOSS.
    if (i_auto && i_lock_fail && !i_lock_loss) begin
      pulse.flush = 1'b1;
      pulse.est_clear = 1'b1;
      ctl.gap = 1'b1;
    end

    // Drift past the guard
    if (i_drift && tracking) begin
      events.drift = 1'b1;
      warm_gap = 1'b1;
      ctl.state = ACQ_VERIFY;
      ctl.step = STEP_B;
      pulse.verify_start = 1'b1;
      ctl.warm_failed = 1'b0;
    end

    // Dropout, and the input coming back. A verify that drift started in
    // the same clock waits for the input as well.
    if (i_dropout) begin
      events.dropout = 1'b1;
      if (warm_ok) begin
        warm_gap = 1'b1;
        ctl.state = ACQ_VERIFY;
        ctl.step = STEP_A;
        pulse.coast_start = 1'b1;
        pulse.verify_start = 1'b0;
        pulse.verify_abort = 1'b1;
        ctl.resume = 1'b0;
        if (tracking) begin
          ctl.warm_failed = 1'b0;
        end
      end else begin
        cold = 1'b1;
      end
    end
    if (verify_wait && i_in_valid && !i_coast_end) begin
      ctl.resume = 1'b1;
    end
    if (verify_wait && i_coast_end) begin
      ctl.step = STEP_B;
      pulse.verify_start = 1'b1;
      ctl.resume = 1'b0;
    end

    // A failed verify retries once, the second falls back to cold. A dropout
    // in the same clock has started a coast, so the retry waits for input.
    if (verify_fail) begin
      if (i_ctl.warm_failed) begin
        events.warm_fail = 1'b1;
        cold = 1'b1;
      end else begin
        ctl.warm_failed = 1'b1;
        ctl.state = ACQ_VERIFY;
        if (!pulse.coast_start) begin
          ctl.step = STEP_B;
          pulse.verify_start = 1'b1;
        end
      end
    end

    // Symbols in flight are dropped, timing and the loop words stay
    if (warm_gap) begin
      pulse.flush = 1'b1;
      pulse.est_clear = 1'b1;
      ctl.gap = 1'b1;
      ctl.lock = 1'b0;
      ctl.track_en = 1'b0;
      ctl.warm_check = 1'b0;
      ctl.win_plan = 1'b0;
      ctl.shift = '0;
      ctl.freq_pending = 1'b0;
    end
  end

  assign o_ctl = ctl;
  assign o_pulse = pulse;
  assign o_events = events;
  assign o_detect_take = detect_take;
  assign o_tracking_start = tracking_start;
  assign o_warm_gap = warm_gap;
  assign o_cold = cold;

endmodule
