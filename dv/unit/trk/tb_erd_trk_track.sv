// Unit testbench of erd_trk with synthetic scattered pilots, against a real-valued model
`timescale 1ns / 1ps

module tb_erd_trk_track;
  import erd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 30_000_000;
  localparam real TWO_PI = 6.283185307179586;
  localparam real TWO_16 = 65536.0;
  localparam real TWO_30 = 1073741824.0;
  localparam real TWO_32 = 4294967296.0;
  localparam real AMPLITUDE = 8000.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_bank_t [1:0] bank;
  logic clear = 1'b0;
  logic loop_reset = 1'b0;
  logic track_en = 1'b1;
  logic lock = 1'b1;
  logic lock_miss = 1'b0;
  logic ctx_load = 1'b0;
  logic signed [RATIO_W-1:0] ctx_ratio = '0;
  logic ctx_sco_batch = 1'b0;
  logic sco_forget = 1'b0;
  logic seed_valid = 1'b0;
  logic signed [RATIO_W-1:0] seed = '0;
  logic sp_valid = 1'b0;
  car_beat_t sp;
  sym_tag_t sp_tag;
  logic cpe_valid = 1'b0;
  logic signed [ANGLE_W-1:0] cpe;
  sym_tag_t cpe_tag;
  logic delay_valid = 1'b0;
  logic signed [DELAY_W-1:0] delay;
  sym_tag_t delay_tag;
  logic signed [PHASE_W-1:0] freq_trk;
  logic signed [RATIO_W-1:0] ratio_adj;
  logic slip_req_valid;
  logic signed [SLIP_W-1:0] slip_req_count;
  logic drift;
  logic fit_valid;
  logic signed [ANGLE_W-1:0] fit_a;
  logic signed [31:0] fit_b;
  logic sco_valid;
  logic signed [RATIO_W-1:0] sco_est;
  trk_status_t status;

  erd_trk #(
      .NMAX(8192)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_bank          (bank),
      .i_clear         (clear),
      .i_loop_reset    (loop_reset),
      .i_track_en      (track_en),
      .i_lock          (lock),
      .i_lock_miss     (lock_miss),
      .i_ctx_load      (ctx_load),
      .i_ctx_freq      (freq_trk),
      .i_ctx_ratio     (ctx_ratio),
      .i_ctx_gear      (1'b0),
      .i_ctx_sco_batch (ctx_sco_batch),
      .i_sco_forget    (sco_forget),
      .i_seed_valid    (seed_valid),
      .i_seed          (seed),
      .i_sp_valid      (sp_valid),
      .i_sp            (sp),
      .i_sp_tag        (sp_tag),
      .i_cpe_valid     (cpe_valid),
      .i_cpe           (cpe),
      .i_cpe_tag       (cpe_tag),
      .i_delay_valid   (delay_valid),
      .i_delay         (delay),
      .i_delay_tag     (delay_tag),
      .o_freq_trk      (freq_trk),
      .o_ratio_adj     (ratio_adj),
      .o_slip_req_valid(slip_req_valid),
      .o_slip_req_count(slip_req_count),
      .o_drift         (drift),
      .o_fit_valid     (fit_valid),
      .o_fit_a         (fit_a),
      .o_fit_b         (fit_b),
      .o_sco_valid     (sco_valid),
      .o_sco_est       (sco_est),
      .o_status        (status)
  );

  always #1.5625 clk = !clk;

  // Verdict
  string result_path;
  int errors = 0;
  int checks = 0;
  string summary = "";

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("erd_trk: FAIL %s", what);
    end
  endtask

  task automatic finish();
    int fd;
    fd = $fopen(result_path, "w");
    if (errors == 0 && checks > 0) begin
      $fdisplay(fd, "PASS");
      $fdisplay(fd, "%0d checks%s", checks, summary);
    end else begin
      $fdisplay(fd, "FAIL");
      $fdisplay(fd, "%0d of %0d checks failed", errors, checks);
    end
    $fclose(fd);
    $display("erd_trk: %0d checks, %0d errors", checks, errors);
    $finish;
  endtask

  int unsigned cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES) begin
      $display("erd_trk: watchdog after %0d cycles", cycles);
      errors++;
      finish();
    end
  end

  // Observed outputs
  int release_seen = 0;
  int release_at = -1;
  int fit_count = 0;
  int fit_last_a;
  int fit_last_b;
  int sco_count = 0;
  int sco_last;
  int slip_count = 0;
  int slip_last;
  int drift_count = 0;

  // Clocks from the last pilot of a symbol to its fit and to the SCO estimate
  int unsigned last_pilot_cycle = 0;
  int unsigned fit_latency = 0;
  int unsigned sco_latency = 0;

  always @(posedge clk) begin
    if (sp_valid && sp.last) begin
      last_pilot_cycle = cycles;
    end
    if (fit_valid && cycles - last_pilot_cycle > fit_latency) begin
      fit_latency = cycles - last_pilot_cycle;
    end
    if (sco_valid && cycles - last_pilot_cycle > sco_latency) begin
      sco_latency = cycles - last_pilot_cycle;
    end
  end

  always @(posedge clk) begin
    if (fit_valid) begin
      fit_count++;
      fit_last_a = int'(fit_a);
      fit_last_b = int'(fit_b);
    end
    if (sco_valid) begin
      sco_count++;
      sco_last = int'(sco_est);
    end
    if (slip_req_valid) begin
      slip_count++;
      slip_last = int'(slip_req_count);
    end
    if (drift) begin
      drift_count++;
    end
    if (u_dut.o_release) begin
      release_seen++;
      release_at = int'(u_dut.o_release_index);
    end
  end

  // Scene: static channel phase per carrier, delay and phase per symbol
  real chan[8192];
  int store_re[int][int];
  int store_im[int][int];
  int store_shift[int];

  function automatic int kc_of(mode_e mode);
    return int'(centre_carrier(mode));
  endfunction

  function automatic real abs_real(real t);
    return t < 0.0 ? -t : t;
  endfunction

  function automatic real wrap_turn(real t);
    real w;
    w = t - $floor(t + 0.5);
    return w;
  endfunction

  // Channel delay of a symbol as erd_che measures it, counted from the
  // window the tag places
  int delay_lag = 26;

  // Failed lock test of the next symbol sent: none, ahead of its pilots, on
  // the clock of its delay, or 68 clocks after it as the block sends it in 2K
  localparam int MISS_NONE = 0;
  localparam int MISS_EARLY = 1;
  localparam int MISS_AT_DELAY = 2;
  localparam int MISS_LATE = 3;
  int miss_timing = MISS_NONE;

  task automatic delay_pulse(sym_tag_t tag, real delay_samples);
    @(posedge clk);
    delay_valid <= 1'b1;
    delay <= DELAY_W'(delay_code(delay_samples));
    delay_tag <= tag;
    lock_miss <= miss_timing == MISS_AT_DELAY;
    @(posedge clk);
    delay_valid <= 1'b0;
    lock_miss <= 1'b0;
  endtask

  // One symbol of pilots, back to back, then its CPE and its delay
  task automatic send_symbol(int index, mode_e mode, guard_e guard, int shift, real delay_samples, real phase_turns,
                             real cpe_turns);
    int n;
    int k_first;
    int count;
    int p;
    sym_tag_t tag;
    n = int'(fft_n(mode));
    k_first = 3 * (index % 4);
    count = (int'(carriers(mode)) - 1 - k_first) / 12 + 1;
    tag = '0;
    tag.index = SYM_IDX_W'(index);
    tag.mode = mode;
    tag.guard = guard;
    tag.kind = KIND_DATA;
    tag.shift = SHIFT_W'(shift);
    store_shift[index] = shift;
    if (miss_timing == MISS_EARLY) begin
      @(posedge clk);
      lock_miss <= 1'b1;
      @(posedge clk);
      lock_miss <= 1'b0;
    end
    for (p = 0; p < count; p++) begin
      int  k;
      real ph;
      int  re;
      int  im;
      k = k_first + 12 * p;
      ph = chan[k] + phase_turns - real'(k - kc_of(mode)) * delay_samples / real'(n);
      re = $rtoi($floor(AMPLITUDE * $cos(TWO_PI * ph) + 0.5));
      im = $rtoi($floor(AMPLITUDE * $sin(TWO_PI * ph) + 0.5));
      store_re[index][p] = re;
      store_im[index][p] = im;
      @(posedge clk);
      sp_valid <= 1'b1;
      sp.value.re <= MANT_W'(re);
      sp.value.im <= MANT_W'(im);
      sp.exponent <= '0;
      sp.carrier <= BIN_W'(k);
      sp.first <= p == 0;
      sp.last <= p == count - 1;
      sp_tag <= tag;
    end
    @(posedge clk);
    sp_valid <= 1'b0;
    if (delay_lag < 8) begin
      repeat (delay_lag) @(posedge clk);
      delay_pulse(tag, delay_samples);
      repeat (7 - delay_lag) @(posedge clk);
    end else begin
      repeat (8) @(posedge clk);
    end
    cpe_valid <= 1'b1;
    cpe <= ANGLE_W'($rtoi($floor(wrap_turn(cpe_turns) * TWO_16 + 0.5)));
    cpe_tag <= tag;
    @(posedge clk);
    cpe_valid <= 1'b0;
    if (delay_lag >= 8) begin
      repeat (delay_lag - 8) @(posedge clk);
      delay_pulse(tag, delay_samples);
    end
    if (miss_timing == MISS_LATE) begin
      repeat (67) @(posedge clk);
      lock_miss <= 1'b1;
      @(posedge clk);
      lock_miss <= 1'b0;
    end
  endtask

  // Model fit of the pair (s, r) from the same pilot values
  real model_a;
  real model_b;

  task automatic model_fit(int s, int r, mode_e mode);
    real sum_1;
    real sum_x;
    real sum_xx;
    real sum_q;
    real sum_xq;
    real net_shift;
    real slope;
    real cr;
    real ci;
    real zr[$];
    real zi[$];
    real angle[$];
    real mag[$];
    int  n;
    int  k_first;
    int  anchor;
    n = int'(fft_n(mode));
    k_first = 3 * (s % 4);
    net_shift = 0.0;
    for (int m = r + 1; m <= s; m++) begin
      net_shift += real'(store_shift[m]);
    end
    for (int p = 0; p < store_re[s].size(); p++) begin
      real pr;
      real pi;
      pr = real'(store_re[s][p]) * real'(store_re[r][p]) + real'(store_im[s][p]) * real'(store_im[r][p]);
      pi = real'(store_im[s][p]) * real'(store_re[r][p]) - real'(store_re[s][p]) * real'(store_im[r][p]);
      zr.push_back(pr);
      zi.push_back(pi);
      angle.push_back($atan2(pi, pr) / TWO_PI);
      mag.push_back($sqrt(pr * pr + pi * pi));
    end

    // Unwrap line: slope of the neighbour products, through the strongest pilot
    cr = 0.0;
    ci = 0.0;
    anchor = 0;
    for (int p = 1; p < angle.size(); p++) begin
      cr += zr[p] * zr[p-1] + zi[p] * zi[p-1];
      ci += zi[p] * zr[p-1] - zr[p] * zi[p-1];
      if (mag[p] > mag[anchor]) anchor = p;
    end
    slope = (cr != 0.0 || ci != 0.0) ? $atan2(ci, cr) / TWO_PI / 12.0 : 0.0;

    sum_1 = 0.0;
    sum_x = 0.0;
    sum_xx = 0.0;
    sum_q = 0.0;
    sum_xq = 0.0;
    for (int p = 0; p < angle.size(); p++) begin
      real line;
      real x;
      real q;
      line = angle[anchor] + slope * 12.0 * real'(p - anchor);
      x = real'(k_first + 12 * p - kc_of(mode));
      q = line + wrap_turn(angle[p] - line) - x * net_shift / real'(n);
      sum_1 += 1.0;
      sum_x += x;
      sum_xx += x * x;
      sum_q += q;
      sum_xq += x * q;
    end
    model_b = (sum_1 * sum_xq - sum_x * sum_q) / (sum_1 * sum_xx - sum_x * sum_x);
    model_a = wrap_turn((sum_q - model_b * sum_x) / sum_1);
  endtask

  // Loop models, fed the errors the design should form
  real cfo_u = 0.0;
  real cfo_e_prev = 0.0;
  real sco_u = 0.0;
  real sco_e_prev = 0.0;
  int  locked = 0;
  int  gear = 0;
  int  sco_symbol_updates = 0;
  real worst_ratio = 0.0;
  // SCO batches: 8-symbol pull-in batches, then F + 4 M symbols. After an
  // update the next batch starts two symbols after the batch end, after a
  // discarded one at the next symbol.
  int  sco_gear = 0;
  int  sco_gear_count = 0;
  int  sco_start = 0;
  int  sco_len = 8;
  bit  sco_fresh = 1'b1;
  bit  sco_marked = 1'b0;
  int  sco_last_gear = 0;
  localparam real PULL_CLAMP = 107374.0;
  // Output release: the first pull-in update whose estimate is within 1/8
  // sample of drift over four symbols, or the fourth
  bit  model_released = 1'b0;
  int  model_release_at = -1;

  function automatic real gain(logic [GAIN_W-1:0] value);
    return real'(value) / 65536.0;
  endfunction

  task automatic model_cfo(real angle_turns, mode_e mode, guard_e guard, int gear_symbols);
    real e;
    e = angle_turns / real'(fft_n(mode) + guard_len(mode, guard)) * TWO_32;
    cfo_u += gain(bank[0].kp[mode][LOOP_CFO][gear]) * e + gain(bank[0].ki[mode][LOOP_CFO][gear]) * cfo_e_prev;
    cfo_e_prev = e;
    locked++;
    if (gear_symbols != 0 && locked >= gear_symbols) begin
      gear = 1;
    end
  endtask

  function automatic real release_limit(mode_e mode, guard_e guard);
    return TWO_30 / (32.0 * real'(fft_n(mode) + guard_len(mode, guard)));
  endfunction

  task automatic model_release(real e, mode_e mode, guard_e guard, int batch_end);
    if (sco_gear == 0 && !model_released && (abs_real(e) <= release_limit(mode, guard) || sco_gear_count == 3)) begin
      model_released = 1'b1;
      model_release_at = batch_end + 2;
    end
  endtask

  // One batch update of the design's estimate e with the gains of the gear
  task automatic model_sco(real e, mode_e mode);
    real kp;
    real ki;
    real du;
    if (sco_gear == 2) begin
      kp = gain(bank[0].sco_steady_kp[mode]);
      ki = gain(bank[0].sco_steady_ki[mode]);
    end else begin
      kp = gain(bank[0].kp[mode][LOOP_SCO][sco_gear]);
      ki = gain(bank[0].ki[mode][LOOP_SCO][sco_gear]);
    end
    if (sco_fresh || sco_gear != sco_last_gear) sco_e_prev = 0.0;
    du = kp * e + ki * sco_e_prev;
    if (sco_gear == 0 && du > PULL_CLAMP) du = PULL_CLAMP;
    if (sco_gear == 0 && du < -PULL_CLAMP) du = -PULL_CLAMP;
    sco_u -= du;
    if (sco_u > 322123.0) sco_u = 322123.0;
    if (sco_u < -322123.0) sco_u = -322123.0;
    sco_e_prev = e;
    sco_fresh = 1'b0;
    sco_last_gear = sco_gear;
    sco_gear_count++;
    if (sco_gear == 0 && sco_gear_count == 6 || sco_gear == 1 && sco_gear_count == 2) begin
      sco_gear++;
      sco_gear_count = 0;
    end
  endtask

  task automatic cold_start();
    @(posedge clk);
    clear <= 1'b1;
    loop_reset <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    loop_reset <= 1'b0;
    repeat (4) @(posedge clk);
    cfo_u = 0.0;
    cfo_e_prev = 0.0;
    sco_u = 0.0;
    sco_e_prev = 0.0;
    locked = 0;
    gear = 0;
    sco_gear = 0;
    sco_gear_count = 0;
    sco_start = 0;
    sco_len = 8;
    sco_fresh = 1'b1;
    sco_marked = 1'b0;
    model_released = 1'b0;
    model_release_at = -1;
    release_seen = 0;
    release_at = -1;
    store_re.delete();
    store_im.delete();
    store_shift.delete();
  endtask

  task automatic set_bank(int f, int m, int gear_symbols);
    f_of_run = f;
    m_of_run = m;
    bank[0].trk_f = 7'(f);
    bank[0].trk_m = 6'(m);
    bank[0].gear_symbols = 8'(gear_symbols);
  endtask

  // A run of symbols: delay alpha0 + beta (N + Ng) l - W(l), phase theta l,
  // optional extra delay on one symbol and a slip on another
  real worst_a;
  real worst_b;
  real worst_sco_ppm;

  int  f_of_run;
  int  m_of_run;

  task automatic run(string name, mode_e mode, guard_e guard, int symbols, real beta_ppm, real theta, int outlier,
                     real outlier_delay, int slip_at, int slip, int gear_symbols, int expect_batches, int settle);
    int  n;
    int  period;
    int  window;
    int  fits_before;
    int  sco_before;
    real cfo_tol;
    real sco_tol;
    sco_tol = 2.0;
    n = int'(fft_n(mode));
    period = n + int'(guard_len(mode, guard));
    window = 0;
    sco_before = sco_count;
    for (int l = 0; l < symbols; l++) begin
      real  alpha;
      int   shift;
      real  design_err_angle;
      logic fit_made;
      logic batch_end;
      shift = (l == slip_at) ? slip : 0;
      window += shift;
      alpha = 2.5 + beta_ppm * 1.0e-6 * real'(period) * real'(l) + (l == outlier ? outlier_delay : 0.0);
      fits_before = fit_count;
      send_symbol(l, mode, guard, shift, alpha - real'(window), theta * real'(l) + 0.1, theta);
      repeat (settle) @(posedge clk);
      while (u_dut.sco_busy || u_dut.sco_req_r || u_dut.sco_loop_busy) @(posedge clk);
      repeat (16) @(posedge clk);

      // Fit of the D = 4 pair, made whenever s - 4 is in the store, which is
      // a ring of the last eight symbols
      fit_made = l >= 4;
      if (l == sco_start) begin
        sco_len = sco_gear == 0 ? 8 : f_of_run + 4 * m_of_run;
        sco_marked = 1'b0;
      end
      batch_end = l == sco_start + sco_len - 1;
      // A pair of the batch that reads the extra delay, or one across it
      if (l >= sco_start + 4 && l < sco_start + sco_len && (l == outlier || l - 4 == outlier)) sco_marked = 1'b1;
      if (fit_made) begin
        real da;
        real db;
        model_fit(l, l - 4, mode);
        check(fit_count == fits_before + 1, $sformatf("%s symbol %0d: %0d fits", name, l, fit_count - fits_before));
        da = wrap_turn(real'(fit_last_a) / TWO_16 - model_a) * TWO_16;
        db = real'(fit_last_b) - model_b * TWO_32;
        if (abs_real(da) > worst_a) worst_a = abs_real(da);
        if (abs_real(db) > worst_b) worst_b = abs_real(db);
        check(abs_real(da) <= 3.0, $sformatf("%s symbol %0d: a %0d, model %0.2f", name, l, fit_last_a, model_a * TWO_16
              ));
        check(abs_real(db) <= 64.0, $sformatf("%s symbol %0d: b %0d, model %0.1f", name, l, fit_last_b, model_b * TWO_32
              ));
        if (l - 4 < slip_at && l >= slip_at) begin
          check(abs_real(wrap_turn(real'(fit_last_a) / TWO_16 - 4.0 * theta)) * TWO_16 <= 4.0, $sformatf(
                "%s symbol %0d: intercept %0d across the slip is not 4 theta", name, l, fit_last_a));
        end
      end else begin
        check(fit_count == fits_before, $sformatf("%s symbol %0d: fit without a stored s - 4", name, l));
      end

      // CFO loop: gear 1 takes a quarter of the design's intercept
      if (gear == 1 && l >= 4) begin
        design_err_angle = real'(fit_last_a) / TWO_16 / 4.0;
      end else begin
        design_err_angle = real'($rtoi($floor(wrap_turn(theta) * TWO_16 + 0.5))) / TWO_16;
      end
      model_cfo(design_err_angle, mode, guard, gear_symbols);
      cfo_tol = 3.0 + 0.05 * real'(l);
      check(abs_real(real'(freq_trk) - cfo_u) <= cfo_tol, $sformatf(
            "%s symbol %0d: freq_trk %0d, model %0.1f", name, l, freq_trk, cfo_u));
      check(int'(status.gear) == gear, $sformatf("%s symbol %0d: gear %0d, model %0d", name, l, status.gear, gear));

      // SCO estimate of each batch and the loop update. Without noise every
      // batch reads beta, except one that holds a single pair with the extra
      // delay, whose two pairs cancel only when both are in it.
      if (batch_end) begin
        real est_ppm;
        check(sco_count == sco_before + 1, $sformatf("%s symbol %0d: %0d SCO estimates at the batch end", name, l,
                                                     sco_count - sco_before));
        est_ppm = real'(sco_last) / TWO_30 * 1.0e6;
        if (!sco_marked) begin
          if (abs_real(est_ppm - beta_ppm) > worst_sco_ppm) worst_sco_ppm = abs_real(est_ppm - beta_ppm);
          check(abs_real(est_ppm - beta_ppm) <= 0.05, $sformatf(
                "%s symbol %0d: SCO estimate %0.4f ppm, truth %0.4f", name, l, est_ppm, beta_ppm));
        end
        if (sco_count != sco_before) begin
          model_release(real'(sco_last), mode, guard, l);
          model_sco(real'(sco_last), mode);
          sco_symbol_updates++;
          sco_tol += 1.0;
        end
        sco_start = l + 2;
        sco_before = sco_count;
      end else begin
        check(sco_count == sco_before, $sformatf("%s symbol %0d: SCO estimate outside a batch end", name, l));
        sco_before = sco_count;
      end
      check(release_seen == int'(model_released) && release_at == model_release_at, $sformatf(
            "%s symbol %0d: %0d releases, the last from %0d, model %0d from %0d", name, l, release_seen, release_at,
            model_released, model_release_at));
      if (abs_real(real'(ratio_adj) - sco_u) > worst_ratio) worst_ratio = abs_real(real'(ratio_adj) - sco_u);
      check(abs_real(real'(ratio_adj) - sco_u) <= sco_tol, $sformatf(
            "%s symbol %0d: ratio_adj %0d, model %0.1f", name, l, ratio_adj, sco_u));
    end
    check(sco_count >= expect_batches, $sformatf("%s: %0d SCO estimates, %0d expected", name, sco_count, expect_batches
          ));
  endtask

  // Clear in the middle of a symbol's pilots: u stays, e(n-1) and the store
  // are cleared, so the next fit comes with the fourth complete symbol
  task automatic clear_test();
    int fits_before;
    cold_start();
    set_bank(1, 4, 0);
    for (int l = 0; l < 12; l++) begin
      fits_before = fit_count;
      if (l == 6) begin
        fork
          send_symbol(l, MODE_2K, GUARD_1_32, 0, 1.0, 0.01 * real'(l), 0.01);
          begin
            repeat (60) @(posedge clk);
            clear <= 1'b1;
            @(posedge clk);
            clear <= 1'b0;
          end
        join
        cfo_e_prev = 0.0;
      end else begin
        send_symbol(l, MODE_2K, GUARD_1_32, 0, 1.0, 0.01 * real'(l), 0.01);
      end
      repeat (3000) @(posedge clk);
      model_cfo(real'($rtoi($floor(0.01 * TWO_16 + 0.5))) / TWO_16, MODE_2K, GUARD_1_32, 0);
      check(abs_real(real'(freq_trk) - cfo_u) <= 3.0, $sformatf(
            "clear test symbol %0d: freq_trk %0d, model %0.1f", l, freq_trk, cfo_u));
      if ((l >= 4 && l < 6) || l >= 11) begin
        check(fit_count == fits_before + 1, $sformatf("clear test symbol %0d: no fit", l));
      end else begin
        check(fit_count == fits_before, $sformatf("clear test symbol %0d: fit without four stored symbols", l));
      end
    end
  endtask

  // Window drift against a model of the smoothing
  task automatic send_delay(int index, mode_e mode, guard_e guard, int shift, real delay_samples);
    sym_tag_t tag;
    tag = '0;
    tag.index = SYM_IDX_W'(index);
    tag.mode = mode;
    tag.guard = guard;
    tag.kind = KIND_DATA;
    tag.shift = SHIFT_W'(shift);
    delay_pulse(tag, delay_samples);
    repeat (8) @(posedge clk);
  endtask

  task automatic drift_test();
    real smooth;
    real reference;
    int  slips_before;
    int  pending;
    int  index;
    cold_start();
    index = 0;
    send_delay(index++, MODE_2K, GUARD_1_32, 0, 5.0);
    smooth = 5.0;
    reference = 5.0;
    pending = 0;
    check(abs_real(real'(status.delay) - smooth * 256.0) <= 1.0, "first delay taken as it is");

    // Delay steps up by 1.6 samples: the smoothed value crosses one sample
    for (int m = 0; m < 12; m++) begin
      real e;
      slips_before = slip_count;
      send_delay(index++, MODE_2K, GUARD_1_32, 0, 6.6);
      smooth += (6.6 - smooth) / 8.0;
      e = smooth - reference;
      check(abs_real(real'(status.delay) - smooth * 256.0) <= 2.0, $sformatf(
            "smoothed delay %0d, model %0.1f", status.delay, smooth * 256.0));
      if (abs_real(e) >= 1.0 + 1.0e-3 && pending == 0) begin
        check(slip_count == slips_before + 1 && slip_last == $rtoi($floor(e + 0.5)), $sformatf(
              "slip request at E = %0.3f: %0d requests, count %0d", e, slip_count - slips_before, slip_last));
        pending = 1;
      end else if (abs_real(e) < 1.0 - 1.0e-3 || pending == 1) begin
        check(slip_count == slips_before, $sformatf("unexpected slip request at E = %0.3f", e));
      end
    end

    // The slipped symbol takes the shift off and ends the pending request
    slips_before = slip_count;
    send_delay(index++, MODE_2K, GUARD_1_32, 1, 5.6);
    smooth -= 1.0;
    smooth += (5.6 - smooth) / 8.0;
    check(abs_real(real'(status.delay) - smooth * 256.0) <= 2.0, $sformatf(
          "smoothed delay after the slip %0d, model %0.1f", status.delay, smooth * 256.0));
    check(slip_count == slips_before, "request while the delay is back within a sample");

    // Past half the guard (32 samples in 2K 1/32): one drift report
    for (int m = 0; m < 40; m++) begin
      send_delay(index++, MODE_2K, GUARD_1_32, 0, 60.0);
      smooth += (60.0 - smooth) / 8.0;
    end
    check(drift_count == 1, $sformatf("%0d drift reports", drift_count));
    check(abs_real(real'(status.delay) - smooth * 256.0) <= 2.0, $sformatf(
          "smoothed delay %0d after the long drift, model %0.1f", status.delay, smooth * 256.0));
  endtask

  // SCO gears and the batch-driven word: the batch schedule and every update
  // against the model, a discarded batch after a 10-sample delay step, the
  // word across a loss of lock and a cold start, a new M, a retune and a
  // restored context. The pilots do not follow the loop, so every batch reads
  // the same beta and e(n-1) is never small.
  int sco_updates_seen = 0;
  int sco_rejects_seen = 0;

  always @(posedge clk) begin
    if (status.sco_update) sco_updates_seen++;
    if (status.sco_reject) sco_rejects_seen++;
  end

  int word_updates;
  int word_discards;
  int word_first_steady;
  int word_first_batch;
  real word_offset = 0.0;

  task automatic word_symbols(int first, int last, real beta_ppm, int outlier);
    int period;
    period = int'(fft_n(MODE_2K) + guard_len(MODE_2K, GUARD_1_32));
    for (int l = first; l <= last; l++) begin
      int  sco_before;
      int  rejects_before;
      real ratio_before;
      real alpha;
      bit  batch_end;
      sco_before = sco_count;
      rejects_before = sco_rejects_seen;
      ratio_before = real'(ratio_adj);
      alpha = 2.5 + word_offset + beta_ppm * 1.0e-6 * real'(period) * real'(l) + (l == outlier ? 10.0 : 0.0);
      send_symbol(l, MODE_2K, GUARD_1_32, 0, alpha, 0.01 * real'(l) + 0.1, 0.01);
      repeat (3000) @(posedge clk);
      while (u_dut.sco_busy || u_dut.sco_req_r || u_dut.sco_loop_busy) @(posedge clk);
      repeat (16) @(posedge clk);

      // The outlier is a step up and a step back on the next symbol. The
      // fit marks the first, the delay test marks the second during the hold
      // and starts the hold again, so the outlier and the four after it are
      // held, which covers every pair that reaches back to it.
      if (l == sco_start) begin
        sco_len = sco_gear == 0 ? 8 : f_of_run + 4 * m_of_run;
        sco_marked = 1'b0;
      end
      if (outlier >= 0 && l >= outlier && l <= outlier + 4 && l >= sco_start) sco_marked = 1'b1;
      batch_end = l == sco_start + sco_len - 1;
      if (batch_end && !sco_marked) begin
        real est_ppm;
        check(sco_count == sco_before + 1, $sformatf("word symbol %0d: %0d estimates at the batch end", l,
                                                     sco_count - sco_before));
        est_ppm = real'(sco_last) / TWO_30 * 1.0e6;
        check(abs_real(est_ppm - beta_ppm) <= 0.05, $sformatf("word symbol %0d: estimate %0.4f ppm, truth %0.4f", l,
                                                              est_ppm, beta_ppm));
        if (sco_gear == 1 && sco_gear_count == 0) word_first_batch = l;
        model_sco(real'(sco_last), MODE_2K);
        if (sco_gear == 2 && sco_gear_count == 0 && word_first_steady < 0) word_first_steady = l;
        word_updates++;
        sco_start = l + 2;
      end else if (batch_end) begin
        check(sco_count == sco_before, $sformatf("word symbol %0d: estimate of a batch with a marked symbol", l));
        check(sco_rejects_seen == rejects_before + 1, $sformatf(
              "word symbol %0d: discarded batch counted %0d times", l, sco_rejects_seen - rejects_before));
        sco_fresh = 1'b1;
        word_discards++;
        sco_start = l + 1;
      end else begin
        check(sco_count == sco_before, $sformatf("word symbol %0d: estimate outside a batch end", l));
      end
      check(abs_real(real'(ratio_adj) - sco_u) <= 3.0 + real'(word_updates), $sformatf(
            "word symbol %0d: ratio_adj %0d, model %0.1f", l, ratio_adj, sco_u));
      check(int'(status.sco_steady) == int'(sco_gear == 2), $sformatf("word symbol %0d: SCO_STEADY %0d, gear %0d", l,
                                                                        status.sco_steady, sco_gear));
    end
  endtask

  // One-clock pulse of seed_valid (0), sco_forget (1) or ctx_load (2)
  task automatic pulse(int line);
    @(posedge clk);
    case (line)
      0: seed_valid <= 1'b1;
      1: sco_forget <= 1'b1;
      default: ctx_load <= 1'b1;
    endcase
    @(posedge clk);
    seed_valid <= 1'b0;
    sco_forget <= 1'b0;
    ctx_load <= 1'b0;
    repeat (8) @(posedge clk);
  endtask

  // Output release in 2K GI 1/32, whose limit is 14.80 ppm: beta_first up to
  // symbol change - 1, then beta_later with the delay kept continuous, so that
  // no fit reads a step
  task automatic release_case(real beta_first, int change, real beta_later, int last, int expect_at);
    int period;
    period = int'(fft_n(MODE_2K) + guard_len(MODE_2K, GUARD_1_32));
    cold_start();
    set_bank(1, 2, 1);
    word_updates = 0;
    word_discards = 0;
    word_first_steady = -1;
    word_first_batch = -1;
    word_offset = 0.0;
    word_symbols(0, change - 1, beta_first, -1);
    if (change <= last) begin
      word_offset = (beta_first - beta_later) * 1.0e-6 * real'(period) * real'(change);
      word_symbols(change, last, beta_later, -1);
    end
    word_offset = 0.0;
    check(release_seen == 1 && release_at == expect_at, $sformatf(
          "%0.1f ppm, then %0.1f ppm from %0d: %0d releases, the last from symbol %0d, expected one from %0d",
          beta_first, beta_later, change, release_seen, release_at, expect_at));
  endtask

  task automatic release_test();
    // Every pull-in batch below the limit: released once, at the first update
    release_case(10.0, 61, 10.0, 60, 9);
    // Either side of the limit
    release_case(14.6, 41, 14.6, 40, 9);
    release_case(15.0, 41, 15.0, 40, 36);
    release_case(-14.6, 41, -14.6, 40, 9);
    release_case(-15.0, 41, -15.0, 40, 36);
    // Two batches above the limit, then below from the third
    release_case(60.0, 18, 5.0, 40, 27);
  endtask

  task automatic sco_word_test();
    real kept;
    int  updates_before;
    cold_start();
    set_bank(1, 2, 1);
    word_updates = 0;
    word_discards = 0;
    word_first_steady = -1;
    word_first_batch = -1;
    release_seen = 0;
    updates_before = sco_updates_seen;

    // Pull-in batches end at 7, 16, 25, 34, 43 and 52, gear 1 at 62 and 72,
    // the steady gear from 82. The extra delay of symbol 86 holds 86 to 90,
    // which spoils the batch 84 to 92, and the next ones run from 93 to 101
    // and from 103 to 111.
    word_symbols(0, 60, 60.0, -1);
    check(!status.sco_batch, "SCO_BATCH set by pull-in updates");
    check(release_seen == 1 && release_at == 36, $sformatf(
          "60 ppm: %0d releases, the last from symbol %0d, expected one at the fourth update from 36", release_seen,
          release_at));
    word_symbols(61, 111, 60.0, 86);
    $display("erd_trk: %0d SCO updates, %0d discarded, gear 1 from %0d, steady from %0d", word_updates, word_discards,
             word_first_batch, word_first_steady);
    check(word_updates == 11 && word_discards == 1, $sformatf("%0d updates and %0d discards, 11 and 1 expected",
                                                              word_updates, word_discards));
    check(sco_updates_seen - updates_before == 5, $sformatf("%0d counted batch updates, 5 expected",
                                                            sco_updates_seen - updates_before));
    check(status.sco_batch, "SCO_BATCH clear after gear-1 updates");

    // Loss of lock and a cold start: the word and its status stay, the seed
    // is ignored and the loop resumes in the steady gear
    kept = real'(ratio_adj);
    lock <= 1'b0;
    repeat (20) @(posedge clk);
    @(posedge clk);
    clear <= 1'b1;
    loop_reset <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    loop_reset <= 1'b0;
    seed <= 32'sd12345;
    pulse(0);
    lock <= 1'b1;
    check(real'(ratio_adj) == kept, $sformatf("kept word %0.0f moved to %0d by a cold start", kept, ratio_adj));
    check(status.sco_batch && status.sco_steady, "SCO_BATCH or SCO_STEADY lost in a cold start");
    sco_start = 200;
    sco_fresh = 1'b1;
    release_seen = 0;
    word_symbols(200, 219, 60.0, -1);
    check(release_seen == 0, "output release after a cold start with a kept word");

    // M from 2 to 3 mid-batch: the batch finishes with M = 2, the next one
    // has 13 symbols
    bank[0].trk_m = 6'd3;
    bank[1].trk_m = 6'd3;
    m_of_run = 3;
    word_symbols(220, 240, 60.0, -1);
    bank[0].trk_m = 6'd2;
    bank[1].trk_m = 6'd2;
    m_of_run = 2;

    // Retune: the word goes at the cold start and the seed is taken
    pulse(1);
    check(!status.sco_batch && !status.sco_steady, "SCO_BATCH or SCO_STEADY kept after a retune");
    cold_start();
    check(ratio_adj == '0, $sformatf("word %0d after a retune and a cold start", ratio_adj));
    seed <= 32'sd12345;
    pulse(0);
    check(ratio_adj == 32'sd12345, $sformatf("seed not loaded after a retune, word %0d", ratio_adj));

    // Restored context with and without a batch-driven word
    ctx_ratio <= 32'sd777;
    ctx_sco_batch <= 1'b1;
    pulse(2);
    check(ratio_adj == 32'sd777 && status.sco_batch && status.sco_steady, "restored batch-driven context");
    seed <= 32'sd4444;
    pulse(0);
    check(ratio_adj == 32'sd777, "seed taken over a restored batch-driven word");
    ctx_sco_batch <= 1'b0;
    pulse(2);
    check(!status.sco_batch && !status.sco_steady, "SCO_BATCH or SCO_STEADY after restoring a context without one");

    // That context pulls in again and releases once more
    sco_u = real'(ratio_adj);
    sco_gear = 0;
    sco_gear_count = 0;
    sco_start = 300;
    sco_fresh = 1'b1;
    release_seen = 0;
    release_at = -1;
    word_updates = 0;
    word_symbols(300, 312, 10.0, -1);
    check(release_seen == 1 && release_at == 309, $sformatf(
          "%0d releases after restoring a context without a batch-driven word, the last from %0d, expected one from 309",
          release_seen, release_at));
    set_bank(1, 2, 0);
  endtask

  // Channel delay steps after a start, judged by the hold rule of the
  // interface document: a step that the delay test finds holds its symbol and
  // the three after it, with no CFO update, no fit taken as the reference and
  // the batch that holds them discarded. held is the set of symbols that the
  // rule holds. A clear between symbols clear_after and clear_after + 1 ends
  // the delay history, so the first symbol after it is not tested.
  int step_cases = 0;
  int step_wait_worst = 0;
  int unsigned step_done_cycle = 0;

  logic done_seen_r = 1'b0;

  always @(posedge clk) begin
    done_seen_r <= u_dut.done_valid;
    if (u_dut.done_valid && !done_seen_r) step_done_cycle = cycles;
    if (u_dut.done_valid && u_dut.done_ready && int'(cycles - step_done_cycle) > step_wait_worst)
      step_wait_worst = int'(cycles - step_done_cycle);
  end

  // The delay test's spread, followed on the unit's inputs by the rule of the
  // interface document. A linked pair teaches S at the next delay, when no
  // lock test failed from the delay before its first symbol to the delay
  // after its second.
  localparam int STEP_PERIOD = 2112;
  localparam real STEP_BETA_PPM = 20.0;

  int spread_model = 8 * 4 * 256;
  bit spread_have = 1'b0;
  int spread_index;
  int spread_last;
  bit spread_miss_seen = 1'b0;
  bit [1:0] spread_miss_hist = '0;
  bit spread_pend_valid = 1'b0;
  int spread_pend_size;
  bit spread_marked[int];
  int spread_untrusted = 0;

  function automatic int delay_code(real delay_samples);
    return $rtoi($floor(delay_samples * 256.0 + 0.5));
  endfunction

  function automatic bit delay_marks(int size, int period, int spread);
    return real'(size) / 256.0 > 4.0 * real'(period) * 250.0e-6 && 2 * size > spread;
  endfunction

  function automatic int spread_next(int spread, int size);
    return spread + (size < spread / 2 ? size : spread / 2) - spread / 8;
  endfunction

  always @(posedge clk) begin
    if (clear || loop_reset || seed_valid || ctx_load) begin
      spread_have = 1'b0;
      spread_miss_seen = 1'b0;
      spread_miss_hist = '0;
      spread_pend_valid = 1'b0;
    end else if (delay_valid && track_en && delay_tag.kind == KIND_DATA) begin
      bit miss;
      bit linked;
      int size;
      miss = spread_miss_seen || lock_miss;
      linked = spread_have && delay_tag.index == SYM_IDX_W'(spread_index + 1);
      size = int'(delay) + 256 * int'(delay_tag.shift) - spread_last;
      if (size < 0) size = -size;
      if (linked) begin
        int period;
        period = int'(fft_n(delay_tag.mode) + guard_len(delay_tag.mode, delay_tag.guard));
        spread_marked[int'(delay_tag.index)] = delay_marks(size, period, spread_model);
      end
      if (spread_have && spread_pend_valid) begin
        if (miss || spread_miss_hist != '0) spread_untrusted++;
        else spread_model = spread_next(spread_model, spread_pend_size);
      end
      if (spread_have) begin
        spread_pend_valid = linked;
        spread_pend_size = size;
      end
      spread_have = 1'b1;
      spread_index = int'(delay_tag.index);
      spread_last = int'(delay);
      spread_miss_seen = 1'b0;
      spread_miss_hist = {spread_miss_hist[0], miss};
    end else if (lock_miss) begin
      spread_miss_seen = 1'b1;
    end
  end

  task automatic spread_check(string where);
    check(int'(u_dut.spread_r) == spread_model, $sformatf("%s: spread %0d, model %0d", where, u_dut.spread_r,
                                                          spread_model));
  endtask

  // Delay of symbol l of a step run, 2K GI 1/32 at 20 ppm
  function automatic real step_alpha(int l, int at[], real size[]);
    real alpha;
    alpha = 2.5 + STEP_BETA_PPM * 1.0e-6 * real'(STEP_PERIOD) * real'(l);
    foreach (at[i]) if (l >= at[i]) alpha += size[i];
    return alpha;
  endfunction

  // Symbols that the delay test holds in a step run from a start, on the
  // spread the model holds now. The fits have no reference up to symbol 4, so
  // a step there is left to the delay test alone.
  function automatic logic [31:0] spread_held(int at[], real size[], int symbols);
    int spread;
    int last;
    int pending;
    logic [31:0] held;
    spread = spread_model;
    held = '0;
    pending = -1;
    last = delay_code(step_alpha(0, at, size));
    for (int l = 1; l < symbols; l++) begin
      int now;
      int change;
      now = delay_code(step_alpha(l, at, size));
      change = now > last ? now - last : last - now;
      if (l <= 4 && held == '0 && delay_marks(change, STEP_PERIOD, spread)) held = 32'hF << l;
      if (pending >= 0) spread = spread_next(spread, pending);
      pending = change;
      last = now;
    end
    return held;
  endfunction

  task automatic step_case(string name, int step_a, real size_a, int step_b, real size_b, logic [31:0] held,
                           int symbols, int lag, int clear_after);
    int  at[];
    real size[];
    at = new[step_b >= 0 ? 2 : 1];
    size = new[at.size()];
    at[0] = step_a;
    size[0] = size_a;
    if (step_b >= 0) begin
      at[1] = step_b;
      size[1] = size_b;
    end
    cold_start();
    step_run(name, at, size, held, symbols, lag, clear_after);
  endtask

  task automatic step_run(string name, int at[], real size[], logic [31:0] held, int symbols, int lag,
                          int clear_after);
    real theta;
    real drift_4;
    bit  have_ref;
    int  rejects_before;
    int  sco_before;
    int  updates;
    theta = 0.01;
    drift_4 = 4.0 * STEP_BETA_PPM * 1.0e-6 * real'(STEP_PERIOD);
    set_bank(1, 2, 0);
    delay_lag = lag;
    have_ref = 1'b0;
    updates = 0;
    for (int l = 0; l < symbols; l++) begin
      real cpe_turns;
      int  freq_before;
      bit  batch_end;
      bit  step_here;
      step_here = 1'b0;
      foreach (at[i]) if (at[i] == l) step_here = 1'b1;
      // The CPE of a step symbol against the one before turns by about half
      // a turn across the band
      cpe_turns = step_here && l != clear_after + 1 ? 0.45 : theta;
      freq_before = int'(freq_trk);
      sco_before = sco_count;
      rejects_before = sco_rejects_seen;
      send_symbol(l, MODE_2K, GUARD_1_32, 0, step_alpha(l, at, size), theta * real'(l) + 0.1, cpe_turns);
      repeat (3000) @(posedge clk);
      while (u_dut.sco_busy || u_dut.sco_req_r || u_dut.sco_loop_busy) @(posedge clk);
      repeat (16) @(posedge clk);
      spread_check($sformatf("%s symbol %0d", name, l));

      // CFO loop, gear 0
      if (held[l]) begin
        check(int'(freq_trk) == freq_before, $sformatf("%s symbol %0d: CFO update on a held symbol, %0d to %0d", name,
                                                       l, freq_before, freq_trk));
      end else begin
        model_cfo(real'($rtoi($floor(wrap_turn(cpe_turns) * TWO_16 + 0.5))) / TWO_16, MODE_2K, GUARD_1_32, 0);
      end
      check(abs_real(real'(freq_trk) - cfo_u) <= 3.0, $sformatf("%s symbol %0d: freq_trk %0d, model %0.1f", name, l,
                                                              freq_trk, cfo_u));

      // Reference of the fit test: the first fit of a symbol that is not
      // held, from a start or the end of a hold on. Held fits never become it,
      // and a reference from before the hold lasts to its last symbol.
      if (l >= 4 && (l <= clear_after || l >= clear_after + 5) && !held[l]) have_ref = 1'b1;
      if (held[l] && !held[l+1]) have_ref = 1'b0;
      check(u_dut.accept_have_r == have_ref, $sformatf("%s symbol %0d: reference %0d, expected %0d", name, l,
                                                       u_dut.accept_have_r, have_ref));
      if (have_ref) begin
        real ref_samples;
        ref_samples = real'(u_dut.accept_alpha_r) / 2097152.0;
        check(abs_real(ref_samples - drift_4) <= 0.05, $sformatf(
              "%s symbol %0d: reference fit %0.3f samples, a clean pair reads %0.3f", name, l, ref_samples, drift_4));
      end

      // Pull-in batches of 8. One that holds a held symbol is discarded and
      // the next starts at the next symbol.
      if (l == sco_start) begin
        sco_len = 8;
        sco_marked = 1'b0;
      end
      if (l >= sco_start && held[l]) sco_marked = 1'b1;
      batch_end = l == sco_start + sco_len - 1;
      if (batch_end && sco_marked) begin
        check(sco_count == sco_before && sco_rejects_seen == rejects_before + 1, $sformatf(
              "%s symbol %0d: batch with a held symbol gave %0d estimates and %0d discards", name, l,
              sco_count - sco_before, sco_rejects_seen - rejects_before));
        sco_fresh = 1'b1;
        sco_start = l + 1;
      end else if (batch_end) begin
        real est_ppm;
        check(sco_count == sco_before + 1, $sformatf("%s symbol %0d: %0d SCO estimates at the batch end", name, l,
                                                     sco_count - sco_before));
        est_ppm = real'(sco_last) / TWO_30 * 1.0e6;
        check(abs_real(est_ppm - STEP_BETA_PPM) <= 0.05, $sformatf(
              "%s symbol %0d: SCO estimate %0.4f ppm, truth %0.4f", name, l, est_ppm, STEP_BETA_PPM));
        model_sco(real'(sco_last), MODE_2K);
        updates++;
        sco_start = l + 2;
      end else begin
        check(sco_count == sco_before && sco_rejects_seen == rejects_before, $sformatf(
              "%s symbol %0d: SCO estimate or discard outside a batch end", name, l));
      end
      check(abs_real(real'(ratio_adj) - sco_u) <= 2.0 + real'(updates), $sformatf(
            "%s symbol %0d: ratio_adj %0d, model %0.1f", name, l, ratio_adj, sco_u));

      // Clear between symbols: histories and e(n-1) go, the words stay
      if (l == clear_after) begin
        @(posedge clk);
        clear <= 1'b1;
        @(posedge clk);
        clear <= 1'b0;
        repeat (4) @(posedge clk);
        cfo_e_prev = 0.0;
        sco_fresh = 1'b1;
        sco_start = l + 1;
        have_ref = 1'b0;
      end
    end
    delay_lag = 26;
    step_cases++;
  endtask

  task automatic step_test();
    spread_check("before the step cases");
    // Step at data symbol 2 after a start: 2 to 5 held, the fit of 6 (pair
    // 6, 2) is the first clean one. The delay comes after the fit's done of
    // the symbols without a pair, as in the block.
    step_case("step at 2", 2, 4.0, -1, 0.0, 32'h0000_003C, 26, 26, -1);
    // Step down at 4 with the delay long after every done: 4 to 7 held
    step_case("step at 4", 4, -4.0, -1, 0.0, 32'h0000_00F0, 26, 1500, -1);
    // A second step inside the hold starts it again: 2 to 7 held. The delay
    // comes before the CPE.
    step_case("second step in the hold", 2, 4.0, 4, 3.0, 32'h0000_00FC, 26, 2, -1);
    // A step on the first symbol after the hold, before any fit is taken
    step_case("step after the hold", 2, 4.0, 6, -4.0, 32'h0000_03FC, 28, 26, -1);
    // A clear ends the delay history: symbol 6 is the first after it and is
    // not tested, and nothing is held
    step_case("step at the first symbol after a clear", 6, 4.0, -1, 0.0, 32'h0000_0000, 22, 26, 5);
  endtask

  // Symbols ahead of a start that only teach the spread. Nothing is checked
  // but the spread itself.
  task automatic spread_stretch(string name, real delays[], int misses[]);
    for (int l = 0; l < delays.size(); l++) begin
      miss_timing = misses[l];
      send_symbol(l, MODE_2K, GUARD_1_32, 0, delays[l], 0.01 * real'(l) + 0.1, 0.01);
      miss_timing = MISS_NONE;
      repeat (3000) @(posedge clk);
      while (u_dut.sco_busy || u_dut.sco_req_r || u_dut.sco_loop_busy) @(posedge clk);
      repeat (16) @(posedge clk);
    end
    $display("erd_trk: %s, spread %0d", name, spread_model);
    spread_check(name);
  endtask

  // Loss of lock, then a cold start that also loads the SCO seed, as the top
  // gives them
  task automatic relock_start();
    lock <= 1'b0;
    repeat (20) @(posedge clk);
    cold_start();
    seed <= '0;
    pulse(0);
    lock <= 1'b1;
  endtask

  // A 4-sample step at symbol step_at of a start, held or not as the model's
  // spread says, and as the case means it to be
  task automatic spread_step(string name, int step_at, bit expect_held, int symbols);
    int at[];
    real size[];
    logic [31:0] held;
    at = '{step_at};
    size = '{4.0};
    held = spread_held(at, size, symbols);
    $display("erd_trk: %s, spread %0d (mean change %0.2f samples), held %08h", name, spread_model,
             real'(spread_model) / 2048.0, held);
    check((held != '0) == expect_held, $sformatf("%s: the model's spread %0d %s the step", name, spread_model,
                                                 held != '0 ? "marks" : "does not mark"));
    step_run(name, at, size, held, symbols, 26, -1);
  endtask

  int jumps[12] = '{37, -21, 55, -8, -44, 26, 61, -30, 12, -58, 40, -17};

  task automatic spread_test();
    real delays[];
    int misses[];
    int at[];
    real size[];

    // Twelve symbols of noise whose delays jump by 8 to 61 samples, every one
    // with a failed lock test, then a loss of lock and a cold start. The
    // spread stays where the clean symbols left it, and the step at 2 holds
    // 2 to 5. Three lone misses among the clean symbols, one of each timing,
    // keep their neighbouring pairs out of the spread.
    cold_start();
    set_bank(1, 2, 0);
    delays = new[28];
    misses = new[28];
    for (int l = 0; l < 28; l++) begin
      delays[l] = l < 16 ? step_alpha(l, at, size) : 2.5 + real'(jumps[l-16]);
      misses[l] = l == 5 ? MISS_EARLY : l == 9 ? MISS_AT_DELAY : l == 13 ? MISS_LATE : l < 16 ? MISS_NONE :
          l % 3 == 0 ? MISS_AT_DELAY : l % 3 == 1 ? MISS_EARLY : MISS_LATE;
    end
    spread_stretch("noise stretch", delays, misses);
    relock_start();
    spread_step("step at 2 after noise", 2, 1'b1, 14);

    // Steps of 6 and 7 samples three symbols apart: the fits mark the first,
    // the delay test the rest during the hold, 10 to 22 held. Each step adds
    // at most S/2. Then two starts and a step at 4, whose fit is the first
    // after the start and has no reference, so the delay test alone holds 4
    // to 7.
    cold_start();
    at = '{10, 13, 16, 19};
    size = '{6.0, -7.0, 6.0, -7.0};
    spread_marked.delete();
    step_run("steps of 6 and 7", at, size, 32'h007F_FC00, 21, 26, -1);
    check(spread_marked.exists(13) && spread_marked[13] && spread_marked.exists(16) && spread_marked[16] &&
          spread_marked.exists(19) && spread_marked[19], "steps of 6 and 7: a step in the hold left unmarked by the model");
    relock_start();
    spread_step("step at 4 after steps", 4, 1'b1, 14);

    // Jitter of 1.9 samples from symbol to symbol raises S to about 3,800,
    // then 16 clean symbols with every other lock test failed, on the delay's
    // own clock or ahead of the pilots. Every pair holds a failed symbol, so S
    // stays, and a step at 2 after the start is taken: it moves the CFO word
    // and nothing is held. The run ends at 3, before the fits. On the second
    // pass the lock tests pass, S falls by 1/8 a symbol and the step holds 2
    // to 5.
    for (int pass = 0; pass < 2; pass++) begin
      cold_start();
      delays = new[56];
      misses = new[56];
      for (int l = 0; l < 56; l++) begin
        delays[l] = 2.5 + STEP_BETA_PPM * 1.0e-6 * real'(STEP_PERIOD) * real'(l);
        if (l >= 8 && l < 40) delays[l] += l % 2 == 1 ? 0.95 : -0.95;
        misses[l] = pass == 1 || l < 40 || l % 2 == 1 ? MISS_NONE :
            l % 4 == 0 ? MISS_AT_DELAY : l % 8 == 2 ? MISS_EARLY : MISS_LATE;
      end
      spread_untrusted = 0;
      spread_stretch(pass == 0 ? "jitter and lock misses" : "jitter alone", delays, misses);
      check(spread_untrusted == (pass == 0 ? 16 : 0), $sformatf("%0d untrusted pairs in the model", spread_untrusted));
      relock_start();
      if (pass == 0) spread_step("step at 2 after lock misses", 2, 1'b0, 4);
      else spread_step("step at 2 after a clean stretch", 2, 1'b1, 10);
    end
  endtask

  initial begin
    if (!$value$plusargs("result=%s", result_path)) begin
      result_path = "trk_track.result";
    end
    bank = '0;
    for (int b = 0; b < 2; b++) begin
      for (int m = 0; m < 3; m++) begin
        for (int g = 0; g < 2; g++) begin
          bank[b].kp[m][LOOP_CFO][g] = g == 0 ? 16'd4096 : 16'd2048;
          bank[b].ki[m][LOOP_CFO][g] = g == 0 ? 16'd2048 : 16'd1024;
          bank[b].kp[m][LOOP_SCO][g] = g == 0 ? 16'd16384 : 16'd8192;
          bank[b].ki[m][LOOP_SCO][g] = g == 0 ? 16'd8192 : 16'd4096;
        end
        bank[b].sco_steady_kp[m] = 16'd4096;
        bank[b].sco_steady_ki[m] = 16'd2048;
      end
    end
    for (int k = 0; k < 8192; k++) begin
      chan[k] = real'($urandom_range(0, 65535)) / 65536.0;
    end
    sp = '0;
    sp_tag = '0;
    cpe = '0;
    cpe_tag = '0;
    delay = '0;
    delay_tag = '0;
    worst_a = 0.0;
    worst_b = 0.0;
    worst_sco_ppm = 0.0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // 2K, F = 1, M = 4: one reference per batch
    cold_start();
    set_bank(1, 4, 0);
    run("2K F1 M4", MODE_2K, GUARD_1_32, 36, 100.0, 0.01, -1, 0.0, -1, 0, 0, 2, 3000);

    // 2K, F = 8, M = 4: symbol 11 carries an extra 0.3 samples, which moves
    // beta of references 3 and 7 out of the histogram mode
    cold_start();
    set_bank(8, 4, 0);
    run("2K F8 M4 outlier", MODE_2K, GUARD_1_8, 25, -150.0, -0.02, 11, 0.3, -1, 0, 0, 1, 3000);

    // 2K, F = 4, M = 3: four references and a ring of four, so each symbol
    // overwrites the slot of s - 4 while its fit reads it
    cold_start();
    set_bank(4, 3, 0);
    run("2K F4 M3", MODE_2K, GUARD_1_16, 18, 250.0, -0.004, -1, 0.0, -1, 0, 0, 1, 3000);

    // 2K, F = 16, M = 2: the store holds the last eight symbols
    cold_start();
    set_bank(16, 2, 0);
    run("2K F16 M2", MODE_2K, GUARD_1_4, 25, 37.5, 0.003, -1, 0.0, -1, 0, 0, 1, 3000);

    // 4K, F = 2, M = 2 with a stuff of one sample
    cold_start();
    set_bank(2, 2, 0);
    run("4K F2 M2", MODE_4K, GUARD_1_8, 12, -80.0, 0.03, -1, 0.0, 6, -1, 0, 1, 4000);

    // 8K GI 1/4 in gear 1 with a 2-sample slip: the intercept must wrap
    cold_start();
    set_bank(1, 2, 3);
    run("8K slip", MODE_8K, GUARD_1_4, 14, 20.0, 0.002, -1, 0.0, 9, 2, 3, 1, 5000);

    // Either side of the release limits of 8K GI 1/4 (3.05 ppm) and 4K GI 1/8
    // (6.78 ppm), released from symbol 9 or not at all
    cold_start();
    set_bank(1, 2, 0);
    run("8K below the limit", MODE_8K, GUARD_1_4, 10, 2.8, 0.002, -1, 0.0, -1, 0, 0, 1, 5000);
    cold_start();
    set_bank(1, 2, 0);
    run("8K above the limit", MODE_8K, GUARD_1_4, 10, 3.3, 0.002, -1, 0.0, -1, 0, 0, 1, 5000);
    cold_start();
    set_bank(1, 2, 0);
    run("4K below the limit", MODE_4K, GUARD_1_8, 10, -6.5, 0.03, -1, 0.0, -1, 0, 0, 1, 4000);
    cold_start();
    set_bank(1, 2, 0);
    run("4K above the limit", MODE_4K, GUARD_1_8, 10, -7.0, 0.03, -1, 0.0, -1, 0, 0, 1, 4000);

    // 2K at 250 ppm with the reset pull-in gain 0.75: every pull-in update
    // is held at the 100 ppm clamp
    for (int b = 0; b < 2; b++) begin
      for (int m = 0; m < 3; m++) begin
        bank[b].kp[m][LOOP_SCO][0] = 16'hC000;
      end
    end
    cold_start();
    set_bank(1, 2, 0);
    run("2K clamp", MODE_2K, GUARD_1_32, 24, 250.0, 0.01, -1, 0.0, -1, 0, 0, 3, 3000);
    for (int b = 0; b < 2; b++) begin
      for (int m = 0; m < 3; m++) begin
        bank[b].kp[m][LOOP_SCO][0] = 16'd16384;
      end
    end

    // Clear during a symbol
    clear_test();

    // Window drift
    drift_test();

    // Output release
    release_test();

    // Batch-driven SCO word
    sco_word_test();

    // Delay steps after a start
    step_test();

    // Spread of the delay test
    spread_test();

    summary = $sformatf(
        "; worst fit error a %0.2f LSB, b %0.1f LSB; worst SCO error %0.4f ppm; %0d SCO batch updates, worst ratio_adj error %0.1f LSB; latency fit %0d, SCO %0d clocks; %0d delay step cases, done held up to %0d clocks",
        worst_a,
        worst_b,
        worst_sco_ppm,
        sco_symbol_updates,
        worst_ratio,
        fit_latency,
        sco_latency,
        step_cases,
        step_wait_worst
    );
    $display("erd_trk: worst fit error a %0.2f LSB, b %0.1f LSB, SCO %0.4f ppm, latency fit %0d, SCO %0d clocks",
             worst_a, worst_b, worst_sco_ppm, fit_latency, sco_latency);
    finish();
  end

endmodule
