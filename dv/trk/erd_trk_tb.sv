// erd_trk testbench: fits, SCO estimate, loops, gear and window drift against the model

module erd_trk_tb;
  import erd_pkg::*;
  import erd_trk_tb_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 64'd120_000_000;
  localparam real SAMPLE_S = 7.0 / 64.0 * 1.0e-6;

  logic clk = 1'b0;
  always #1.5625 clk = !clk;

  erd_trk_tb_if tb_if (.clk(clk));

  erd_trk u_dut (
      .i_clk           (clk),
      .i_rst_n         (tb_if.rst_n),
      .i_bank          (tb_if.bank),
      .i_clear         (tb_if.clear),
      .i_loop_reset    (tb_if.loop_reset),
      .i_track_en      (tb_if.track_en),
      .i_lock          (tb_if.lock),
      .i_lock_miss     (tb_if.lock_miss),
      .i_ctx_load      (1'b0),
      .i_ctx_freq      ('0),
      .i_ctx_ratio     ('0),
      .i_ctx_gear      (1'b0),
      .i_ctx_sco_batch (1'b0),
      .i_sco_forget    (tb_if.sco_forget),
      .i_seed_valid    (1'b0),
      .i_seed          ('0),
      .i_sp_valid      (tb_if.sp_valid),
      .i_sp            (tb_if.sp),
      .i_sp_tag        (tb_if.sp_tag),
      .i_cpe_valid     (tb_if.cpe_valid),
      .i_cpe           (tb_if.cpe),
      .i_cpe_tag       (tb_if.cpe_tag),
      .i_delay_valid   (tb_if.delay_valid),
      .i_delay         (tb_if.delay),
      .i_delay_tag     (tb_if.delay_tag),
      .o_freq_trk      (tb_if.freq_trk),
      .o_ratio_adj     (tb_if.ratio_adj),
      .o_slip_req_valid(tb_if.slip_req_valid),
      .o_slip_req_count(tb_if.slip_req_count),
      .o_drift         (tb_if.drift),
      .o_fit_valid     (tb_if.fit_valid),
      .o_fit_a         (tb_if.fit_a),
      .o_fit_b         (tb_if.fit_b),
      .o_sco_valid     (tb_if.sco_valid),
      .o_sco_est       (tb_if.sco_est),
      .o_status        (tb_if.status)
  );

  trk_env env;
  string test_name;
  string result_path;
  string notes = "";
  int unsigned seed;
  int extra_checks;
  int extra_errors;

  // Verdict
  task automatic finish(string why = "");
    int fd;
    int checks;
    int errors;
    checks = env.board.checks + extra_checks;
    errors = env.board.errors + extra_errors + env.model.ambiguous;
    if (why != "") errors++;
    fd = $fopen(result_path, "w");
    if (errors == 0 && checks > 0) begin
      $fdisplay(fd, "PASS");
      $fdisplay(fd, "%s: %0d checks, seed %0d; %s%s", test_name, checks, seed, env.board.summary(),
                notes);
    end else begin
      $fdisplay(fd, "FAIL");
      if (why != "") $fdisplay(fd, "%s", why);
      else if (env.model.ambiguous > 0)
        $fdisplay(
            fd,
            "%0d of %0d checks failed, %0d stimulus decisions too close to a threshold (%s)",
            errors - env.model.ambiguous,
            checks,
            env.model.ambiguous,
            env.model.ambiguous_note
        );
      else $fdisplay(fd, "%0d of %0d checks failed", errors, checks);
      $fdisplay(fd, "%s%s", env.board.summary(), notes);
    end
    $fclose(fd);
    $display("erd_trk_tb: %s: %0d checks, %0d errors; %s%s", test_name, checks, errors,
             env.board.summary(), notes);
    $finish;
  endtask

  longint unsigned cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES) finish($sformatf("watchdog after %0d cycles", cycles));
  end

  task automatic extra(bit ok, string what);
    extra_checks++;
    if (!ok) begin
      extra_errors++;
      $display("erd_trk_tb: FAIL %s", what);
    end
  endtask

  // Register bank with the reset gains of the GAIN registers
  function automatic cfg_bank_t base_bank(int f, int m, int gear_symbols);
    cfg_bank_t b;
    b = '0;
    b.sp_spacing = 5'd12;
    b.sp_shift = 5'd3;
    b.boost = BOOST_4_3;
    b.trk_f = 7'(f);
    b.trk_m = 6'(m);
    b.gear_symbols = 8'(gear_symbols);
    for (int mode = 0; mode < 3; mode++) begin
      for (int loop = 0; loop < 2; loop++) begin
        for (int g = 0; g < 2; g++) begin
          b.kp[mode][loop][g] = GAIN_W'(16'h1000 << mode);
          b.ki[mode][loop][g] = GAIN_W'(16'h0800 << mode);
        end
      end
      set_gain(b, mode, LOOP_SCO, 0, 16'hC000, 0);
      set_gain(b, mode, LOOP_SCO, 1, 16'h8000, 0);
      b.sco_steady_kp[mode] = GAIN_W'(16'h4000);
      b.sco_steady_ki[mode] = '0;
    end
    return b;
  endfunction

  function automatic void set_gain(ref cfg_bank_t b, input int mode, int loop, int g, int kp,
                                   int ki);
    b.kp[mode][loop][g] = GAIN_W'(kp);
    b.ki[mode][loop][g] = GAIN_W'(ki);
  endfunction

  // The driver runs behind the generator, so new banks wait until it is idle
  task automatic banks(cfg_bank_t b0, cfg_bank_t b1);
    env.drain();
    env.set_bank(0, b0);
    env.set_bank(1, b1);
  endtask

  // New random scene; tests then pin what they need
  task automatic new_scene(mode_e mode, guard_e guard);
    if (!env.gen.scene.randomize()) $fatal(1, "erd_trk_tb: scene randomization failed");
    env.gen.scene.mode  = mode;
    env.gen.scene.guard = guard;
  endtask

  task automatic quiet_scene(mode_e mode, guard_e guard);
    new_scene(mode, guard);
    env.gen.scene.cfo_e4 = 0;
    env.gen.scene.sco_e2 = 0;
    env.gen.scene.jitter_e3 = 0;
    env.gen.scene.snr_db = 40;
    env.gen.scene.shift_pct = 0;
    for (int i = 0; i < 3; i++) env.gen.scene.doppler_e5[i] = 0;
  endtask

  task automatic episode(int symbols, string label = "");
    $display("erd_trk_tb: %s: %0d symbols, %s", label, symbols, env.gen.scene.describe());
    env.gen.start();
    env.gen.op(STEP_COLD, {label, ", cold start"});
    repeat (symbols) env.gen.symbol(label);
  endtask

  // Intercept bound of DR-03: 2 Hz over four symbols, in turns
  function automatic real two_hz_turns(mode_e mode, guard_e guard);
    return 2.0 * 4.0 * real'(fft_n(mode) + guard_len(mode, guard)) * SAMPLE_S;
  endfunction

  // ---------------------------------------------------------------- trk_fit
  task automatic test_fit();
    mode_e modes[3] = '{MODE_2K, MODE_4K, MODE_8K};
    banks(base_bank(2, 2, 12), base_bank(2, 2, 12));

    // Random CFO, SCO, shifts and channels, all three modes
    env.gen.shift_policy = SHIFTS_RANDOM;
    env.gen.bank_toggle_pct = 20;
    for (int e = 0; e < 3; e++) begin
      new_scene(modes[e], guard_e'(env.gen.rng.range(0, 3)));
      if (env.gen.scene.mode != MODE_2K) env.gen.scene.guard = GUARD_1_32;
      env.gen.scene.shift_pct = 20;
      episode(16 - 3 * e, $sformatf("random %0d", e));
    end
    env.gen.bank_toggle_pct = 0;

    // DR-03: pure delay change and a slip with no CFO, 2K GI 1/32 and 8K GI 1/8
    for (int e = 0; e < 2; e++) begin
      mode_e  mode = e == 0 ? MODE_2K : MODE_8K;
      guard_e guard = GUARD_1_32;
      quiet_scene(mode, guard);
      env.gen.scene.taps = 2;
      env.gen.shift_policy = SHIFTS_NONE;
      env.gen.closed_cfo = 1'b0;
      env.gen.closed_sco = 1'b0;
      env.gen.abs_a_limit = two_hz_turns(mode, guard);
      notes = {
        notes,
        $sformatf("; DR-03 %0dK limit %0.0f LSB", fft_n(mode) / 1024, env.gen.abs_a_limit * TWO_16)
      };
      episode(e == 0 ? 8 : 5, "DR-03 before");
      env.gen.pending_delay_step = 0.6;
      repeat (5) env.gen.symbol("DR-03 after a 0.6-sample delay change");
      env.gen.forced_shift.push_back(1);
      repeat (5) env.gen.symbol("DR-03 after a slip of 1");
      env.gen.forced_shift.push_back(-2);
      repeat (5) env.gen.symbol("DR-03 after a stuff of 2");
      env.gen.abs_a_limit = 0.0;
      env.gen.closed_cfo  = 1'b1;
      env.gen.closed_sco  = 1'b1;
    end
  endtask

  // --------------------------------------------------------------- trk_wrap
  task automatic test_wrap();
    banks(base_bank(1, 30, 6), base_bank(1, 30, 6));
    quiet_scene(MODE_8K, GUARD_1_4);
    env.gen.scene.cfo_e4 = 20;
    env.gen.scene.taps = 2;
    env.gen.shift_policy = SHIFTS_NONE;
    env.gen.abs_a_limit = two_hz_turns(MODE_8K, GUARD_1_4);
    notes = $sformatf("; 2 Hz limit %0.0f LSB", env.gen.abs_a_limit * TWO_16);
    episode(10, "gear 1 settles");
    env.gen.forced_shift.push_back(2);
    repeat (6) env.gen.symbol("slip of 2");
    env.gen.forced_shift.push_back(1);
    env.gen.forced_shift.push_back(0);
    env.gen.forced_shift.push_back(1);
    repeat (6) env.gen.symbol("two slips of 1 within four symbols");
    env.gen.forced_shift.push_back(-2);
    repeat (5) env.gen.symbol("stuff of 2");
  endtask

  // -------------------------------------------------------- trk_sco_corners
  task automatic test_sco_corners();
    int fs[4] = '{1, 63, 8, 64};
    int ms[4] = '{30, 2, 32, 2};
    int only = -1;
    void'($value$plusargs("corner=%d", only));
    env.gen.shift_policy = SHIFTS_NONE;

    // Open loop, so the gear-0 SCO updates do not bend the drift within a batch
    env.gen.closed_sco = 1'b0;
    for (int c = 0; c < 4; c++) begin
      int length = fs[c] + 4 * ms[c];
      int batches = 1;
      if (only >= 0 && c != only) continue;
      banks(base_bank(fs[c], ms[c], 0), base_bank(fs[c], ms[c], 0));
      new_scene(MODE_2K, GUARD_1_32);
      env.gen.scene.snr_db = 42;
      env.gen.scene.jitter_e3 = 4;
      env.gen.scene.cfo_e4 = env.gen.rng.range(-50, 50);
      env.gen.scene.sco_e2 = (env.gen.rng.range(0, 1) ? 1 : -1) * env.gen.rng.range(2000, 6000);
      for (int i = 0; i < 3; i++) env.gen.scene.doppler_e5[i] = env.gen.rng.range(-10, 10);
      $display("erd_trk_tb: F/M %0d/%0d, %0d batches, %s", fs[c], ms[c], batches,
               env.gen.scene.describe());
      env.gen.start();
      env.gen.op(STEP_COLD, $sformatf("F/M %0d/%0d", fs[c], ms[c]));
      for (int n = 0; n < batches * length + 2; n++) begin
        // A delay step moves only the j = 2 pairs of the four references
        // before it, which makes four outliers of one sign for the histogram
        if (ms[c] == 2 && (n == 20 || n == 45)) env.gen.pending_delay_step = 0.3;
        env.gen.symbol($sformatf("F/M %0d/%0d", fs[c], ms[c]));
      end
    end
    env.gen.closed_sco = 1'b1;
    notes = $sformatf("; %0d SCO batches discarded", env.model.sco_batches_dropped);
  endtask

  // -------------------------------------------------------- trk_sco_switch
  task automatic test_sco_switch();
    int fs [2] = '{1, 63};
    int ms [2] = '{30, 2};
    int ppm[2] = '{200, -200};

    // Closed loop from a cold start with the reset gains. The loop word must
    // stay within 2 ppm of the truth from the symbol where the fit stops,
    // across the first batch update and for 24 symbols after it.
    for (int c = 0; c < 2; c++) begin
      int  length = fs[c] + 4 * ms[c];
      int  updates_before;
      int  checked_before;
      real worst;
      banks(base_bank(fs[c], ms[c], 16), base_bank(fs[c], ms[c], 16));
      quiet_scene(MODE_2K, GUARD_1_32);
      env.gen.scene.snr_db = 25;
      env.gen.scene.cfo_e4 = 20;
      env.gen.scene.sco_e2 = ppm[c] * 100;
      env.gen.scene.taps   = c == 0 ? 1 : 3;
      if (c == 1) for (int i = 0; i < 3; i++) env.gen.scene.doppler_e5[i] = 5 * (i + 1);
      env.gen.shift_policy = SHIFTS_NONE;
      env.gen.residual_limit_ppm = 2.0;
      env.drain();
      updates_before = env.model.sco_batch_updates;
      checked_before = env.board.residual_checked;
      env.board.worst_residual_ppm = 0.0;
      episode(2 * length + 24, $sformatf("F/M %0d/%0d, %0d ppm", fs[c], ms[c], ppm[c]));
      env.drain();
      worst = env.board.worst_residual_ppm;
      extra(env.model.sco_batch_updates - updates_before == 1, $sformatf(
            "F/M %0d/%0d: %0d batch updates, one expected",
            fs[c],
            ms[c],
            env.model.sco_batch_updates - updates_before
            ));
      extra(env.board.residual_checked - checked_before >= 24, $sformatf(
            "F/M %0d/%0d: %0d symbols with the residual checked",
            fs[c],
            ms[c],
            env.board.residual_checked - checked_before
            ));
      notes = {
        notes,
        $sformatf(
            "; F/M %0d/%0d at %0d ppm: worst residual %0.3f ppm over %0d symbols across the first batch update",
            fs[c],
            ms[c],
            ppm[c],
            worst,
            env.board.residual_checked - checked_before
        )
      };
      env.gen.residual_limit_ppm = 0.0;
    end
  endtask

  // -------------------------------------------------------------- trk_loops
  task automatic test_loops();
    cfg_bank_t b0;
    cfg_bank_t b1;
    int g;

    // Gains differ per mode, loop, gear and bank
    b0 = base_bank(1, 2, 10);
    b1 = base_bank(1, 2, 10);
    for (int mode = 0; mode < 3; mode++) begin
      set_gain(b0, mode, LOOP_CFO, 0, 16'h1000 + 16'h0100 * mode, 16'h0800 + 16'h0040 * mode);
      set_gain(b0, mode, LOOP_CFO, 1, 16'h2000 + 16'h0200 * mode, 16'h0400 + 16'h0020 * mode);
      set_gain(b0, mode, LOOP_SCO, 0, 16'h4000 - 16'h0400 * mode, 16'h1000);
      set_gain(b0, mode, LOOP_SCO, 1, 16'h2000, 16'h0800 + 16'h0100 * mode);
      set_gain(b1, mode, LOOP_CFO, 0, 16'h1800, 16'h0C00 - 16'h0100 * mode);
      set_gain(b1, mode, LOOP_CFO, 1, 16'h0C00 + 16'h0100 * mode, 16'h0600);
      set_gain(b1, mode, LOOP_SCO, 0, 16'h3000, 16'h1800 - 16'h0200 * mode);
      set_gain(b1, mode, LOOP_SCO, 1, 16'h1800 + 16'h0080 * mode, 16'h0400);
    end
    banks(b0, b1);

    // Open loop, so a wrong gain, scale or sign shows in every update
    quiet_scene(MODE_2K, GUARD_1_8);
    env.gen.scene.cfo_e4 = 50;
    env.gen.scene.sco_e2 = 4000;
    env.gen.scene.taps = 2;
    env.gen.closed_cfo = 1'b0;
    env.gen.closed_sco = 1'b0;
    env.gen.shift_policy = SHIFTS_NONE;
    env.gen.bank_toggle_pct = 30;
    episode(20, "gear entry after 10 locked symbols");
    env.gen.lock = 1'b0;
    repeat (2) env.gen.symbol("lock low");
    env.gen.lock = 1'b1;
    repeat (14) env.gen.symbol("locked again");
    env.gen.op(STEP_CLEAR, "clear in gear 1");
    repeat (12) env.gen.symbol("after clear");
    env.gen.lock = 1'b0;
    env.gen.op(STEP_IDLE, "lock falls between symbols");
    env.gen.lock = 1'b1;
    repeat (4) env.gen.symbol("relock");

    // Gear threshold of zero keeps gear 0; the mode selects the gains
    b0.gear_symbols = 0;
    b1.gear_symbols = 0;
    banks(b0, b1);
    quiet_scene(MODE_4K, GUARD_1_32);
    env.gen.scene.cfo_e4 = -40;
    env.gen.scene.sco_e2 = -3000;
    episode(10, "4K, gear threshold 0");
    b0.gear_symbols = 5;
    b1.gear_symbols = 5;
    banks(b0, b1);
    quiet_scene(MODE_8K, GUARD_1_32);
    env.gen.scene.cfo_e4 = 30;
    env.gen.scene.sco_e2 = 2500;
    episode(8, "8K, gear after 5");
    env.gen.bank_toggle_pct = 0;

    // F = 6, M = 3: only batch symbols 4 .. 9 have a D = 4 fit, so gear 1
    // runs the CFO loop on the CPE of the others
    b0.trk_f = 7'd6;
    b0.trk_m = 6'd3;
    b0.gear_symbols = 5;
    b1 = b0;
    banks(b0, b1);
    quiet_scene(MODE_2K, GUARD_1_4);
    env.gen.scene.cfo_e4 = -60;
    env.gen.scene.sco_e2 = -3500;
    env.gen.scene.taps = 2;
    episode(40, "F/M 6/3, gear after 5");
    env.gen.closed_cfo = 1'b1;
    env.gen.closed_sco = 1'b1;
  endtask

  // -------------------------------------------------------- trk_clear_freeze
  task automatic test_clear_freeze();
    banks(base_bank(2, 2, 0), base_bank(2, 2, 0));
    quiet_scene(MODE_2K, GUARD_1_16);
    env.gen.scene.cfo_e4 = 80;
    env.gen.scene.sco_e2 = 3000;
    env.gen.closed_cfo   = 1'b0;
    env.gen.closed_sco   = 1'b0;
    env.gen.shift_policy = SHIFTS_NONE;
    episode(14, "run up");
    env.gen.op(STEP_CLEAR, "clear keeps u");
    repeat (12) env.gen.symbol("after clear");
    env.gen.track_en = 1'b0;
    env.gen.scene.cfo_e4 = 2000;
    env.gen.forced_shift.push_back(1);
    repeat (3) env.gen.symbol("frozen");
    env.gen.track_en = 1'b1;
    env.gen.scene.cfo_e4 = 80;
    env.gen.symbol("first symbol after the freeze");
    env.gen.op(STEP_CLEAR, "clear");
    repeat (6) env.gen.symbol("after clear");
    env.gen.op(STEP_LOOP_RESET, "loop reset alone");
    env.gen.op(STEP_CLEAR, "clear");
    repeat (6) env.gen.symbol("after loop reset");
    env.gen.op(STEP_COLD, "clear with loop reset");
    repeat (4) env.gen.symbol("after cold start");
    env.gen.closed_cfo = 1'b1;
    env.gen.closed_sco = 1'b1;
  endtask

  // -------------------------------------------------------------- trk_forget
  task automatic test_forget();
    // A start whose first pull-in batch releases the output, then a forget
    // in the second batch, as a restart commit gives while tracking. The
    // batch in flight must not move the word, and a_release_once must not
    // fire, before the cold start that follows.
    banks(base_bank(8, 2, 0), base_bank(8, 2, 0));
    quiet_scene(MODE_2K, GUARD_1_32);
    env.gen.scene.snr_db = 30;
    env.gen.scene.sco_e2 = 300;
    env.gen.shift_policy = SHIFTS_NONE;
    episode(13, "pull-in start");
    env.gen.op(STEP_FORGET, "forget in the second pull-in batch");
    repeat (6) env.gen.symbol("drain after the forget");
    env.gen.op(STEP_COLD, "cold start after the forget");
    repeat (12) env.gen.symbol("after the cold start");
    env.drain();
    extra(env.model.sco_forgotten_batches == 1, $sformatf(
          "%0d batches ended between the forget and the cold start, one expected",
          env.model.sco_forgotten_batches
          ));
    notes = {notes, $sformatf("; %0d batch dropped after the forget", env.model.sco_forgotten_batches)};
  endtask

  // -------------------------------------------------------------- trk_bounds
  task automatic test_bounds();
    cfg_bank_t b;
    b = base_bank(1, 2, 0);
    for (int mode = 0; mode < 3; mode++) begin
      set_gain(b, mode, LOOP_CFO, 0, 16'h8000, 16'h4000);
      set_gain(b, mode, LOOP_SCO, 0, 16'h8000, 16'h4000);
    end
    banks(b, b);
    env.gen.closed_cfo   = 1'b0;
    env.gen.closed_sco   = 1'b0;

    // Frequency word at +-2^31/N in 2K and 8K
    env.gen.shift_policy = SHIFTS_NONE;
    quiet_scene(MODE_2K, GUARD_1_4);
    env.gen.scene.cfo_e4 = 3000;
    episode(6, "2K CFO +0.3 carrier");
    env.gen.scene.cfo_e4 = -3000;
    repeat (8) env.gen.symbol("2K CFO -0.3 carrier");
    quiet_scene(MODE_8K, GUARD_1_32);
    env.gen.scene.cfo_e4 = -3000;
    episode(4, "8K CFO -0.3 carrier");
    env.gen.scene.cfo_e4 = 3000;
    repeat (6) env.gen.symbol("8K CFO +0.3 carrier");

    // SCO estimate at +-400 ppm and loop word at +-300 ppm
    env.gen.shift_policy = SHIFTS_HONOUR;
    quiet_scene(MODE_2K, GUARD_1_32);
    env.gen.scene.sco_e2 = 45000;
    episode(18, "SCO +450 ppm");
    env.gen.scene.sco_e2 = -45000;
    repeat (27) env.gen.symbol("SCO -450 ppm");

    // Smoothed delay at +-127 samples, by a tag shift of -127 and +127
    env.gen.scene.sco_e2 = 0;
    env.gen.shift_policy = SHIFTS_NONE;
    env.gen.op(STEP_CLEAR, "clear");
    env.gen.shift_tag_only = 1'b1;
    repeat (2) env.gen.symbol("before the delay bound");
    env.gen.forced_shift.push_back(-127);
    env.gen.forced_shift.push_back(-127);
    repeat (2) env.gen.symbol("stuffs of 127");
    env.gen.op(STEP_CLEAR, "clear");
    repeat (2) env.gen.symbol("before the delay bound");
    env.gen.forced_shift.push_back(127);
    env.gen.forced_shift.push_back(127);
    repeat (2) env.gen.symbol("slips of 127");
    env.gen.shift_tag_only = 1'b0;
  endtask

  // --------------------------------------------------------- trk_sco_closed
  // Pilots of the SCO model's channel draws, closed on the design's own loop word and slips.
  // The check against the model runs on the log afterwards (dv/trk/sco_closed.py), so this
  // task only drives, closes the loop and logs.
  task automatic sco_closed_run(string path, int log_fd, output int symbols_done);
    int fd;
    int mode_i;
    int guard_i;
    int f;
    int m;
    int symbols;
    real ppm;
    string name;
    mode_e mode;
    guard_e guard;
    int nfft;
    int ng;
    int kc;
    real t_rel = 0.0;
    int pending = 0;
    int words[$];
    int applied_before = 0;
    cfg_bank_t b;
    trk_txn t;
    trk_obs o;

    symbols_done = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      extra(1'b0, {"cannot open the draw ", path});
      return;
    end
    if ($fscanf(fd, "%d %d %d %d %f %d %s\n", mode_i, guard_i, f, m, ppm, symbols, name) != 7) begin
      extra(1'b0, {"bad header in ", path});
      $fclose(fd);
      return;
    end
    mode = mode_e'(mode_i);
    guard = guard_e'(guard_i);
    nfft = fft_n(mode);
    ng = guard_len(mode, guard);
    kc = centre_carrier(mode);

    // Reset gains of the specification: KI = 0 in every SCO gear
    b = base_bank(f, m, 16);
    for (int i = 0; i < 3; i++) begin
      set_gain(b, i, LOOP_SCO, 0, 16'hC000, 0);
      set_gain(b, i, LOOP_SCO, 1, 16'h8000, 0);
    end
    env.set_bank(0, b);
    env.set_bank(1, b);
    quiet_scene(mode, guard);
    env.gen.bank_sel = 1'b0;
    env.gen.kind = KIND_DATA;
    env.gen.index = 1000;

    t = new;
    t.step = STEP_COLD;
    t.label = {name, ", cold start"};
    t.tag = env.gen.make_tag(0, 0);
    env.txn_box.put(t);
    env.obs_box.get(o);
    $fdisplay(log_fd, "RUN %0d %0d %0d %0d %0.3f %0d %s", mode_i, guard_i, f, m, ppm, symbols, name);
    $display("erd_trk_tb: %s: %0dK GI 1/%0d, F/M %0d/%0d, %0.1f ppm, %0d symbols", name, nfft / 1024,
             32 >> guard_i, f, m, ppm, symbols);

    for (int s = 0; s < symbols; s++) begin
      int index;
      int count;
      int shift;
      int applied;
      real scale;

      if ($fscanf(fd, "S %d %d\n", index, count) != 2 || index != s) begin
        extra(1'b0, $sformatf("%s: symbol %0d missing in the draw", name, s));
        break;
      end

      // Window of this symbol: the slips asked for in the last step, and the drift under the
      // word that the design had two steps ago (an update takes effect two symbols after its
      // batch)
      shift = pending;
      pending = 0;
      applied = (s >= 2) ? words[s-2] : 0;
      if (s > 0)
        t_rel += real'(nfft + ng) * (ppm * 1e-6 + real'(applied_before) / TWO_30) - real'(shift);
      applied_before = applied;

      if (!env.gen.knobs.randomize()) $fatal(1, "erd_trk_tb: knob randomization failed");
      env.gen.index = 1000 + s;
      t = new;
      t.step = STEP_SYMBOL;
      t.label = name;
      t.tag = env.gen.make_tag(shift, env.gen.knobs.exponent);
      t.cpe_first = env.gen.knobs.cpe_first;
      t.gap_max = env.gen.knobs.gap_max;
      t.period = 16 * (nfft + ng);
      scale = 4000.0 * $pow(2.0, -real'(env.gen.knobs.exponent));
      for (int i = 0; i < count; i++) begin
        int  k;
        real hr;
        real hi;
        real turn;
        if ($fscanf(fd, "%d %f %f\n", k, hr, hi) != 3) begin
          extra(1'b0, $sformatf("%s: pilot %0d of symbol %0d missing", name, i, s));
          break;
        end
        turn = -TWO_PI * real'(k - kc) * t_rel / real'(nfft);
        t.carriers.push_back(k);
        t.re.push_back(env.gen.quantize((hr * $cos(turn) - hi * $sin(turn)) * scale));
        t.im.push_back(env.gen.quantize((hr * $sin(turn) + hi * $cos(turn)) * scale));
      end
      t.cpe = 0;
      t.delay = env.gen.own_delay(t, nfft, kc);
      env.txn_box.put(t);
      env.obs_box.get(o);
      words.push_back(o.ratio);
      foreach (o.slip[i]) pending += o.slip[i];

      $fwrite(log_fd, "S %0d %0d %0d %0d %0d %0d %0d", s, shift, env.gen.knobs.exponent, applied, o.ratio,
              o.freq, o.sco.size());
      foreach (o.sco[i]) $fwrite(log_fd, " %0d", o.sco[i]);
      $fwrite(log_fd, "\n");
      for (int i = 0; i < t.carriers.size(); i++)
        $fdisplay(log_fd, "P %0d %0d %0d", t.carriers[i], t.re[i], t.im[i]);
      symbols_done++;
    end
    $fdisplay(log_fd, "END %0d", symbols_done);
    $fclose(fd);
  endtask

  task automatic test_sco_closed();
    string list_path;
    string log_path;
    string line;
    string path;
    int list_fd;
    int log_fd;
    int runs = 0;
    int symbols = 0;
    if (!$value$plusargs("sco_list=%s", list_path)) finish("trk_sco_closed needs +sco_list=");
    if (!$value$plusargs("sco_log=%s", log_path)) finish("trk_sco_closed needs +sco_log=");
    list_fd = $fopen(list_path, "r");
    if (list_fd == 0) finish({"cannot open ", list_path});
    log_fd = $fopen(log_path, "w");
    if (log_fd == 0) finish({"cannot write ", log_path});

    // The scoreboard waits for expectations that this test never sends, so the steps below
    // reach no model check, and their observations are taken here
    env.drain();
    while ($fgets(line, list_fd) != 0) begin
      int done;
      if ($sscanf(line, "%s", path) != 1) continue;
      sco_closed_run(path, log_fd, done);
      extra(done > 0, {"no symbol driven from ", path});
      symbols += done;
      runs++;
    end
    $fclose(list_fd);
    $fclose(log_fd);
    extra(runs > 0, {"no run in ", list_path});
    notes = {notes, $sformatf("; %0d closed-loop runs, %0d symbols logged to %s", runs, symbols, log_path)};
  endtask

  // --------------------------------------------------------------- trk_drift
  task automatic test_drift();
    banks(base_bank(1, 30, 0), base_bank(1, 30, 0));

    // Slip requests follow the drift, one in flight at a time
    env.gen.shift_policy = SHIFTS_HONOUR;
    env.gen.closed_sco   = 1'b0;
    quiet_scene(MODE_2K, GUARD_1_32);
    env.gen.scene.sco_e2 = 20000;
    env.gen.scene.taps   = 2;
    episode(24, "SCO +200 ppm, slips honoured");
    env.gen.scene.sco_e2 = -20000;
    env.gen.op(STEP_CLEAR, "clear");
    repeat (24) env.gen.symbol("SCO -200 ppm, stuffs honoured");

    // Delay jump: counts clipped at 4
    env.gen.scene.sco_e2 = 0;
    env.gen.op(STEP_CLEAR, "clear");
    repeat (3) env.gen.symbol("before the jump");
    env.gen.pending_delay_step = 45.0;
    repeat (14) env.gen.symbol("after a 45-sample delay jump");

    // Drift past Ng/2 with no slip taken: one request, one drift pulse
    env.gen.shift_policy = SHIFTS_NONE;
    env.gen.op(STEP_CLEAR, "clear");
    repeat (3) env.gen.symbol("before the jump");
    env.gen.pending_delay_step = 50.0;
    repeat (14) env.gen.symbol("50-sample jump, no slip taken");
    env.gen.op(STEP_CLEAR, "clear re-arms");
    repeat (3) env.gen.symbol("before the jump");
    env.gen.pending_delay_step = -50.0;
    repeat (14) env.gen.symbol("-50-sample jump, no slip taken");

    // Step under the hold limit, marked by its change from the last accepted fit
    env.gen.op(STEP_CLEAR, "clear");
    repeat (8) env.gen.symbol("before a 4-sample step");
    env.gen.pending_delay_step = 4.0;
    repeat (10) env.gen.symbol("after a 4-sample delay step");
    env.gen.closed_sco = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "trk_fit";
    if (!$value$plusargs("result=%s", result_path)) result_path = {test_name, ".result"};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    env = new(tb_if, longint'(seed));
    if ($test$plusargs("verbose")) env.board.verbose = 1'b1;
    void'($value$plusargs("max_print=%d", env.board.max_print));
    if ($value$plusargs("model_fault=%d", env.model.fault))
      notes = {notes, $sformatf("; model fault %0d", env.model.fault)};

    tb_if.rst_n = 1'b0;
    tb_if.bank = '0;
    tb_if.clear = 1'b0;
    tb_if.loop_reset = 1'b0;
    tb_if.sco_forget = 1'b0;
    tb_if.track_en = 1'b0;
    tb_if.lock = 1'b0;
    tb_if.lock_miss = 1'b0;
    tb_if.sp_valid = 1'b0;
    tb_if.sp = '0;
    tb_if.sp_tag = '0;
    tb_if.cpe_valid = 1'b0;
    tb_if.cpe = '0;
    tb_if.cpe_tag = '0;
    tb_if.delay_valid = 1'b0;
    tb_if.delay = '0;
    tb_if.delay_tag = '0;
    tb_if.step_end = 1'b0;
    repeat (8) @(posedge clk);
    tb_if.rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    env.start();

    // Out of reset every loop word and pulse is zero
    env.gen.op(STEP_IDLE, "out of reset");

    case (test_name)
      "trk_fit": test_fit();
      "trk_wrap": test_wrap();
      "trk_sco_corners": test_sco_corners();
      "trk_sco_switch": test_sco_switch();
      "trk_loops": test_loops();
      "trk_clear_freeze": test_clear_freeze();
      "trk_forget": test_forget();
      "trk_bounds": test_bounds();
      "trk_drift": test_drift();
      "trk_sco_closed": test_sco_closed();
      default: finish({"unknown test ", test_name});
    endcase
    env.drain();
    notes = {
      notes,
      $sformatf(
          "; SCO loop: %0d pull-in updates, %0d gear-1 and steady updates, %0d batches discarded; %0d gear-1 CFO updates on the CPE; %0d delay steps, %0d symbols held",
          env.model.sco_symbol_updates,
          env.model.sco_batch_updates,
          env.model.sco_batches_dropped,
          env.model.cfo_cpe_in_gear1,
          env.model.delay_changes,
          env.model.symbols_skipped
      )
    };
    finish();
  end

endmodule
