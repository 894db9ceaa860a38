  // Requests that meet a warm verify or a held scanned output, and restart commits spread over
  // the symbol period, included in erd_tb_top

  localparam int unsigned EVENT_DROPOUT = 3;
  localparam int unsigned EVENT_RESTART = 6;

  // Live input `lead` front-end samples before the window start of a symbol, inside its guard
  task automatic wait_before_window(int lead, output int position);
    int guard_length = int'(stimulus.param["guard_length"]);
    int advance = guard_length / 8 > 8 ? guard_length / 8 : 8;
    real open_1x;
    real time_1x;
    do begin
      @(posedge clk);
      time_1x  = real'(stimulus.timeline(live_line)) / 2.0;
      position = stimulus.symbol_at(time_1x);
      open_1x  = position < 0 ? 0.0 : stimulus.symbols[position].useful - real'(advance);
    end while (feed_running && (position < 0 || time_1x < open_1x - real'(lead) / 2.0 ||
               time_1x > open_1x - real'(lead) / 2.0 + 4.0));
  endtask

  task automatic wait_sco_batch(longint unsigned timeout_cycles);
    logic [31:0] detect;
    longint unsigned start = cycle;
    do begin
      cycles(symbol_cycles() / 4);
      read_register(REG_DETECT, detect);
    end while (!detect[DETECT_SCO_BATCH] && cycle - start < timeout_cycles);
    expect_that(detect[DETECT_SCO_BATCH], "DETECT.SCO_BATCH still clear, so the park never came");
  endtask

  // The scanned channel locks, and the restore follows `periods` symbol periods later while
  // its output is still held for the SCO loop
  task automatic wait_scan_lock(int periods);
    logic [31:0] status;
    longint unsigned start = cycle;
    do begin
      cycles(256);
      firmware.read_status(status);
    end while (!(status[0] && status[11:8] == ACQ_LOCKED) && cycle - start < 96 * symbol_cycles());
    expect_that(status[0] && status[11:8] == ACQ_LOCKED, $sformatf(
                "scanned channel never locked, STATUS 0x%08h", status));
    cycles(periods * symbol_cycles());
    figures.push_back($sformatf(
                      "restore %0d symbol periods after the scanned channel locked, %.1f after the tuner moved, %0d scanned symbols out",
                      periods,
                      real'(cycle - ack_cycle) / real'(symbol_cycles()),
                      scan_board.checked
                      ));
    expect_that(scan_board.checked == 0, $sformatf(
                "%0d symbols of the scanned channel out before the restore, so its output was not held",
                scan_board.checked
                ));
  endtask

  // A dropout, CTRL.SLEEP written SLEEP_AFTER_VERIFY symbol periods after ACQ_STATE first
  // reads 9 on the resumed input, and a burst gap a period or two later. The case holds the
  // dropout and then the gap. The wake must be warm and its output must match.
  task automatic test_sleep_verify();
    real sleep_after = plusarg_real("SLEEP_AFTER_VERIFY", 0.25);
    real margin = plusarg_real("MER_MARGIN", 1.0);
    int gap_lines[$];
    int offset_before;
    int first;
    int value;
    longint unsigned from;
    longint unsigned sleep_cycle;
    longint unsigned wake_cycle;
    logic [31:0] status;

    foreach (stimulus.dropout_at[line]) gap_lines.push_back(int'(line));
    if (gap_lines.size() != 2) finish_test("the case needs a dropout and then a burst gap");
    firmware.configure(stimulus);
    configure_tracking();
    firmware.commit();
    firmware.enable();
    start_stream();

    // Dropout, then the warm verify on the resumed input
    while (driver.sent <= gap_lines[0] && driver.running) @(posedge clk);
    expect_that(scoreboard.checked > 0, "no output before the dropout");
    offset_before = model.index_offset;
    from = cycle;
    do begin
      cycles(64);
      firmware.read_status(status);
    end while (status[11:8] != ACQ_VERIFY && cycle - from < 4 * symbol_cycles());
    expect_that(status[11:8] == ACQ_VERIFY, $sformatf(
                "ACQ_STATE %0d, no warm verify after the dropout", status[11:8]));
    cycles(int'(sleep_after * real'(symbol_cycles())));

    // Sleep
    sleep_cycle = cycle;
    model.history_last = last_captured(driver.sent);
    firmware.control(1, 1, 0);
    firmware.read_status(status);
    tb_note($sformatf("sleep written in ACQ_STATE %0d, %0d cycles after the input resumed",
                      status[11:8], sleep_cycle - driver.resume_cycle));
    figures.push_back($sformatf(
                      "sleep written %0d cycles after the input resumed, ACQ_STATE %0d, input stops %.2f symbol periods later",
                      sleep_cycle - driver.resume_cycle,
                      status[11:8],
                      real'(gap_lines[1] - int'(driver.sent)) / real'(symbol_samples())
                      ));
    do begin
      cycles(256);
      firmware.read_status(status);
    end while (!status[7] && cycle - sleep_cycle < 4 * (longint'(1) << 17));
    expect_that(status[7] && power.all_acknowledge(PWR_RET), $sformatf(
                "STATUS 0x%08h, power requests %p after the sleep", status, tb_if.pwr_req));

    // Wake one symbol before the input resumes
    while (!(driver.in_gap && driver.resume_cycle < cycle + symbol_cycles()) &&
           driver.sent <= gap_lines[1] && driver.running)
      @(posedge clk);
    wake_cycle = cycle;
    tb_note("wake requested");
    firmware.control(1, 0, 0);
    do begin
      cycles(64);
      firmware.read_status(status);
    end while (!status[6] && cycle - wake_cycle < 100_000);
    expect_that(status[6] && power.all_acknowledge(PWR_ON), "not every group on after the wake");
    while (driver.running) @(posedge clk);

    // Counts before the end of the stream raises a dropout of its own
    read_count(EVENT_WARM_FAIL, value);
    expect_that(value == 0, $sformatf("WARM_FAIL count %0d after the wake", value));
    read_count(EVENT_DROPOUT, value);
    expect_that(value == 1, $sformatf("DROPOUT count %0d, the one dropout expected", value));
    cycles(4 * symbol_cycles());

    // Warm start, index through the gap, output against the sent symbols
    first = first_result_after(wake_cycle);
    expect_that(first >= 0, "no symbol after the wake");
    if (first >= 0) begin
      real figure = warm_start_figure(gap_lines[1], scoreboard.results[first]);
      figures.push_back($sformatf(
                        "warm start %.2f symbol periods from input resuming to the first data window (sent symbol %0d)",
                        figure,
                        scoreboard.results[first].tx_index
                        ));
      expect_that(scoreboard.results[first].gap, "first symbol after the wake without GAP");
      expect_that(figure <= 4.0, $sformatf("warm start took %.2f symbol periods, limit 4", figure));
      expect_that(model.index_offset == offset_before, $sformatf(
                  "symbol index offset %0d after the wake, %0d before", model.index_offset, offset_before));
      expect_that(scoreboard.checked - first >= 4, $sformatf(
                  "%0d symbols after the wake", scoreboard.checked - first));
      check_first_after(first, 4, margin, "after the wake");
    end
    expect_that(scoreboard.unmatched == 0, $sformatf(
                "%0d output symbols match no sent symbol", scoreboard.unmatched));
    expect_that(scoreboard.mer_db() >= scoreboard.genie_mer_db() - margin, $sformatf(
                "MER %.2f dB, genie %.2f dB", scoreboard.mer_db(), scoreboard.genie_mer_db()));
    figures.push_back(scoreboard.mer_summary());
    check_offsets(stimulus, "after the wake", 0);
  endtask

  // Input `phase` of a symbol period past the start of a transmitted guard
  task automatic wait_symbol_phase(real phase);
    real period = stimulus.param["fft_size"] + stimulus.param["guard_length"];
    real into;
    int position;
    do begin
      @(posedge clk);
      position = stimulus.symbol_at(real'(stimulus.timeline(driver.sent)) / 2.0);
      into = position < 0 ? -1.0 :
          real'(stimulus.timeline(driver.sent)) / 2.0 - stimulus.symbols[position].boundary;
    end while (driver.running && (position < 0 || into < phase * period ||
               into > phase * period + 4.0));
  endtask

  // Restart commits (the TRK gear threshold toggled) while tracking with output flowing, the
  // k-th of RESTART_WRITES written (k + RESTART_PHASE) / RESTART_WRITES of a symbol period
  // after a guard starts. Each restart drains under the old epoch and the next epoch must
  // lock and output, its first symbol with GAP. Restart k waits for RESTART_OUTPUTS + k *
  // RESTART_STEP output symbols of its epoch, which moves it through the SCO pull-in batches.
  // With RESTART_HELD each restart comes two periods after the epoch tracks instead, while
  // its output is still held for the SCO loop.
  task automatic test_restart_sweep();
    int writes = plusarg_int("RESTART_WRITES", 4);
    real shift = plusarg_real("RESTART_PHASE", 0.5);
    bit held = plusarg_int("RESTART_HELD", 0);
    int outputs = plusarg_int("RESTART_OUTPUTS", 2);
    int step = plusarg_int("RESTART_STEP", 0);
    int restarts_before;
    int restarts;

    firmware.configure(stimulus);
    configure_tracking();
    firmware.commit();
    firmware.enable();
    start_stream();
    read_count(EVENT_RESTART, restarts_before);

    for (int write = 0; write < writes && driver.running; write++) begin
      real phase = (real'(write) + shift) / real'(writes);
      int old_epoch = firmware.epoch;
      int boundary_symbol;
      int gear = int'(firmware.shadow.trk[23:16]);
      longint unsigned from = cycle;

      if (held) begin
        bit reached;
        wait_state(ACQ_TRACK, ACQ_LOCKED, 60 * symbol_cycles(), reached);
        expect_that(reached, $sformatf("no tracking in epoch %0d before restart %0d", old_epoch, write));
        if (!reached) break;
        cycles(2 * symbol_cycles());
      end else begin
        int wanted = outputs + write * step;
        while (results_in_epoch(old_epoch) < wanted && cycle - from < (60 + wanted) * symbol_cycles())
          @(posedge clk);
        expect_that(results_in_epoch(old_epoch) >= wanted, $sformatf(
                    "%0d symbols out in epoch %0d before restart %0d, %0d wanted",
                    results_in_epoch(old_epoch), old_epoch, write, wanted));
        if (results_in_epoch(old_epoch) < wanted) break;
      end
      phase = phase - $floor(phase);
      wait_symbol_phase(phase);
      firmware.set_trk(int'(firmware.shadow.trk[7:0]), int'(firmware.shadow.trk[15:8]),
                       gear == 16 ? 17 : 16);
      commit_marked();
      boundary_symbol = symbol_near(taken_sent);
      model.history_last = boundary_symbol - 1;
      tb_note($sformatf(
              "restart %0d written %.3f of a period into a guard after %0d symbols of epoch %0d, taken at sent symbol %0d",
              write, phase, results_in_epoch(old_epoch), old_epoch, boundary_symbol));

      if (held) continue;
      from = cycle;
      while (results_in_epoch(firmware.epoch) < 2 && driver.running &&
             cycle - from < 60 * symbol_cycles())
        @(posedge clk);
      expect_that(results_in_epoch(firmware.epoch) >= 2, $sformatf(
                  "restart %0d at %.3f of a period: no output in epoch %0d", write, phase, firmware.epoch));
      foreach (scoreboard.results[i])
        if (scoreboard.results[i].epoch == firmware.epoch) begin
          expect_that(scoreboard.results[i].gap, $sformatf(
                      "restart %0d: first symbol of epoch %0d without GAP", write, firmware.epoch));
          break;
        end
      check_drained(boundary_symbol, old_epoch, $sformatf("restart %0d", write));
    end

    if (held) begin
      longint unsigned from = cycle;
      while (results_in_epoch(firmware.epoch) < 2 && driver.running &&
             cycle - from < 60 * symbol_cycles())
        @(posedge clk);
      expect_that(results_in_epoch(firmware.epoch) >= 2, $sformatf(
                  "no output in epoch %0d after the last restart", firmware.epoch));
    end
    read_count(EVENT_RESTART, restarts);
    expect_that(restarts == restarts_before + writes, $sformatf(
                "RESTART count %0d, expected %0d", restarts - restarts_before, writes));
    expect_that(scoreboard.unmatched == 0, $sformatf(
                "%0d output symbols match no sent symbol", scoreboard.unmatched));
    figures.push_back($sformatf("%0d restart commits taken", restarts - restarts_before));
    figures.push_back(scoreboard.mer_summary());
  endtask
