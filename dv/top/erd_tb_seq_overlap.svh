  // Requests that meet a warm verify, a held output or a stopped sink, and restart commits
  // spread over the symbol period, included in erd_tb_top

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

  // Park of a cold start whose output is still held for the SCO pull-in, a scan, and a
  // restore. The restored channel must stay held until a pull-in update of its own releases
  // it. With PARK_AFTER_OUTPUTS the park comes once the output has been released instead, and
  // the restored channel must then leave from its first data window after the verify, within
  // RESTORE_LIMIT symbol periods of the tuner coming back.
  localparam int SCO_PULL_CLAMP = 107_374;

  task automatic test_scan_restore_pull();
    real park_after_lock = plusarg_real("PARK_AFTER_LOCK", 10.0);
    int park_after_outputs = plusarg_int("PARK_AFTER_OUTPUTS", 0);
    int restore_after_lock = plusarg_int("RESTORE_AFTER_LOCK", 2);
    int after_symbols = plusarg_int("AFTER_SYMBOLS", 6);
    real restore_limit = plusarg_real("RESTORE_LIMIT", 0.0);
    real margin = plusarg_real("MER_MARGIN", 1.0);
    bit held = park_after_outputs == 0;
    int mode = int'(stimulus.param["mode"]);
    int period = int'(stimulus.param["fft_size"]) + int'(stimulus.param["guard_length"]);
    int advance = int'(stimulus.param["guard_length"]) / 8 > 8 ? int'(stimulus.param["guard_length"]) / 8 : 8;
    real kp = real'(firmware.shadow.gain[4*mode+2][15:0]) / 65536.0;
    real release_limit = 2.0 ** 25 / real'(period);
    real truth = true_ratio_ppm();
    int park_word;
    int loaded_word;
    int last_word;
    int word_seen[$];
    longint unsigned word_cycle[$];
    int unsigned word_line[$];
    int verify_end_line = -1;
    int floor_index = -1;
    int updates_before_park;
    int small_update = -1;
    int earliest;
    int latest;
    int live_before;
    int unmatched_before;
    int unmatched_records;
    int offset_before;
    int first = -1;
    int value;
    bit verify_seen = 0;
    bit locked;
    longint unsigned lock_cycle;
    longint unsigned restore_cycle;
    longint unsigned first_header;
    longint unsigned start;
    real window_1x;
    logic [31:0] data;
    logic [31:0] detect;
    logic [31:0] status;
    bit error;

    scan_setup(1);
    if (scan_case == null) return;

    // Live channel: LOCK, then the park while held or once released
    start = cycle;
    do begin
      cycles(256);
      firmware.read_status(status);
    end while (!status[0] && cycle - start < 60 * symbol_cycles());
    expect_that(status[0], "live channel never locked");
    if (!status[0]) return;
    lock_cycle = cycle;
    if (held) cycles(int'(park_after_lock * real'(symbol_cycles())));
    else
      while (live_board.checked < park_after_outputs && feed_running &&
             cycle - lock_cycle < 80 * symbol_cycles())
        @(posedge clk);
    read_register(REG_SCO_EST, data);
    park_word = $signed(data);
    read_register(REG_DETECT, detect);
    figures.push_back($sformatf(
                      "PARK %.2f symbol periods after LOCK with %0d live symbols out, SCO_EST %.2f ppm (true %.2f), DETECT 0x%02h",
                      real'(cycle - lock_cycle) / real'(symbol_cycles()),
                      live_board.checked,
                      sco_ppm(data),
                      truth,
                      detect[7:0]
                      ));
    if (held) begin
      expect_that(monitor.headers == 0, $sformatf(
                  "%0d live headers before the park, a held output expected", monitor.headers));
      expect_that(park_word == (truth < 0.0 ? -SCO_PULL_CLAMP : SCO_PULL_CLAMP), $sformatf(
                  "SCO_EST %0d at the park, one clamped pull-in update (%0d) expected",
                  park_word,
                  truth < 0.0 ? -SCO_PULL_CLAMP : SCO_PULL_CLAMP
                  ));
    end else begin
      expect_that(live_board.checked >= park_after_outputs, $sformatf(
                  "%0d live symbols out before the park, %0d wanted", live_board.checked,
                  park_after_outputs));
    end
    expect_that(!detect[DETECT_SCO_BATCH], $sformatf(
                "DETECT 0x%02h at the park, a word that is not batch-driven expected", detect[7:0]));
    updates_before_park = park_word / SCO_PULL_CLAMP;
    if (updates_before_park < 0) updates_before_park = -updates_before_park;
    offset_before = model.index_offset;
    scan_write(SCAN_PARK, error);
    expect_that(!error, "PARK in tracking refused");
    wait_request(1, 8 * symbol_cycles(), "the park");
    if (retune_requests < 1) return;
    // The slot takes the word at the end of the drain, and an update may come before it
    read_register(REG_SCO_EST, data);
    if ($signed(data) != park_word)
      figures.push_back($sformatf("SCO_EST %.2f ppm at the retune request", sco_ppm(data)));
    park_word = $signed(data);
    // The hold covers the park drain as well
    if (held)
      expect_that(live_board.checked == 0 && live_board.unmatched == 0, $sformatf(
                  "%0d live symbols left the block in the park of a held channel",
                  live_board.checked));
    switch_board(scan_board);
    live_before = live_board.checked;

    // Scanned channel locks, and the restore follows
    while (retune_acks < 1) @(posedge clk);
    start = cycle;
    do begin
      cycles(256);
      firmware.read_status(status);
      locked = status[0] && status[11:8] == ACQ_LOCKED;
    end while (!locked && cycle - start < 96 * symbol_cycles());
    expect_that(locked, $sformatf("scanned channel never locked, STATUS 0x%08h", status));
    if (!locked) return;
    cycles(restore_after_lock * symbol_cycles());
    figures.push_back($sformatf(
                      "RESTORE %0d symbol periods after the scanned channel locked, %.1f after the tuner moved, %0d scanned symbols out",
                      restore_after_lock,
                      real'(cycle - ack_cycle) / real'(symbol_cycles()),
                      scan_board.checked
                      ));
    restore_cycle = cycle;
    scan_write(SCAN_RESTORE, error);
    expect_that(!error, "RESTORE of slot 0 refused");
    switch_board(live_board);
    unmatched_before = live_board.unmatched;
    unmatched_records = live_board.unmatched_cycle.size();
    wait_request(2, 4 * symbol_cycles(), "the restore");
    if (retune_requests < 2) return;
    while (retune_acks < 2 && cycle - restore_cycle < RETUNE_TIMEOUT_CLKS) @(posedge clk);
    cycles(16);

    // Loop word and synchronizer state, eight reads a period, until the restored output is out.
    // The live line of each read places it against the windows of the live stream.
    read_register(REG_SCO_EST, data);
    loaded_word = $signed(data);
    last_word = loaded_word;
    expect_that(loaded_word == park_word, $sformatf(
                "SCO_EST %0d after the slot was loaded, %0d at the retune request", loaded_word,
                park_word));
    while (live_board.checked < live_before + after_symbols && feed_running &&
           cycle - ack_cycle < 64 * symbol_cycles()) begin
      read_register(REG_SCO_EST, data);
      if ($signed(data) != last_word) begin
        last_word = $signed(data);
        word_seen.push_back(last_word);
        word_cycle.push_back(cycle);
        word_line.push_back(live_line);
      end
      firmware.read_status(status);
      if (status[11:8] == ACQ_VERIFY) verify_seen = 1;
      else if (verify_seen && verify_end_line < 0) begin
        int position = stimulus.symbol_at(real'(stimulus.timeline(live_line)) / 2.0);
        verify_end_line = int'(live_line);
        // The verify passes at the boundary of the first data window, the one the input is in
        if (position >= 0) begin
          floor_index = stimulus.symbols[position].index;
          model.history_floor = floor_index;
        end
      end
      cycles(symbol_cycles() / 8);
    end
    feed_running = 0;
    cycles(64);

    // Restored output
    foreach (live_board.results[i])
      if (first < 0 && live_board.results[i].first_cycle > restore_cycle) first = i;
    first_header = first >= 0 ? live_board.results[first].first_cycle : '1;
    if (live_board.unmatched_cycle.size() > unmatched_records &&
        live_board.unmatched_cycle[unmatched_records] < first_header)
      first_header = live_board.unmatched_cycle[unmatched_records];
    read_count(EVENT_WARM_FAIL, value);
    expect_that(value == 0, $sformatf("WARM_FAIL count %0d after the restore", value));
    expect_that(verify_end_line >= 0, "no warm verify seen after the restore");
    expect_that(live_board.checked - live_before >= after_symbols, $sformatf(
                "%0d live symbols after the restore, %0d expected",
                live_board.checked - live_before,
                after_symbols
                ));

    // Pull-in updates after the restore. Each moves the word by KP times its batch estimate,
    // clamped, so the estimate is read back from the step. The release is the first update
    // that reads within the limit, or the fourth of the start, counted with or without the
    // update before the park.
    for (int u = 0; u < word_seen.size(); u++) begin
      int step = word_seen[u] - (u == 0 ? loaded_word : word_seen[u-1]);
      real estimate = real'(step) / kp;
      if (small_update < 0 && step < SCO_PULL_CLAMP && step > -SCO_PULL_CLAMP &&
          estimate <= release_limit + 2.0 && estimate >= -release_limit - 2.0)
        small_update = u;
      figures.push_back($sformatf(
                        "update %0d after the restore seen %.2f symbol periods after input resumed: SCO_EST %.2f ppm, batch estimate %.2f ppm",
                        u + 1,
                        (real'(stimulus.timeline(word_line[u])) - real'(stimulus.timeline(resume_line))) /
                            real'(2 * period),
                        sco_ppm(32'(word_seen[u])),
                        estimate / 1073.741824
                        ));
    end
    earliest = 3 - updates_before_park;
    if (earliest < 0) earliest = 0;
    latest = 3;
    if (small_update >= 0 && small_update < earliest) earliest = small_update;
    if (small_update >= 0 && small_update < latest) latest = small_update;
    expect_that(first_header != '1, "no live symbol after the restore");
    if (first_header == '1) return;
    figures.push_back($sformatf(
                      "first restored header %.2f symbol periods after input resumed, %0d pull-in updates seen before it",
                      real'(first_header - switch_cycle) / real'(symbol_cycles()),
                      count_before(word_cycle, first_header)
                      ));
    if (first >= 0) begin
      erd_result result = live_board.results[first];
      window_1x = stimulus.symbols[stimulus.find(result.tx_index)].useful - real'(advance);
      figures.push_back($sformatf(
                        "first matched restored symbol: sent %0d, %0d data windows after the verify, window %.2f symbol periods after input resumed, GAP %0d, MER %.2f dB, genie %.2f dB",
                        result.tx_index,
                        floor_index >= 0 ? result.tx_index - floor_index : -1,
                        warm_start_figure(resume_line, result),
                        result.gap,
                        result.mer,
                        result.genie_mer
                        ));
    end

    // The held channel leaves only under the word of its release
    if (held) begin
      bit released = word_seen.size() > earliest && first_header > word_cycle[earliest];
      // A read lags the update by up to an eighth of a period
      if (released && first >= 0)
        released = window_1x >= real'(stimulus.timeline(word_line[earliest])) / 2.0 - real'(period) / 4.0;
      expect_that(released, $sformatf(
                  "restored output not held: first header %.2f symbol periods after input resumed, after %0d pull-in updates of its own, %0d needed at the least",
                  real'(first_header - switch_cycle) / real'(symbol_cycles()),
                  count_before(word_cycle, first_header),
                  word_seen.size() > earliest ? earliest + 1 : count_before(word_cycle, first_header) + 1
                  ));
      if (word_seen.size() > latest + 1 && first >= 0)
        expect_that(window_1x < real'(stimulus.timeline(word_line[latest+1])) / 2.0, $sformatf(
                    "restored output still held after pull-in update %0d, which releases it at the latest",
                    latest + 1));
    end else if (first >= 0) begin
      erd_result result = live_board.results[first];
      expect_that(restore_limit > 0.0 && warm_start_figure(resume_line, result) <= restore_limit,
                  $sformatf(
                  "first window after the restore %.2f symbol periods after the tuner came back, limit %.2f",
                  warm_start_figure(resume_line, result),
                  restore_limit
                  ));
      expect_that(model.index_offset == offset_before, $sformatf(
                  "index offset %0d after the restore, %0d before: the gap was not counted",
                  model.index_offset,
                  offset_before
                  ));
    end

    // Every restored symbol matched and within the margin of the genie
    expect_that(live_board.unmatched == unmatched_before, $sformatf(
                "%0d symbols after RESTORE match no live symbol, the first at best %.1f dB",
                live_board.unmatched - unmatched_before,
                live_board.unmatched_cycle.size() > unmatched_records ?
                    live_board.unmatched_best_db[unmatched_records] : 0.0
                ));
    expect_that(first >= 0, "no matched live symbol after the restore");
    if (first >= 0) begin
      expect_that(live_board.results[first].gap || first_header < live_board.results[first].first_cycle,
                  "first symbol after the restore without GAP");
      check_first_after(first, live_board.results.size() - first, margin, "after the restore");
    end
    figures.push_back($sformatf("live channel: %s", live_board.mer_summary()));
    read_count(EVENT_RETUNE_TIMEOUT, value);
    expect_that(value == 0, $sformatf("RETUNE_TIMEOUT count %0d", value));
  endtask

  function automatic int count_before(longint unsigned moments[$], longint unsigned limit);
    int count = 0;
    foreach (moments[i]) if (moments[i] < limit) count++;
    return count;
  endfunction

  // A sleep behind a sink that stopped between symbols and let the output buffer fill. The
  // input stops SLEEP_LEAD symbol periods after the CTRL.SLEEP write, while the drain waits for
  // room, and the sink takes again SINK_RESUME periods after the stop. The case's burst gap
  // sets the stop, and the wake comes a period before the input resumes.
  task automatic test_sleep_sink_gap();
    bit power_off = plusarg_int("PWR_OFF", 0);
    real lead = plusarg_real("SLEEP_LEAD", 0.9);
    real resume = plusarg_real("SINK_RESUME", 1.55);
    real warm_limit = plusarg_real("WARM_LIMIT", 4.0);
    real margin = plusarg_real("MER_MARGIN", 1.0);
    pwr_state_e sleep_state = power_off ? PWR_OFF : PWR_RET;
    int symbol_carriers = int'(carriers(mode_e'(int'(stimulus.param["mode"]))));
    int fill = int'(NMAX) / (symbol_carriers + 1);
    int gap_line = -1;
    int write_line;
    int done;
    int held_last;
    int drained = 0;
    int drops_at_write;
    int drops;
    int dropouts;
    int warm_fails;
    int offset_before;
    int first;
    bit header_waiting;
    bit held_seen = 0;
    longint unsigned to_write;
    longint unsigned stop_cycle;
    longint unsigned sleep_cycle;
    longint unsigned asleep_cycle = 0;
    longint unsigned input_stop_cycle;
    longint unsigned wake_cycle;
    logic [31:0] status;

    foreach (stimulus.dropout_at[line]) if (gap_line < 0) gap_line = int'(line);
    if (gap_line < 0) finish_test("the case needs a burst gap");
    write_line = gap_line - int'(lead * real'(symbol_samples()));
    firmware.configure(stimulus);
    configure_tracking();
    firmware.commit();
    firmware.enable();
    start_stream();

    // The sink stops after the symbol that follows the first one to end less than fill + 2
    // periods before the write, so the buffer has filled by the write
    done = monitor.symbols_done;
    do begin
      while (monitor.symbols_done == done && driver.running) @(posedge clk);
      done = monitor.symbols_done;
      to_write = longint'(write_line - int'(driver.sent)) * driver.spacing;
    end while (driver.running && to_write >= longint'(fill + 2) * symbol_cycles());
    expect_that(to_write >= longint'(fill + 1) * symbol_cycles(), $sformatf(
                "first output %.2f symbol periods before the write, too late to fill %0d symbols",
                real'(to_write) / real'(symbol_cycles()),
                fill
                ));
    monitor.stop_after_index = (monitor.last_done_index + 1) & ((1 << SYM_IDX_W) - 1);
    monitor.stop_inside = 0;

    // Sleep once the buffer is full
    while (driver.sent < write_line && driver.running) @(posedge clk);
    stop_cycle = monitor.stall_from;
    header_waiting = tb_if.m_tvalid === 1'b1 && tb_if.m_tuser === 1'b1;
    expect_that(stop_cycle > 0 && stop_cycle < cycle && header_waiting, $sformatf(
                "at the write the sink %s and o_m_axis_tvalid %0d, a full buffer with a header waiting expected",
                stop_cycle > 0 && stop_cycle < cycle ? "has stopped" : "still takes",
                tb_if.m_tvalid
                ));
    read_count(2, drops_at_write);
    read_count(EVENT_DROPOUT, dropouts);
    expect_that(dropouts == 0, $sformatf("DROPOUT count %0d before the sleep", dropouts));
    offset_before = model.index_offset;
    held_last = last_captured(driver.sent);
    model.history_last = held_last;
    sleep_cycle = cycle;
    firmware.control(1, 1, power_off);
    figures.push_back($sformatf(
                      "sink stopped %.2f symbol periods before the sleep with a buffer of %0d symbols, %0d dropped before the write, pilots held up to sent symbol %0d",
                      real'(sleep_cycle - stop_cycle) / real'(symbol_cycles()),
                      fill,
                      drops_at_write,
                      held_last
                      ));

    // Input stop, then the sink takes again
    while (!driver.in_gap && driver.running) @(posedge clk);
    input_stop_cycle = driver.gap_cycle;
    monitor.stall_to = input_stop_cycle + longint'(resume * real'(symbol_cycles()));
    figures.push_back($sformatf(
                      "input stopped %.2f symbol periods after the sleep, sink takes again %.2f periods after the stop, input resumes %.2f periods after the stop",
                      real'(input_stop_cycle - sleep_cycle) / real'(symbol_cycles()),
                      resume,
                      real'(driver.resume_cycle - input_stop_cycle) / real'(symbol_cycles())
                      ));

`ifndef ERD_TB_GATE
    begin
      int boundaries = 0;
      longint unsigned last_boundary = 0;
      foreach (race_boundary_cycles[b])
        if (race_boundary_cycles[b] > sleep_cycle && race_boundary_cycles[b] <= input_stop_cycle) begin
          boundaries++;
          last_boundary = race_boundary_cycles[b];
        end
      figures.push_back($sformatf(
                        "%0d boundaries between the sleep and the input stop, the last %0d clocks before it",
                        boundaries,
                        boundaries > 0 ? input_stop_cycle - last_boundary : 0
                        ));
    end
`endif

    // Asleep before the wake, which comes a period before the input resumes
    wake_cycle = driver.resume_cycle - symbol_cycles();
    do begin
      cycles(256);
      firmware.read_status(status);
      if (status[12]) held_seen = 1;
      if (status[7] && asleep_cycle == 0) asleep_cycle = cycle;
    end while (cycle < wake_cycle && driver.running);
    expect_that(asleep_cycle > 0, $sformatf("not asleep a period before the input resumes, STATUS 0x%08h", status));
    expect_that(status[7] && power.all_acknowledge(sleep_state), $sformatf(
                "asleep with power requests %p, acknowledges %p, every group at %0d expected",
                tb_if.pwr_req,
                tb_if.pwr_ack,
                sleep_state
                ));
    expect_that(!held_seen, "OUT_HELD set, although the sink took again");
    read_count(EVENT_DROPOUT, dropouts);
    read_count(2, drops);
    foreach (scoreboard.results[i])
      if (scoreboard.results[i].first_cycle > sleep_cycle) drained++;
    if (asleep_cycle > 0)
      figures.push_back($sformatf(
                        "asleep %0d clocks after the request, %.2f symbol periods after the input stopped and %.2f before it resumed, %0d symbols out after the request, %0d dropped after the write, DROPOUT %0d",
                        asleep_cycle - sleep_cycle,
                        real'(asleep_cycle - input_stop_cycle) / real'(symbol_cycles()),
                        real'(driver.resume_cycle - asleep_cycle) / real'(symbol_cycles()),
                        drained,
                        drops - drops_at_write,
                        dropouts
                        ));

    // The held symbols wait for room and leave
    for (int sent = held_last - 2; sent <= held_last; sent++)
      expect_that(scoreboard.result_of(sent) >= 0, $sformatf(
                  "held sent symbol %0d never left the block in the drain", sent));

    // Wake
    firmware.control(1, 0, power_off);
    do begin
      cycles(64);
      firmware.read_status(status);
    end while (!status[6] && cycle - wake_cycle < 100_000);
    expect_that(status[6] && power.all_acknowledge(PWR_ON), "not every group on after the wake");

    // Counts before the end of the stream raises a dropout of its own
    while (driver.running) @(posedge clk);
    read_count(EVENT_DROPOUT, dropouts);
    read_count(EVENT_WARM_FAIL, warm_fails);
    cycles(4 * symbol_cycles());
    expect_that(dropouts == 0, $sformatf("DROPOUT count %0d, none expected", dropouts));
    expect_that(warm_fails == 0, $sformatf("WARM_FAIL count %0d after the wake", warm_fails));

    // Warm start, index through the gap, every symbol against the sent ones. A drained symbol
    // can still leave after the wake, so the new burst starts after the held ones.
    first = -1;
    foreach (scoreboard.results[i])
      if (first < 0 && scoreboard.results[i].tx_index > held_last) first = i;
    expect_that(first >= 0, "no symbol after the wake");
    if (first >= 0) begin
      real figure = warm_start_figure(gap_line, scoreboard.results[first]);
      figures.push_back($sformatf(
                        "warm start %.2f symbol periods from input resuming to the first data window (sent symbol %0d), GAP %0d",
                        figure,
                        scoreboard.results[first].tx_index,
                        scoreboard.results[first].gap
                        ));
      expect_that(scoreboard.results[first].gap, "first symbol after the wake without GAP");
      expect_that(figure <= warm_limit, $sformatf(
                  "warm start took %.2f symbol periods, limit %.1f", figure, warm_limit));
      expect_that(model.index_offset == offset_before, $sformatf(
                  "symbol index offset %0d after the wake, %0d before", model.index_offset,
                  offset_before));
      expect_that(scoreboard.results.size() - first >= 4, $sformatf(
                  "%0d symbols after the wake", scoreboard.results.size() - first));
    end
    expect_that(scoreboard.unmatched == 0, $sformatf(
                "%0d output symbols match no sent symbol", scoreboard.unmatched));
    check_first_after(0, scoreboard.results.size(), margin, "output");
    expect_that(scoreboard.mer_db() >= scoreboard.genie_mer_db() - margin, $sformatf(
                "MER %.2f dB, genie %.2f dB", scoreboard.mer_db(), scoreboard.genie_mer_db()));
    figures.push_back(scoreboard.mer_summary());
  endtask
