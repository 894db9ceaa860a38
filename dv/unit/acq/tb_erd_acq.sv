// Unit testbench of erd_acq: derotator, behavioural pilot-unit answers and checks
module tb_erd_acq;
  import erd_pkg::*;

  parameter int unsigned NMAX = 8192;
  localparam int unsigned WATCHDOG_CLOCKS = 6_000_000;
  localparam int unsigned INT_DELAY = 5000;
  localparam int unsigned PHASE_DELAY = 4000;
  localparam int unsigned LOCK_DELAY = 3000;
  localparam int unsigned N_LOSS = 3;
  localparam int unsigned DRAIN_CLOCKS = 3000;
  localparam int unsigned OUT_CLOCKS = 1500;
  localparam int unsigned PWR_STEP_CLOCKS = 120;
  localparam real CFO_STEP = 0.06;
  localparam real TWO_PI = 6.283185307179586;

  // Scenarios: 0 = integer search fails once, then loss of lock and a second
  // acquisition; 1 = restart commit while locked, which drains the held
  // symbols before the cold start, a commit on a boundary, then disable; 2 = integer search fails four times, then an FFT overrun while
  // locked; 3 = slips of +3 and -2, drift past the guard, a dropout, then
  // sleep and wake with a carrier step while asleep, each recovered warm;
  // 4 = wake whose first pilot check fails once, then a dropout that hides a
  // timing jump, so both verifies fail and cold acquisition follows;
  // 5 = park, a second channel acquired cold, restore with a late tuner
  // acknowledge; 6 = restore after the parked channel's timing moved, so both
  // verifies fail and cold acquisition follows in the parked mode while the
  // bank names another; 7 = the tuner never answers the park, then a restore
  int scenario;
  int phase_shift;
  int first_symbol;
  int phase_a_index;
  int guard_arg;
  int offset;
  int cfo_micro;
  real cfo_true;
  int unsigned fft_size;
  int unsigned guard_size;
  int unsigned period;
  int unsigned backoff;

  logic clk;
  logic rst_n;
  int unsigned clocks = 0;
  logic enable;
  logic valid;
  cplx_t data;
  cfg_bank_t [1:0] bank;
  cfg_sel_t sel;
  logic restart;
  logic boundary;
  logic timing_valid;
  logic win_valid;
  logic win_first;
  cplx_t win_data;
  sym_tag_t win_tag;
  logic fft_overrun;
  logic flush;
  logic signed [PHASE_W-1:0] freq_acq;
  logic slip_valid;
  logic signed [3:0] slip_count;
  logic int_done;
  logic int_ok;
  logic signed [INT_OFS_W-1:0] int_offset;
  logic phase_done;
  logic [1:0] phase;
  logic lock_valid;
  logic [31:0] lock_corr;
  logic [31:0] lock_energy;
  logic track_en;
  logic est_clear;
  acq_status_t status;
  logic ev_lock_acquired;
  logic ev_lock_lost;
  logic ev_int_fail;
  logic pwr_ready;
  logic in_valid;
  logic slip_busy;
  logic slip_req_valid;
  logic signed [SLIP_W-1:0] slip_req_count;
  logic drift;
  logic sleep;
  logic drain;
  logic drain_done;
  logic pwr_sleep;
  logic pwr_down;
  logic loop_reset;
  logic ev_slip;
  logic ev_drift;
  logic ev_dropout;
  logic ev_mode_change;
  logic ev_warm_fail;
  logic scan_park;
  logic scan_restore;
  logic scan_ready;
  logic scan_busy;
  logic [1:0] scan_valid;
  logic scan_last_slot;
  logic retune_req;
  logic retune_ack;
  logic signed [PHASE_W-1:0] freq_trk;
  trk_status_t trk_status;
  logic ctx_load;
  logic signed [PHASE_W-1:0] ctx_freq;
  logic signed [RATIO_W-1:0] ctx_ratio;
  logic ctx_gear;
  logic ctx_sco_batch;
  logic ctx_data_held;
  logic data_held;
  logic ev_retune_timeout;
  event_t events;

  assign ev_lock_acquired = events.lock_acquired;
  assign ev_lock_lost = events.lock_lost;
  assign ev_int_fail = events.int_fail;
  assign ev_slip = events.slip;
  assign ev_drift = events.drift;
  assign ev_dropout = events.dropout;
  assign ev_mode_change = events.mode_change;
  assign ev_warm_fail = events.warm_fail;
  assign ev_retune_timeout = events.retune_timeout;

  erd_acq #(
      .NMAX(NMAX)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_enable        (enable),
      .i_pwr_ready     (pwr_ready),
      .i_in_valid      (in_valid),
      .i_valid         (valid),
      .i_data          (data),
      .i_bank          (bank),
      .i_sel           (sel),
      .i_restart       (restart),
      .o_boundary      (boundary),
      .o_timing_valid  (timing_valid),
      .o_win_valid     (win_valid),
      .o_win_first     (win_first),
      .o_win_data      (win_data),
      .o_win_tag       (win_tag),
      .i_fft_overrun   (fft_overrun),
      .i_fft_idle      (1'b1),
      .o_flush         (flush),
      .o_capture_abort (),
      .o_freq_acq      (freq_acq),
      .o_slip_valid    (slip_valid),
      .o_slip_count    (slip_count),
      .i_slip_busy     (slip_busy),
      .i_slip_req_valid(slip_req_valid),
      .i_slip_req_count(slip_req_count),
      .i_drift         (drift),
      .i_sleep         (sleep),
      .o_drain         (drain),
      .i_drain_done    (drain_done),
      .i_out_empty     (out_empty),
      .o_pwr_sleep     (pwr_sleep),
      .i_pwr_down      (pwr_down),
      .i_int_done      (int_done),
      .i_int_ok        (int_ok),
      .i_int_offset    (int_offset),
      .i_phase_done    (phase_done),
      .i_phase         (phase),
      .i_lock_valid    (lock_valid),
      .i_lock_corr     (lock_corr),
      .i_lock_energy   (lock_energy),
      .o_track_en      (track_en),
      .o_est_clear     (est_clear),
      .o_loop_reset    (loop_reset),
      .o_status        (status),
      .o_events        (events),
      .i_pwr_off       (1'b0),
      .i_scan_park     (scan_park),
      .i_scan_restore  (scan_restore),
      .i_scan_slot     (1'b1),
      .o_scan_ready    (scan_ready),
      .o_scan_busy     (scan_busy),
      .o_scan_valid    (scan_valid),
      .o_scan_last_slot(scan_last_slot),
      .o_retune_req    (retune_req),
      .i_retune_ack    (retune_ack),
      .i_freq_trk      (freq_trk),
      .i_trk_status    (trk_status),
      .o_ctx_load      (ctx_load),
      .o_ctx_freq      (ctx_freq),
      .o_ctx_ratio     (ctx_ratio),
      .o_ctx_gear      (ctx_gear),
      .o_ctx_sco_batch (ctx_sco_batch),
      .i_data_held     (data_held),
      .o_ctx_data_held (ctx_data_held),
      .o_sco_forget    ()
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Error reporting
  int errors;
  initial errors = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("TB ERROR at %0t: %s", $time, text);
  endfunction

  function automatic int wrap(int value, int modulus);
    int r;
    r = value % modulus;
    if (r < 0) r += modulus;
    if (r >= modulus / 2) r -= modulus;
    return r;
  endfunction

  // Transmitter symbol that a boundary sample starts, to the nearest period
  function automatic int symbol_of(int boundary_index);
    return (boundary_index + offset + int'(period) / 2) / int'(period);
  endfunction

  function automatic int symbol_at(int window_index);
    return symbol_of(window_index - int'(guard_size - backoff));
  endfunction

  function automatic real residual(logic signed [PHASE_W-1:0] word);
    return cfo_true - real'(word) * real'(fft_size) / 4294967296.0;
  endfunction

  // Configuration: bank 1 is active, bank 0 holds a different mode to catch a wrong bank
  function automatic cfg_bank_t make_bank(mode_e mode, guard_e guard);
    cfg_bank_t b;
    b = '0;
    b.mode = mode;
    b.guard = guard;
    b.l_fine = 4'd4;
    b.rho = 8'd230;
    b.n_loss = 4'(N_LOSS);
    b.lock_frac = 8'd128;
    return b;
  endfunction

  // Stimulus, derotated here as erd_rsmp would. Every slot of the sample
  // schedule moves the stream on by one sample, also when the input is muted
  // (dropout, SRAM power off) or a slip drops it; a stuff drives the last
  // sample again without moving on.
  int stim_re[$];
  int stim_im[$];
  int stim_b_re[$];
  int stim_b_im[$];
  int fed_b;
  logic on_b;
  int offset_a;
  int offset_b;
  real cfo_a;
  real cfo_b;
  int fed;
  int drive_index;
  logic [31:0] phase_acc;
  logic [15:0] lfsr;
  logic finished;
  logic started;
  logic overrun_done;
  logic mute;
  int drop_left;
  int repeat_left;
  int jump_samples;
  int cfo_step_from;

  assign slip_busy = drop_left > 0 || repeat_left > 0;

  initial begin
    string stim_path;
    int fd;
    int re;
    int im;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "tb_erd_acq: +stim= is required");
    if (!$value$plusargs("scenario=%d", scenario)) scenario = 0;
    if (!$value$plusargs("phase_shift=%d", phase_shift)) phase_shift = 1;
    if (!$value$plusargs("guard=%d", guard_arg)) guard_arg = 2;
    if (!$value$plusargs("offset=%d", offset)) offset = 0;
    if (!$value$plusargs("cfo_micro=%d", cfo_micro)) cfo_micro = 0;
    cfo_true = real'(cfo_micro) / 1.0e6;
    fd = $fopen(stim_path, "r");
    if (fd == 0) $fatal(1, "tb_erd_acq: cannot open %s", stim_path);
    while ($fscanf(
        fd, "%d %d", re, im
    ) == 2) begin
      stim_re.push_back(re);
      stim_im.push_back(im);
    end
    $fclose(fd);
    if ($value$plusargs("stim_b=%s", stim_path)) begin
      int cfo_b_micro;
      fd = $fopen(stim_path, "r");
      if (fd == 0) $fatal(1, "tb_erd_acq: cannot open %s", stim_path);
      while ($fscanf(
          fd, "%d %d", re, im
      ) == 2) begin
        stim_b_re.push_back(re);
        stim_b_im.push_back(im);
      end
      $fclose(fd);
      if (!$value$plusargs("offset_b=%d", offset_b)) offset_b = 0;
      if (!$value$plusargs("cfo_b_micro=%d", cfo_b_micro)) cfo_b_micro = 0;
      cfo_b = real'(cfo_b_micro) / 1.0e6;
    end
    offset_a = offset;
    cfo_a = cfo_true;
    fed_b = 0;
    on_b = 1'b0;

    fft_size = 2048;
    guard_size = fft_size >> (5 - guard_arg);
    period = fft_size + guard_size;
    backoff = guard_size >> 3;
    bank[0] = make_bank(MODE_8K, GUARD_1_4);
    bank[1] = make_bank(MODE_2K, guard_e'(guard_arg));
    sel.bank = 1'b1;
    sel.map_bank = 1'b1;
    sel.epoch = 8'd5;
    rst_n = 1'b0;
    valid = 1'b0;
    in_valid = 1'b0;
    data = '0;
    restart = 1'b0;
    fed = 0;
    drive_index = -1;
    phase_acc = '0;
    lfsr = 16'h1D0F;
    finished = 1'b0;
    mute = 1'b0;
    drop_left = 0;
    repeat_left = 0;
    jump_samples = 0;
    cfo_step_from = -1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // DETECT reads mode and guard 0 until the first start
    if (status.mode != MODE_2K || status.guard != GUARD_1_32)
      fail($sformatf("mode %0d and guard %0d after reset", status.mode, status.guard));
    started = 1'b1;
    repeat (6) @(posedge clk);

    while (fed < stim_re.size() && !finished) begin
      real angle;
      real x;
      real y;
      int  n;
      if (jump_samples > 0) begin
        fed += jump_samples;
        jump_samples = 0;
      end
      n = (repeat_left > 0 && fed > 0) ? fed - 1 : fed;
      angle = TWO_PI * real'(phase_acc) / 4294967296.0;
      if (cfo_step_from >= 0 && n >= cfo_step_from) begin
        angle = angle - TWO_PI * CFO_STEP * real'(n) / real'(fft_size);
      end
      if (on_b) begin
        x = real'(stim_b_re[fed_b]) * $cos(angle) + real'(stim_b_im[fed_b]) * $sin(angle);
        y = real'(stim_b_im[fed_b]) * $cos(angle) - real'(stim_b_re[fed_b]) * $sin(angle);
      end else begin
        x = real'(stim_re[n]) * $cos(angle) + real'(stim_im[n]) * $sin(angle);
        y = real'(stim_im[n]) * $cos(angle) - real'(stim_re[n]) * $sin(angle);
      end
      data.re  <= 16'($rtoi(x >= 0.0 ? x + 0.5 : x - 0.5));
      data.im  <= 16'($rtoi(y >= 0.0 ? y + 0.5 : y - 0.5));
      in_valid <= !mute && pwr_ready;
      if (mute || !pwr_ready) begin
        fed++;
      end else if (drop_left > 0) begin
        drop_left--;
        fed++;
      end else begin
        valid <= 1'b1;
        drive_index = on_b ? fed_b : n;
        phase_acc   = phase_acc + 32'(freq_acq);
        if (on_b) begin
          fed_b++;
          fed++;
        end else if (repeat_left > 0) repeat_left--;
        else fed++;
      end
      @(posedge clk);
      valid <= 1'b0;
      in_valid <= 1'b0;
      lfsr = {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
      repeat (7 + int'(lfsr[2:0])) @(posedge clk);
    end
    if (!finished) fail($sformatf("stimulus ran out after %0d samples", fed));
    report();
  end

  // Resampler slip and stuff, and the behavioural drain and SRAM power
  int   slips;
  int   drains;
  int   pwr_clocks;
  int   drain_clocks;
  int   out_clocks;
  logic out_empty;

  // The output buffer still streams the drained symbols for a while
  assign out_empty = drain_clocks == 0 && out_clocks == 0;

  initial begin
    slips = 0;
    drains = 0;
    pwr_clocks = 0;
    drain_clocks = 0;
    out_clocks = 0;
    pwr_ready = 1'b1;
    pwr_down = 1'b0;
    drain_done = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (slip_valid) begin
        if (slip_busy) fail("slip command while the resampler is busy");
        if (!boundary) fail("slip command away from a boundary");
        slips++;
        if (slip_count > 0) drop_left = int'(slip_count);
        else repeat_left = -int'(slip_count);
      end

      drain_done <= 1'b0;
      if (drain) begin
        drains++;
        if (drain_clocks != 0) fail("second drain before the first ended");
        drain_clocks = DRAIN_CLOCKS;
      end else if (drain_clocks > 0) begin
        drain_clocks--;
        if (drain_clocks == 0) begin
          drain_done <= 1'b1;
          out_clocks = OUT_CLOCKS;
        end
      end else if (out_clocks > 0) begin
        out_clocks--;
      end

      // Five groups one after the other: ready falls with the first, down
      // rises with the last, and the reverse on wake
      if (pwr_sleep && !pwr_down) begin
        if (drain_clocks != 0) fail("SRAM sleep before the drain ended");
        pwr_clocks++;
        if (pwr_clocks == PWR_STEP_CLOCKS) pwr_ready <= 1'b0;
        if (pwr_clocks == 5 * PWR_STEP_CLOCKS) begin
          pwr_down <= 1'b1;
          pwr_clocks = 0;
        end
      end else if (!pwr_sleep && !pwr_ready) begin
        pwr_clocks++;
        if (pwr_clocks == PWR_STEP_CLOCKS) pwr_down <= 1'b0;
        if (pwr_clocks == 5 * PWR_STEP_CLOCKS) begin
          pwr_ready <= 1'b1;
          pwr_clocks = 0;
        end
      end
    end
  end

  // Port monitor
  int last_sample;
  int last_boundary;
  int flushes;
  int drain_flushes;
  int clears;
  int lock_acquired;
  int lock_lost;
  int int_fails;
  int acquisition;
  int win_count;
  int win_start;
  int data_windows;
  int windows_since_lock;
  int phase_answered;
  int int_answers;
  int restart_done;
  logic restart_pending;
  logic restart_drain_seen;
  logic restart_drained;
  int restart_launches;
  int restart_at;
  int restart_drain_at;
  int restart_launch_at;
  int epoch_boundary;
  int disable_at;
  logic data_seen;
  real worst_residual;
  int boundaries;
  int boundaries_off;
  logic lock_prev;
  logic timing_prev = 1'b0;
  logic signed [PHASE_W-1:0] freq_prev;
  logic signed [PHASE_W-1:0] int_freq;
  logic signed [INT_OFS_W-1:0] int_expected;
  sym_tag_t tag_prev;
  int win_prev;
  logic tag_prev_valid;
  acq_state_e states[$];
  cplx_t sample_seen;
  int generation;

  initial begin
    last_sample = -1;
    last_boundary = -1;
    flushes = 0;
    drain_flushes = 0;
    clears = 0;
    lock_acquired = 0;
    lock_lost = 0;
    int_fails = 0;
    acquisition = 0;
    win_count = 0;
    win_start = -1;
    data_windows = 0;
    windows_since_lock = 0;
    phase_answered = 0;
    int_answers = 0;
    restart_done = 0;
    restart_pending = 1'b0;
    restart_drain_seen = 1'b0;
    restart_drained = 1'b0;
    restart_launches = 0;
    restart_at = -1;
    restart_drain_at = -1;
    restart_launch_at = -1;
    epoch_boundary = -1;
    disable_at = -1;
    data_seen = 1'b0;
    worst_residual = 0.0;
    boundaries = 0;
    boundaries_off = 0;
    lock_prev = 1'b0;
    freq_prev = '0;
    tag_prev_valid = 1'b0;
    generation = 0;
    int_done = 1'b0;
    int_ok = 1'b0;
    int_offset = '0;
    phase_done = 1'b0;
    phase = '0;
    lock_valid = 1'b0;
    lock_corr = '0;
    lock_energy = '0;
  end

  // Warm-start bookkeeping
  int expect_off;
  int shift_expect;
  int spacing_adjust;
  int slip_events;
  int drift_events;
  int dropout_events;
  int warm_fail_events;
  int mode_change_events;
  int loop_resets;
  int tracking_starts;
  int sleeps_warm;
  int resume_index;
  int warm_starts;
  real warm_figures[$];
  logic in_gap;
  logic input_was_off;
  logic warm_window;
  acq_state_e state_prev;

  initial begin
    expect_off = 0;
    shift_expect = 0;
    spacing_adjust = 0;
    slip_events = 0;
    drift_events = 0;
    dropout_events = 0;
    warm_fail_events = 0;
    mode_change_events = 0;
    loop_resets = 0;
    tracking_starts = 0;
    sleeps_warm = 0;
    resume_index = -1;
    warm_starts = 0;
    in_gap = 1'b0;
    input_was_off = 1'b0;
    warm_window = 1'b0;
    state_prev = ACQ_IDLE;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // State order
      if (states.size() == 0 || states[$] != status.state) states.push_back(status.state);
      if (status.state == ACQ_TRACK && state_prev != ACQ_TRACK) tracking_starts++;
      if (status.state == ACQ_SLEEP && state_prev != ACQ_SLEEP && timing_valid) sleeps_warm++;
      if (status.state == ACQ_TRACK && state_prev == ACQ_VERIFY) begin
        // The verify moved the boundary onto the correlation peak
        expect_off = 0;
        warm_window = 1'b1;
        last_boundary = -1;
      end
      if (status.state == ACQ_VERIFY || status.state == ACQ_SLEEP) begin
        data_seen = 1'b0;
        last_boundary = -1;
        in_gap = 1'b1;
      end

      // Frequency changes only at boundaries
      if (freq_acq != freq_prev && !boundary && timing_valid && timing_prev) begin
        fail("frequency word changed away from a boundary");
      end
      freq_prev   = freq_acq;
      timing_prev = timing_valid;
      if (slip_valid && scenario != 3) fail("slip without a request");

      if (flush) begin
        flushes++;
        if (status.state == ACQ_SLEEP) drain_flushes++;
        generation++;
        data_seen = 1'b0;
        last_boundary = -1;
        win_count = 0;
        expect_off = 0;
        shift_expect = 0;
      end
      // Restart while tracking: no window and no flush until the held symbols
      // are out, then a cold launch
      if (restart) begin
        restart_pending = 1'b1;
        restart_at = clocks;
      end
      if (restart_pending) begin
        if (win_first) fail("window opened while the old epoch drains");
        if (flush) fail("flush at a restart commit while tracking");
        if (drain) begin
          if (restart_drain_seen) fail("second drain for one restart");
          restart_drain_seen = 1'b1;
          restart_drain_at   = clocks;
        end
        if (drain_done && restart_drain_seen) restart_drained = 1'b1;
        if (loop_reset) begin
          if (!restart_drained) fail("cold start before the restart drain ended");
          restart_pending = 1'b0;
          restart_launches++;
          restart_launch_at = clocks;
          generation++;
          data_seen = 1'b0;
          last_boundary = -1;
          win_count = 0;
          expect_off = 0;
          shift_expect = 0;
        end
      end
      if (est_clear) clears++;
      if (loop_reset) loop_resets++;
      if (ev_int_fail) int_fails++;
      if (ev_slip) slip_events++;
      if (ev_drift) drift_events++;
      if (ev_dropout) dropout_events++;
      if (ev_warm_fail) warm_fail_events++;
      if (ev_mode_change) mode_change_events++;
      if (ev_lock_acquired) begin
        lock_acquired++;
        windows_since_lock = 0;
        if (lock_prev) fail("lock event while already locked");
        if (!status.lock || status.state != ACQ_LOCKED) fail("lock event without the locked state");
        if (abs_real(residual(freq_acq)) > worst_residual)
          worst_residual = abs_real(residual(freq_acq));
        if (abs_real(residual(freq_acq)) > 0.02) begin
          fail($sformatf("residual offset %f carriers at lock", residual(freq_acq)));
        end
      end
      if (ev_lock_lost) lock_lost++;
      lock_prev = status.lock;
      if (status.asleep && (win_valid || !pwr_down))
        fail("asleep with a window or without power down");

      // Input resuming after a gap starts the warm-start count
      if (mute || !pwr_ready) input_was_off = 1'b1;
      if (in_gap && input_was_off && resume_index < 0 && in_valid && status.state == ACQ_VERIFY) begin
        resume_index  = fed;
        input_was_off = 1'b0;
      end

      // Boundary against the true first guard sample
      if (boundary) begin
        if (!timing_valid) fail("boundary without valid timing");
        if (status.state != ACQ_VERIFY && status.state != ACQ_SLEEP && state_prev != ACQ_VERIFY
            && status.state != ACQ_SCAN) begin
          int off;
          off = wrap(last_sample + offset - expect_off, period);
          if (last_boundary >= 0 && last_sample - last_boundary != int'(period) + spacing_adjust) begin
            fail($sformatf("boundary after %0d samples", last_sample - last_boundary));
          end
          last_boundary = last_sample;
          if (off != 0) boundaries_off++;
          boundaries++;
          if (off > 2 || off < -2 || (!warm_window && (off > 1 || off < -1))) begin
            fail($sformatf("boundary at sample %0d, true boundary off by %0d", last_sample, off));
          end
        end
        spacing_adjust = 0;
        if (int'(status.timing) >= int'(period)) fail("timing outside the period");
      end

      // A slip moves the boundaries after the one that carries it
      if (slip_valid) begin
        expect_off += int'(slip_count);
        shift_expect   = int'(slip_count);
        spacing_adjust = int'(slip_count);
      end

      // Windows
      if (win_valid) begin
        if (win_data != sample_seen) fail("window sample differs from the input");
        if (win_first) begin
          if (win_count != 0) fail($sformatf("window cut after %0d samples", win_count));
          win_count = 1;
          win_start = last_sample;
          check_window();
        end else begin
          win_count++;
          if (win_count > int'(fft_size)) fail("window longer than N");
        end
        if (win_count == int'(fft_size)) begin
          window_end();
          win_count = 0;
        end
      end

      if (valid) begin
        last_sample = drive_index;
        sample_seen = data;
      end
      state_prev = status.state;
    end
  end

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Tag checks at the first sample of a window
  function automatic void check_window();
    int symbol;
    int off;
    symbol = symbol_at(win_start);
    off = wrap(win_start + offset - int'(guard_size - backoff) - expect_off, period);
    if (off > 2 || off < -2 || (!warm_window && (off > 1 || off < -1))) begin
      fail($sformatf("window starts %0d samples away from its place", off));
    end
    if (win_tag.mode != MODE_2K || win_tag.guard != guard_e'(guard_arg)) fail("tag mode or guard");
    if (win_tag.bank != sel.bank || win_tag.map_bank != sel.map_bank) fail("tag bank");
    if (int'(win_tag.shift) != shift_expect) begin
      fail($sformatf("tag shift %0d, expected %0d", win_tag.shift, shift_expect));
    end
    shift_expect = 0;
    if (win_tag.exponent != 0 || win_tag.drop) fail("tag exponent or drop");
    if (epoch_boundary >= 0 && last_boundary >= epoch_boundary && win_tag.epoch != 8'd6) begin
      fail($sformatf("tag epoch %0d after the commit at a boundary", win_tag.epoch));
    end
    if ((epoch_boundary < 0 || last_boundary < epoch_boundary) && win_tag.epoch != 8'd5) begin
      fail($sformatf("tag epoch %0d before the commit", win_tag.epoch));
    end

    // Index and kind against the previous window
    if (tag_prev_valid) begin
      int periods;
      periods = symbol - symbol_at(win_prev);
      if (win_tag.index - tag_prev.index == 0 || win_tag.index - tag_prev.index >= (1 << 19)) begin
        fail("tag index not increasing");
      end
      case (win_tag.kind)
        KIND_INT_B, KIND_PHASE_B: begin
          if (tag_prev.kind != sym_kind_e'(win_tag.kind - 1) || periods != 1
              || win_tag.index != tag_prev.index + 1) begin
            fail($sformatf("kind %0d does not follow its first window", win_tag.kind));
          end
        end
        KIND_INT_A: begin
          if (tag_prev.kind == KIND_INT_B && periods < 2)
            fail("integer search retried without a skip");
        end
        KIND_DATA: begin
          if (tag_prev.kind == KIND_DATA && !win_tag.gap
              && (periods != 1 || win_tag.index != tag_prev.index + 1)) begin
            fail("data windows not one per period");
          end
          // Through a warm gap the index counts transmitter symbols
          if (tag_prev.kind == KIND_DATA && win_tag.gap) begin
            $display("TB gap: index moved by %0d over %0d transmitter periods",
                     win_tag.index - tag_prev.index, periods);
          end
          if (tag_prev.kind == KIND_DATA && win_tag.gap && win_tag.index - tag_prev.index != periods) begin
            fail($sformatf(
                 "index moved by %0d over %0d periods of a gap",
                 win_tag.index - tag_prev.index,
                 periods
                 ));
          end
        end
        default: ;
      endcase
    end
    if (win_tag.kind == KIND_INT_A) int_freq = freq_acq;
    if (win_tag.kind == KIND_PHASE_A) phase_a_index = int'(win_tag.index);

    // Data symbols: gap on the first only, scattered-pilot phase from the index
    if (win_tag.kind == KIND_DATA) begin
      data_windows++;
      windows_since_lock++;
      if (!track_en) fail("data window without tracking");
      if (win_tag.gap != !data_seen) fail($sformatf("gap flag %0d", win_tag.gap));
      data_seen = 1'b1;
      if (win_tag.index % 4 != (symbol + first_symbol) % 4) begin
        fail($sformatf("index %0d on transmitter symbol %0d", win_tag.index, symbol + first_symbol
             ));
      end
      if (win_tag.gap && resume_index >= 0) begin
        warm_figures.push_back(real'(win_start - resume_index) / real'(period));
        $display("TB warm start %0d: first data window %.2f symbol periods after the input resumed",
                 warm_figures.size(), warm_figures[$]);
      end
      if (win_tag.gap && in_gap) warm_starts++;
      in_gap = 1'b0;
      resume_index = -1;
    end else begin
      if (!win_tag.gap) fail("acquisition window without gap");
      if (track_en) fail("acquisition window while tracking");
      in_gap = 1'b0;
      resume_index = -1;
      warm_window = 1'b0;
    end
    tag_prev = win_tag;
    win_prev = win_start;
    tag_prev_valid = 1'b1;
  endfunction

  // Behavioural pilot unit: answers after the window that completes a request
  function automatic void window_end();
    int symbol;
    symbol = symbol_at(win_start);
    case (tag_prev.kind)
      KIND_INT_B: begin
        real r;
        r = residual(int_freq);
        int_expected = INT_OFS_W'($rtoi(r >= 0.0 ? r + 0.5 : r - 0.5));
        int_answers++;
        fork
          answer_int(generation,
                     !(acquisition == 0 && (scenario == 2 || (scenario == 0 && int_answers == 1))),
                     int_expected);
        join_none
      end
      KIND_PHASE_B: begin
        // The stream carries no pilots, so we number its symbols here such
        // that the index must move by phase_shift (plus one per acquisition)
        int p;
        p = (phase_a_index + phase_shift + acquisition) % 4;
        first_symbol = (p - (symbol - 1) % 4 + 4) % 4;
        fork
          answer_phase(generation, 2'(p));
        join_none
      end
      KIND_DATA: begin
        logic pass;
        pass = lock_passes();
        if (lock_fail_once && tag_prev.gap) begin
          pass = 1'b0;
          lock_fail_once = 1'b0;
        end
        fork
          answer_lock(generation, pass);
        join_none
      end
      default: ;
    endcase
  endfunction

  // Lock reports: pass, except N_LOSS failures after four locked symbols in scenario 0
  function automatic logic lock_passes();
    return !(scenario == 0 && acquisition == 0 && lock_acquired == 1 && windows_since_lock > 4);
  endfunction

  task automatic answer_int(int gen, logic ok, logic signed [INT_OFS_W-1:0] value);
    repeat (INT_DELAY) @(posedge clk);
    if (gen == generation) begin
      int_done <= 1'b1;
      int_ok <= ok;
      int_offset <= value;
      @(posedge clk);
      int_done <= 1'b0;
    end
  endtask

  task automatic answer_phase(int gen, logic [1:0] value);
    repeat (PHASE_DELAY) @(posedge clk);
    if (gen == generation) begin
      phase_done <= 1'b1;
      phase <= value;
      phase_answered++;
      @(posedge clk);
      phase_done <= 1'b0;
    end
  endtask

  task automatic answer_lock(int gen, logic pass);
    repeat (LOCK_DELAY) @(posedge clk);
    if (gen == generation) begin
      lock_valid  <= 1'b1;
      lock_corr   <= pass ? 32'd900 : 32'd100;
      lock_energy <= 32'd1000;
      @(posedge clk);
      lock_valid <= 1'b0;
    end
  endtask

  // Scenario steps
  logic lock_fail_once;
  int   step;
  int   step_windows;
  int   asleep_slots;

  initial begin
    started = 1'b0;
    overrun_done = 1'b0;
    fft_overrun = 1'b0;
    enable = 1'b0;
    slip_req_valid = 1'b0;
    slip_req_count = '0;
    drift = 1'b0;
    sleep = 1'b0;
    lock_fail_once = 1'b0;
    step = 0;
    step_windows = 0;
    asleep_slots = 0;
  end

  // Scenarios 3 and 4 advance one step after a few locked windows each, and a
  // warm gap waits until the branch could also park (scan_ready). Sleep
  // is requested as a window opens, never between a boundary and the window
  // planned at it.
  // Gaps are timed in sample slots, so they follow the stream.
  always @(posedge clk) begin
    slip_req_valid <= 1'b0;
    drift <= 1'b0;
    if (rst_n && !finished && (scenario == 3 || scenario == 4)) begin
      if (win_first && win_tag.kind == KIND_DATA) step_windows++;
      if (scenario == 3) begin
        case (step)
          0:
          if (lock_acquired == 1 && step_windows >= 3) begin
            slip_req_valid <= 1'b1;
            slip_req_count <= 4'sd3;
            step = 1;
            step_windows = 0;
          end
          1:
          if (slips == 1 && step_windows >= 3) begin
            slip_req_valid <= 1'b1;
            slip_req_count <= -4'sd2;
            step = 2;
            step_windows = 0;
          end
          2:
          if (slips == 2 && step_windows >= 3) begin
            drift <= 1'b1;
            step = 3;
          end
          3:
          if (lock_acquired == 2 && step_windows >= 3 && scan_ready) begin
            mute = 1'b1;
            step = 4;
          end
          4:
          if (mute && fed > mute_slots_end()) begin
            mute = 1'b0;
            step = 5;
            step_windows = 0;
          end
          5:
          if (lock_acquired == 3 && step_windows >= 3 && scan_ready && win_first) begin
            sleep <= 1'b1;
            cfo_step_from = fed;
            cfo_true = cfo_true + CFO_STEP;
            step = 6;
          end
          6:
          if (status.asleep) begin
            asleep_slots = fed + 4 * int'(period);
            step = 7;
          end
          7:
          if (fed > asleep_slots) begin
            sleep <= 1'b0;
            step = 8;
            step_windows = 0;
          end
          8: if (lock_acquired == 4 && step_windows >= 4) finished = 1'b1;
          default: ;
        endcase
      end else begin
        case (step)
          0:
          if (lock_acquired == 1 && step_windows >= 3 && scan_ready && win_first) begin
            sleep <= 1'b1;
            step = 1;
          end
          1:
          if (status.asleep) begin
            asleep_slots = fed + 3 * int'(period);
            step = 2;
          end
          2:
          if (fed > asleep_slots) begin
            sleep <= 1'b0;
            lock_fail_once = 1'b1;
            step = 3;
            step_windows = 0;
          end
          3:
          if (lock_acquired == 2 && step_windows >= 3 && scan_ready) begin
            mute = 1'b1;
            step = 4;
          end
          4:
          if (fed > mute_slots_end()) begin
            // The signal moves a third of a period while the input is away
            jump_samples = int'(period) / 3;
            mute = 1'b0;
            step = 5;
            step_windows = 0;
          end
          5: if (lock_acquired == 3 && step_windows >= 4) finished = 1'b1;
          default: ;
        endcase
      end
    end
  end

  // Tuner model. It switches channels when it raises the acknowledge, and
  // drops the acknowledge some clocks after the request falls.
  localparam int unsigned ACK_DROP_CLOCKS = 20;
  localparam int unsigned RESTORE_CLOCKS = 4;
  int tuner_delay;
  int tuner_count;
  logic tuner_dead;
  int scan_step;
  int scan_windows;
  int restore_clock;
  int ack_clock;
  logic restoring;
  logic req_prev;
  int a_first_symbol;
  logic signed [INT_OFS_W-1:0] a_int_expected;
  logic ctx_load_prev;
  sym_tag_t a_tag;
  int a_win;
  int timeouts;
  int ctx_loads;
  int retunes;

  initial begin
    retune_ack = 1'b0;
    scan_park = 1'b0;
    scan_restore = 1'b0;
    tuner_delay = 400;
    tuner_count = 0;
    tuner_dead = 1'b0;
    scan_step = 0;
    scan_windows = 0;
    restore_clock = -1;
    ack_clock = -1;
    restoring = 1'b0;
    req_prev = 1'b0;
    timeouts = 0;
    ctx_loads = 0;
    ctx_load_prev = 1'b0;
    retunes = 0;
  end

  // Loop words and output hold of each channel as erd_trk and erd_plt would
  // hold them. Channel A is parked with its output still held in scenarios 5
  // and 7, and released with a batch-driven word in 6. The scanned channel B
  // is always the other way, so a save after the retune shows.
  logic a_held;

  assign a_held = scenario != 6;

  always_comb begin
    freq_trk = on_b ? -32'sd777 : 32'sd12345;
    trk_status = '0;
    trk_status.ratio_adj = on_b ? -32'sd5 : 32'sd4242;
    trk_status.gear = !on_b;
    trk_status.sco_batch = on_b ? a_held : !a_held;
    data_held = on_b ? !a_held : a_held;
  end

  task automatic switch_channel();
    generation++;
    if (!on_b) begin
      a_first_symbol = first_symbol;
      a_int_expected = int_expected;
      a_tag = tag_prev;
      a_win = win_prev;
      tag_prev_valid = 1'b0;
      last_boundary = -1;
      data_seen = 1'b0;
      offset = offset_b;
      cfo_true = cfo_b;
      on_b = 1'b1;
    end else begin
      first_symbol = a_first_symbol;
      int_expected = a_int_expected;
      tag_prev = a_tag;
      win_prev = a_win;
      tag_prev_valid = 1'b1;
      last_boundary = -1;
      offset = offset_a;
      cfo_true = cfo_a;
      data_seen = 1'b0;
      on_b = 1'b0;
      // The parked channel's timing moved while the branch was away
      if (scenario == 6) jump_samples = int'(period) / 3;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      retune_ack <= 1'b0;
      tuner_count = 0;
    end else if (retune_req && !retune_ack && !tuner_dead) begin
      tuner_count++;
      if (tuner_count >= tuner_delay) begin
        retune_ack <= 1'b1;
        tuner_count = 0;
        retunes++;
        ack_clock = int'(clocks);
        switch_channel();
      end
    end else if (!retune_req && retune_ack) begin
      tuner_count++;
      if (tuner_count >= ACK_DROP_CLOCKS) begin
        retune_ack <= 1'b0;
        tuner_count = 0;
      end
    end
  end

  // Scan checks and steps
  always @(posedge clk) begin
    scan_park <= 1'b0;
    scan_restore <= 1'b0;
    if (rst_n && !finished) begin
      if (retune_req && !req_prev && drain_clocks != 0)
        fail("retune request before the drain ended");
      if (retune_req && !req_prev && scan_step == 1 && !out_empty)
        fail("retune request while drained symbols are still leaving the output");
      if (retune_req && !req_prev && retune_ack)
        fail("retune request while the acknowledge is high");
      if (!retune_req && req_prev && !retune_ack)
        fail("retune request dropped without an acknowledge");
      req_prev = retune_req;
      if (ev_retune_timeout) begin
        timeouts++;
        if (!retune_req) fail("request dropped at the timeout");
      end

      // Nothing of the scanned channel goes out as the restored service
      if (restoring && !retune_ack && int'(clocks) - restore_clock > 2 && (win_first || track_en)) begin
        fail("window or tracking before the restore acknowledge");
      end
      if (ctx_load) begin
        ctx_loads++;
        if (!restoring || ack_clock < 0) fail("context loaded without an acknowledge");
        else if (int'(clocks) - ack_clock > int'(RESTORE_CLOCKS))
          fail($sformatf("context loaded %0d clocks after the acknowledge", int'(clocks) - ack_clock
               ));
        $display("TB restore: context loaded %0d clocks after the tuner acknowledge",
                 int'(clocks) - ack_clock);
        if (ctx_freq != 32'sd12345 || ctx_ratio != 32'sd4242 || !ctx_gear)
          fail("restored loop words differ from the parked ones");
        if (ctx_data_held != a_held || ctx_sco_batch != !a_held)
          fail($sformatf("restored output hold %0d and SCO_BATCH %0d, the parked channel had %0d and %0d",
                         ctx_data_held, ctx_sco_batch, a_held, !a_held));
        restoring = 1'b0;
      end
      // INT_EST follows the restored channel
      if (ctx_load_prev && status.int_offset != int_expected) begin
        fail($sformatf(
             "integer offset %0d after the restore, the parked channel had %0d",
             status.int_offset,
             int_expected
             ));
      end
      ctx_load_prev = ctx_load;

      if (win_first && win_tag.kind == KIND_DATA) scan_windows++;
      if (scenario >= 5) begin
        case (scan_step)
          0: begin
            tuner_dead = scenario == 7;
            if (lock_acquired == 1 && scan_windows >= 3 && scan_ready) begin
              scan_park <= 1'b1;
              scan_step = 1;
            end
          end
          1: begin
            // After the timeout the park still waits, then completes on the late acknowledge
            if (scenario == 7 && timeouts == 1 && tuner_dead) begin
              if (status.state != ACQ_SCAN || !scan_busy || !retune_req || scan_valid != 2'b10)
                fail("not waiting parked with slot 1 valid after the timeout");
              tuner_dead = 1'b0;
            end
            if (on_b && lock_acquired == 2 && scan_windows >= 3 && !scan_busy) begin
              // The scanned channel's estimates are readable
              if (abs_real(
                      residual(status.freq)
                  ) > 0.02 || status.mode != MODE_2K || status.guard != guard_e'(guard_arg) ||
                      !status.timing_valid)
                fail("estimates of the scanned channel");
              if (scan_valid != 2'b10 || !scan_last_slot) fail("scan status after the park");
              // A late acknowledge: the tuner keeps the scanned channel for three periods
              tuner_delay = 3 * 8 * int'(period);
              if (scenario == 6) bank[1].mode = MODE_8K;
              scan_restore <= 1'b1;
              restoring = 1'b1;
              restore_clock = int'(clocks);
              ack_clock = -1;
              scan_windows = 0;
              scan_step = 2;
            end
          end
          2: begin
            if (lock_acquired == 3 && scan_windows >= 4) finished = 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  // End of a mute, in stream samples from its start
  int mute_from;
  always @(posedge clk) begin
    if (!mute) mute_from = fed;
  end

  function automatic int mute_slots_end();
    return mute_from + (scenario == 3 ? 3 : 2) * int'(period);
  endfunction

  always @(posedge clk) begin
    enable <= started && disable_at < 0;
    if (rst_n && !finished) begin
      if (flush || (scenario == 1 && loop_reset && restart_done != 0 && acquisition == 0))
        acquisition++;

      // Scenario 1: restart commit on the third locked symbol, then a commit
      // on a boundary, then disable
      if (scenario == 1 && acquisition == 0 && lock_acquired == 1 && windows_since_lock == 3
          && restart_done == 0) begin
        restart <= 1'b1;
        restart_done = 1;
      end else begin
        restart <= 1'b0;
        if (restart_done == 1) restart_done = 2;
      end
      if (scenario == 1 && acquisition == 1 && lock_acquired == 2 && epoch_boundary < 0 && boundary) begin
        sel.epoch <= 8'd6;
        epoch_boundary = last_sample;
      end
      if (scenario == 1 && epoch_boundary >= 0 && windows_since_lock >= 6 && disable_at < 0) begin
        disable_at = last_sample;
      end
      if (scenario == 1 && disable_at >= 0 && last_sample > disable_at + 3 * int'(period)) begin
        finished = 1'b1;
      end
      if (scenario == 0 && lock_acquired == 2 && windows_since_lock >= 4) finished = 1'b1;

      // Scenario 2: FFT overrun on the second locked symbol
      fft_overrun <= 1'b0;
      if (scenario == 2 && acquisition == 1 && lock_acquired == 1 && windows_since_lock == 2 && !overrun_done) begin
        fft_overrun <= 1'b1;
        overrun_done = 1'b1;
      end
      if (scenario == 2 && acquisition == 2 && lock_acquired == 2 && windows_since_lock >= 2)
        finished = 1'b1;
    end
  end

  // Expected results
  task automatic report();
    acq_state_e expected[$];
    int expected_flushes;
    int expected_int_fails;
    int expected_locks;
    int expected_lost;
    real worst_warm;
    expected = '{
        ACQ_IDLE,
        ACQ_DETECT,
        ACQ_FINE,
        ACQ_FRAC,
        ACQ_INT,
        ACQ_PHASE,
        ACQ_FRAC2,
        ACQ_TRACK,
        ACQ_LOCKED,
        ACQ_DETECT,
        ACQ_FINE,
        ACQ_FRAC,
        ACQ_INT,
        ACQ_PHASE,
        ACQ_FRAC2,
        ACQ_TRACK,
        ACQ_LOCKED
    };
    expected_flushes = scenario <= 1 ? 1 : 2;
    expected_int_fails = scenario == 0 ? 1 : scenario == 2 ? 4 : 0;
    expected_locks = 2;
    expected_lost = scenario == 0 ? 1 : 0;
    if (scenario == 1) expected.push_back(ACQ_IDLE);
    if (scenario == 2) begin
      expected = '{
          ACQ_IDLE,
          ACQ_DETECT,
          ACQ_FINE,
          ACQ_FRAC,
          ACQ_INT,
          ACQ_DETECT,
          ACQ_FINE,
          ACQ_FRAC,
          ACQ_INT,
          ACQ_PHASE,
          ACQ_FRAC2,
          ACQ_TRACK,
          ACQ_LOCKED,
          ACQ_DETECT,
          ACQ_FINE,
          ACQ_FRAC,
          ACQ_INT,
          ACQ_PHASE,
          ACQ_FRAC2,
          ACQ_TRACK,
          ACQ_LOCKED
      };
    end
    if (scenario == 3) begin
      // Drift, dropout and wake each end in a warm start
      expected = '{
          ACQ_IDLE,
          ACQ_DETECT,
          ACQ_FINE,
          ACQ_FRAC,
          ACQ_INT,
          ACQ_PHASE,
          ACQ_FRAC2,
          ACQ_TRACK,
          ACQ_LOCKED,
          ACQ_VERIFY,
          ACQ_TRACK,
          ACQ_LOCKED,
          ACQ_VERIFY,
          ACQ_TRACK,
          ACQ_LOCKED,
          ACQ_SLEEP,
          ACQ_VERIFY,
          ACQ_TRACK,
          ACQ_LOCKED
      };
      // The sleep comes three data windows after the warm start, so its held symbols are
      // flushed instead of drained
      expected_flushes = 3;
      expected_locks = 4;
    end
    if (scenario == 4) begin
      // The failed pilot check after the wake retries, the hidden jump fails twice
      expected = '{
          ACQ_IDLE,
          ACQ_DETECT,
          ACQ_FINE,
          ACQ_FRAC,
          ACQ_INT,
          ACQ_PHASE,
          ACQ_FRAC2,
          ACQ_TRACK,
          ACQ_LOCKED,
          ACQ_SLEEP,
          ACQ_VERIFY,
          ACQ_TRACK,
          ACQ_VERIFY,
          ACQ_TRACK,
          ACQ_LOCKED,
          ACQ_VERIFY,
          ACQ_DETECT,
          ACQ_FINE,
          ACQ_FRAC,
          ACQ_INT,
          ACQ_PHASE,
          ACQ_FRAC2,
          ACQ_TRACK,
          ACQ_LOCKED
      };
      expected_flushes = 3;
      expected_locks = 3;
    end
    if (scenario >= 5) begin
      acq_state_e cold_states[$];
      cold_states = '{
          ACQ_DETECT,
          ACQ_FINE,
          ACQ_FRAC,
          ACQ_INT,
          ACQ_PHASE,
          ACQ_FRAC2,
          ACQ_TRACK,
          ACQ_LOCKED
      };
      expected = '{ACQ_IDLE};
      expected = {expected, cold_states, ACQ_SCAN};
      expected = {expected, cold_states, ACQ_SCAN};
      expected.push_back(ACQ_VERIFY);
      if (scenario == 6) expected = {expected, cold_states};
      else expected = {expected, ACQ_TRACK, ACQ_LOCKED};
      expected_flushes = scenario == 6 ? 2 : 1;
      expected_locks   = 3;
      if (timeouts != (scenario == 7 ? 1 : 0)) fail($sformatf("%0d retune timeouts", timeouts));
      if (ctx_loads != 1) fail($sformatf("%0d context loads", ctx_loads));
      if (retunes != 2) fail($sformatf("%0d retunes", retunes));
      if (scan_valid != 2'b00) fail("slot still valid after the restore");
    end
    if (states.size() != expected.size()) begin
      fail($sformatf("%0d state changes, expected %0d", states.size(), expected.size()));
    end
    foreach (states[i]) begin
      if (i < expected.size() && states[i] != expected[i]) begin
        fail($sformatf("state %0d is %0d, expected %0d", i, states[i], expected[i]));
      end
    end
    if (int_fails != expected_int_fails) fail($sformatf("%0d integer failures", int_fails));
    if (lock_acquired != expected_locks) fail($sformatf("%0d lock events", lock_acquired));
    if (lock_lost != expected_lost) fail($sformatf("%0d loss events", lock_lost));
    if (flushes != expected_flushes) fail($sformatf("%0d flushes", flushes));
    if (scenario == 2 && !overrun_done) fail("overrun never raised");

    // Clear at every start of tracking, every flush and every warm sleep, where a flush in
    // place of the sleep's drain shares the sleep's clear; loop reset at every cold launch only
    if (clears != tracking_starts + flushes - drain_flushes +
        (scenario >= 3 || scenario == 1 ? 1 : 0)) begin
      fail($sformatf(
           "%0d estimator clears for %0d tracking starts and %0d flushes",
           clears,
           tracking_starts,
           flushes
           ));
    end
    if (loop_resets != (scenario == 2 || scenario == 6 ? 3 : scenario == 3 ? 1 : 2)) begin
      fail($sformatf("%0d loop resets", loop_resets));
    end
    if (status.int_offset != int_expected) fail("integer offset in the status");
    if (scenario == 1 && (timing_valid || track_en || status.state != ACQ_IDLE))
      fail("not idle after disable");
    if (scenario == 1 && epoch_boundary < 0) fail("commit on a boundary never made");

    // Events of the warm scenarios
    if (slip_events != (scenario == 3 ? 2 : 0) || slips != slip_events)
      fail($sformatf("%0d slip events for %0d slips", slip_events, slips));
    if (drift_events != (scenario == 3 ? 1 : 0)) fail($sformatf("%0d drift events", drift_events));
    if (dropout_events != (scenario == 3 || scenario == 4 ? 1 : 0))
      fail($sformatf("%0d dropout events", dropout_events));
    if (warm_fail_events != (scenario == 4 || scenario == 6 ? 1 : 0))
      fail($sformatf("%0d warm-fail events", warm_fail_events));
    if (mode_change_events != 0) fail("mode change without a monitor");
    if (drains != (scenario >= 3 || scenario == 1 ? 1 : 0)) fail($sformatf("%0d drains", drains));
    if (scenario == 1) begin
      if (restart_launches != 1 || restart_pending)
        fail($sformatf("%0d cold starts after the restart", restart_launches));
      else
        $display(
            "TB restart: drain %0d clocks after the commit, cold start %0d clocks after it",
            restart_drain_at - restart_at,
            restart_launch_at - restart_at
        );
    end
    if (scenario == 3 && warm_figures.size() != 2)
      fail($sformatf("%0d warm-start figures", warm_figures.size()));
    if (scenario == 4 && warm_figures.size() != 1)
      fail($sformatf("%0d warm-start figures", warm_figures.size()));
    worst_warm = 0.0;
    foreach (warm_figures[i]) begin
      if (warm_figures[i] > worst_warm) worst_warm = warm_figures[i];
    end
    if (worst_warm > 4.0) fail($sformatf("warm start took %.2f symbol periods", worst_warm));
    $display(
        "TB figures: %0d data windows, %0d of %0d boundaries one sample off, residual at lock %.4f carriers, integer offset %0d, worst warm start %.2f periods",
        data_windows, boundaries_off, boundaries, worst_residual, int'(int_expected), worst_warm);
    if (errors == 0) $display("TB PASS scenario %0d", scenario);
    else $display("TB FAIL %0d errors", errors);
    $finish;
  endtask

  // Watchdog, longer for the scan scenarios that acquire three times
  always @(posedge clk) begin
    clocks++;
    if (clocks > WATCHDOG_CLOCKS + (scenario >= 5 ? WATCHDOG_CLOCKS / 2 : 0)) begin
      $display("TB FAIL watchdog after %0d clocks", clocks);
      $finish;
    end
  end

endmodule
