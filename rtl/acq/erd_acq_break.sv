// Sequence breaks for one clock: sleep, drain and wake, parking and restoring
// a scan context, the drain after a restart commit, and the launch of a cold
// acquisition. It takes the proposal of erd_acq_flow and overrides what a
// break must stop.
module erd_acq_break
  import erd_pkg::*;
  import erd_acq_pkg::*;
(
    input  seq_ctl_t                    i_ctl,
    input  logic                        i_auto,
    input  logic                        i_enable,
    input  logic                        i_sleep,
    input  logic                        i_restart,
    input  logic                        i_fft_overrun,
    input  logic                        i_rate_valid,
    input  logic                        i_coasting,
    input  logic                        i_coarse_valid,
    // Sleep
    input  logic                        i_burst_end,
    input  logic                        i_drain,
    input  logic                        i_drained,
    input  logic                        i_sleep_dropout,
    input  logic                        i_woken,
    input  logic                        i_restart_drained,
    // Scan contexts
    input  logic                        i_park_start,
    input  logic                        i_park_drained,
    input  logic                        i_scan_dropout,
    input  logic                        i_sleep_over_tuner,
    input  logic                        i_scan_cold,
    input  logic                        i_restore_start,
    input  logic                        i_restore_load,
    input  logic signed [  PHASE_W-1:0] i_load_freq,
    input  logic        [SYM_IDX_W-1:0] i_load_index,
    input  logic signed [INT_OFS_W-1:0] i_load_int_offset,
    // Proposal of erd_acq_flow
    input  seq_ctl_t                    i_ctl_nxt,
    input  seq_pulse_t                  i_pulse,
    input  logic                        i_cold,
    // Result
    output seq_ctl_t                    o_ctl,
    output seq_pulse_t                  o_pulse,
    output logic                        o_go_cold
);

  logic tracking;
  logic scanning;
  logic warm_ok;

  // A sleep waits for a park drain, which also ends when the input stops, and
  // is taken at once while a park or restore waits for the tuner
  assign tracking = i_ctl.state == ACQ_TRACK || i_ctl.state == ACQ_LOCKED;
  assign scanning = i_ctl.state == ACQ_SCAN && !i_sleep_over_tuner;
  assign warm_ok  = i_rate_valid && (tracking || i_ctl.state == ACQ_VERIFY);

  // Only a few current fields matter here
  logic unused_ctl;
  assign unused_ctl = ^i_ctl;

  // Common clears
  function automatic seq_ctl_t verify_stopped(seq_ctl_t ctl);
    seq_ctl_t next;
    next = ctl;
    next.lock = 1'b0;
    next.warm_check = 1'b0;
    next.warm_failed = 1'b0;
    next.freq_pending = 1'b0;
    return next;
  endfunction

  function automatic seq_pulse_t verify_aborted(seq_pulse_t pulse);
    seq_pulse_t next;
    next = pulse;
    next.verify_start = 1'b0;
    next.verify_abort = 1'b1;
    return next;
  endfunction

  function automatic seq_ctl_t window_stopped(seq_ctl_t ctl);
    seq_ctl_t next;
    next = ctl;
    next.run = 1'b0;
    next.timing_valid = 1'b0;
    next.setup = 1'b0;
    next.track_en = 1'b0;
    next.win_plan = 1'b0;
    return next;
  endfunction

  function automatic seq_pulse_t window_pulses_off(seq_pulse_t pulse);
    seq_pulse_t next;
    next = pulse;
    next.cfo_start = 1'b0;
    next.coast_start = 1'b0;
    return next;
  endfunction

  seq_ctl_t ctl;
  seq_pulse_t pulse;
  logic cold;
  logic go_cold;
  logic drain_begin;
  logic drain_end;
  logic sleep_wait;

  // A restart commit while tracking lets the held symbols of the old epoch
  // out first. Any other break at the same time restarts at once.
  assign drain_begin = i_restart && tracking && i_ctl.timing_valid && i_enable && !i_sleep
      && !i_park_start && !i_restore_start;
  assign drain_end = i_ctl.restart_drain && i_restart_drained;

  always_comb begin
    ctl = i_ctl_nxt;
    pulse = i_pulse;
    cold = i_cold;
    go_cold = 1'b0;

    // Sequence breaks
    if (i_ctl.timing_valid && i_fft_overrun) begin
      cold = 1'b1;
    end
    if (i_restart && !drain_begin) begin
      cold = 1'b1;
    end
    if (i_ctl.state == ACQ_IDLE) begin
      cold = i_enable;
    end

    // A warm sleep waits until the window planned at the last boundary has
    // opened, because that window would otherwise open in the sleep state. A
    // sleep in the clock of a boundary drops the plan made there instead, and
    // so does one whose input stops before the window opens, which would
    // otherwise wait for ever.
    sleep_wait = warm_ok && !cold && i_enable && i_ctl.win_plan && !i_burst_end;

    // Scan, sleep, drain and wake
    if (scanning) begin
      ctl.state = ACQ_SCAN;
      ctl.step  = STEP_A;
      if (i_park_drained) begin
        ctl.track_en = 1'b0;
        pulse.est_clear = 1'b1;
      end

      // Input lost before the last window left pass 1. As in the sleep wait,
      // the held symbols stay for the drain and only the timer coasts. The
      // drain needs no input, so the timer coasts from its start in any case.
      if (i_scan_dropout || i_drain) begin
        pulse.coast_start = !i_coasting;
      end
      go_cold = !i_enable || i_scan_cold;
      if (i_restore_load && i_enable) begin
        ctl.state = ACQ_VERIFY;
        ctl.step = STEP_WAIT;
        ctl.run = 1'b1;
        ctl.timing_valid = 1'b1;
        ctl.freq = i_load_freq;
        ctl.index = i_load_index;
        ctl.int_offset = i_load_int_offset;
        ctl.index_shift = '0;
        ctl.warm_failed = 1'b0;
        ctl.gap = 1'b1;
      end
    end else if (i_ctl.state == ACQ_SLEEP) begin
      ctl.state = ACQ_SLEEP;
      if (cold || !i_enable) begin
        ctl.wake_cold = 1'b1;
      end
      if (i_drained) begin
        ctl.track_en = 1'b0;
        pulse.est_clear = 1'b1;
      end

      // Input lost before the second boundary. The held symbols and their
      // pilots stay for the drain, only the timer must coast from here. The
      // coast otherwise starts with the drain, because the input may stop at
      // any time during it and the timer holds only a short count of the
      // samples owed since the last one.
      if (i_drain || i_sleep_dropout) begin
        pulse.coast_start = !i_coasting;
      end
      if (i_woken) begin
        if (i_ctl.sleep_warm && !i_ctl.wake_cold && !cold && i_enable) begin
          ctl.state  = ACQ_VERIFY;
          ctl.step   = STEP_A;
          ctl.resume = 1'b0;
        end else begin
          go_cold = 1'b1;
        end
      end
    end else if (i_sleep && !sleep_wait) begin
      ctl.state = ACQ_SLEEP;
      pulse.sleep_start = 1'b1;
      ctl.win_plan = 1'b0;
      ctl.restart_drain = 1'b0;
      ctl.wake_cold = 1'b0;
      ctl.sleep_warm = warm_ok && !cold && i_enable;
      ctl.gap = 1'b1;
      ctl = verify_stopped(ctl);
      pulse = verify_aborted(pulse);
      if (!(warm_ok && !cold && i_enable)) begin
        // Cold sleep: everything stops now
        pulse.flush = i_ctl.state != ACQ_IDLE;
        pulse.est_clear = i_ctl.state != ACQ_IDLE;
        ctl = window_stopped(ctl);
        pulse = window_pulses_off(pulse);
      end
    end else if (i_park_start) begin
      // Park: the current window finishes, then the held symbols drain. A
      // window planned before the park still continues the sequence, so the
      // gap flag is left to the cold start or the restore that follows.
      ctl.state = ACQ_SCAN;
      ctl.step = STEP_A;
      ctl = verify_stopped(ctl);
      pulse = verify_aborted(pulse);
    end else begin
      go_cold = !i_enable || cold || drain_end;
      if (!go_cold && drain_begin) begin
        ctl.state = ACQ_DETECT;
        ctl.step = STEP_A;
        ctl.restart_drain = 1'b1;
        ctl.gap = 1'b1;
        ctl.detected = 1'b0;
        ctl.win_plan = 1'b0;
        ctl.shift = '0;
        pulse.drain_start = 1'b1;
        ctl = verify_stopped(ctl);
        pulse = verify_aborted(pulse);
      end
    end

    // Restore: nothing runs until the tuner acknowledges, so the scanned
    // channel never reaches the output as the restored service
    if (i_restore_start) begin
      ctl.state = ACQ_SCAN;
      ctl.step = STEP_A;
      go_cold = 1'b0;
      pulse.flush = i_ctl.state != ACQ_IDLE;
      pulse.est_clear = i_ctl.state != ACQ_IDLE;
      ctl.relaunch = 1'b0;
      ctl.gap = 1'b1;
      ctl.shift = '0;
      pulse.sleep_start = 1'b0;
      ctl.restart_drain = 1'b0;
      ctl = verify_stopped(ctl);
      pulse = verify_aborted(pulse);
      ctl = window_stopped(ctl);
      pulse = window_pulses_off(pulse);
    end

    // Launch a cold acquisition, or go idle. After a restart drain nothing is
    // left to flush, so only the histories are cleared.
    if (go_cold) begin
      pulse.flush = i_ctl.state != ACQ_IDLE && i_ctl.state != ACQ_SLEEP && i_ctl.state != ACQ_SCAN
          && !drain_end;
      pulse.est_clear = pulse.flush || drain_end;
      ctl.restart_drain = 1'b0;
      ctl.state = i_enable ? ACQ_DETECT : ACQ_IDLE;
      ctl.step = STEP_A;
      ctl.launch = i_enable;
      ctl.relaunch = 1'b0;
      ctl.gap = 1'b1;
      ctl.detected = 1'b0;
      ctl.wake_cold = 1'b0;
      ctl.resume = 1'b0;
      ctl.freq = '0;
      ctl.int_ok = 1'b0;
      ctl.int_retry = 1'b0;
      ctl.int_fails = '0;
      ctl.wait_count = '0;
      ctl.index_shift = '0;
      ctl.shift = '0;
      ctl = verify_stopped(ctl);
      pulse.verify_start = 1'b0;
      pulse.verify_abort = 1'b1;
      ctl = window_stopped(ctl);
      pulse = window_pulses_off(pulse);
    end else if (i_ctl.launch || i_ctl.relaunch) begin
      ctl.run = 1'b1;
    end
    if (i_ctl.state == ACQ_DETECT && i_coarse_valid && (!i_auto || i_ctl.detected) && !i_ctl.relaunch
        && !i_ctl.restart_drain && !go_cold && !i_sleep && !i_restore_start) begin
      ctl.state = ACQ_FINE;
    end
    pulse.drain_abort = i_ctl.restart_drain && !ctl.restart_drain && !drain_end;
  end

  assign o_ctl = ctl;
  assign o_pulse = pulse;
  assign o_go_cold = go_cold;

endmodule
