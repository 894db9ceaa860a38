// Sleep sequencing of erd_acq in a small build, with its properties
module erd_acq_sleep_formal
  import erd_pkg::*;
#(
    parameter  int unsigned FFT_SIZE   = 4,
    parameter  int unsigned GUARD_SIZE = 2,
    parameter  int unsigned TICK_GAP   = 2,
    parameter  int unsigned DRAIN_MAX  = 4,
    parameter  int unsigned PWR_MAX    = 4,
    parameter  int unsigned WAKE_MAX   = 8,
    parameter  int unsigned TAKE_MAX   = 30,
    parameter  int unsigned SETTLE_MAX = 40,
    parameter  int unsigned IDLE_MAX   = 4,
    localparam int unsigned NMAX       = FFT_SIZE,
    localparam int unsigned POS_W      = $clog2(NMAX + NMAX / 4),
    localparam int unsigned PERIOD     = FFT_SIZE + GUARD_SIZE
) (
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
    input  logic        [          7:0] i_lock_frac,
    input  mode_e                       i_mode,
    input  guard_e                      i_guard,
    // Samples and the symbol timer
    input  logic                        i_valid,
    input  logic                        i_in_valid,
    input  logic                        i_vtick,
    input  logic                        i_rate_set,
    input  logic                        i_dropout,
    input  logic        [    POS_W-1:0] i_theta,
    input  logic        [    POS_W-1:0] i_rebase_pos,
    input  logic        [    POS_W-1:0] i_jump_pos,
    input  logic                        i_jump_back,
    // Correlator
    input  logic                        i_coarse_valid,
    input  logic                        i_fine_valid,
    input  logic                        i_cfo_valid,
    input  logic signed [  PHASE_W-1:0] i_frac_step,
    input  logic                        i_detect_valid,
    input  logic                        i_round_valid,
    input  logic                        i_round_differs,
    // Pilot answers
    input  logic                        i_int_done,
    input  logic                        i_int_ok,
    input  logic signed [INT_OFS_W-1:0] i_int_offset,
    input  logic                        i_phase_done,
    input  logic        [          1:0] i_phase,
    input  logic                        i_lock_valid,
    input  logic        [         31:0] i_lock_corr,
    // Warm verify
    input  logic                        i_verify_done,
    input  logic                        i_verify_pass,
    // FFT, drain and SRAM power
    input  logic                        i_fft_idle,
    input  logic                        i_drain_done,
    input  logic                        i_pwr_down,
    input  logic                        i_pwr_ready,
    // Window drift
    input  logic                        i_slip_req_valid,
    input  logic signed [   SLIP_W-1:0] i_slip_req_count,
    input  logic                        i_slip_busy,
    input  logic                        i_drift,
    // Observed
    output acq_state_e                  o_state,
    output logic                        o_asleep,
    output logic                        o_win_start,
    output logic                        o_win_valid,
    output logic                        o_boundary,
    output logic                        o_drain,
    output logic                        o_pwr_sleep
);

  // Encodings of SLP_SETTLE and SLP_WAKE in erd_acq_sleep
  localparam logic [2:0] SLEEP_STEP_SETTLE = 3'd2;
  localparam logic [2:0] SLEEP_STEP_WAKE = 3'd6;

  // Sequencer
  logic run;
  logic relaunch;
  logic setup;
  logic timing_valid;
  logic win_plan;
  logic flush;
  logic measure;
  logic measure_restart;
  logic coast_start;
  logic resume;
  logic jump;
  logic watch;
  logic sleep_start;
  logic sleep_warm;
  logic drain_start;
  logic drain_abort;
  logic restart_drained;
  logic drained;
  logic woken;
  logic verify_start;
  sym_kind_e kind;
  logic gap;
  logic [SYM_IDX_W-1:0] index;
  logic signed [3:0] shift;
  event_t events;
  logic restart_drain;

  // Symbol timer
  logic coasting_r;
  logic [POS_W-1:0] pos_r;
  logic rate_valid_r;
  logic jumped_r;
  logic coast_exit;
  logic vtick;
  logic sample;
  logic tick;
  logic at_theta;
  logic jump_now;
  logic boundary;
  logic dropout;
  logic sleep_watch;
  logic sleep_dropout;

  erd_acq_seq u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (i_enable),
      .i_sleep          (i_sleep),
      .i_restart        (i_restart),
      .i_fft_overrun    (i_fft_overrun),
      .i_auto_mode      (i_auto_mode),
      .i_mode           (i_mode),
      .i_guard          (i_guard),
      .i_mon_periods    (i_mon_periods),
      .i_n_loss         (i_n_loss),
      .i_lock_frac      (i_lock_frac),
      .i_boundary       (boundary),
      .i_win_start      (o_win_start),
      .i_in_valid       (i_in_valid),
      .i_rate_valid     (rate_valid_r),
      .i_coasting       (coasting_r),
      .i_coast_end      (coast_exit),
      .i_dropout        (dropout && !sleep_watch),
      .o_measure        (measure),
      .o_measure_restart(measure_restart),
      .o_coast_start    (coast_start),
      .o_resume         (resume),
      .o_jump           (jump),
      .o_watch          (watch),
      .i_coarse_valid   (i_coarse_valid),
      .i_fine_valid     (i_fine_valid),
      .i_cfo_valid      (i_cfo_valid),
      .i_frac_step      (i_frac_step),
      .i_detect_valid   (i_detect_valid),
      .i_round_valid    (i_round_valid),
      .i_round_differs  (i_round_differs),
      .o_detect_take    (),
      .o_cfo_start      (),
      .o_auto           (),
      .o_detected       (),
      .i_int_done       (i_int_done),
      .i_int_ok         (i_int_ok),
      .i_int_offset     (i_int_offset),
      .i_int_step       (i_frac_step),
      .i_phase_done     (i_phase_done),
      .i_phase          (i_phase),
      .i_lock_valid     (i_lock_valid),
      .i_lock_corr      (i_lock_corr),
      .i_lock_energy    (32'd1),
      .i_verify_done    (i_verify_done),
      .i_verify_pass    (i_verify_pass),
      .o_verify_start   (verify_start),
      .o_verify_abort   (),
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
      .i_park_start     (1'b0),
      .i_park_drained   (1'b0),
      .i_scan_dropout   (1'b0),
      .i_sleep_over_tuner(1'b0),
      .i_scan_cold      (1'b0),
      .i_restore_start  (1'b0),
      .i_restore_load   (1'b0),
      .i_load_freq      ('0),
      .i_load_index     ('0),
      .i_park_slot      (1'b0),
      .i_restore_slot   (1'b0),
      .i_slip_req_valid (i_slip_req_valid),
      .i_slip_req_count (i_slip_req_count),
      .i_slip_busy      (i_slip_busy),
      .i_drift          (i_drift),
      .o_slip_valid     (),
      .o_slip_count     (),
      .o_state          (o_state),
      .o_launch         (),
      .o_relaunch       (relaunch),
      .o_run            (run),
      .o_setup          (setup),
      .o_timing_valid   (timing_valid),
      .o_lock           (),
      .o_track_en       (),
      .o_est_clear      (),
      .o_loop_reset     (),
      .o_flush          (flush),
      .o_win_plan       (win_plan),
      .o_kind           (kind),
      .o_gap            (gap),
      .o_index          (index),
      .o_shift          (shift),
      .o_freq           (),
      .o_int_offset     (),
      .o_events         (events)
  );

  // Symbol timer of a small period. It follows erd_acq_timer for the tick,
  // the coast, the boundary and the verify jump, and takes the position after
  // a relaunch, the measured rate and the dropout verdict as free inputs.
  assign coast_exit = coasting_r && resume && i_valid;
  assign vtick = coasting_r && !coast_exit && i_vtick;
  assign sample = run && (coasting_r ? coast_exit : i_valid);
  assign tick = sample || (run && vtick);
  assign at_theta = tick && timing_valid && pos_r == i_theta;
  assign jump_now = at_theta && jump && !jumped_r;
  assign boundary = at_theta && !(jump_now && i_jump_back);
  assign dropout = (watch || sleep_watch) && i_dropout;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run && !relaunch) begin
      pos_r <= '0;
    end else if (relaunch) begin
      pos_r <= i_rebase_pos;
    end else if (tick) begin
      if (jump_now) begin
        pos_r <= i_jump_pos;
      end else begin
        pos_r <= (pos_r == POS_W'(PERIOD - 1)) ? '0 : pos_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run) begin
      coasting_r   <= 1'b0;
      rate_valid_r <= 1'b0;
      jumped_r     <= 1'b0;
    end else begin
      if (coast_start) begin
        coasting_r <= 1'b1;
      end else if (coast_exit) begin
        coasting_r <= 1'b0;
      end
      if (i_rate_set && measure && !measure_restart) begin
        rate_valid_r <= 1'b1;
      end
      if (!jump) begin
        jumped_r <= 1'b0;
      end else if (jump_now) begin
        jumped_r <= 1'b1;
      end
    end
  end

  // Sleep and wake
  erd_acq_sleep u_sleep (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (sleep_start),
      .i_warm           (sleep_warm),
      .i_sleep          (i_sleep),
      .i_boundary       (boundary),
      .o_watch          (sleep_watch),
      .i_dropout        (dropout),
      .o_dropped        (sleep_dropout),
      .i_fft_idle       (i_fft_idle),
      .i_restart_start  (drain_start),
      .i_restart_abort  (drain_abort),
      .o_restart_drained(restart_drained),
      .o_drain          (o_drain),
      .i_drain_done     (i_drain_done),
      .o_pwr_sleep      (o_pwr_sleep),
      .i_pwr_down       (i_pwr_down),
      .i_pwr_ready      (i_pwr_ready),
      .o_drained        (drained),
      .o_asleep         (o_asleep),
      .o_woken          (woken)
  );

  // Window, with the registered abort of erd_acq
  logic capture_abort_r;

  always_ff @(posedge i_clk) begin
    capture_abort_r <= i_rst_n && sleep_dropout;
  end

  erd_acq_win #(
      .NMAX(NMAX)
  ) u_win (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run       (run),
      .i_abort     (flush || capture_abort_r),
      .i_valid     (sample),
      .i_data      ('0),
      .i_setup     (setup),
      .i_plan      (win_plan && timing_valid),
      .i_pos       (pos_r),
      .i_theta     (i_theta),
      .i_guard_size(POS_W'(GUARD_SIZE)),
      .i_period    (POS_W'(PERIOD)),
      .o_start     (o_win_start),
      .i_fft_size  (POS_W'(FFT_SIZE)),
      .i_boundary  (boundary),
      .o_boundary  (),
      .i_sel       ('0),
      .i_mode      (MODE_2K),
      .i_guard     (GUARD_1_4),
      .i_index     (index),
      .i_kind      (kind),
      .i_gap       (gap),
      .i_shift     (shift),
      .o_win_valid (o_win_valid),
      .o_win_first (),
      .o_win_last  (),
      .o_win_data  (),
      .o_win_tag   ()
  );

  assign o_boundary = boundary;

  erd_acq_sleep_props #(
      .IDLE_MAX(IDLE_MAX),
      .TICK_GAP(TICK_GAP),
      .DRAIN_MAX(DRAIN_MAX),
      .PWR_MAX(PWR_MAX),
      .WAKE_MAX(WAKE_MAX),
      .TAKE_MAX(TAKE_MAX),
      .SETTLE_MAX(SETTLE_MAX)
  ) u_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sleep       (i_sleep),
      .i_enable      (i_enable),
      .i_rate_valid  (rate_valid_r),
      .i_ev_dropout  (events.dropout),
      .i_restart     (i_restart),
      .i_fft_overrun (i_fft_overrun),
      .i_epoch_drain (restart_drain),
      .i_run         (run),
      .i_tick        (tick),
      .i_dropout     (i_dropout),
      .i_data_start  (o_win_start && kind == KIND_DATA),
      .i_flush       (flush),
      .i_lock_valid  (i_lock_valid),
      .i_sleep_warm  (sleep_warm),
      .i_settling    (u_sleep.state_r == SLEEP_STEP_SETTLE),
      .i_fft_idle    (i_fft_idle),
      .i_drain       (o_drain),
      .i_drain_done  (i_drain_done),
      .i_pwr_sleep   (o_pwr_sleep),
      .i_pwr_down    (i_pwr_down),
      .i_pwr_ready   (i_pwr_ready),
      .i_state       (o_state),
      .i_asleep      (o_asleep),
      .i_waking      (u_sleep.state_r == SLEEP_STEP_WAKE || woken),
      .i_coasting    (coasting_r),
      .i_coast_start (coast_start),
      .i_verify_start(verify_start),
      .i_win_start   (o_win_start),
      .i_win_valid   (o_win_valid),
      .i_win_index   (index),
      .i_win_gap     (gap)
  );

`ifdef FORMAL
  // The timing estimate and the free positions lie inside the period, as
  // the correlator and the verify unit guarantee
  always_comb begin
    assume (i_theta < POS_W'(PERIOD));
    assume (i_rebase_pos < POS_W'(PERIOD));
    assume (i_jump_pos < POS_W'(PERIOD));
  end

  logic [POS_W-1:0] theta_r;

  always_ff @(posedge i_clk) begin
    theta_r <= i_theta;
  end

  always_comb begin
    if (u_props.started_r) begin
      assume (i_theta == theta_r);
    end
  end
`endif

endmodule
