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

  bit retune_expected;

  a_no_retune :
  assert property (@(posedge clk) disable iff (!rst_n || retune_expected) !tb_if.retune_req)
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
    int measure_from = plusarg_int("MEASURE_FROM_SAMPLE", 0);
    int expect_dropouts = plusarg_int("EXPECT_DROPOUTS", -1);
    int dropouts_seen = 0;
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

    // The end of the stimulus is itself a dropout, so dropouts are counted before it is seen
    while (driver.running) @(posedge clk);
    if (expect_dropouts >= 0) read_count(3, dropouts_seen);
    cycles(4 * symbol_cycles());
    figures.push_back(scoreboard.mer_summary());
    expect_that(scoreboard.checked >= min_symbols, $sformatf(
                "%0d symbols out, at least %0d expected", scoreboard.checked, min_symbols));
    if (scoreboard.checked > 0) begin
      real mer;
      real genie_mer;
      int  count;
      scoreboard.mer_from(real'(measure_from) / 2.0, mer, genie_mer, count);
      if (measure_from > 0) begin
        int settled = -1;
        foreach (scoreboard.results[i])
        if (scoreboard.results[i].mer < scoreboard.results[i].genie_mer - margin) settled = -1;
        else if (settled < 0) settled = i;
        figures.push_back($sformatf(
                          "MER %.2f dB, genie %.2f dB over %0d symbols sent from input sample %0d",
                          mer,
                          genie_mer,
                          count,
                          measure_from
                          ));
        if (settled >= 0)
          figures.push_back($sformatf(
                            "every symbol within %.1f dB of the genie from sent symbol %0d (input sample %0d) on",
                            margin,
                            scoreboard.results[settled].tx_index,
                            int'(2.0 * stimulus.symbols[stimulus.find(
                            scoreboard.results[settled].tx_index
                            )].boundary)
                            ));
        else figures.push_back("the last symbol is still more than the margin below the genie");
        foreach (scoreboard.results[i])
        tb_note($sformatf(
                "settling: sent symbol %0d MER %.2f dB genie %.2f dB",
                scoreboard.results[i].tx_index,
                scoreboard.results[i].mer,
                scoreboard.results[i].genie_mer
                ));
      end
      expect_that(count > 0, "no symbol in the measurement window");
      expect_that(
          mer >= genie_mer - margin, $sformatf(
          "MER %.2f dB is more than %.1f dB below the genie (%.2f dB)", mer, margin, genie_mer));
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

    // Dropouts while tracking: counted, then a warm start with GAP
    if (expect_dropouts >= 0) begin
      figures.push_back($sformatf("DROPOUT count %0d at the end of the stimulus", dropouts_seen));
      expect_that(dropouts_seen == expect_dropouts, $sformatf(
                  "DROPOUT count %0d, expected %0d", dropouts_seen, expect_dropouts));
    end
    if (plusarg_int("WARM_FIGURE", 0)) begin
      int first = first_result_after(driver.resume_cycle);
      expect_that(first >= 0 && scoreboard.results[first].gap,
                  "no symbol with GAP after the dropout");
      if (first >= 0) begin
        real figure = warm_start_figure(driver.resume_line, scoreboard.results[first]);
        figures.push_back(
            $sformatf(
            "warm start %.2f symbol periods from input resuming to the first data window", figure));
        expect_that(figure <= plusarg_real("WARM_LIMIT", 4.0), $sformatf(
                    "warm start after the dropout took %.2f symbol periods", figure));
        check_first_after(first, 4, margin, "after the dropout");
      end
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
    configure_tracking();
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
    begin
      int slips;
      read_count(8, slips);
      figures.push_back($sformatf("%0d slips", slips));
      expect_that(slips >= plusarg_int("EXPECT_SLIPS", 0), $sformatf(
                  "%0d slips, at least %0d expected", slips, plusarg_int("EXPECT_SLIPS", 0)));
    end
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

  // Event counters and status
  function automatic int period_1x(int mode, int guard);
    return int'(fft_n(mode_e'(mode)) + guard_len(mode_e'(mode), guard_e'(guard)));
  endfunction

  task automatic read_count(int event_index, output int value);
    logic [31:0] data;
    read_register(REG_COUNT + 12'(4 * event_index), data);
    value = int'(data[15:0]);
  endtask

  task automatic wait_state(int low, int high, longint unsigned timeout_cycles, output bit reached);
    logic [31:0] status;
    longint unsigned start = cycle;
    do begin
      cycles(256);
      firmware.read_status(status);
    end while ((int'(status[11:8]) < low || int'(status[11:8]) > high) &&
               cycle - start < timeout_cycles);
    reached = int'(status[11:8]) >= low && int'(status[11:8]) <= high;
  endtask

  // Tracking batch and SCO loop gains from plusargs, left at reset values when absent
  task automatic configure_tracking();
    int f = plusarg_int("TRK_F", 0);
    int m = plusarg_int("TRK_M", 0);
    int kp = plusarg_int("SCO_KP", -1);
    int ki = plusarg_int("SCO_KI", -1);
    if (f > 0 && m > 0) firmware.set_trk(f, m, plusarg_int("TRK_GEAR", 16));
    if (kp >= 0 && ki >= 0) firmware.set_loop_gains(LOOP_SCO, kp, ki);
  endtask

  // Input lines at which an event counter went up, polled a few times per symbol
  int unsigned slip_lines[$];
  int verify_entries;
  bit pollers_stop;

  task automatic poll_slips();
    int last = 0;
    forever begin
      int value;
      cycles(symbol_cycles() / 8);
      if (pollers_stop) break;
      read_count(8, value);
      if (value > last) slip_lines.push_back(driver.sent);
      last = value;
    end
  endtask

  task automatic poll_verify();
    logic [31:0] status;
    bit in_verify = 0;
    forever begin
      cycles(symbol_cycles() / 16);
      if (pollers_stop) break;
      firmware.read_status(status);
      if (status[11:8] == ACQ_VERIFY && !in_verify) verify_entries++;
      in_verify = status[11:8] == ACQ_VERIFY;
    end
  endtask

  // Symbol periods from the first input after a break to the first data window of the new
  // burst. The window starts Ng/8 samples, at least 8, before the end of the guard.
  function automatic real warm_start_figure(int unsigned resume_line, erd_result first);
    int position = stimulus.find(first.tx_index);
    erd_tx_symbol tx;
    real resume_1x = real'(stimulus.timeline(resume_line)) / 2.0;
    int guard_samples;
    int lead;
    if (position < 0) return 1e9;
    tx = stimulus.symbols[position];
    guard_samples = int'(guard_len(mode_e'(tx.mode), guard_e'(tx.guard)));
    lead = guard_samples / 8 < 8 ? 8 : guard_samples / 8;
    return (tx.useful - real'(lead) - resume_1x) / real'(period_1x(tx.mode, tx.guard));
  endfunction

  function automatic int first_result_after(longint unsigned from_cycle);
    foreach (scoreboard.results[i]) if (scoreboard.results[i].first_cycle > from_cycle) return i;
    return -1;
  endfunction

  // The first symbols after a break each within the margin of the genie
  function automatic void check_first_after(int first, int count, real margin, string what);
    for (int i = first; i >= 0 && i < first + count && i < scoreboard.results.size(); i++)
    expect_that(scoreboard.results[i].mer >= scoreboard.results[i].genie_mer - margin, $sformatf(
                "%s: symbol %0d (sent %0d) MER %.2f dB, genie %.2f dB",
                what,
                scoreboard.results[i].index,
                scoreboard.results[i].tx_index,
                scoreboard.results[i].mer,
                scoreboard.results[i].genie_mer
                ));
  endfunction

  // Sampling-clock tracking: SCO_EST against the true ratio adjustment over a window
  task automatic test_sco();
    int settle = plusarg_int("SETTLE_SYMBOLS", 80);
    int window = plusarg_int("WINDOW_SYMBOLS", 32);
    real limit = plusarg_real("SCO_LIMIT_PPM", 2.0);
    real truth = (1.0 / (1.0 + stimulus.param["sco_ppm"] * 1e-6) - 1.0) * 1e6;
    real sum = 0;
    real square_sum = 0;
    real worst = 0;
    real rms;
    int samples = 0;
    int slips;
    bit reached;
    logic [31:0] data;

    firmware.configure(stimulus);
    configure_tracking();
    firmware.commit();
    firmware.enable();
    start_stream();
    wait_state(ACQ_TRACK, ACQ_LOCKED, max_cycles, reached);
    expect_that(reached, "tracking never reached");
    if (!reached) return;

    // Settle, then read the loop word once per symbol period. Until the first SCO update the
    // drift turns the band-edge pilots by more than a radian per symbol, so output symbols of
    // that time may match no transmitted symbol.
    scoreboard.unmatched_allowed_until = cycle + longint'(settle + 4) * symbol_cycles();
    cycles(settle * symbol_cycles());
    for (int i = 0; i < window && driver.running; i++) begin
      real residual;
      read_register(REG_SCO_EST, data);
      expect_that($signed(data) <= 322_123 && $signed(data) >= -322_123, $sformatf(
                  "SCO_EST %0d beyond the 300 ppm saturation", $signed(data)));
      residual = real'($signed(data)) / (2.0 ** 30) * 1e6 - truth;
      sum += residual;
      square_sum += residual ** 2;
      if (residual > worst || -residual > worst) worst = residual < 0 ? -residual : residual;
      samples++;
      cycles(symbol_cycles());
    end
    expect_that(samples == window && driver.running, $sformatf(
                "stimulus ran out after %0d of %0d window symbols", samples, window));
    if (samples == 0) return;
    rms = $sqrt(square_sum / samples);
    read_count(8, slips);
    read_register(REG_DELAY_EST, data);
    figures.push_back($sformatf(
                      "SCO residual %.3f ppm RMS over %0d symbols after %0d (mean %.3f, worst %.3f, true %.1f ppm)",
                      rms,
                      samples,
                      settle,
                      sum / samples,
                      worst,
                      stimulus.param["sco_ppm"]
                      ));
    figures.push_back($sformatf(
                      "%0d slips, DELAY_EST %.2f samples, %s",
                      slips,
                      real'($signed(
                          data[15:0]
                      )) / 256.0,
                      scoreboard.mer_summary()
                      ));
    expect_that(rms <= limit, $sformatf("SCO residual %.3f ppm RMS, limit %.1f", rms, limit));
    driver.stop();
  endtask

  // MER at a large SCO once the loop has settled, and on the three symbols around each slip
  task automatic test_sco_mer();
    int  settle = plusarg_int("SETTLE_SYMBOLS", 80);
    int  min_symbols = plusarg_int("MIN_SYMBOLS", 8);
    real margin = plusarg_real("MER_MARGIN", 1.0);
    real settle_1x;
    real mer;
    real genie_mer;
    int  count;
    int  slips;
    int  checked_slips = 0;
    bit  reached;

    firmware.configure(stimulus);
    configure_tracking();
    firmware.commit();
    firmware.enable();
    start_stream();
    fork
      poll_slips();
    join_none
    wait_state(ACQ_TRACK, ACQ_LOCKED, max_cycles, reached);
    expect_that(reached, "tracking never reached");
    if (!reached) return;
    scoreboard.unmatched_allowed_until = cycle + longint'(settle + 4) * symbol_cycles();
    settle_1x = real'(stimulus.timeline(driver.sent)) / 2.0 + real'(settle) *
        real'(period_1x(int'(stimulus.param["mode"]), int'(stimulus.param["guard"])));
    while (driver.running) @(posedge clk);
    cycles(4 * symbol_cycles());
    pollers_stop = 1;

    // Settled MER
    scoreboard.mer_from(settle_1x, mer, genie_mer, count);
    figures.push_back($sformatf(
                      "MER %.2f dB, genie %.2f dB over %0d symbols after %0d symbols of tracking, %0d symbols before matched nothing",
                      mer,
                      genie_mer,
                      count,
                      settle,
                      scoreboard.unmatched
                      ));
    expect_that(count >= min_symbols, $sformatf(
                "%0d settled symbols, at least %0d expected", count, min_symbols));
    expect_that(count > 0 && mer >= genie_mer - margin, $sformatf(
                "settled MER %.2f dB, genie %.2f dB", mer, genie_mer));

    // Around each slip: the shortfall against the genie of the three symbols against the worse
    // of the symbols four earlier and four later, whose estimates do not reach across the slip,
    // and against the genie itself once settled
    read_count(8, slips);
    foreach (slip_lines[n]) begin
      real time_1x = real'(stimulus.timeline(slip_lines[n])) / 2.0;
      int  position = stimulus.symbol_at(time_1x);
      int  earlier;
      int  later;
      int  nearby_count = 0;
      real nearby = 0;
      real worst = -100.0;
      int  centre;
      if (position < 0) continue;
      centre  = stimulus.symbols[position].index;
      earlier = scoreboard.result_of(centre - 4);
      later   = scoreboard.result_of(centre + 4);
      if (earlier >= 0 && later >= 0) begin
        nearby_count = 2;
        nearby = scoreboard.results[earlier].genie_mer - scoreboard.results[earlier].mer;
        if (scoreboard.results[later].genie_mer - scoreboard.results[later].mer > nearby)
          nearby = scoreboard.results[later].genie_mer - scoreboard.results[later].mer;
      end
      for (int d = -1; d <= 1; d++) begin
        int r = scoreboard.result_of(centre + d);
        if (r < 0) continue;
        if (scoreboard.results[r].genie_mer - scoreboard.results[r].mer > worst)
          worst = scoreboard.results[r].genie_mer - scoreboard.results[r].mer;
        if (stimulus.symbols[position].boundary >= settle_1x)
          expect_that(scoreboard.results[r].mer >= scoreboard.results[r].genie_mer - margin,
                      $sformatf(
                      "symbol %0d next to a settled slip: MER %.2f dB, genie %.2f dB",
                      centre + d,
                      scoreboard.results[r].mer,
                      scoreboard.results[r].genie_mer
                      ));
      end
      if (worst < -99.0 || nearby_count == 0) continue;
      checked_slips++;
      tb_note($sformatf(
              "slip at sent symbol %0d: worst of three %.2f dB below the genie, symbols 4 away %.2f dB",
              centre,
              worst,
              nearby
              ));
      expect_that(worst <= nearby + margin, $sformatf(
                  "slip at sent symbol %0d: %.2f dB below the genie, symbols 4 away %.2f dB",
                  centre,
                  worst,
                  nearby
                  ));
    end
    figures.push_back($sformatf(
                      "%0d slips counted, %0d seen by polling, %0d with output on both sides checked",
                      slips,
                      slip_lines.size(),
                      checked_slips
                      ));
    expect_that(checked_slips > 0, "no slip with output symbols around it");
  endtask

  // Sleep and wake: drain, power states, warm start and its figure
  task automatic test_sleep();
    bit power_off = plusarg_int("PWR_OFF", 0);
    bit stall_drain = plusarg_int("STALL_DRAIN", 0);
    bit wake = plusarg_int("WAKE", 1);
    int expect_warm_fail = plusarg_int("EXPECT_WARM_FAIL", 0);
    real warm_limit = plusarg_real("WARM_LIMIT", 4.0);
    real margin = plusarg_real("MER_MARGIN", 1.0);
    pwr_state_e sleep_state = power_off ? PWR_OFF : PWR_RET;
    int gap_line = -1;
    int checked_at_sleep;
    int offset_before;
    int first;
    int value;
    int drops;
    int drained;
    int resume_line;
    longint unsigned sleep_cycle;
    longint unsigned asleep_cycle = 0;
    longint unsigned first_drop_cycle = 0;
    longint unsigned wake_cycle;
    longint unsigned timeout;
    logic [31:0] status;

    monitor.ready_every = plusarg_int("READY_EVERY", 1);
    driver.skew_samples = plusarg_int("GAP_SKEW", 0);
    foreach (stimulus.dropout_at[line]) if (gap_line < 0) gap_line = int'(line);
    firmware.configure(stimulus);
    configure_tracking();
    firmware.commit();
    firmware.enable();
    start_stream();

    // Sleep two and a half symbols before the burst ends, or after some output
    if (gap_line >= 0) begin
      while (driver.sent + 5 * symbol_samples() / 2 < gap_line) @(posedge clk);
    end else begin
      wait_symbols(plusarg_int("SLEEP_AT_SYMBOLS", 4), max_cycles);
    end
    expect_that(scoreboard.checked > 0, "no output before the sleep request");

    // The stalled sink starts right after a whole symbol was taken, so the buffer is empty
    if (stall_drain) begin
      int received = monitor.received.size() + scoreboard.checked;
      while (monitor.received.size() + scoreboard.checked == received) @(posedge clk);
      monitor.stall_from = cycle;
      monitor.stall_to   = cycle + 3 * (longint'(1) << 17) + 2 * symbol_cycles();
    end
    checked_at_sleep = scoreboard.checked;
    offset_before = model.index_offset;
    sleep_cycle = cycle;
    firmware.control(1, 1, power_off);
    tb_note("sleep requested");

    // Drain and power down
    timeout = 4 * (longint'(1) << 17) + 8 * symbol_cycles();
    do begin
      cycles(256);
      firmware.read_status(status);
      read_count(2, value);
      if (value > 0 && first_drop_cycle == 0) first_drop_cycle = cycle;
    end while (!status[7] && cycle - sleep_cycle < timeout);
    expect_that(status[7], "STATUS.ASLEEP not set after the sleep request");
    if (status[7]) asleep_cycle = cycle;
    expect_that(power.all_acknowledge(sleep_state), $sformatf(
                "asleep with power requests %p, acknowledges %p, expected all %0d",
                tb_if.pwr_req,
                tb_if.pwr_ack,
                sleep_state
                ));
    cycles(symbol_cycles() + 2 * int'(carriers(mode_e'(int'(stimulus.param["mode"]))
           )) * monitor.ready_every);
    drained = scoreboard.checked - checked_at_sleep;
    read_count(2, drops);
    figures.push_back($sformatf(
                      "asleep %0d cycles after the request, %0d symbols drained, %0d dropped",
                      asleep_cycle - sleep_cycle,
                      drained,
                      drops
                      ));
    if (stall_drain) begin
      expect_that(drops == 3, $sformatf(
                  "%0d drained symbols dropped by the stalled sink, 3 expected", drops));
      expect_that(first_drop_cycle >= sleep_cycle + (longint'(1) << 17), $sformatf(
                  "first drop %0d cycles after the sleep request, before the drain timeout",
                  first_drop_cycle - sleep_cycle
                  ));
    end else begin
      expect_that(drained >= 3, $sformatf("%0d symbols drained, the 3 held expected", drained));
      expect_that(drops == 0 && scoreboard.drop_flags == 0, $sformatf(
                  "%0d symbols dropped during the drain", drops));
    end
    if (!wake) begin
      driver.stop();
      figures.push_back(scoreboard.mer_summary());
      return;
    end

    // Wake one symbol before the input resumes
    if (gap_line >= 0) begin
      while (!(driver.in_gap && driver.resume_cycle < cycle + symbol_cycles()) &&
             driver.sent <= gap_line && driver.running)
      @(posedge clk);
    end else begin
      cycles(plusarg_int("SLEEP_SYMBOLS", 4) * symbol_cycles());
    end
    wake_cycle = cycle;
    fork
      poll_verify();
    join_none
    firmware.control(1, 0, power_off);
    do begin
      cycles(64);
      firmware.read_status(status);
    end while (!status[6] && cycle - wake_cycle < 100_000);
    expect_that(status[6], "PWR_READY not set after wake");
    expect_that(power.all_acknowledge(PWR_ON), "not every group on after wake");
    resume_line = gap_line >= 0 ? gap_line : int'(driver.sent);
    while (driver.running) @(posedge clk);
    cycles(4 * symbol_cycles());
    pollers_stop = 1;

    // First burst symbol after wake: GAP, warm-start figure, first symbols' MER
    first = first_result_after(wake_cycle);
    expect_that(first >= 0, "no symbol after wake");
    if (first < 0) return;
    expect_that(scoreboard.results[first].gap, "first symbol after wake without GAP");
    if (stall_drain)
      expect_that(scoreboard.results[first].drop,
                  "first symbol after the stalled drain without DROP");
    read_count(11, value);
    expect_that(value == expect_warm_fail, $sformatf(
                "WARM_FAIL count %0d, expected %0d", value, expect_warm_fail));
    if (expect_warm_fail == 0) begin
      real figure = warm_start_figure(resume_line, scoreboard.results[first]);
      figures.push_back($sformatf(
                        "warm start %.2f symbol periods from input resuming to the first data window (sent symbol %0d)",
                        figure,
                        scoreboard.results[first].tx_index
                        ));
      expect_that(figure <= warm_limit, $sformatf(
                  "warm start took %.2f symbol periods, limit %.1f", figure, warm_limit));
      expect_that(model.index_offset == offset_before, $sformatf(
                  "symbol index offset %0d after wake, %0d before: the index did not count through the gap",
                  model.index_offset,
                  offset_before
                  ));
    end else begin
      read_count(0, value);
      expect_that(value >= 2, $sformatf("LOCK_ACQUIRED count %0d, a second lock expected", value));
      figures.push_back($sformatf(
                        "%0d entries into warm verify seen, WARM_FAIL raised, cold start locked again",
                        verify_entries
                        ));
    end
    check_first_after(first, 4, margin, "after wake");
    read_count(9, value);
    expect_that(value == 0, $sformatf("PWR_TIMEOUT count %0d", value));
    expect_that(scoreboard.mer_db() >= scoreboard.genie_mer_db() - margin, $sformatf(
                "MER %.2f dB, genie %.2f dB", scoreboard.mer_db(), scoreboard.genie_mer_db()));
    figures.push_back(scoreboard.mer_summary());
  endtask

  // Power handshake alone: slow acknowledges, timeouts, retention and off
  task automatic test_power();
    longint unsigned start;
    logic [31:0] status;
    int value;
    power.max_delay_ps = plusarg_int("PWR_MAX_DELAY_NS", 2000) * 1000;
    firmware.enable();

    // Sleep with group 2 acknowledging after 6,000 clocks
    foreach (power.changes[g]) power.changes[g] = 0;
    power.make_slow(2, 6000 * 2 * HALF_PERIOD_PS);
    start = cycle;
    firmware.control(1, 1, 0);
    do begin
      cycles(64);
      firmware.read_status(status);
    end while (!status[7] && cycle - start < 40_000);
    expect_that(status[7], "not asleep after a slow acknowledge");
    expect_that(cycle - start >= 6000, $sformatf(
                "ASLEEP %0d cycles after the request, before the slow acknowledge", cycle - start));
    expect_that(power.all_acknowledge(PWR_RET), "asleep without every group in retention");
    read_count(9, value);
    expect_that(value == 1, $sformatf("PWR_TIMEOUT count %0d after one slow sleep", value));
    if (status[7])
      figures.push_back($sformatf("asleep after %0d cycles with one slow group", cycle - start));

    // Wake with group 3 slow
    power.make_slow(3, 5000 * 2 * HALF_PERIOD_PS);
    start = cycle;
    firmware.control(1, 0, 0);
    do begin
      cycles(64);
      firmware.read_status(status);
    end while (!status[6] && cycle - start < 40_000);
    expect_that(status[6] && !status[7], $sformatf("STATUS 0x%08h after a slow wake", status));
    expect_that(power.all_acknowledge(PWR_ON), "awake without every group on");
    read_count(9, value);
    expect_that(value == 2, $sformatf("PWR_TIMEOUT count %0d after a slow wake", value));
    read_register(REG_IRQ_STATUS, status);
    expect_that(status[9], "PWR_TIMEOUT not raised in IRQ_STATUS");

    // Off and on again with random delays
    for (int round = 0; round < 3; round++) begin
      firmware.control(1, 1, 1);
      start = cycle;
      do begin
        cycles(64);
        firmware.read_status(status);
      end while (!status[7] && cycle - start < 40_000);
      expect_that(status[7] && power.all_acknowledge(PWR_OFF), "not asleep with every group off");
      firmware.control(1, 0, 1);
      start = cycle;
      do begin
        cycles(64);
        firmware.read_status(status);
      end while (!status[6] && cycle - start < 40_000);
      expect_that(status[6] && power.all_acknowledge(PWR_ON), "not on again after power-off");
    end
    read_count(9, value);
    expect_that(value == 2, $sformatf("PWR_TIMEOUT count %0d with fast acknowledges", value));
    // Retention, on, then three rounds of off and on
    foreach (power.changes[g])
      expect_that(power.changes[g] == 8, $sformatf(
                  "power group %0d changed its request %0d times, 8 expected", g, power.changes[g]
                  ));
    figures.push_back($sformatf(
                      "%0d request changes per group, %0d order errors, PWR_TIMEOUT %0d",
                      power.changes[0],
                      power.order_errors,
                      value
                      ));
  endtask

  // Blind mode and guard detection at a cold start, with wrong MODE fields
  task automatic test_blind();
    int mode = int'(stimulus.param["mode"]);
    int guard = int'(stimulus.param["guard"]);
    int want = plusarg_int("MIN_SYMBOLS", 4);
    real margin = plusarg_real("MER_MARGIN", 1.0);
    logic [31:0] data;
    firmware.configure(stimulus);
    firmware.set_mode(NMAX > 2048 ? (mode + 1) % 3 : mode, (guard + 2) % 4,
                      int'(stimulus.param["bw"]), 1);
    firmware.commit();
    firmware.enable();
    start_stream();
    while (scoreboard.checked < want && driver.running) @(posedge clk);
    if (scoreboard.checked < want) wait_symbols(want, 4 * symbol_cycles());
    driver.stop();
    read_register(REG_STATUS, data);
    figures.push_back($sformatf("STATUS 0x%08h at the end", data));
    read_register(REG_DETECT, data);
    figures.push_back($sformatf(
                      "DETECT 0x%02h (mode %0d guard %0d detected %0d), sent mode %0d guard %0d",
                      data[5:0],
                      data[1:0],
                      data[3:2],
                      data[5],
                      mode,
                      guard
                      ));
    expect_that(data[5] && int'(data[1:0]) == mode && int'(data[3:2]) == guard, $sformatf(
                "DETECT 0x%02h for mode %0d guard %0d", data[5:0], mode, guard));
    expect_that(scoreboard.checked >= want, $sformatf("%0d symbols out", scoreboard.checked));
    if (scoreboard.results.size() > 0) begin
      expect_that(
          scoreboard.results[0].mode == mode && scoreboard.results[0].guard == guard, $sformatf(
          "first header mode %0d guard %0d", scoreboard.results[0].mode, scoreboard.results[0].guard
          ));
      expect_that(scoreboard.mer_db() >= scoreboard.genie_mer_db() - margin, $sformatf(
                  "MER %.2f dB, genie %.2f dB", scoreboard.mer_db(), scoreboard.genie_mer_db()));
    end
    figures.push_back(scoreboard.mer_summary());
  endtask

  // Transmitter mode change in automatic mode: no firmware action
  task automatic test_auto_change();
    real margin = plusarg_real("MER_MARGIN", 1.0);
    int  final_mode;
    int  final_guard;
    int  after = 0;
    int  earlier = 0;
    int  lost;
    int  value;
    real signal = 0;
    real error = 0;
    real genie = 0;
    firmware.configure(stimulus);
    firmware.set_mode(int'(stimulus.param["mode"]), int'(stimulus.param["guard"]),
                      int'(stimulus.param["bw"]), 1);
    firmware.commit();
    firmware.enable();
    start_stream();
    while (driver.running) @(posedge clk);
    cycles(4 * symbol_cycles());
    final_mode  = stimulus.symbols[stimulus.symbols.size()-1].mode;
    final_guard = stimulus.symbols[stimulus.symbols.size()-1].guard;
    foreach (scoreboard.results[i]) begin
      int position = stimulus.find(scoreboard.results[i].tx_index);
      if (position >= 0 && scoreboard.results[i].mode == final_mode &&
          scoreboard.results[i].guard == final_guard &&
          stimulus.symbols[position].boundary * 2.0 >= stimulus.param["switch_sample"]) begin
        after++;
        signal += scoreboard.results[i].signal;
        error += scoreboard.results[i].error;
        genie += scoreboard.results[i].genie_error;
      end else if (position >= 0 &&
                   stimulus.symbols[position].boundary * 2.0 < stimulus.param["switch_sample"]) begin
        earlier++;
      end
    end
    // Either the monitor or the lock test may see the change first, and both
    // re-acquire with detection in automatic mode
    read_count(5, value);
    read_count(1, lost);
    figures.push_back($sformatf(
                      "MODE_CHANGE %0d, LOCK_LOST %0d, %0d gap flags, %0d symbols after the change, MER %.2f dB, genie %.2f dB",
                      value,
                      lost,
                      scoreboard.gap_flags,
                      after,
                      error > 0 ? db(
                          signal / error
                      ) : 0.0,
                      genie > 0 ? db(
                          signal / genie
                      ) : 0.0
                      ));
    expect_that(value + lost >= 1, "neither MODE_CHANGE nor LOCK_LOST counted");
    // One GAP for the first output of each acquisition that delivered symbols
    expect_that(scoreboard.gap_flags >= (earlier > 0 ? 2 : 1), $sformatf(
                "%0d gap flags, %0d symbols out before the change", scoreboard.gap_flags, earlier));
    expect_that(after >= 4, $sformatf("%0d symbols out in the new mode", after));
    expect_that(scoreboard.wrong_mode == 0, $sformatf(
                "%0d symbols output under the wrong mode", scoreboard.wrong_mode));
    if (after > 0)
      expect_that(
          db(signal / error) >= db(signal / genie) - margin, $sformatf(
          "MER %.2f dB in the new mode, genie %.2f dB", db(signal / error), db(signal / genie)));
    figures.push_back(scoreboard.mer_summary());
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
    table_values.push_back('{REG_ACQ, 32'h0000_4804});
    table_values.push_back('{REG_DC, 32'h0000_000F});
    table_values.push_back('{REG_CSI, 32'h0000_0040});
    table_values.push_back('{REG_CHE, 32'h0});
    table_values.push_back('{REG_TRK, 32'h0010_1E01});
    table_values.push_back('{REG_RATIO, 32'h4000_0000});
    table_values.push_back('{REG_RATIO + 12'h4, 32'h4000_0000});
    table_values.push_back('{REG_RATIO + 12'h8, 32'h4000_0000});
    table_values.push_back('{REG_RECIP, 32'h4000_0000});
    table_values.push_back('{REG_RECIP + 12'h4, 32'h4000_0000});
    table_values.push_back('{REG_RECIP + 12'h8, 32'h4000_0000});
    table_values.push_back('{REG_CFO_EST, 32'h0});
    table_values.push_back('{REG_TIMING_EST, 32'h0});
    table_values.push_back('{REG_INT_EST, 32'h0});
    table_values.push_back('{REG_SCO_EST, 32'h0});
    table_values.push_back('{REG_DELAY_EST, 32'h0});
    for (int mode = 0; mode < 3; mode++)
      for (int i = 0; i < 4; i++)
        table_values.push_back('{REG_GAIN + 12'(4 * (4 * mode + i)), 32'h0800_1000 << mode});
    for (int i = 0; i < EVENTS; i++) table_values.push_back('{REG_COUNT + 12'(4 * i), 32'h0});
    if (full) begin
      for (int set = 0; set < FIR_SETS; set++)
      for (int phase = 0; phase < FIR_PHASES; phase++)
      for (int tap = 0; tap < FIR_TAPS; tap++) begin
        logic [31:0] value = 0;
        if (set == 0) value = 32'(erd_firmware::linear_coefficient(3, phase, tap));
        table_values.push_back('{REG_FIR + 12'(4 * (32 * set + 8 * phase + tap)), value});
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
    // The mode and guard in use before the first start are not specified, gear and detection are
    read_register(REG_DETECT, data);
    expect_that(data[31:4] == 0, $sformatf("DETECT after reset 0x%08h", data));
    read_register(REG_STATUS, data);
    expect_that(data[23:16] == 0 && data[7] == 0 && data[5:2] == 0 && data[1:0] == 0, $sformatf(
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
        12'h0FC,
        12'h10C,
        12'h180,
        12'h1FC,
        12'h3FC,
        12'h600,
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
    expect_refused(REG_SCO_EST, 32'h1234, "SCO_EST is read-only");
    expect_refused(REG_DELAY_EST, 32'h1234, "DELAY_EST is read-only");
    expect_refused(REG_DETECT, 32'h3F, "DETECT is read-only");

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
    expect_refused(REG_ACQ, 32'h0000_4800, "N_LOSS 0");
    expect_refused(REG_ACQ, 32'h0000_0804, "MON_PERIODS 0");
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
    expect_accepted(REG_TRK, 32'h0000_1E01, "TRK GEAR 0");
    expect_accepted(REG_TRK, 32'h00FF_1E01, "TRK GEAR 255");
    expect_accepted(REG_TRK, 32'h0010_1E01, "TRK default");
    expect_accepted(REG_ACQ, 32'h0000_F804, "ACQ MON_PERIODS 15");
    expect_accepted(REG_ACQ, 32'h0000_4804, "ACQ default");
    expect_accepted(REG_CP_COUNT, 32'h0100_8040, "CP_COUNT maxima");
    expect_accepted(REG_PILOT, 32'h0000_0104, "PILOT 4/1");
    expect_accepted(REG_PILOT, 32'h0000_030C, "PILOT default");
    expect_accepted(REG_MODE, 32'h0000_0029, "MODE 4K, 1/8, 7 MHz");
    expect_accepted(REG_MODE, 32'h0000_0040, "MODE AUTO");
    expect_accepted(REG_MODE, 32'h0000_0000, "MODE default");
    expect_accepted(REG_IRQ_MASK, 32'h0000_1FFF, "IRQ_MASK all 13 bits");
    expect_accepted(REG_IRQ_MASK, 32'h0000_0000, "IRQ_MASK clear");
    expect_accepted(REG_CTRL, 32'h0000_0006, "CTRL SLEEP and PWR_OFF");
    expect_accepted(REG_CTRL, 32'h0000_0000, "CTRL clear");

    // Interpolator sets: set 0 is selected by both banks, set 1 is free
    expect_refused(REG_FIR + 12'h00C, 32'h1000, "FIR set in use");
    expect_accepted(REG_FIR + 12'(4 * 32 + 4 * 3), 32'h0000_4000, "FIR set 1");
    expect_accepted(REG_FIR + 12'(4 * 32 + 4 * 7), 32'h0000_C000, "FIR set 1 negative");

    // Map window addresses the idle map bank
    expect_accepted(REG_MAP + 12'h004, 32'h0000_0123, "MAP entry 1");
    expect_accepted(REG_MAP + 12'h7FC, 32'h0000_1AA0, "MAP entry 511");

    // Counters: write clears, no error
    apb.write(REG_COUNT, 32'h1234, error);
    expect_that(!error, "write to COUNT_0 refused");

    // Restart commit: map written, so the map bank flips
    firmware.set_mode(0, 1, 0);
    apb.write_ok(REG_IRQ_MASK, 32'h1000);
    firmware.commit();
    firmware.read_status(status);
    expect_that(status[23:16] == 1 && status[3] == 1 && status[4] == 1, $sformatf(
                "STATUS after the first commit 0x%08h", status));
    read_register(REG_COUNT + 12'(4 * 6), data);
    expect_that(data == 1, $sformatf("RESTART count %0d after a restart commit", data));
    read_register(REG_IRQ_STATUS, data);
    expect_that(data == 32'h1000 || data == 32'h1040, $sformatf(
                "IRQ_STATUS 0x%04h after a restart commit, COMMIT_DONE is bit 12", data));
    cycles(3);
    expect_that(tb_if.irq === 1'b1, "o_irq low with COMMIT_DONE set and unmasked");
    apb.write_ok(REG_IRQ_STATUS, 32'h1000);
    read_register(REG_IRQ_STATUS, data);
    expect_that(data[12] == 1'b0, "COMMIT_DONE not cleared by writing 1");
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
    expect_refused(REG_FIR + 12'(4 * 32), 32'h0000_0100, "FIR set 1 in use");
    expect_accepted(REG_FIR + 12'(4 * 64), 32'h0000_0100, "FIR set 2");
    figures.push_back($sformatf("register map checked, %0d failures", failures.size()));
  endtask

  `include "dv/top/erd_tb_scan.svh"
  `include "dv/top/erd_tb_reconfig.svh"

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
      "sco": test_sco();
      "sco_mer": test_sco_mer();
      "sleep": test_sleep();
      "power": test_power();
      "blind": test_blind();
      "auto_change": test_auto_change();
      "scan": test_scan();
      "scan_timeout": test_scan_timeout();
      "scan_refuse": test_scan_refuse();
      "scan_park_early": test_scan_park_early();
      "bandwidth": test_bandwidth();
      "commit_boundary": test_commit_boundary();
      "restart_map": test_restart(1);
      "restart_pilot": test_restart(0);
      "commit_nogap": test_commit_nogap();
      default: finish_test({"unknown test ", test_name});
    endcase
    finish_test("");
  end
endmodule
