  // Cold start, tracking and acquisition sequences, included in erd_tb_top

  // Each of the first output symbols on its own, within the margin of the genie
  task automatic check_first_symbols(int count, real margin, output real worst);
    worst = 100.0;
    expect_that(scoreboard.symbol_mer.size() >= count, $sformatf(
                "only %0d output symbols, %0d checked one by one", scoreboard.symbol_mer.size(), count));
    for (int i = 0; i < count && i < scoreboard.symbol_mer.size(); i++) begin
      if (scoreboard.symbol_mer[i] - scoreboard.symbol_genie_mer[i] < worst)
        worst = scoreboard.symbol_mer[i] - scoreboard.symbol_genie_mer[i];
      expect_that(scoreboard.symbol_mer[i] >= scoreboard.symbol_genie_mer[i] - margin, $sformatf(
                  "output symbol %0d: MER %.2f dB, genie %.2f dB",
                  i,
                  scoreboard.symbol_mer[i],
                  scoreboard.symbol_genie_mer[i]
                  ));
    end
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
    if (expect_dropouts >= 0)
      fork
        poll_gear();
      join_none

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
    pollers_stop = 1;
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
    if (first_symbols > 0) begin
      real worst_first;
      check_first_symbols(first_symbols, margin, worst_first);
    end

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
        if (scoreboard.results[first].gap) cover_break(BREAK_WARM_SUCCESS);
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

  // MER at a large SCO once the loop has settled, and on the three symbols around each slip.
  // Every output symbol must match its transmitted symbol, from the first one on.
  task automatic test_sco_mer();
    int  settle = plusarg_int("SETTLE_SYMBOLS", 80);
    int  min_symbols = plusarg_int("MIN_SYMBOLS", 8);
    int  first_symbols = plusarg_int("FIRST_SYMBOLS", 0);
    real margin = plusarg_real("MER_MARGIN", 1.0);
    bit  output_around = plusarg_int("SLIP_OUTPUT_AROUND", 1) != 0;
    int  min_slips = plusarg_int("MIN_SLIPS", 0);
    real worst_first;
    longint unsigned track_cycle;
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
    track_cycle = cycle;
    settle_1x = real'(stimulus.timeline(driver.sent)) / 2.0 + real'(settle) *
        real'(period_1x(int'(stimulus.param["mode"]), int'(stimulus.param["guard"])));
    while (driver.running) @(posedge clk);
    cycles(4 * symbol_cycles());
    pollers_stop = 1;

    // Every output symbol, and the first ones each within the margin
    expect_that(scoreboard.unmatched == 0, $sformatf(
                "%0d output symbols match no transmitted symbol", scoreboard.unmatched));
    expect_that(scoreboard.gap_flags >= 1, "first output symbol without GAP");
    check_first_symbols(first_symbols, margin, worst_first);
    if (scoreboard.results.size() > 0)
      figures.push_back({
                        $sformatf(
                            "%0d symbols out, %0d unmatched, the first is sent symbol %0d, %.1f symbol periods after tracking started",
                            scoreboard.checked,
                            scoreboard.unmatched,
                            scoreboard.results[0].tx_index,
                            real'(scoreboard.results[0].first_cycle - track_cycle) / real'(symbol_cycles())
                        ),
                        first_symbols > 0 ? $sformatf(
                            ", first %0d at most %.2f dB below the genie", first_symbols, -worst_first
                        ) : ""
                        });

    // Settled MER
    scoreboard.mer_from(settle_1x, mer, genie_mer, count);
    figures.push_back($sformatf(
                      "MER %.2f dB, genie %.2f dB over %0d symbols after %0d symbols of tracking",
                      mer,
                      genie_mer,
                      count,
                      settle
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
      tb_note($sformatf("slip at sent symbol %0d", centre));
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
    expect_that(slips >= min_slips, $sformatf("%0d slips, at least %0d expected", slips, min_slips));
    if (output_around) expect_that(checked_slips > 0, "no slip with output symbols around it");
  endtask
