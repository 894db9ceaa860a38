  // Reset, commit and mode change sequences, included in erd_tb_top

  // Reset in the middle of traffic, then an access and a sample in the first cycle after it
  task automatic test_reset_traffic();
    int reset_clocks = plusarg_int("RESET_CLOCKS", 16);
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
    // reset carries both an input sample and the setup phase of an APB read. A pulse shorter
    // than the input spacing (RESET_CLOCKS) starts inside the last input interval instead.
    cycles(urange(1, symbol_cycles()));
    if (reset_clocks < int'(driver.spacing)) begin
      do @(posedge clk); while (tb_if.s_tvalid !== 1'b1);
      cycles(driver.spacing - 1 - reset_clocks);
      tb_if.rst_n <= 1'b0;
      cycles(reset_clocks);
    end else begin
      tb_if.rst_n <= 1'b0;
      cycles(reset_clocks);
      do @(posedge clk); while (tb_if.s_tvalid !== 1'b1);
      cycles(driver.spacing - 1);
    end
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
      if (status[2] && error) cover_commit(COMMIT_REFUSED);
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
          if (error) cover_commit(COMMIT_REFUSED);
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
    int boundary_symbol;
    string drained;
    firmware.configure(stimulus);
    firmware.commit();
    firmware.enable();
    start_stream();
    while (driver.sent < switch_sample) @(posedge clk);
    before_epoch = firmware.epoch;
    firmware.set_mode(switch_at, switch_guard, 0);
    commit_marked();

    // The held symbols drain with the pilots of the old guard, so the model must not reach
    // past the boundary into windows that the receiver never captured
    boundary_symbol = symbol_near(taken_sent);
    model.history_last = boundary_symbol - 1;
    tb_note($sformatf("restart taken at sent symbol %0d", boundary_symbol));
    while (driver.running) @(posedge clk);
    cycles(4 * symbol_cycles());

    check_drained(boundary_symbol, before_epoch, "guard change");
    drained = "";
    for (int l = boundary_symbol - 3; l < boundary_symbol; l++) begin
      int found = scoreboard.result_of(l);
      if (found < 0) continue;
      drained = {
        drained,
        $sformatf(
            " %0d: %.2f (model %.2f)",
            l,
            scoreboard.results[found].csi_design,
            scoreboard.results[found].csi_model
        )
      };
    end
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
    figures.push_back($sformatf("drained CSI average, sent%s", drained));
    figures.push_back(scoreboard.csi_summary());
  endtask
