// Top-level testbench of erd_top

module erd_tb_top
  import erd_pkg::*;
  import erd_tb_pkg::*;
#(
    parameter int unsigned NMAX = 2048
);
  localparam int unsigned HALF_PERIOD_PS = 1562;

  logic clk = 1'b0;
  always #(HALF_PERIOD_PS) clk = ~clk;

  erd_tb_if tb_if (.clk(clk));

  erd_top #(
      .NMAX(NMAX)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (tb_if.rst_n),
      .i_s_axis_tvalid(tb_if.s_tvalid),
      .i_s_axis_tdata (tb_if.s_tdata),
      .i_psel         (tb_if.psel),
      .i_penable      (tb_if.penable),
      .i_pwrite       (tb_if.pwrite),
      .i_paddr        (tb_if.paddr),
      .i_pwdata       (tb_if.pwdata),
      .i_pstrb        (tb_if.pstrb),
      .i_pprot        (tb_if.pprot),
      .o_prdata       (tb_if.prdata),
      .o_pready       (tb_if.pready),
      .o_pslverr      (tb_if.pslverr),
      .o_irq          (tb_if.irq),
      .o_m_axis_tvalid(tb_if.m_tvalid),
      .i_m_axis_tready(tb_if.m_tready),
      .o_m_axis_tdata (tb_if.m_tdata),
      .o_m_axis_tuser (tb_if.m_tuser),
      .o_m_axis_tlast (tb_if.m_tlast),
      .o_pwr_req      (tb_if.pwr_req),
      .i_pwr_ack      (tb_if.pwr_ack),
      .o_retune_req   (tb_if.retune_req),
      .i_retune_ack   (tb_if.retune_ack)
  );

  // Cycle count and watchdog
  longint unsigned max_cycles = 4_000_000;

  always @(posedge clk) begin
    erd_tb_pkg::cycle <= erd_tb_pkg::cycle + 1;
    if (erd_tb_pkg::cycle == max_cycles) begin
      tb_error($sformatf("watchdog: %0d cycles", max_cycles));
      finish_test("watchdog expired");
    end
  end

  // Port invariants
  wire rst_n = tb_if.rst_n;

  property p_out_stable;
    @(posedge clk) disable iff (!rst_n)
      tb_if.m_tvalid && !tb_if.m_tready |=> tb_if.m_tvalid &&
        $stable(
        tb_if.m_tdata
    ) && $stable(
        tb_if.m_tuser
    ) && $stable(
        tb_if.m_tlast
    );
  endproperty
  a_out_stable :
  assert property (p_out_stable)
  else tb_error("output beat changed or withdrawn before it was accepted");

  // Outputs settle during the first reset cycle, so idle is checked from the second on
  a_reset_idle :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !tb_if.m_tvalid && !tb_if.irq && !tb_if.pready && tb_if.pwr_req == '0 && !tb_if.retune_req)
  else tb_error("an output is not idle in reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tb_if.m_tvalid, tb_if.pready, tb_if.irq, tb_if.pwr_req, tb_if.retune_req}
  ))
  else tb_error("X on a control output");

  a_no_retune :
  assert property (@(posedge clk) disable iff (!rst_n) !tb_if.retune_req)
  else tb_error("o_retune_req raised");

  a_pready :
  assert property (@(posedge clk) disable iff (!rst_n) tb_if.psel && tb_if.penable |-> tb_if.pready)
  else tb_error("APB wait state");

  for (genvar g = 0; g < PWR_GROUPS; g++) begin : g_power
    a_request_settled :
    assert property (@(posedge clk) disable iff (!rst_n) tb_if.pwr_req[g] != $past(
        tb_if.pwr_req[g]
    ) |-> $past(
        tb_if.pwr_ack[g]
    ) == $past(
        tb_if.pwr_req[g]
    ))
    else tb_error($sformatf("power group %0d request changed before its acknowledge", g));

    a_request_legal :
    assert property (@(posedge clk) disable iff (!rst_n) tb_if.pwr_req[g] != 2'd3)
    else tb_error($sformatf("power group %0d requests state 3", g));
  end

  // Cover points
  covergroup cg_header;
    cp_mode: coverpoint tb_if.m_tdata[HDR_MODE_LSB+:2] {bins mode[] = {0, 1, 2};}
    cp_guard: coverpoint tb_if.m_tdata[HDR_GUARD_LSB+:2];
    cp_gap: coverpoint tb_if.m_tdata[HDR_GAP_BIT];
    cp_drop: coverpoint tb_if.m_tdata[HDR_DROP_BIT];
    cp_phase: coverpoint tb_if.m_tdata[HDR_INDEX_LSB+:2];
    x_mode_guard: cross cp_mode, cp_guard;
  endgroup

  covergroup cg_stream;
    cp_backpressure: coverpoint {
      tb_if.m_tvalid, tb_if.m_tready
    } {
      bins idle = {2'b00};
      bins wait_ready = {2'b10};
      bins ready_early = {2'b01};
      bins transfer = {2'b11};
    }
    cp_irq: coverpoint tb_if.irq;
  endgroup

  covergroup cg_apb;
    cp_write: coverpoint tb_if.pwrite;
    cp_error: coverpoint tb_if.pslverr;
    cp_region: coverpoint tb_if.paddr[11:10] {
      bins control = {0}; bins fir = {1}; bins map = {2, 3};
    }
    x_error: cross cp_write, cp_error, cp_region;
  endgroup

  covergroup cg_power;
    cp_cpc: coverpoint tb_if.pwr_req[PWR_GRP_CPC] {bins state[] = {0, 1, 2};}
    cp_fft: coverpoint tb_if.pwr_req[PWR_GRP_FFT] {bins state[] = {0, 1, 2};}
    cp_est: coverpoint tb_if.pwr_req[PWR_GRP_EST] {bins state[] = {0, 1, 2};}
    cp_sbm: coverpoint tb_if.pwr_req[PWR_GRP_SBM] {bins state[] = {0, 1, 2};}
    cp_out: coverpoint tb_if.pwr_req[PWR_GRP_OUT] {bins state[] = {0, 1, 2};}
  endgroup

  int unsigned input_gap;
  covergroup cg_input;
    cp_spacing: coverpoint input_gap {
      bins minimum = {8}; bins near = {[9 : 12]}; bins wide = {[13 : $]};
    }
  endgroup

  cg_header header_cover = new();
  cg_stream stream_cover = new();
  cg_apb apb_cover = new();
  cg_power power_cover = new();
  cg_input input_cover = new();

  always @(posedge clk) begin
    if (rst_n) begin
      stream_cover.sample();
      power_cover.sample();
      if (tb_if.m_tvalid && tb_if.m_tready && tb_if.m_tuser) header_cover.sample();
      if (tb_if.psel && tb_if.penable && tb_if.pready) apb_cover.sample();
      if (tb_if.s_tvalid) input_cover.sample();
    end
    input_gap <= tb_if.s_tvalid ? 1 : input_gap + 1;
  end

  // Environment
  string test_name;
  string case_dir;
  bit finished;
  erd_case stimulus;
  erd_apb apb;
  erd_firmware firmware;
  erd_power_model power;
  erd_input_driver driver;
  erd_out_monitor monitor;
  erd_ref_model model;
  erd_scoreboard scoreboard;
  string failures[$];
  string figures[$];

  function automatic int plusarg_int(string name, int default_value);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  function automatic real plusarg_real(string name, real default_value);
    real value;
    if ($value$plusargs({name, "=%f"}, value)) return value;
    return default_value;
  endfunction

  function automatic void expect_that(bit condition, string what);
    if (!condition) begin
      failures.push_back(what);
      tb_error(what);
    end
  endfunction

  function automatic void finish_test(string reason);
    if (finished) return;
    finished = 1;
    foreach (figures[i]) $display("FIGURE %s", figures[i]);
    if (error_count == 0 && failures.size() == 0 && reason == "")
      $display("RESULT PASS %s", figures.size() > 0 ? figures[0] : test_name);
    else if (reason != "") $display("RESULT FAIL %s", reason);
    else if (failures.size() > 0) $display("RESULT FAIL %s", failures[0]);
    else $display("RESULT FAIL %0d checker errors", error_count);
    $finish;
  endfunction

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset(int unsigned length);
    tb_if.rst_n <= 1'b0;
    cycles(length);
    tb_if.rst_n <= 1'b1;
  endtask

  // Drains the monitor into the scoreboard
  task automatic score_forever();
    forever begin
      @(posedge clk);
      while (monitor.received.size() > 0) scoreboard.check(monitor.received.pop_front());
    end
  endtask

  task automatic wait_symbols(int count, longint unsigned timeout_cycles);
    longint unsigned start = cycle;
    while (scoreboard.checked < count && cycle - start < timeout_cycles) @(posedge clk);
  endtask

  task automatic start_stream();
    driver.running = 1;
    fork
      driver.run(driver.sent);
    join_none
  endtask

  function automatic int symbol_samples();
    return (int'(stimulus.param["fft_size"]) + int'(stimulus.param["guard_length"])) * 2;
  endfunction

  function automatic int symbol_cycles();
    return (int'(stimulus.param["fft_size"]) + int'(stimulus.param["guard_length"])) * 2 *
        (driver.spacing + driver.extra / 2);
  endfunction

  task automatic read_register(logic [APB_AW-1:0] address, output logic [31:0] data);
    apb.read_ok(address, data);
  endtask

  // Cold start to equalized output
  task automatic test_cold();
    int min_symbols = plusarg_int("MIN_SYMBOLS", 8);
    int first_symbols = plusarg_int("FIRST_SYMBOLS", 0);
    real margin = plusarg_real("MER_MARGIN", 1.0);
    int stall_at = plusarg_int("STALL_AT_SYMBOL", 0);
    int stall_symbols = plusarg_int("STALL_SYMBOLS", 0);
    logic [31:0] data;

    monitor.ready_percent = plusarg_int("READY_PCT", 100);
    firmware.configure(stimulus);
    firmware.commit();
    firmware.enable();
    start_stream();

    // Output stall longer than the buffer
    if (stall_symbols > 0) begin
      wait_symbols(stall_at, max_cycles);
      monitor.stall_from = cycle;
      monitor.stall_to   = cycle + longint'(stall_symbols) * symbol_cycles();
      tb_note($sformatf("output stalled for %0d symbol periods", stall_symbols));
    end

    while (driver.running) @(posedge clk);
    cycles(4 * symbol_cycles());
    figures.push_back(scoreboard.mer_summary());
    expect_that(scoreboard.checked >= min_symbols, $sformatf(
                "%0d symbols out, at least %0d expected", scoreboard.checked, min_symbols));
    if (scoreboard.checked > 0) begin
      expect_that(scoreboard.mer_db() >= scoreboard.genie_mer_db() - margin, $sformatf(
                  "MER %.2f dB is more than %.1f dB below the genie (%.2f dB)",
                  scoreboard.mer_db(),
                  margin,
                  scoreboard.genie_mer_db()
                  ));
      expect_that(
          scoreboard.csi_ratio_low >= 0.5 && scoreboard.csi_ratio_high <= 2.0, $sformatf(
          "CSI %.2f..%.2f times the model", scoreboard.csi_ratio_low, scoreboard.csi_ratio_high));
      figures.push_back($sformatf(
                        "worst symbol %.2f dB below the genie, CSI %.2f..%.2f of model",
                        scoreboard.worst_shortfall_db,
                        scoreboard.csi_ratio_low,
                        scoreboard.csi_ratio_high
                        ));
    end
    for (int i = 0; i < first_symbols && i < scoreboard.symbol_mer.size(); i++)
      expect_that(scoreboard.symbol_mer[i] >= scoreboard.symbol_genie_mer[i] - margin, $sformatf(
                  "output symbol %0d: MER %.2f dB, genie %.2f dB",
                  i,
                  scoreboard.symbol_mer[i],
                  scoreboard.symbol_genie_mer[i]
                  ));

    // Drops: flagged and counted exactly when the output stalled
    read_register(REG_COUNT + 12'(4 * 2), data);
    if (stall_symbols > 0) begin
      expect_that(scoreboard.drop_flags > 0, "no drop flag after a stall longer than the buffer");
      expect_that(data[15:0] == 16'(scoreboard.missing_at_drop), $sformatf(
                  "OUT_DROP count %0d, %0d symbols missing before drop flags",
                  data[15:0],
                  scoreboard.missing_at_drop
                  ));
      expect_that(monitor.partial == 0, "partial symbol on the output");
      figures.push_back($sformatf(
                        "%0d symbols dropped, %0d drop flags", data[15:0], scoreboard.drop_flags));
    end else begin
      expect_that(
          scoreboard.drop_flags == 0 && data[15:0] == 0, $sformatf(
          "%0d drop flags, OUT_DROP count %0d without a stall", scoreboard.drop_flags, data[15:0]));
    end

    // Acquired frequency and integer offset
    if (plusarg_int("CHECK_CFO", 0)) begin
      real size = stimulus.param["fft_size"];
      real word_carriers;
      int  integer_offset;
      read_register(REG_CFO_EST, data);
      word_carriers = real'($signed(data)) / (2.0 ** 32) * size;
      read_register(REG_INT_EST, data);
      integer_offset = int'($signed(data[6:0]));
      figures.push_back($sformatf(
                        "CFO_EST %.3f carriers, INT_EST %0d, true %.3f carriers",
                        word_carriers,
                        integer_offset,
                        stimulus.param["cfo_carriers"]
                        ));
      expect_that(
          word_carriers - stimulus.param["cfo_carriers"] < 0.05 &&
                  stimulus.param["cfo_carriers"] - word_carriers < 0.05,
          $sformatf(
          "CFO_EST %.3f carriers, true %.3f", word_carriers, stimulus.param["cfo_carriers"]));
      expect_that(integer_offset == $rtoi($floor(stimulus.param["cfo_carriers"] + 0.5)
                  ) || integer_offset == $rtoi($floor(stimulus.param["cfo_carriers"])
                  ) || integer_offset == $rtoi($ceil(stimulus.param["cfo_carriers"])), $sformatf(
                  "INT_EST %0d for %.3f carriers", integer_offset, stimulus.param["cfo_carriers"]));
    end
  endtask

  // Frequency tracking: residual read from the design's frequency estimate
  task automatic test_track();
    int after = plusarg_int("TRACK_SYMBOLS", 100);
    real limit_hz = plusarg_real("TRACK_LIMIT_HZ", 2.0);
    real period_s = stimulus.param["period_us"] * 1e-6;
    logic [31:0] status;
    logic [31:0] data;
    longint unsigned start;
    real spacing_hz;
    real estimate_hz;
    real residual_hz;

    firmware.configure(stimulus);
    firmware.commit();
    firmware.enable();
    start_stream();

    // Symbols are counted from the first entry into tracking
    start = cycle;
    do begin
      cycles(256);
      firmware.read_status(status);
    end while (status[11:8] < ACQ_TRACK && driver.running);
    expect_that(status[11:8] >= ACQ_TRACK, "tracking never reached");
    if (status[11:8] < ACQ_TRACK) return;
    figures.push_back($sformatf("tracking after %0d cycles", cycle - start));
    cycles(after * symbol_cycles());
    expect_that(driver.running, "stimulus ran out before the measurement");
    read_register(REG_CFO_EST, data);

    // Residual in carriers of the 8 MHz 2K spacing (1 / (2048 T), 4464 Hz), then in Hz
    spacing_hz  = 1.0 / (2048.0 * period_s);
    estimate_hz = real'($signed(data)) / (2.0 ** 32) * 2048.0 * spacing_hz;
    residual_hz = estimate_hz - stimulus.param["cfo_hz"];
    if (residual_hz < 0) residual_hz = -residual_hz;
    figures.push_back($sformatf(
                      "residual %.2f Hz after %0d symbols (CFO_EST %.2f Hz, true %.2f Hz)",
                      residual_hz,
                      after,
                      estimate_hz,
                      stimulus.param["cfo_hz"]
                      ));
    expect_that(residual_hz <= limit_hz, $sformatf(
                "residual %.2f Hz after %0d symbols", residual_hz, after));
    driver.stop();
    figures.push_back(scoreboard.mer_summary());
  endtask

  // One timing acquisition trial: TIMING_EST against the true boundary
  task automatic test_acq_trial();
    int latency = plusarg_int("RSMP_LATENCY", 0);
    real period = stimulus.param["fft_size"] + stimulus.param["guard_length"];
    logic [31:0] status;
    logic [31:0] data;
    real truth;
    real estimate;
    real error;

    firmware.configure(stimulus);
    firmware.commit();
    firmware.enable();
    start_stream();
    do begin
      cycles(1024);
      firmware.read_status(status);
    end while (!status[1] && driver.running);
    if (!status[1]) begin
      $display("TRIAL fail no timing");
      figures.push_back("no timing before the stimulus ended");
      return;
    end
    read_register(REG_TIMING_EST, data);
    estimate = real'(data[13:0]);

    // Boundary position in the design's own 1x count, modulo the symbol period
    truth = stimulus.symbols[0].boundary - real'(latency);
    truth = truth - period * $floor(truth / period);
    error = estimate - truth;
    error = error - period * $floor(error / period + 0.5);
    $display("TRIAL %s estimate %0.1f true %0.2f error %0.2f",
             (error > -1.0 && error < 1.0) ? "success" : "fail", estimate, truth, error);
    figures.push_back($sformatf("timing error %.2f samples", error));
  endtask

  // Reset in the middle of traffic, then an access and a sample in the first cycle after it
  task automatic test_reset_traffic();
    logic [31:0] data;
    bit error;
    int symbols_before;
    firmware.configure(stimulus);
    firmware.commit();
    firmware.enable();
    start_stream();
    wait_symbols(2, 40 * symbol_cycles());
    symbols_before = scoreboard.checked;
    figures.push_back($sformatf("%0d symbols before reset", symbols_before));

    // Input keeps arriving through reset. The release is placed so that the first cycle out of
    // reset carries both an input sample and the setup phase of an APB read.
    cycles(urange(1, symbol_cycles()));
    tb_if.rst_n <= 1'b0;
    cycles(16);
    do @(posedge clk); while (tb_if.s_tvalid !== 1'b1);
    cycles(driver.spacing - 1);
    tb_if.rst_n <= 1'b1;
    apb.access(1'b0, REG_ID, '0, 4'h0, data, error);
    expect_that(data == ERD_ID && !error, $sformatf(
                "ID read in the first cycle after reset: 0x%08h, PSLVERR %0d", data, error));
    scoreboard.restart();
    firmware = new(apb);
    model.firmware = firmware;
    check_reset_values(0);

    // Cold start again on the running stream
    firmware.configure(stimulus);
    firmware.commit();
    firmware.enable();
    while (driver.running) @(posedge clk);
    cycles(4 * symbol_cycles());
    expect_that(scoreboard.checked >= symbols_before + 4, $sformatf(
                "%0d symbols after reset", scoreboard.checked - symbols_before));
    if (scoreboard.checked > 0)
      expect_that(scoreboard.mer_db() >= scoreboard.genie_mer_db() - 1.0, $sformatf(
                  "MER %.2f dB, genie %.2f dB", scoreboard.mer_db(), scoreboard.genie_mer_db()));
    figures.push_back(scoreboard.mer_summary());
  endtask

  // Gain-only commits at random times, each symbol checked against its epoch's CSI gain
  task automatic test_commit_sweep();
    int commits = plusarg_int("COMMITS", 12);
    logic [31:0] status;
    bit error;
    firmware.configure(stimulus);
    firmware.commit();
    firmware.enable();
    start_stream();
    wait_symbols(1, 60 * symbol_cycles());

    // A commit waits up to four symbols for the idle bank, so none is requested within
    // eight symbols of the end of the stream, where it could never be taken.
    for (int i = 0; i < commits && driver.limit - driver.sent > 8 * symbol_samples(); i++) begin
      cycles(urange(1, 2 * symbol_cycles()));
      firmware.set_csi_gain((i % 2 == 0) ? 'h20 : 'h80);
      firmware.request_commit();

      // A shadow write while the commit is pending is refused
      apb.write(REG_CSI, 32'h40, error);
      firmware.read_status(status);
      if (status[2]) expect_that(error, "shadow write accepted while a commit is pending");
      firmware.wait_commit();
    end
    while (driver.running) @(posedge clk);
    cycles(4 * symbol_cycles());
    expect_that(scoreboard.checked >= 8, $sformatf("%0d symbols out", scoreboard.checked));
    expect_that(firmware.epoch >= 7, $sformatf("%0d gain-only commits taken", firmware.epoch - 1));
    expect_that(scoreboard.csi_ratio_low >= 0.5 && scoreboard.csi_ratio_high <= 2.0, $sformatf(
                "CSI %.2f..%.2f times its epoch's model",
                scoreboard.csi_ratio_low,
                scoreboard.csi_ratio_high
                ));
    figures.push_back($sformatf(
                      "%0d commits taken, epoch %0d, CSI %.2f..%.2f of model, MER %.2f dB",
                      firmware.epoch - 1,
                      firmware.epoch,
                      scoreboard.csi_ratio_low,
                      scoreboard.csi_ratio_high,
                      scoreboard.mer_db()
                      ));
  endtask

  // Commit with no symbol timing: taken at once, before input and on a channel with no signal.
  // A commit may wait for a boundary only while TIMING_VALID is seen set.
  task automatic commit_without_timing(int number);
    logic [31:0] status;
    longint unsigned written;
    bit saw_timing;
    firmware.read_status(status);
    saw_timing = status[1];
    firmware.set_csi_gain(number % 2 == 0 ? 'h30 : 'h50);
    if (number % 3 == 2) firmware.set_mode(0, (firmware.shadow.guard + 1) % 4, 0);
    firmware.request_commit();
    written = cycle;
    do begin
      firmware.read_status(status);
      saw_timing |= status[1];
    end while (status[2] &&
               (cycle - written < 64 || saw_timing && cycle - written < 2 * symbol_cycles()));
    expect_that(!status[2], $sformatf(
                "commit %0d still pending %0d cycles after the write, TIMING_VALID seen %0d",
                number,
                cycle - written,
                saw_timing
                ));
    firmware.wait_commit();
    if (!saw_timing) taken_at_once++;
  endtask

  int taken_at_once;

  task automatic test_commit_no_timing();
    int commits = plusarg_int("COMMITS", 6);
    logic [31:0] status;
    scoreboard.signal_absent = 1;
    firmware.configure(stimulus);
    firmware.commit();
    firmware.enable();

    // Enabled, no input yet
    for (int i = 0; i < commits; i++) begin
      cycles(urange(1, 200));
      commit_without_timing(i);
    end
    firmware.read_status(status);
    expect_that(status[23:16] == 8'(commits + 1), $sformatf(
                "EPOCH %0d after %0d commits", status[23:16], commits + 1));

    // Noise only: timing may come and go, but a commit without it must not wait
    start_stream();
    for (int i = 0; i < commits && driver.running; i++) begin
      cycles(urange(1, 2 * symbol_cycles()));
      commit_without_timing(commits + i);
    end
    driver.stop();
    figures.push_back($sformatf(
                      "%0d commits taken at once without timing, epoch %0d, %0d symbols out",
                      taken_at_once,
                      firmware.epoch,
                      scoreboard.checked
                      ));
    expect_that(taken_at_once >= commits, $sformatf(
                "%0d commits taken at once, at least %0d expected", taken_at_once, commits));
  endtask

  // Shadow and map writes are refused while a commit is pending, and accepted after it
  task automatic test_commit_pending();
    int wanted = plusarg_int("COMMITS", 4);
    int refused = 0;
    logic [31:0] status;
    logic [31:0] data;
    bit error;
    firmware.configure(stimulus);
    firmware.commit();
    firmware.enable();
    start_stream();
    wait_symbols(1, 60 * symbol_cycles());
    for (
        int attempt = 0; attempt < 4 * wanted && refused < wanted && driver.running; attempt++
    ) begin
      cycles(urange(1, symbol_cycles()));
      firmware.set_csi_gain(attempt % 2 == 0 ? 'h20 : 'h80);
      firmware.request_commit();
      firmware.read_status(status);
      if (status[2]) begin
        apb.write(REG_CSI, 32'h66, error);
        apb.read_ok(REG_CSI, data);
        firmware.read_status(status);

        // Only count the attempt if the commit was still pending after the write
        if (status[2]) begin
          refused++;
          expect_that(error, "CSI write accepted while a commit is pending");
          expect_that(data == 32'(firmware.shadow.csi_gain), $sformatf(
                      "CSI reads 0x%0h after a refused write, expected 0x%0h",
                      data,
                      firmware.shadow.csi_gain
                      ));
          apb.write(REG_MAP + 12'h100, 32'h0000_0123, error);
          firmware.read_status(status);
          if (status[2]) expect_that(error, "MAP write accepted while a commit is pending");
          apb.write(REG_IRQ_MASK, 32'hFFF, error);
          expect_that(!error, "IRQ_MASK write refused while a commit is pending");
        end
      end
      firmware.wait_commit();
      apb.write(REG_CSI, 32'(firmware.shadow.csi_gain), error);
      expect_that(!error, "CSI write refused after the commit was taken");
    end
    expect_that(refused >= wanted, $sformatf(
                "%0d writes met a pending commit, %0d wanted", refused, wanted));
    driver.stop();
    figures.push_back($sformatf(
                      "%0d shadow writes refused while pending, epoch %0d, %s",
                      refused,
                      firmware.epoch,
                      scoreboard.mer_summary()
                      ));
  endtask

  // Mode change mid-stream: firmware follows the stimulus at its switch sample
  task automatic test_mode_change();
    int switch_at = plusarg_int("SWITCH_MODE", 0);
    int switch_guard = plusarg_int("SWITCH_GUARD", 2);
    int switch_sample = int'(stimulus.param["switch_sample"]);
    int before_epoch;
    firmware.configure(stimulus);
    firmware.commit();
    firmware.enable();
    start_stream();
    while (driver.sent < switch_sample) @(posedge clk);
    before_epoch = firmware.epoch;
    firmware.set_mode(switch_at, switch_guard, 0);
    firmware.commit();
    while (driver.running) @(posedge clk);
    cycles(4 * symbol_cycles());
    expect_that(scoreboard.last_epoch == firmware.epoch, $sformatf(
                "last symbol in epoch %0d, expected %0d", scoreboard.last_epoch, firmware.epoch));
    expect_that(scoreboard.checked >= 8, $sformatf("%0d symbols out", scoreboard.checked));
    if (scoreboard.checked > 0)
      expect_that(scoreboard.mer_db() >= scoreboard.genie_mer_db() - 1.0, $sformatf(
                  "MER %.2f dB, genie %.2f dB", scoreboard.mer_db(), scoreboard.genie_mer_db()));
    figures.push_back($sformatf(
                      "epochs %0d to %0d, %0d symbols, %0d gap flags, MER %.2f dB",
                      before_epoch,
                      firmware.epoch,
                      scoreboard.checked,
                      scoreboard.gap_flags,
                      scoreboard.mer_db()
                      ));
  endtask

  // Register reset values
  typedef struct {
    logic [APB_AW-1:0] address;
    logic [31:0] value;
  } reset_value_t;

  task automatic check_reset_values(bit full);
    reset_value_t table_values[$];
    logic [31:0] data;
    table_values.push_back('{REG_ID, ERD_ID});
    table_values.push_back('{REG_CTRL, 32'h0});
    table_values.push_back('{REG_COMMIT, 32'h0});
    table_values.push_back('{REG_IRQ_STATUS, 32'h0});
    table_values.push_back('{REG_IRQ_MASK, 32'h0});
    table_values.push_back('{REG_MODE, 32'h0});
    table_values.push_back('{REG_PILOT, 32'h0000_030C});
    table_values.push_back('{REG_BOOST, 32'h0000_5555});
    table_values.push_back('{REG_PRBS, 32'h07FF_0005});
    table_values.push_back('{REG_CP_COUNT, 32'h0});
    table_values.push_back('{REG_CPC, 32'h0000_4E64});
    table_values.push_back('{REG_ACQ, 32'h0000_0804});
    table_values.push_back('{REG_DC, 32'h0000_000F});
    table_values.push_back('{REG_CSI, 32'h0000_0040});
    table_values.push_back('{REG_CHE, 32'h0});
    table_values.push_back('{REG_TRK, 32'h0000_1E01});
    table_values.push_back('{REG_RATIO, 32'h4000_0000});
    table_values.push_back('{REG_RATIO + 12'h4, 32'h4000_0000});
    table_values.push_back('{REG_RATIO + 12'h8, 32'h4000_0000});
    table_values.push_back('{REG_RECIP, 32'h4000_0000});
    table_values.push_back('{REG_RECIP + 12'h4, 32'h4000_0000});
    table_values.push_back('{REG_RECIP + 12'h8, 32'h4000_0000});
    table_values.push_back('{REG_CFO_EST, 32'h0});
    table_values.push_back('{REG_TIMING_EST, 32'h0});
    table_values.push_back('{REG_INT_EST, 32'h0});
    for (int mode = 0; mode < 3; mode++)
      for (int i = 0; i < 4; i++)
        table_values.push_back('{REG_GAIN + 12'(4 * (4 * mode + i)), 32'h0800_1000 << mode});
    for (int i = 0; i < EVENTS; i++) table_values.push_back('{REG_COUNT + 12'(4 * i), 32'h0});
    if (full) begin
      for (int set = 0; set < FIR_SETS; set++)
      for (int phase = 0; phase < FIR_PHASES; phase++)
      for (int tap = 0; tap < FIR_TAPS; tap++) begin
        logic [31:0] value = 0;
        if (set == 0 && phase == 0 && tap == 3) value = 32'h4000;
        if (set == 0 && phase == 1 && tap == 3) value = 32'h2AAB;
        if (set == 0 && phase == 1 && tap == 4) value = 32'h1555;
        if (set == 0 && phase == 2 && tap == 3) value = 32'h1555;
        if (set == 0 && phase == 2 && tap == 4) value = 32'h2AAB;
        table_values.push_back('{REG_FIR + 12'(4 * (24 * set + 8 * phase + tap)), value});
      end
    end
    foreach (table_values[i]) begin
      read_register(table_values[i].address, data);
      expect_that(data == table_values[i].value, $sformatf(
                  "reset value of 0x%03h: 0x%08h, expected 0x%08h",
                  table_values[i].address,
                  data,
                  table_values[i].value
                  ));
    end
    read_register(REG_STATUS, data);
    expect_that(data[23:16] == 0 && data[5:2] == 0 && data[1:0] == 0, $sformatf(
                "STATUS after reset 0x%08h", data));
  endtask

  // Refused accesses: PSLVERR and no effect
  task automatic expect_refused(logic [APB_AW-1:0] address, logic [31:0] value, string what,
                                logic [3:0] strobe = 4'hF);
    logic [31:0] old_value;
    logic [31:0] after;
    logic [31:0] unused;
    bit error;
    bit read_error;
    apb.read(address, old_value, read_error);
    apb.access(1'b1, address, value, strobe, unused, error);
    apb.read(address, after, read_error);
    expect_that(error, $sformatf("%s: write of 0x%08h to 0x%03h accepted", what, value, address));
    expect_that(after == old_value, $sformatf("%s: 0x%03h changed to 0x%08h", what, address, after
                ));
  endtask

  task automatic expect_accepted(logic [APB_AW-1:0] address, logic [31:0] value, string what);
    logic [31:0] data;
    bit error;
    apb.write(address, value, error);
    expect_that(!error, $sformatf("%s: write of 0x%08h to 0x%03h refused", what, value, address));
    apb.read(address, data, error);
    expect_that(!error && data == value, $sformatf(
                "%s: 0x%03h reads 0x%08h after writing 0x%08h", what, address, data, value));
  endtask

  task automatic test_regs();
    logic [APB_AW-1:0] unmapped[$] = '{
        12'h044,
        12'h048,
        12'h04C,
        12'h05C,
        12'h06C,
        12'h070,
        12'h07C,
        12'h0B0,
        12'h0BC,
        12'h0EC,
        12'h0FC,
        12'h100,
        12'h3FC,
        12'h580,
        12'h7FC
    };
    logic [31:0] data;
    logic [31:0] status;
    bit error;

    check_reset_values(1);

    // Unmapped addresses, both directions
    foreach (unmapped[i]) begin
      apb.read(unmapped[i], data, error);
      expect_that(error, $sformatf("read of unmapped 0x%03h accepted", unmapped[i]));
      apb.write(unmapped[i], 32'hFFFF_FFFF, error);
      expect_that(error, $sformatf("write of unmapped 0x%03h accepted", unmapped[i]));
    end

    // Read-only registers
    expect_refused(REG_ID, 32'h0, "ID is read-only");
    expect_refused(REG_STATUS, 32'hFFFF_FFFF, "STATUS is read-only");
    expect_refused(REG_CFO_EST, 32'h1234, "CFO_EST is read-only");
    expect_refused(REG_TIMING_EST, 32'h1234, "TIMING_EST is read-only");
    expect_refused(REG_INT_EST, 32'h12, "INT_EST is read-only");

    // Partial strobes
    expect_refused(REG_CSI, 32'h11, "PSTRB 0x1", 4'h1);
    expect_refused(REG_IRQ_MASK, 32'hFFF, "PSTRB 0x3", 4'h3);
    expect_refused(REG_CTRL, 32'h1, "PSTRB 0x0", 4'h0);

    // Refused values
    expect_refused(REG_MODE, 32'h3, "MODE 3");
    expect_refused(REG_MODE, 32'h30, "BW 3");
    expect_refused(REG_PILOT, 32'h0000_000C, "SP_SHIFT 0");
    expect_refused(REG_PILOT, 32'h0000_030B, "SP_SPACING != 4*SP_SHIFT");
    expect_refused(REG_BOOST, 32'h0, "BOOST 0");
    expect_refused(REG_PRBS, 32'h0000_0005, "PRBS seed 0");
    expect_refused(REG_CP_COUNT, 32'h41, "N2K 65");
    expect_refused(REG_CP_COUNT, 32'h8100, "N4K 129");
    expect_refused(REG_CP_COUNT, 32'h0101_0000, "N8K 257");
    expect_refused(REG_CPC, 32'h0000_4E60, "L_FINE 0");
    expect_refused(REG_CPC, 32'h0000_0E64, "L_DET 0");
    expect_refused(REG_ACQ, 32'h0000_0800, "N_LOSS 0");
    expect_refused(REG_TRK, 32'h0000_0200, "TRK F 0");
    expect_refused(REG_TRK, 32'h0000_0241, "TRK F 65");
    expect_refused(REG_TRK, 32'h0000_0101, "TRK M 1");
    expect_refused(REG_TRK, 32'h0000_2101, "TRK M 33");
    expect_refused(REG_TRK, 32'h0000_0309, "TRK F 9 M 3");
    expect_refused(REG_TRK, 32'h0000_0104, "TRK F 4 M 1");
    expect_refused(REG_RATIO, 32'h0, "RATIO 0");
    expect_refused(REG_RECIP + 12'h8, 32'h0, "RECIP 0");

    // Legal edges
    expect_accepted(REG_TRK, 32'h0000_0240, "TRK F 64 M 2");
    expect_accepted(REG_TRK, 32'h0000_2008, "TRK F 8 M 32");
    expect_accepted(REG_TRK, 32'h0000_0201, "TRK F 1 M 2");
    expect_accepted(REG_TRK, 32'h0000_1E01, "TRK default");
    expect_accepted(REG_CP_COUNT, 32'h0100_8040, "CP_COUNT maxima");
    expect_accepted(REG_PILOT, 32'h0000_0104, "PILOT 4/1");
    expect_accepted(REG_PILOT, 32'h0000_030C, "PILOT default");
    expect_accepted(REG_MODE, 32'h0000_0029, "MODE 4K, 1/8, 7 MHz");
    expect_accepted(REG_MODE, 32'h0000_0000, "MODE default");

    // Interpolator sets: set 0 is selected by both banks, set 1 is free
    expect_refused(REG_FIR + 12'h00C, 32'h1000, "FIR set in use");
    expect_accepted(REG_FIR + 12'(4 * 24 + 4 * 3), 32'h0000_4000, "FIR set 1");
    expect_accepted(REG_FIR + 12'(4 * 24 + 4 * 7), 32'h0000_C000, "FIR set 1 negative");

    // Map window addresses the idle map bank
    expect_accepted(REG_MAP + 12'h004, 32'h0000_0123, "MAP entry 1");
    expect_accepted(REG_MAP + 12'h7FC, 32'h0000_1AA0, "MAP entry 511");

    // Counters: write clears, no error
    apb.write(REG_COUNT, 32'h1234, error);
    expect_that(!error, "write to COUNT_0 refused");

    // Restart commit: map written, so the map bank flips
    firmware.set_mode(0, 1, 0);
    apb.write_ok(REG_IRQ_MASK, 32'h800);
    firmware.commit();
    firmware.read_status(status);
    expect_that(status[23:16] == 1 && status[3] == 1 && status[4] == 1, $sformatf(
                "STATUS after the first commit 0x%08h", status));
    read_register(REG_COUNT + 12'(4 * 6), data);
    expect_that(data == 1, $sformatf("RESTART count %0d after a restart commit", data));
    read_register(REG_IRQ_STATUS, data);
    expect_that(data[11] == 1'b1, $sformatf("IRQ_STATUS 0x%03h after a commit", data));
    cycles(3);
    expect_that(tb_if.irq === 1'b1, "o_irq low with COMMIT_DONE set and unmasked");
    apb.write_ok(REG_IRQ_STATUS, 32'h800);
    read_register(REG_IRQ_STATUS, data);
    expect_that(data[11] == 1'b0, "COMMIT_DONE not cleared by writing 1");
    cycles(3);
    expect_that(tb_if.irq === 1'b0, "o_irq still high after the clear");

    // Gain-only commit: no restart, map bank stays
    firmware.set_csi_gain('h30);
    firmware.commit();
    firmware.read_status(status);
    expect_that(status[23:16] == 2 && status[3] == 0 && status[4] == 1, $sformatf(
                "STATUS after a gain-only commit 0x%08h", status));
    read_register(REG_COUNT + 12'(4 * 6), data);
    expect_that(data == 1, $sformatf("RESTART count %0d after a gain-only commit", data));
    apb.write(REG_COUNT + 12'(4 * 6), 32'h0, error);
    read_register(REG_COUNT + 12'(4 * 6), data);
    expect_that(!error && data == 0, "RESTART count not cleared by a write");

    // Set 1 is now free in both banks; after selecting it, it is in use
    apb.write_ok(REG_CHE, 32'h1);
    firmware.commit();
    expect_refused(REG_FIR + 12'(4 * 24), 32'h0000_0100, "FIR set 1 in use");
    expect_accepted(REG_FIR + 12'(4 * 48), 32'h0000_0100, "FIR set 2");
    figures.push_back($sformatf("register map checked, %0d failures", failures.size()));
  endtask

  // Main sequence
  initial begin
    tb_if.rst_n = 1'b0;
    tb_if.s_tvalid = 1'b0;
    tb_if.s_tdata = '0;
    tb_if.m_tready = 1'b0;
    tb_if.pwr_ack = '0;
    tb_if.retune_ack = 1'b0;
    apb = new(tb_if);
    apb.idle();
    void'($urandom(plusarg_int("SEED", 1)));
    max_cycles = longint'(plusarg_int("MAX_KCYCLES", 4000)) * 1000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cold";
    if (!$value$plusargs("CASE=%s", case_dir)) case_dir = "";

    firmware = new(apb);
    power = new(tb_if);
    monitor = new(tb_if);
    power.run();
    if (case_dir != "") begin
      stimulus = new(case_dir);
      stimulus.genie_optional = test_name == "acq_trial";
      if (!stimulus.load()) finish_test({"cannot load case ", case_dir});
    end else begin
      stimulus = new("");
    end
    driver = new(tb_if, stimulus);
    driver.spacing = plusarg_int("SPACING", 8);
    driver.extra = plusarg_int("SPACING_EXTRA", 0);
    model = new(stimulus, firmware);
    scoreboard = new(model);
    fork
      monitor.run();
      score_forever();
    join_none

    cycles(4);
    apply_reset(20);
    cycles(2);
    tb_note($sformatf("test %s, case %s, NMAX %0d", test_name, case_dir, NMAX));
    case (test_name)
      "cold": test_cold();
      "track": test_track();
      "acq_trial": test_acq_trial();
      "reset_traffic": test_reset_traffic();
      "commit_sweep": test_commit_sweep();
      "mode_change": test_mode_change();
      "commit_no_timing": test_commit_no_timing();
      "commit_pending": test_commit_pending();
      "regs": test_regs();
      default: finish_test({"unknown test ", test_name});
    endcase
    finish_test("");
  end
endmodule
