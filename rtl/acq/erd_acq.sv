// Synchronizer. It counts 1x samples modulo the symbol period, runs cold
// acquisition (timing from erd_cpc, then fractional, integer and fractional
// frequency again, with the scattered-pilot phase in between) and from then
// on places one FFT window per symbol with its tag. Frequency changes and
// the symbol plan are applied only at symbol boundaries, so no window ever
// sees a change inside it. Lock and loss of lock follow the pilot
// correlation that erd_plt reports for each data symbol.
module erd_acq
  import erd_pkg::*;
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
    output logic                        o_flush,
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
    output logic                        o_drain,
    input  logic                        i_drain_done,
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
    // Tracking control
    output logic                        o_track_en,
    output logic                        o_est_clear,
    output logic                        o_loop_reset,
    // Status
    output acq_status_t                 o_status,
    output logic                        o_ev_lock_acquired,
    output logic                        o_ev_lock_lost,
    output logic                        o_ev_int_fail,
    output logic                        o_ev_slip,
    output logic                        o_ev_drift,
    output logic                        o_ev_dropout,
    output logic                        o_ev_mode_change,
    output logic                        o_ev_warm_fail
);

  localparam int unsigned POS_W = $clog2(NMAX + NMAX / 4);
  localparam int unsigned LOCK_W = 40;

  // The window starts Ng/8 into the guard interval (at least 8 samples in
  // every mode). This margin keeps it clear of the next symbol under timing
  // error and delay spread, and the channel estimator absorbs the linear
  // phase that the early start puts on the carriers.
  localparam int unsigned BACKOFF_SHIFT = 3;

  // Integer search tries before cold restart, and symbol periods to wait for
  // an answer from erd_plt before giving up on the step
  localparam int unsigned INT_TRIES = 4;
  localparam int unsigned ANSWER_SYMBOLS = 8;

  typedef enum logic [1:0] {
    STEP_A,
    STEP_B,
    STEP_WAIT
  } step_e;

  // The largest mode that the build holds
  function automatic mode_e fit_mode(mode_e mode);
    if (fft_n(mode) <= NMAX) begin
      return mode;
    end
    return (NMAX >= 4096) ? MODE_4K : MODE_2K;
  endfunction

  // Fields of the current bank
  mode_e current_mode;
  guard_e current_guard;
  logic [7:0] current_rho;
  logic [3:0] current_l_fine;
  logic [3:0] current_n_loss;
  logic [7:0] current_lock_frac;

  assign current_mode = i_bank[i_sel.bank].mode;
  assign current_guard = i_bank[i_sel.bank].guard;
  assign current_rho = i_bank[i_sel.bank].rho;
  assign current_l_fine = i_bank[i_sel.bank].l_fine;
  assign current_n_loss = i_bank[i_sel.bank].n_loss;
  assign current_lock_frac = i_bank[i_sel.bank].lock_frac;

  // Control state
  acq_state_e state_r;
  acq_state_e state_nxt;
  step_e step_r;
  step_e step_nxt;
  logic launch_r;
  logic launch_nxt;
  logic run_r;
  logic run_nxt;
  logic timing_valid_r;
  logic timing_valid_nxt;
  logic setup_r;
  logic setup_nxt;
  logic lock_r;
  logic lock_nxt;
  logic track_en_r;
  logic track_en_nxt;
  logic gap_r;
  logic gap_nxt;
  logic flush_nxt;
  logic est_clear_nxt;
  logic ev_lock_acquired_nxt;
  logic ev_lock_lost_nxt;
  logic ev_int_fail_nxt;
  logic cfo_start_nxt;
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
  logic [3:0] loss_count_r;
  logic [3:0] loss_count_nxt;
  logic [SYM_IDX_W-1:0] index_r;
  logic [SYM_IDX_W-1:0] index_nxt;
  logic [1:0] index_shift_r;
  logic [1:0] index_shift_nxt;
  logic [1:0] phase_a_index_r;
  logic win_plan_r;
  logic win_plan_nxt;
  sym_kind_e kind_r;
  sym_kind_e kind_nxt;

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

  always_ff @(posedge i_clk) begin
    if (launch_r) begin
      mode_r   <= fit_mode(current_mode);
      guard_r  <= current_guard;
      rho_r    <= current_rho;
      l_fine_r <= current_l_fine;
    end
  end

  // Sample position within the symbol period
  logic [POS_W-1:0] pos_r;
  logic sample;
  logic [POS_W-1:0] theta_r;
  logic [POS_W-1:0] win_start_r;
  logic at_boundary;
  logic at_win_start;

  assign sample = i_valid && run_r;
  assign at_boundary = sample && timing_valid_r && pos_r == theta_r;
  assign at_win_start = sample && timing_valid_r && win_plan_r && pos_r == win_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run_r) begin
      pos_r <= '0;
    end else if (sample) begin
      pos_r <= (pos_r == period - 1'b1) ? '0 : pos_r + 1'b1;
    end
  end

  // Correlator
  logic cpc_coarse_valid;
  logic cpc_fine_valid;
  logic [POS_W-1:0] cpc_fine_pos;
  logic cpc_cfo_valid;
  logic signed [ANGLE_W-1:0] cpc_cfo_angle;
  logic cfo_start_r;

  // The coarse position and the metric stream are for the tracking monitor,
  // which is not built yet
  /* verilator lint_off UNUSEDSIGNAL */
  logic [POS_W-1:0] cpc_coarse_pos;
  logic cpc_metric_valid;
  logic [POS_W-1:0] cpc_metric_pos;
  logic signed [16+$clog2(NMAX/4):0] cpc_metric;
  logic cpc_detect_valid;
  mode_e cpc_detect_mode;
  guard_e cpc_detect_guard;
  logic cpc_mon_valid;
  mode_e cpc_mon_mode;
  guard_e cpc_mon_guard;
  /* verilator lint_on UNUSEDSIGNAL */

  erd_cpc #(
      .NMAX(NMAX)
  ) u_cpc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_run         (run_r),
      .i_mode        (mode_r),
      .i_guard       (guard_r),
      .i_rho         (rho_r),
      .i_l_fine      (l_fine_r),
      .i_l_det       (i_bank[i_sel.bank].l_det),
      .i_auto        (1'b0),
      .i_valid       (sample),
      .i_data        (i_data),
      .i_pos         (pos_r),
      .o_coarse_valid(cpc_coarse_valid),
      .o_coarse_pos  (cpc_coarse_pos),
      .o_fine_valid  (cpc_fine_valid),
      .o_fine_pos    (cpc_fine_pos),
      .i_cfo_start   (cfo_start_r),
      .o_cfo_valid   (cpc_cfo_valid),
      .o_cfo_angle   (cpc_cfo_angle),
      .o_detect_valid(cpc_detect_valid),
      .o_detect_mode (cpc_detect_mode),
      .o_detect_guard(cpc_detect_guard),
      .o_mon_valid   (cpc_mon_valid),
      .o_mon_mode    (cpc_mon_mode),
      .o_mon_guard   (cpc_mon_guard),
      .o_metric_valid(cpc_metric_valid),
      .o_metric_pos  (cpc_metric_pos),
      .o_metric      (cpc_metric)
  );

  // Window start, BACKOFF samples ahead of the end of the guard interval
  logic [POS_W:0] win_start_sum;

  assign win_start_sum = (POS_W + 1)'(theta_r) + (POS_W + 1)'(guard_size)
      - (POS_W + 1)'(guard_size >> BACKOFF_SHIFT);

  always_ff @(posedge i_clk) begin
    if (setup_r) begin
      win_start_r <= (win_start_sum >= (POS_W + 1)'(period)) ? POS_W'(win_start_sum - (POS_W + 1)'(period))
                                                             : POS_W'(win_start_sum);
    end
  end

  // The estimate is readable in TIMING_EST, so it is reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      theta_r <= '0;
    end else if (state_r == ACQ_FINE && cpc_fine_valid) begin
      theta_r <= cpc_fine_pos;
    end
  end

  // Frequency steps: -angle/2**16 carriers from the correlator, and the
  // integer offset from the pilot search, both scaled by 2**32/N
  logic signed [PHASE_W-1:0] frac_step;
  logic signed [PHASE_W-1:0] int_step;

  assign frac_step = -(PHASE_W'(cpc_cfo_angle) <<< frac_shift);
  assign int_step  = PHASE_W'(i_int_offset) <<< int_shift;

  // Lock test, 256*corr >= LOCK_FRAC*energy
  logic lock_valid_r;
  logic [LOCK_W-1:0] lock_corr_r;
  logic [LOCK_W-1:0] lock_energy_r;
  logic lock_eval_r;
  logic lock_pass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_valid_r <= 1'b0;
      lock_eval_r  <= 1'b0;
    end else begin
      lock_valid_r <= i_lock_valid && track_en_r;
      lock_eval_r  <= lock_valid_r && track_en_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lock_valid) begin
      lock_corr_r   <= {i_lock_corr, 8'd0};
      lock_energy_r <= LOCK_W'(current_lock_frac) * LOCK_W'(i_lock_energy);
    end
    if (lock_valid_r) begin
      lock_pass_r <= lock_corr_r >= lock_energy_r;
    end
  end

  // Sequencer
  logic cold;
  logic [3:0] loss_limit;

  assign loss_limit = (current_n_loss == '0) ? 4'd1 : current_n_loss;

  always_comb begin
    state_nxt = state_r;
    step_nxt = step_r;
    launch_nxt = 1'b0;
    run_nxt = run_r;
    timing_valid_nxt = timing_valid_r;
    setup_nxt = 1'b0;
    lock_nxt = lock_r;
    track_en_nxt = track_en_r;
    gap_nxt = gap_r;
    flush_nxt = 1'b0;
    est_clear_nxt = 1'b0;
    ev_lock_acquired_nxt = 1'b0;
    ev_lock_lost_nxt = 1'b0;
    ev_int_fail_nxt = 1'b0;
    cfo_start_nxt = 1'b0;
    freq_nxt = freq_r;
    freq_delta_nxt = freq_delta_r;
    freq_pending_nxt = freq_pending_r;
    int_ok_nxt = int_ok_r;
    int_retry_nxt = int_retry_r;
    int_fails_nxt = int_fails_r;
    int_offset_nxt = int_offset_r;
    wait_count_nxt = wait_count_r;
    loss_count_nxt = loss_count_r;
    index_nxt = index_r;
    index_shift_nxt = index_shift_r;
    win_plan_nxt = win_plan_r;
    kind_nxt = kind_r;
    cold = 1'b0;

    if (at_win_start) begin
      win_plan_nxt = 1'b0;
      if (kind_r == KIND_DATA) begin
        gap_nxt = 1'b0;
      end
    end

    // Timing found: boundaries start, then the first fractional estimate
    if (state_r == ACQ_FINE && cpc_fine_valid) begin
      state_nxt = ACQ_FRAC;
      setup_nxt = 1'b1;
    end
    if (setup_r) begin
      timing_valid_nxt = 1'b1;
      cfo_start_nxt = 1'b1;
    end

    // Symbol plan at the boundary
    if (at_boundary) begin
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
            loss_count_nxt = '0;
          end
        end
        ACQ_TRACK, ACQ_LOCKED: begin
          win_plan_nxt = 1'b1;
          kind_nxt = KIND_DATA;
        end
        default: ;
      endcase
      if (freq_pending_r && (state_r == ACQ_FRAC || state_r == ACQ_FRAC2
                             || (state_r == ACQ_INT && step_r == STEP_WAIT && int_ok_r))) begin
        freq_nxt = freq_r + freq_delta_r;
        freq_pending_nxt = 1'b0;
      end
    end

    // Answers, acted on at the next boundary
    if ((state_r == ACQ_FRAC || state_r == ACQ_FRAC2) && cpc_cfo_valid) begin
      freq_delta_nxt   = frac_step;
      freq_pending_nxt = 1'b1;
    end
    if (state_r == ACQ_INT && step_r != STEP_A && i_int_done && !int_ok_r && !int_retry_r) begin
      if (i_int_ok) begin
        int_ok_nxt = 1'b1;
        int_offset_nxt = i_int_offset;
        freq_delta_nxt = int_step;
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

    // Lock and loss of lock
    if (lock_eval_r && (state_r == ACQ_TRACK || state_r == ACQ_LOCKED)) begin
      if (lock_pass_r) begin
        loss_count_nxt = '0;
        if (state_r == ACQ_TRACK) begin
          state_nxt = ACQ_LOCKED;
          lock_nxt = 1'b1;
          ev_lock_acquired_nxt = 1'b1;
        end
      end else begin
        loss_count_nxt = loss_count_r + 1'b1;
        if (loss_count_r + 1'b1 >= loss_limit) begin
          cold = 1'b1;
          ev_lock_lost_nxt = state_r == ACQ_LOCKED;
        end
      end
    end

    // Sequence breaks
    if (timing_valid_r && i_fft_overrun) begin
      cold = 1'b1;
    end
    if (i_restart) begin
      cold = 1'b1;
    end

    // Launch a cold acquisition, or go idle
    if (state_r == ACQ_IDLE) begin
      cold = i_enable;
    end
    if (!i_enable || cold) begin
      flush_nxt = state_r != ACQ_IDLE;
      state_nxt = i_enable ? ACQ_DETECT : ACQ_IDLE;
      step_nxt = STEP_A;
      launch_nxt = i_enable;
      run_nxt = 1'b0;
      timing_valid_nxt = 1'b0;
      setup_nxt = 1'b0;
      lock_nxt = 1'b0;
      track_en_nxt = 1'b0;
      gap_nxt = 1'b1;
      est_clear_nxt = 1'b0;
      cfo_start_nxt = 1'b0;
      freq_nxt = '0;
      freq_pending_nxt = 1'b0;
      int_ok_nxt = 1'b0;
      int_retry_nxt = 1'b0;
      int_fails_nxt = '0;
      wait_count_nxt = '0;
      loss_count_nxt = '0;
      index_shift_nxt = '0;
      win_plan_nxt = 1'b0;
    end else if (launch_r) begin
      run_nxt = 1'b1;
    end
    if (state_r == ACQ_DETECT && cpc_coarse_valid && !cold) begin
      state_nxt = ACQ_FINE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ACQ_IDLE;
      step_r         <= STEP_A;
      launch_r       <= 1'b0;
      run_r          <= 1'b0;
      timing_valid_r <= 1'b0;
      setup_r        <= 1'b0;
      lock_r         <= 1'b0;
      track_en_r     <= 1'b0;
      gap_r          <= 1'b1;
      cfo_start_r    <= 1'b0;
      freq_r         <= '0;
      freq_pending_r <= 1'b0;
      int_ok_r       <= 1'b0;
      int_retry_r    <= 1'b0;
      int_fails_r    <= '0;
      int_offset_r   <= '0;
      wait_count_r   <= '0;
      loss_count_r   <= '0;
      index_r        <= '0;
      index_shift_r  <= '0;
      win_plan_r     <= 1'b0;
      kind_r         <= KIND_DATA;
    end else begin
      state_r        <= state_nxt;
      step_r         <= step_nxt;
      launch_r       <= launch_nxt;
      run_r          <= run_nxt;
      timing_valid_r <= timing_valid_nxt;
      setup_r        <= setup_nxt;
      lock_r         <= lock_nxt;
      track_en_r     <= track_en_nxt;
      gap_r          <= gap_nxt;
      cfo_start_r    <= cfo_start_nxt;
      freq_r         <= freq_nxt;
      freq_pending_r <= freq_pending_nxt;
      int_ok_r       <= int_ok_nxt;
      int_retry_r    <= int_retry_nxt;
      int_fails_r    <= int_fails_nxt;
      int_offset_r   <= int_offset_nxt;
      wait_count_r   <= wait_count_nxt;
      loss_count_r   <= loss_count_nxt;
      index_r        <= index_nxt;
      index_shift_r  <= index_shift_nxt;
      win_plan_r     <= win_plan_nxt;
      kind_r         <= kind_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    freq_delta_r <= freq_delta_nxt;
  end

  // Boundary pulse, and the selection one clock later for the tag
  logic boundary_r;
  logic boundary_late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      boundary_r      <= 1'b0;
      boundary_late_r <= 1'b0;
    end else begin
      boundary_r      <= at_boundary;
      boundary_late_r <= boundary_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (at_win_start && kind_r == KIND_PHASE_A) begin
      phase_a_index_r <= index_r[1:0];
    end
  end

  // Window and tag
  erd_acq_win #(
      .NMAX(NMAX)
  ) u_win (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_run      (run_r),
      .i_valid    (sample),
      .i_data     (i_data),
      .i_start    (at_win_start),
      .i_fft_size (fft_size),
      .i_sel_take (boundary_late_r),
      .i_sel      (i_sel),
      .i_bank     (i_bank),
      .i_index    (index_r),
      .i_kind     (kind_r),
      .i_gap      (gap_r),
      .o_win_valid(o_win_valid),
      .o_win_first(o_win_first),
      .o_win_data (o_win_data),
      .o_win_tag  (o_win_tag)
  );

  // Single-clock pulses
  logic flush_r;
  logic est_clear_r;
  logic ev_lock_acquired_r;
  logic ev_lock_lost_r;
  logic ev_int_fail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r            <= 1'b0;
      est_clear_r        <= 1'b0;
      ev_lock_acquired_r <= 1'b0;
      ev_lock_lost_r     <= 1'b0;
      ev_int_fail_r      <= 1'b0;
    end else begin
      flush_r            <= flush_nxt;
      est_clear_r        <= est_clear_nxt;
      ev_lock_acquired_r <= ev_lock_acquired_nxt;
      ev_lock_lost_r     <= ev_lock_lost_nxt;
      ev_int_fail_r      <= ev_int_fail_nxt;
    end
  end

  // Window drift management is not built yet, so no slip is ever asked for
  logic unused_slip_busy;
  assign unused_slip_busy = i_slip_busy;

  assign o_boundary = boundary_r;
  assign o_timing_valid = timing_valid_r;
  assign o_flush = flush_r;
  assign o_freq_acq = freq_r;
  assign o_slip_valid = 1'b0;
  assign o_slip_count = '0;
  assign o_track_en = track_en_r;
  assign o_est_clear = est_clear_r;
  assign o_ev_lock_acquired = ev_lock_acquired_r;
  assign o_ev_lock_lost = ev_lock_lost_r;
  assign o_ev_int_fail = ev_int_fail_r;

  always_comb begin
    o_status = '0;
    o_status.state = state_r;
    o_status.lock = lock_r;
    o_status.timing_valid = timing_valid_r;
    o_status.timing = (BIN_W + 1)'(theta_r);
    o_status.freq = freq_r;
    o_status.int_offset = int_offset_r;
    o_status.mode = mode_r;
    o_status.guard = guard_r;
  end

  logic unused_new_inputs;
  assign unused_new_inputs = ^{i_pwr_ready, i_in_valid, i_slip_req_valid, i_slip_req_count, i_drift,
                               i_sleep, i_drain_done, i_pwr_down};
  assign o_drain = 1'b0;
  assign o_pwr_sleep = 1'b0;
  assign o_loop_reset = est_clear_r;
  assign o_ev_slip = 1'b0;
  assign o_ev_drift = 1'b0;
  assign o_ev_dropout = 1'b0;
  assign o_ev_mode_change = 1'b0;
  assign o_ev_warm_fail = 1'b0;

`ifndef SYNTHESIS
  // Checker state
  logic window_seen_r;
  logic index_seen_r;
  logic [SYM_IDX_W-1:0] index_last_r;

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

  a_one_window_per_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_first |-> !window_seen_r)
  else $error("erd_acq: two windows in one symbol period");

  a_index_increasing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_win_first && index_seen_r |-> o_win_tag.index - index_last_r inside {[1 : (1 << (SYM_IDX_W - 1)) - 1]})
  else $error("erd_acq: tag index %0d after %0d", o_win_tag.index, index_last_r);

  a_freq_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      o_freq_acq
  ) |-> o_boundary || !o_timing_valid)
  else $error("erd_acq: frequency changed away from a boundary");

  a_window_with_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_valid |-> o_timing_valid)
  else $error("erd_acq: window without valid timing");

  a_fsm_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {[ACQ_IDLE : ACQ_LOCKED]}
      && (state_r == $past(
      state_r
  ) || state_r == ACQ_IDLE || state_r == ACQ_DETECT || state_r == acq_state_e'($past(
      state_r
  ) + 1'b1)))
  else $error("erd_acq: illegal state change %0d to %0d", $past(state_r), state_r);

  a_step_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r inside {STEP_A, STEP_B, STEP_WAIT})
  else $error("erd_acq: illegal step");
`endif

endmodule
