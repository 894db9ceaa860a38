// Synchronizer sequencer. erd_acq_flow proposes the next state for cold
// acquisition, tracking, lock and warm gaps, and erd_acq_break overrides it
// for sleep, scan contexts, restart drains and cold launches. The registers,
// the slip handshake and the lock monitor sit here. Frequency steps, slips
// and the symbol plan act only at boundaries.
module erd_acq_seq
  import erd_pkg::*;
  import erd_acq_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_enable,
    input  logic                        i_sleep,
    input  logic                        i_restart,
    input  logic                        i_fft_overrun,
    // Bank fields
    input  logic                        i_auto_mode,
    input  mode_e                       i_mode,
    input  guard_e                      i_guard,
    input  logic        [          3:0] i_mon_periods,
    input  logic        [          3:0] i_n_loss,
    input  logic        [          7:0] i_lock_frac,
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
    input  logic                        i_lock_valid,
    input  logic        [         31:0] i_lock_corr,
    input  logic        [         31:0] i_lock_energy,
    output logic                        o_lock_miss,
    // Warm verify
    input  logic                        i_verify_done,
    input  logic                        i_verify_pass,
    output logic                        o_verify_start,
    output logic                        o_verify_abort,
    // Sleep
    input  logic                        i_drain,
    input  logic                        i_drained,
    input  logic                        i_sleep_dropout,
    input  logic                        i_woken,
    output logic                        o_sleep_start,
    output logic                        o_sleep_warm,
    // Drain of a restart commit
    input  logic                        i_restart_drained,
    output logic                        o_drain_start,
    output logic                        o_drain_abort,
    output logic                        o_restart_drain,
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
    input  logic                        i_park_slot,
    input  logic                        i_restore_slot,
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
    output logic                        o_relaunch,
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
    output event_t                      o_events
);

  // Registers
  seq_ctl_t ctl_r;
  seq_ctl_t flow_ctl;
  seq_ctl_t ctl_nxt;
  seq_pulse_t flow_pulse;
  seq_pulse_t pulse_nxt;
  seq_pulse_t pulse_r;
  event_t events_nxt;
  event_t events_r;
  logic auto_r;
  logic reload_r;
  logic [1:0] phase_a_index_r;

  // Conditions
  logic tracking;
  logic scanning;
  logic verify_wait;
  logic detect_take;
  logic tracking_start;
  logic cold;
  logic go_cold;
  logic warm_gap;
  logic sleep_enter;
  logic warm_sleep;
  logic burst_end;
  logic flow_dropout;

  assign tracking = ctl_r.state == ACQ_TRACK || ctl_r.state == ACQ_LOCKED;
  assign scanning = ctl_r.state == ACQ_SCAN;
  assign verify_wait = ctl_r.state == ACQ_VERIFY && ctl_r.step == STEP_A;
  assign sleep_enter = i_sleep && (!scanning || i_sleep_over_tuner) && ctl_r.state != ACQ_SLEEP;

  // A dropout verdict met by a warm sleep or a park ends the burst. The sleep
  // or park wait takes it over, so the held symbols drain instead of being
  // flushed as after an ordinary dropout, and no DROPOUT is raised.
  assign warm_sleep = i_sleep && i_enable && i_rate_valid && (tracking || ctl_r.state == ACQ_VERIFY);
  assign burst_end = i_dropout && warm_sleep;
  assign flow_dropout = i_dropout && !warm_sleep && !i_park_start;

  // Slip handshake
  logic slip_issue;
  logic slip_cancel;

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
  logic lock_fail;
  logic lock_loss;
  logic mode_change;
  logic pair_changed;

  erd_acq_mon u_mon (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tracking      (tracking),
      .i_locked        (ctl_r.state == ACQ_LOCKED),
      .i_warm_check    (ctl_r.warm_check),
      .i_clear         (tracking_start || go_cold),
      .i_n_loss        (i_n_loss),
      .i_mon_periods   (i_mon_periods),
      .i_auto          (auto_r),
      .i_track_en      (ctl_r.track_en),
      .i_lock_frac     (i_lock_frac),
      .i_lock_valid    (i_lock_valid),
      .i_lock_corr     (i_lock_corr),
      .i_lock_energy   (i_lock_energy),
      .i_round_valid   (i_round_valid),
      .i_round_differs (i_round_differs),
      .i_mode          (i_mode),
      .i_guard         (i_guard),
      .i_tracking_start(tracking_start),
      .i_cold_tracking (ctl_r.state == ACQ_FRAC2),
      .i_forget        (i_restart || !i_enable || i_park_start || i_restore_start),
      .o_lock_gained   (lock_gained),
      .o_check_failed  (check_failed),
      .o_lock_fail     (lock_fail),
      .o_lock_lost     (lock_loss),
      .o_mode_change   (mode_change),
      .o_pair_changed  (pair_changed)
  );

  // A failed lock test of a tracked symbol, for the delay test of erd_trk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lock_miss <= 1'b0;
    end else begin
      o_lock_miss <= lock_fail || check_failed;
    end
  end

  // Acquisition steps, lock and warm gaps
  erd_acq_flow u_flow (
      .i_ctl           (ctl_r),
      .i_auto          (auto_r),
      .i_phase_a_index (phase_a_index_r),
      .i_boundary      (i_boundary),
      .i_win_start     (i_win_start),
      .i_in_valid      (i_in_valid),
      .i_rate_valid    (i_rate_valid),
      .i_coast_end     (i_coast_end),
      .i_dropout       (flow_dropout),
      .i_drift         (i_drift),
      .i_fine_valid    (i_fine_valid),
      .i_cfo_valid     (i_cfo_valid),
      .i_frac_step     (i_frac_step),
      .i_detect_valid  (i_detect_valid),
      .i_int_done      (i_int_done),
      .i_int_ok        (i_int_ok),
      .i_int_offset    (i_int_offset),
      .i_int_step      (i_int_step),
      .i_phase_done    (i_phase_done),
      .i_phase         (i_phase),
      .i_verify_done   (i_verify_done),
      .i_verify_pass   (i_verify_pass),
      .i_slip_issue    (slip_issue),
      .i_slip_count    (o_slip_count),
      .i_lock_gained   (lock_gained),
      .i_check_failed  (check_failed),
      .i_lock_fail     (lock_fail),
      .i_lock_loss     (lock_loss),
      .i_mode_change   (mode_change),
      .o_ctl           (flow_ctl),
      .o_pulse         (flow_pulse),
      .o_events        (events_nxt),
      .o_detect_take   (detect_take),
      .o_tracking_start(tracking_start),
      .o_warm_gap      (warm_gap),
      .o_cold          (cold)
  );

  // The integer offset goes with a parked context
  logic signed [INT_OFS_W-1:0] parked_int_offset_r[2];
  logic restore_slot_r;
  logic signed [INT_OFS_W-1:0] load_int_offset;

  always_ff @(posedge i_clk) begin
    if (i_park_drained) begin
      parked_int_offset_r[i_park_slot] <= ctl_r.int_offset;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restore_slot_r <= 1'b0;
    end else if (i_restore_start) begin
      restore_slot_r <= i_restore_slot;
    end
  end

  assign load_int_offset = parked_int_offset_r[restore_slot_r];

  // Sleep, scan and cold restarts
  erd_acq_break u_break (
      .i_ctl            (ctl_r),
      .i_auto           (auto_r),
      .i_enable         (i_enable),
      .i_sleep          (i_sleep),
      .i_restart        (i_restart),
      .i_fft_overrun    (i_fft_overrun),
      .i_rate_valid     (i_rate_valid),
      .i_coasting       (i_coasting),
      .i_coarse_valid   (i_coarse_valid),
      .i_burst_end      (burst_end),
      .i_drain          (i_drain),
      .i_drained        (i_drained),
      .i_sleep_dropout  (i_sleep_dropout),
      .i_woken          (i_woken),
      .i_restart_drained(i_restart_drained),
      .i_park_start     (i_park_start),
      .i_park_drained   (i_park_drained),
      .i_scan_dropout   (i_scan_dropout),
      .i_sleep_over_tuner(i_sleep_over_tuner),
      .i_scan_cold      (i_scan_cold),
      .i_restore_start  (i_restore_start),
      .i_restore_load   (i_restore_load),
      .i_load_freq      (i_load_freq),
      .i_load_index     (i_load_index),
      .i_load_int_offset(load_int_offset),
      .i_ctl_nxt        (flow_ctl),
      .i_pulse          (flow_pulse),
      .i_cold           (cold),
      .o_ctl            (ctl_nxt),
      .o_pulse          (pulse_nxt),
      .o_go_cold        (go_cold)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl_r       <= '0;
      ctl_r.state <= ACQ_IDLE;
      ctl_r.step  <= STEP_A;
      ctl_r.gap   <= 1'b1;
      ctl_r.kind  <= KIND_DATA;
      auto_r      <= 1'b0;
      reload_r    <= 1'b0;
    end else begin
      ctl_r    <= ctl_nxt;
      reload_r <= scanning && i_restore_load && i_enable;
      if (ctl_r.launch) begin
        auto_r <= i_auto_mode;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_a_index_r <= '0;
    end else if (i_win_start && ctl_r.kind == KIND_PHASE_A) begin
      phase_a_index_r <= ctl_r.index[1:0];
    end
  end

  // Registered pulses
  logic slip_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pulse_r      <= '0;
      events_r     <= '0;
      slip_valid_r <= 1'b0;
    end else begin
      pulse_r              <= pulse_nxt;
      pulse_r.verify_abort <= pulse_nxt.verify_abort && !pulse_nxt.verify_start;
      events_r             <= events_nxt;
      events_r.mode_change <= events_nxt.mode_change || pair_changed;
      events_r.slip        <= slip_issue;
      slip_valid_r         <= slip_issue;
    end
  end

  assign o_measure = ctl_r.timing_valid;
  assign o_measure_restart = pulse_r.measure_restart;
  assign o_coast_start = pulse_r.coast_start;
  assign o_resume = verify_wait && (ctl_r.resume || i_in_valid);
  assign o_jump = ctl_r.state == ACQ_VERIFY && ctl_r.step == STEP_B && i_verify_done
      && i_verify_pass;
  assign o_watch = ctl_r.timing_valid && !i_coasting && !pulse_r.coast_start
      && ctl_r.state != ACQ_SLEEP && !scanning && !verify_wait && !ctl_r.restart_drain;
  assign o_detect_take = detect_take;
  assign o_cfo_start = pulse_r.cfo_start;
  assign o_auto = auto_r;
  assign o_detected = ctl_r.detected;
  assign o_verify_start = pulse_r.verify_start;
  assign o_verify_abort = pulse_r.verify_abort;
  assign o_sleep_start = pulse_r.sleep_start;
  assign o_sleep_warm = ctl_r.sleep_warm;
  assign o_drain_start = pulse_r.drain_start;
  assign o_drain_abort = pulse_r.drain_abort;
  assign o_restart_drain = ctl_r.restart_drain;
  assign o_slip_valid = slip_valid_r;
  assign o_state = ctl_r.state;
  assign o_launch = ctl_r.launch;
  assign o_relaunch = ctl_r.relaunch;
  assign o_run = ctl_r.run;
  assign o_setup = ctl_r.setup || reload_r;
  assign o_timing_valid = ctl_r.timing_valid;
  assign o_lock = ctl_r.lock;
  assign o_track_en = ctl_r.track_en;
  assign o_est_clear = pulse_r.est_clear;
  assign o_loop_reset = ctl_r.launch;
  assign o_flush = pulse_r.flush;
  assign o_win_plan = ctl_r.win_plan;
  assign o_kind = ctl_r.kind;
  assign o_gap = ctl_r.gap;
  assign o_index = ctl_r.index;
  assign o_shift = ctl_r.shift;
  assign o_freq = ctl_r.freq;
  assign o_int_offset = ctl_r.int_offset;
  assign o_events = events_r;

`ifndef SYNTHESIS
  a_verify_start_in_verify :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_verify_start |-> ctl_r.state == ACQ_VERIFY)
  else $error("erd_acq_seq: warm verify started outside the verify state");

  a_fsm_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctl_r.state inside {[ACQ_IDLE : ACQ_SCAN]}
      && (!$past(
      i_rst_n
  ) || ctl_r.state == $past(
      ctl_r.state
  ) || ctl_r.state inside {ACQ_IDLE, ACQ_DETECT, ACQ_SLEEP, ACQ_SCAN} ||
      (ctl_r.state <= ACQ_LOCKED && ctl_r.state == acq_state_e'($past(
      ctl_r.state
  ) + 1'b1)) || (ctl_r.state == ACQ_VERIFY && $past(
      ctl_r.state
  ) inside {ACQ_TRACK, ACQ_LOCKED, ACQ_SLEEP, ACQ_SCAN}) || (ctl_r.state == ACQ_TRACK && $past(
      ctl_r.state
  ) == ACQ_VERIFY)))
  else $error("erd_acq_seq: illegal state change %0d to %0d", $past(ctl_r.state), ctl_r.state);

  a_step_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctl_r.step inside {STEP_A, STEP_B, STEP_WAIT})
  else $error("erd_acq_seq: illegal step");

  a_slip_while_tracking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slip_issue |-> i_boundary && tracking)
  else $error("erd_acq_seq: slip away from a tracking boundary");

  a_no_plan_asleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctl_r.state == ACQ_SLEEP || i_coasting |-> !ctl_nxt.win_plan || ctl_r.win_plan)
  else $error("erd_acq_seq: window planned while asleep or coasting");

  a_no_plan_parked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scanning |-> !ctl_nxt.win_plan || ctl_r.win_plan)
  else $error("erd_acq_seq: window planned while parked");

  a_relaunch_stops_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctl_r.relaunch |-> !ctl_r.run && !ctl_r.launch)
  else $error("erd_acq_seq: relaunch while running or launching");

  a_warm_keeps_loops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loop_reset |-> ctl_r.state == ACQ_DETECT)
  else $error("erd_acq_seq: loop reset outside a cold start");

  a_coast_from_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pulse_r.coast_start |-> ctl_r.state inside {ACQ_VERIFY, ACQ_SLEEP, ACQ_SCAN} && ctl_r.timing_valid)
  else $error("erd_acq_seq: coast outside a warm gap");

  a_one_restart_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(events_r.lock_lost && events_r.mode_change))
  else $error("erd_acq_seq: one restart counted twice");

  a_mode_change_auto :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && events_r.mode_change |-> $past(auto_r))
  else $error("erd_acq_seq: mode change counted without blind detection");

  a_drain_before_launch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctl_r.restart_drain |-> !ctl_r.launch)
  else $error("erd_acq_seq: cold launch while the old epoch drains");

  a_restore_stops_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restore_start |=> !ctl_r.run && !ctl_r.track_en)
  else $error("erd_acq_seq: still running after a restore request");
`endif

endmodule
