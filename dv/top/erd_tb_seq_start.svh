  // Cold starts around noise, acquisition settings and reset values, included in erd_tb_top

  // CPC and ACQ fields from plusargs, the others left at their reset values
  task automatic configure_acquisition();
    logic [31:0] cpc;
    logic [31:0] acq;
    int l_fine = plusarg_int("L_FINE", 0);
    int l_det = plusarg_int("L_DET", 0);
    int n_loss = plusarg_int("N_LOSS", 0);
    read_register(REG_CPC, cpc);
    read_register(REG_ACQ, acq);
    if (l_fine > 0) cpc[3:0] = 4'(l_fine);
    if (l_det > 0) cpc[15:12] = 4'(l_det);
    if (n_loss > 0) acq[3:0] = 4'(n_loss);
    if (l_fine > 0 || l_det > 0) apb.write_ok(REG_CPC, cpc);
    if (n_loss > 0) apb.write_ok(REG_ACQ, acq);
    tb_note($sformatf("CPC 0x%08h, ACQ 0x%08h", cpc, acq));
  endtask

  // Every register against its reset value, read right after the first reset
  task automatic test_reset_values();
    check_reset_values(1);
  endtask

  // A cold start that must lock once, without LOCK_LOST
  task automatic test_sco_start_no_loss();
    int lost;
    configure_acquisition();
    test_sco_start();
    read_count(1, lost);
    figures.push_back($sformatf("LOCK_LOST count %0d", lost));
    expect_that(lost == 0, $sformatf("LOCK_LOST counted %0d times in a clean cold start", lost));
  endtask

  task automatic test_blind_settings();
    configure_acquisition();
    test_blind();
  endtask

  // Noise alone before the transmitter appears, or for a stretch after lock. Every output symbol
  // must match a sent one and, apart from those whose pilots reach into the silence, lie within
  // the margin of the genie. After the signal appears output must start within OUTPUT_WITHIN
  // symbol periods and SYMBOLS_AFTER symbols must follow.
  task automatic test_silence();
    int silence_line = int'(stimulus.param["silence_sample"]);
    int resume_line = int'(stimulus.param["silence_end_sample"]);
    bit lead = silence_line == 0;
    real output_limit = plusarg_real("OUTPUT_WITHIN", 84.0);
    int after = plusarg_int("SYMBOLS_AFTER", 8);
    real margin = plusarg_real("MER_MARGIN", 1.0);
    int period = symbol_samples();
    int before_silence = 0;
    int quiet_outputs = 0;
    int unmatched_quiet = 0;
    int first_after = -1;
    int resumed_symbols = 0;
    int lost;
    longint unsigned resume_cycle;
    logic [31:0] status;
    logic [31:0] data;

    expect_that(resume_line > 0, "the case has no silence");
    if (resume_line <= 0) return;
    firmware.configure(stimulus);
    configure_acquisition();
    firmware.commit();
    firmware.enable();
    start_stream();

    // Lock and output before a silence in the middle
    if (!lead) begin
      while (driver.sent < silence_line && driver.running) @(posedge clk);
      before_silence = scoreboard.checked;
      figures.push_back($sformatf("%0d symbols out before the silence", before_silence));
      expect_that(before_silence >= 4, $sformatf(
                  "%0d symbols out before the silence at input line %0d", before_silence, silence_line));

      // Symbols whose pilots come from the silence may leave before the loss of lock, and
      // their match is not judged
      scoreboard.signal_absent = 1;
      quiet_outputs = scoreboard.checked;
      unmatched_quiet = scoreboard.unmatched;
    end
    while (driver.sent < resume_line && driver.running) @(posedge clk);
    if (!lead) begin
      scoreboard.signal_absent = 0;
      quiet_outputs = scoreboard.checked - quiet_outputs;
      unmatched_quiet = scoreboard.unmatched - unmatched_quiet;
      read_count(1, lost);
      figures.push_back($sformatf(
                        "LOCK_LOST count %0d by the end of the silence, %0d symbols out during it, %0d of them unmatched",
                        lost, quiet_outputs, unmatched_quiet));
      expect_that(lost >= 1, "no LOCK_LOST in the silence");
      scoreboard.unmatched -= unmatched_quiet;
    end
    resume_cycle = cycle;

    // Output from the signal on, within the bound
    while (driver.running && cycle - resume_cycle < longint'(output_limit * real'(symbol_cycles()))) begin
      cycles(256);
      if (first_after < 0) first_after = first_result_after(resume_cycle);
      if (first_after >= 0 && scoreboard.results.size() - first_after >= after) break;
    end
    if (first_after < 0) first_after = first_result_after(resume_cycle);
    if (first_after >= 0) begin
      real delay = real'(scoreboard.results[first_after].first_cycle - resume_cycle) / real'(symbol_cycles());
      figures.push_back($sformatf(
                        "first symbol after the signal appeared: sent symbol %0d, %.1f symbol periods later",
                        scoreboard.results[first_after].tx_index, delay));
      expect_that(delay <= output_limit, $sformatf(
                  "first symbol %.1f symbol periods after the signal appeared, %.0f allowed", delay, output_limit));
      expect_that(scoreboard.results[first_after].gap, "first symbol after the signal appeared without GAP");
    end else begin
      expect_that(0, $sformatf("no matched symbol within %.0f symbol periods of the signal appearing", output_limit));
    end

    // Enough symbols after it, then the last ones through pass 2
    while (driver.running && first_after >= 0 && scoreboard.results.size() - first_after < after)
      @(posedge clk);
    if (first_after >= 0) resumed_symbols = scoreboard.results.size() - first_after;
    driver.stop();
    cycles(symbol_cycles());
    read_register(REG_STATUS, status);
    read_register(REG_DELAY_EST, data);
    read_count(1, lost);
    figures.push_back($sformatf(
                      "%0d matched symbols after the signal appeared, STATUS 0x%08h, DELAY_EST %.1f samples, LOCK_LOST count %0d",
                      resumed_symbols, status, real'($signed(data[15:0])) / 256.0, lost));
    expect_that(resumed_symbols >= after, $sformatf(
                "%0d matched symbols after the signal appeared, %0d expected", resumed_symbols, after));
    judge_every_symbol(margin, lead ? 0 : silence_line - 4 * period, lead ? 0 : resume_line);
    figures.push_back(scoreboard.mer_summary());
  endtask
