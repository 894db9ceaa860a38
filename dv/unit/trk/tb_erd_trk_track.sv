// Unit testbench of erd_trk with synthetic scattered pilots, against a real-valued model
`timescale 1ns / 1ps

module tb_erd_trk_track;
  import erd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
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

  // One symbol of pilots, back to back, then its CPE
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
    repeat (8) @(posedge clk);
    cpe_valid <= 1'b1;
    cpe <= ANGLE_W'($rtoi($floor(wrap_turn(cpe_turns) * TWO_16 + 0.5)));
    cpe_tag <= tag;
    @(posedge clk);
    cpe_valid <= 1'b0;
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
  // Symbols since the last SCO update, held at 5: in gear 0 a fit drives the
  // SCO loop only when its reference came two or more symbols after the update
  localparam int SCO_HOLD = 5;
  int  sco_since = SCO_HOLD;
  int  sco_symbol_updates = 0;
  real worst_ratio = 0.0;
  // The fit drives the SCO loop up to the end of the first batch that ends in
  // gear 1, and only batches that started after that are used
  bit  fit_drive = 1'b1;
  bit  batch_clean = 1'b0;
  bit  batch_applied = 1'b0;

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

  task automatic model_sco(real e, mode_e mode, int sco_gear);
    sco_u -= gain(bank[0].kp[mode][LOOP_SCO][sco_gear]) * e + gain(bank[0].ki[mode][LOOP_SCO][sco_gear]) * sco_e_prev;
    sco_e_prev = e;
    sco_since  = 0;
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
    sco_since = SCO_HOLD;
    fit_drive = 1'b1;
    batch_clean = 1'b0;
    batch_applied = 1'b0;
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

      // Fit of the D = 4 pair, made whenever s - 4 is in the store: with
      // M > 2 the F references are pinned and the rest is a ring
      fit_made = l >= 4 && (m_of_run == 2 || f_of_run <= 4 || l - 4 < f_of_run);
      batch_end = l % (f_of_run + 4 * m_of_run) == f_of_run + 4 * m_of_run - 1;
      if (l % (f_of_run + 4 * m_of_run) == 0) batch_clean = !fit_drive;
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

      // SCO loop from the fit: e = alpha / (4 (N + Ng)) of the design's D = 4
      // fit. The design shortens the delay to 2**-(12 - mode) samples first,
      // which costs up to scale / 2**11 (33) LSB of e per update.
      if (fit_drive && !(gear == 1 && batch_end) && fit_made && sco_since >= SCO_HOLD) begin
        real alpha_fit;
        alpha_fit = -real'(fit_last_b) / TWO_32 * real'(n);
        model_sco(alpha_fit / (4.0 * real'(period)) * TWO_30, mode, 0);
        batch_clean = 1'b0;
        sco_symbol_updates++;
        sco_tol += 33.0 * (gain(bank[0].kp[mode][LOOP_SCO][0]) + gain(bank[0].ki[mode][LOOP_SCO][0]));
      end else if (sco_since < SCO_HOLD) begin
        sco_since++;
      end

      if (gear == 1 && batch_end) fit_drive = 1'b0;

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

      // SCO estimate and loop
      if (sco_count != sco_before) begin
        real est_ppm;
        est_ppm = real'(sco_last) / TWO_30 * 1.0e6;
        if (abs_real(est_ppm - beta_ppm) > worst_sco_ppm) worst_sco_ppm = abs_real(est_ppm - beta_ppm);
        check(abs_real(est_ppm - beta_ppm) <= 0.05, $sformatf(
              "%s symbol %0d: SCO estimate %0.4f ppm, truth %0.4f", name, l, est_ppm, beta_ppm));
        // Only a batch that no fit update touched, the first with e(n-1) = 0
        if (gear == 1 && !fit_drive && batch_clean) begin
          if (!batch_applied) sco_e_prev = 0.0;
          model_sco(real'(sco_last), mode, 1);
          batch_applied = 1'b1;
        end
        sco_before = sco_count;
      end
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
    @(posedge clk);
    delay_valid <= 1'b1;
    delay <= DELAY_W'($rtoi($floor(delay_samples * 256.0 + 0.5)));
    delay_tag <= tag;
    @(posedge clk);
    delay_valid <= 1'b0;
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

  // Batch-driven SCO word: e(n-1) after a change of source and after a
  // discarded batch, the word across a loss of lock and a cold start, a new
  // M mid-batch, a retune and a restored context. The pilots do not follow
  // the loop, so every batch reads the same beta and e(n-1) is never small.
  int sco_updates_seen = 0;
  int sco_rejects_seen = 0;

  always @(posedge clk) begin
    if (status.sco_update) sco_updates_seen++;
    if (status.sco_reject) sco_rejects_seen++;
  end

  // Per symbol: ratio change and estimate of each batch update
  real word_du[$];
  real word_e[$];
  int word_at[$];
  int word_estimates_at[$];

  task automatic word_symbols(int first, int last, real beta_ppm, int outlier);
    int period;
    period = int'(fft_n(MODE_2K) + guard_len(MODE_2K, GUARD_1_32));
    for (int l = first; l <= last; l++) begin
      int  updates_before;
      int  sco_before;
      real ratio_before;
      real alpha;
      updates_before = sco_updates_seen;
      sco_before = sco_count;
      ratio_before = real'(ratio_adj);
      alpha = 2.5 + beta_ppm * 1.0e-6 * real'(period) * real'(l) + (l == outlier ? 10.0 : 0.0);
      send_symbol(l, MODE_2K, GUARD_1_32, 0, alpha, 0.01 * real'(l) + 0.1, 0.01);
      repeat (3000) @(posedge clk);
      if (sco_count != sco_before) word_estimates_at.push_back(l);
      if (sco_updates_seen != updates_before) begin
        word_du.push_back(real'(ratio_adj) - ratio_before);
        word_e.push_back(real'(sco_last));
        word_at.push_back(l);
      end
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

  task automatic sco_word_test();
    real kp;
    real ki;
    real kept;
    int rejects_before;
    kp = gain(bank[0].kp[MODE_2K][LOOP_SCO][1]);
    ki = gain(bank[0].ki[MODE_2K][LOOP_SCO][1]);
    cold_start();
    set_bank(1, 2, 1);
    word_du.delete();
    word_e.delete();
    word_at.delete();
    word_estimates_at.delete();
    rejects_before = sco_rejects_seen;

    // Batches end at 8 (dropped), 17, 26, 35 (symbol 30 steps by 10
    // samples, so the batch is discarded) and 44
    word_symbols(0, 16, 60.0, -1);
    check(!status.sco_batch, "SCO_BATCH set before the first batch update");
    word_symbols(17, 44, 60.0, 30);
    check(word_at.size() == 3, $sformatf("%0d batch updates up to symbol 44, 3 expected", word_at.size()));
    check(sco_rejects_seen - rejects_before == 1, $sformatf("%0d rejected batches, 1 expected",
                                                            sco_rejects_seen - rejects_before));
    if (word_at.size() == 3) begin
      $display("erd_trk: batch updates at %0d, %0d, %0d, du %0.0f, %0.0f, %0.0f", word_at[0], word_at[1], word_at[2],
               word_du[0], word_du[1], word_du[2]);
      check(word_at[0] == 17 && word_at[1] == 26 && word_at[2] == 44, "batch updates not at 17, 26 and 44");
      check(abs_real(word_du[0] + kp * word_e[0]) <= 3.0, $sformatf(
            "first batch update %0.0f, model %0.0f with e(n-1) = 0", word_du[0], -kp * word_e[0]));
      check(abs_real(word_du[1] + kp * word_e[1] + ki * word_e[0]) <= 3.0, $sformatf(
            "second batch update %0.0f, model %0.0f", word_du[1], -kp * word_e[1] - ki * word_e[0]));
      check(ki * abs_real(word_e[1]) > 100.0, "e(n-1) term too small to tell a cleared one");
      check(abs_real(word_du[2] + kp * word_e[2]) <= 3.0, $sformatf(
            "update after the discarded batch %0.0f, model %0.0f with e(n-1) = 0", word_du[2], -kp * word_e[2]));
    end
    check(status.sco_batch, "SCO_BATCH clear after batch updates");

    // Loss of lock and a cold start: the word and its status stay, the seed
    // is ignored and the next batch drives the loop with e(n-1) = 0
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
    check(status.sco_batch, "SCO_BATCH lost in a cold start");
    word_du.delete();
    word_e.delete();
    word_at.delete();
    word_symbols(100, 117, 60.0, -1);
    check(word_at.size() == 2 && word_at[0] == 108, $sformatf("%0d batch updates after the cold start, 2 expected from 108",
                                                            word_at.size()));
    check(real'(ratio_adj) - kept == (word_du.size() > 0 ? word_du[0] : 0.0) + (word_du.size() > 1 ? word_du[1] : 0.0),
          "the word moved outside batch updates after the cold start");
    if (word_at.size() > 0) begin
      check(abs_real(word_du[0] + kp * word_e[0]) <= 3.0, $sformatf(
            "first update after the cold start %0.0f, model %0.0f with e(n-1) = 0", word_du[0], -kp * word_e[0]));
    end

    // M from 2 to 3 at symbol 120, mid-batch: the batch restarts there with
    // the store cleared, so the next estimate comes at 120 + 1 + 12
    word_du.delete();
    word_e.delete();
    word_at.delete();
    word_estimates_at.delete();
    rejects_before = sco_rejects_seen;
    word_symbols(118, 119, 60.0, -1);
    bank[0].trk_m = 6'd3;
    bank[1].trk_m = 6'd3;
    word_symbols(120, 133, 60.0, -1);
    check(sco_rejects_seen - rejects_before == 1, $sformatf("%0d batches cut by the new M, 1 expected",
                                                            sco_rejects_seen - rejects_before));
    check(word_estimates_at.size() == 1 && word_estimates_at[0] == 132, $sformatf(
          "%0d estimates after the new M, one at 132 expected", word_estimates_at.size()));
    if (word_at.size() == 1) begin
      check(abs_real(word_du[0] + kp * word_e[0]) <= 3.0, $sformatf(
            "update after the new M %0.0f, model %0.0f with e(n-1) = 0", word_du[0], -kp * word_e[0]));
      check(abs_real(word_e[0] / TWO_30 * 1.0e6 - 60.0) <= 0.05, $sformatf("estimate after the new M %0.3f ppm",
                                                                             word_e[0] / TWO_30 * 1.0e6));
    end else begin
      check(1'b0, $sformatf("%0d updates after the new M, 1 expected", word_at.size()));
    end
    bank[1].trk_m = 6'd2;

    // Retune: the word goes at the cold start and the seed is taken
    pulse(1);
    check(!status.sco_batch, "SCO_BATCH kept after a retune");
    cold_start();
    check(ratio_adj == '0, $sformatf("word %0d after a retune and a cold start", ratio_adj));
    seed <= 32'sd12345;
    pulse(0);
    check(ratio_adj == 32'sd12345, $sformatf("seed not loaded after a retune, word %0d", ratio_adj));

    // Restored context with and without a batch-driven word
    ctx_ratio <= 32'sd777;
    ctx_sco_batch <= 1'b1;
    pulse(2);
    check(ratio_adj == 32'sd777 && status.sco_batch, "restored batch-driven context");
    seed <= 32'sd4444;
    pulse(0);
    check(ratio_adj == 32'sd777, "seed taken over a restored batch-driven word");
    ctx_sco_batch <= 1'b0;
    pulse(2);
    check(!status.sco_batch, "SCO_BATCH after restoring a context without one");
    set_bank(1, 2, 0);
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

    // Clear during a symbol
    clear_test();

    // Window drift
    drift_test();

    // Batch-driven SCO word
    sco_word_test();

    summary = $sformatf(
        "; worst fit error a %0.2f LSB, b %0.1f LSB; worst SCO error %0.4f ppm; %0d gear-0 SCO updates, worst ratio_adj error %0.1f LSB; latency fit %0d, SCO %0d clocks",
        worst_a,
        worst_b,
        worst_sco_ppm,
        sco_symbol_updates,
        worst_ratio,
        fit_latency,
        sco_latency
    );
    $display("erd_trk: worst fit error a %0.2f LSB, b %0.1f LSB, SCO %0.4f ppm, latency fit %0d, SCO %0d clocks",
             worst_a, worst_b, worst_sco_ppm, fit_latency, sco_latency);
    finish();
  end

endmodule
