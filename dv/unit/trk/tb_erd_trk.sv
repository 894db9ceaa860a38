// Unit testbench of erd_trk against a floating-point model of the CFO loop
`timescale 1ns / 1ps

module tb_erd_trk;
  import erd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned SETTLE = 12;
  localparam real SAMPLE_RATE_HZ = 64.0e6 / 7.0;
  localparam real TWO_32 = 4294967296.0;
  localparam real WORD_HZ = SAMPLE_RATE_HZ / TWO_32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_bank_t [1:0] bank;
  logic clear = 1'b0;
  logic track_en = 1'b1;
  logic cpe_valid = 1'b0;
  logic signed [ANGLE_W-1:0] cpe = '0;
  sym_tag_t cpe_tag;
  logic signed [PHASE_W-1:0] freq_trk;
  logic signed [RATIO_W-1:0] ratio_adj;

  logic loop_reset = 1'b0;
  sym_tag_t idle_tag;
  logic slip_req_valid;
  logic signed [SLIP_W-1:0] slip_req_count;
  logic drift;
  logic fit_valid;
  logic signed [ANGLE_W-1:0] fit_a;
  logic signed [31:0] fit_b;
  logic sco_valid;
  logic signed [RATIO_W-1:0] sco_est;
  trk_status_t status;

  assign idle_tag = '0;

  erd_trk u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_bank          (bank),
      .i_clear         (clear),
      .i_loop_reset    (loop_reset),
      .i_track_en      (track_en),
      .i_lock          (1'b1),
      .i_lock_miss     (1'b0),
      .i_ctx_load      (1'b0),
      .i_ctx_freq      ('0),
      .i_ctx_ratio     ('0),
      .i_ctx_gear      (1'b0),
      .i_ctx_sco_batch (1'b0),
      .i_sco_forget    (1'b0),
      .i_seed_valid    (1'b0),
      .i_seed          ('0),
      .i_sp_valid      (1'b0),
      .i_sp            ('0),
      .i_sp_tag        (idle_tag),
      .i_cpe_valid     (cpe_valid),
      .i_cpe           (cpe),
      .i_cpe_tag       (cpe_tag),
      .i_delay_valid   (1'b0),
      .i_delay         ('0),
      .i_delay_tag     (idle_tag),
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

  // Floating-point loop model, fed the same CPE values as the design
  real model_u = 0.0;
  real model_e_prev = 0.0;

  function automatic real symbol_samples(mode_e mode, guard_e guard);
    return real'(fft_n(mode) + guard_len(mode, guard));
  endfunction

  function automatic real gain_value(logic [GAIN_W-1:0] gain);
    return real'(gain) / 65536.0;
  endfunction

  task automatic model_update(int angle, sym_tag_t tag);
    real err;
    real kp;
    real ki;
    err = real'(angle) / 65536.0 / symbol_samples(tag.mode, tag.guard) * TWO_32;
    kp = gain_value(bank[tag.bank].kp[tag.mode][LOOP_CFO][0]);
    ki = gain_value(bank[tag.bank].ki[tag.mode][LOOP_CFO][0]);
    model_u = model_u + kp * err + ki * model_e_prev;
    model_e_prev = err;
  endtask

  task automatic model_clear();
    model_u = 0.0;
    model_e_prev = 0.0;
  endtask

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("erd_trk: FAIL %s", what);
    end
  endtask

  // Design update and model comparison. The design rounds e and keeps 16
  // fraction bits in u, so it may drift from the model by a few LSBs.
  int updates = 0;

  task automatic send(int angle, mode_e mode, guard_e guard, logic bank_sel);
    sym_tag_t tag;
    tag = '0;
    tag.kind = KIND_DATA;
    tag.mode = mode;
    tag.guard = guard;
    tag.bank = bank_sel;
    @(posedge clk);
    cpe_valid <= 1'b1;
    cpe <= ANGLE_W'(angle);
    cpe_tag <= tag;
    @(posedge clk);
    cpe_valid <= 1'b0;
    repeat (SETTLE) @(posedge clk);
    if (track_en) begin
      model_update(angle, tag);
      updates++;
    end
  endtask

  task automatic compare(string what);
    real diff;
    real tol;
    diff = real'(freq_trk) - model_u;
    tol  = 2.0 + 0.05 * real'(updates);
    check(diff <= tol && diff >= -tol, $sformatf("%s: design %0d, model %0.2f", what, freq_trk, model_u));
  endtask

  // Cold start: histories and loop words go to zero
  task automatic do_clear();
    @(posedge clk);
    clear <= 1'b1;
    loop_reset <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    loop_reset <= 1'b0;
    @(posedge clk);
    model_clear();
    updates = 0;
  endtask

  // Warm start: e(n-1) goes to zero and u stays
  task automatic do_warm_clear();
    @(posedge clk);
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
    model_e_prev = 0.0;
  endtask

  // Closed loop from a fixed offset: the CPE is what a residual offset turns
  // over one symbol, quantized to the binary angle
  function automatic int residual_angle(real offset_word, logic signed [PHASE_W-1:0] word, mode_e mode, guard_e guard);
    real turns;
    int  angle;
    turns = (offset_word - real'(word)) / TWO_32 * symbol_samples(mode, guard);
    angle = int'($rtoi(turns * 65536.0 + (turns >= 0.0 ? 0.5 : -0.5)));
    return int'(16'(angle));
  endfunction

  task automatic set_gains(int which, int kp, int ki);
    for (int m = 0; m < 3; m++) begin
      bank[which].kp[m][LOOP_CFO][0] = GAIN_W'(kp);
      bank[which].ki[m][LOOP_CFO][0] = GAIN_W'(ki);
    end
  endtask

  initial begin
    mode_e mode;
    guard_e guard;
    real offset_word;
    real residual_hz;
    int settle_symbol;
    logic signed [PHASE_W-1:0] held;

    if (!$value$plusargs("result=%s", result_path)) begin
      result_path = "trk.result";
    end
    bank = '0;
    cpe_tag = '0;
    set_gains(0, 4096, 2048);
    set_gains(1, 8192, 4096);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Out of reset
    check(freq_trk == 0 && ratio_adj == 0, "outputs zero after reset");

    // Error scale of every mode and guard, with a positive and a negative CPE
    set_gains(1, 32768, 0);
    for (int m = 0; m < 3; m++) begin
      for (int g = 0; g < 4; g++) begin
        mode  = mode_e'(m);
        guard = guard_e'(g);
        do_clear();
        send(1000, mode, guard, 1'b1);
        compare($sformatf("scale mode %0d guard %0d, +1000", m, g));
        check(freq_trk > 0, "positive CPE raises the frequency word");
        send(-23456, mode, guard, 1'b1);
        compare($sformatf("scale mode %0d guard %0d, -23456", m, g));
      end
    end
    set_gains(1, 8192, 4096);

    // Step from 100 Hz in 2K with KP, KI = 1/16, 1/32
    do_clear();
    offset_word   = 100.0 / WORD_HZ;
    settle_symbol = -1;
    for (int n = 1; n <= 100; n++) begin
      send(residual_angle(offset_word, freq_trk, MODE_2K, GUARD_1_32), MODE_2K, GUARD_1_32, 1'b0);
      compare($sformatf("2K step, symbol %0d", n));
      residual_hz = (offset_word - real'(freq_trk)) * WORD_HZ;
      if (residual_hz > 2.0 || residual_hz < -2.0) begin
        settle_symbol = -1;
      end else if (settle_symbol < 0) begin
        settle_symbol = n;
      end
    end
    check(residual_hz <= 2.0 && residual_hz >= -2.0, $sformatf("2K residual %0.3f Hz after 100 symbols", residual_hz));
    $display("erd_trk: 2K step from 100 Hz: residual %0.3f Hz after 100 symbols, within 2 Hz from symbol %0d",
             residual_hz, settle_symbol);
    summary = $sformatf("; 2K 100 Hz step: %0.3f Hz after 100 symbols, within 2 Hz from symbol %0d", residual_hz,
                        settle_symbol);

    // Gain change with zero error: u must not move at all
    send(0, MODE_2K, GUARD_1_32, 1'b0);
    send(0, MODE_2K, GUARD_1_32, 1'b0);
    held = freq_trk;
    send(0, MODE_2K, GUARD_1_32, 1'b1);
    check(freq_trk == held, $sformatf("gain change stepped u from %0d to %0d", held, freq_trk));
    compare("gain change, zero error");

    // Gain change under error: the new gains apply to increments only
    send(700, MODE_2K, GUARD_1_32, 1'b0);
    send(-300, MODE_2K, GUARD_1_32, 1'b1);
    compare("gain change under error, first symbol");
    send(200, MODE_2K, GUARD_1_32, 1'b1);
    compare("gain change under error, second symbol");

    // Frozen while tracking is off: neither u nor e(n-1) moves
    held = freq_trk;
    track_en <= 1'b0;
    send(5000, MODE_2K, GUARD_1_32, 1'b0);
    check(freq_trk == held, "u moved while tracking was off");
    track_en <= 1'b1;
    send(-400, MODE_2K, GUARD_1_32, 1'b0);
    compare("first update after a freeze");

    // Warm start keeps u and clears e(n-1)
    held = freq_trk;
    do_warm_clear();
    check(freq_trk == held, "u changed on a clear without loop reset");
    send(250, MODE_2K, GUARD_1_32, 1'b0);
    compare("first update after a warm clear");

    // Cold start
    do_clear();
    check(freq_trk == 0, "u not reset");
    check(status.gear == 1'b0, "gear 1 with gear_symbols 0");
    send(300, MODE_8K, GUARD_1_4, 1'b0);
    compare("first update after a loop reset");

    finish();
  end

endmodule
