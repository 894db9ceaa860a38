  // Channel delay steps after noise, at the end of a hold and after a restore, included in erd_tb_top

  // Sent symbols at which the case's segments start, each a step of the channel delay
  function automatic void case_steps(ref int steps[$]);
    steps.delete();
    for (int i = 1; i < stimulus.segment_first.size(); i++) steps.push_back(stimulus.segment_first[i]);
  endfunction

  function automatic bit near_step(int sent, int steps[$], int lead, int trail);
    foreach (steps[i]) if (sent >= steps[i] - lead && sent <= steps[i] + trail) return 1;
    return 0;
  endfunction

  // Loop words and MER over the results first to last of a board, with the steps among them
  task automatic judge_steps(erd_scoreboard board, string what, int first, int last, int steps[$],
                             int min_after);
    real margin = plusarg_real("MER_MARGIN", 1.0);
    int cfo_bound = plusarg_int("CFO_STEP_BOUND", 0);
    real sco_limit = plusarg_real("SCO_LIMIT_PPM", 10.0);
    real truth = true_ratio_ppm();
    int from = board.results[first].tx_index;
    int upto = board.results[last].tx_index;
    int covered[$];
    int free_worst = 0;
    int free_at = -1;
    real sco_worst = 0;
    int sco_reads = 0;
    int judged = 0;
    int later = 0;
    int poor = 0;
    real worst = 100.0;
    real signal_sum = 0;
    real error_sum = 0;
    real genie_sum = 0;

    expect_that(cfo_bound > 0, "no CFO_STEP_BOUND given");
    foreach (steps[i]) if (steps[i] > from && steps[i] + 2 <= upto) covered.push_back(steps[i]);
    expect_that(covered.size() > 0, $sformatf("%s: no step among sent symbols %0d to %0d", what, from, upto));

    // CFO loop across each step symbol and the next one
    foreach (covered[i]) begin
      int step = covered[i];
      int change;
      string updates = "";
      expect_that(warm_cfo_word.exists(step) && warm_cfo_word.exists(step + 2), $sformatf(
                  "%s: CFO_EST not read around the step at sent symbol %0d", what, step));
      if (!warm_cfo_word.exists(step) || !warm_cfo_word.exists(step + 2)) continue;
      change = int'($signed(warm_cfo_word[step+2]) - $signed(warm_cfo_word[step]));
      for (int s = step - 2; s <= step + 4; s++)
        if (warm_cfo_word.exists(s) && warm_cfo_word.exists(s + 1))
          updates = {updates, $sformatf(" %0d", int'($signed(warm_cfo_word[s+1]) - $signed(warm_cfo_word[s])))};
      figures.push_back($sformatf(
                        "%s: CFO loop word moved by %0d (%.4f carriers) across the step at sent symbol %0d and the next symbol, bound %0d; per-symbol updates from step - 2:%s",
                        what, change, word_carriers(change), step, cfo_bound, updates));
      expect_that((change < 0 ? -change : change) <= cfo_bound, $sformatf(
                  "%s: the CFO loop word moved by %0d (%.4f carriers) across the step at sent symbol %0d and the next symbol, bound %0d",
                  what, change, word_carriers(change), step, cfo_bound));
    end

    // Every other pair of updates, and the SCO word throughout
    for (int s = from; s + 2 <= upto; s++) begin
      int pair;
      if (!warm_cfo_word.exists(s) || !warm_cfo_word.exists(s + 2) || near_step(s, steps, 1, 1)) continue;
      pair = int'($signed(warm_cfo_word[s+2]) - $signed(warm_cfo_word[s]));
      if ((pair < 0 ? -pair : pair) > (free_worst < 0 ? -free_worst : free_worst)) begin
        free_worst = pair;
        free_at = s;
      end
    end
    figures.push_back($sformatf("%s: largest CFO move over two symbols away from a step %0d at sent symbol %0d",
                                what, free_worst, free_at));
    expect_that((free_worst < 0 ? -free_worst : free_worst) <= cfo_bound, $sformatf(
                "%s: the CFO loop word moved by %0d over the two symbols from sent symbol %0d, away from a step, bound %0d",
                what, free_worst, free_at, cfo_bound));
    for (int s = from; s <= upto; s++) begin
      real error;
      if (!warm_sco_word.exists(s)) continue;
      error = magnitude(sco_ppm(warm_sco_word[s]) - truth);
      sco_reads++;
      if (error > sco_worst) sco_worst = error;
    end
    figures.push_back($sformatf("%s: SCO_EST at most %.2f ppm from the true %.2f ppm over %0d reads, limit %.1f",
                                what, sco_worst, truth, sco_reads, sco_limit));
    expect_that(sco_reads > 0 && sco_worst <= sco_limit, $sformatf(
                "%s: SCO_EST up to %.2f ppm from the truth over %0d reads, limit %.1f", what, sco_worst, sco_reads, sco_limit));

    // Every symbol but the six around each step, each against the genie
    for (int r = first; r <= last; r++) begin
      erd_result result = board.results[r];
      if (near_step(result.tx_index, steps, 3, 2)) begin
        tb_note($sformatf("%s: sent symbol %0d spans a step: MER %.2f dB, genie %.2f dB (not judged)",
                          what, result.tx_index, result.mer, result.genie_mer));
        continue;
      end
      judged++;
      if (result.mer - result.genie_mer < worst) worst = result.mer - result.genie_mer;
      if (covered.size() > 0 && result.tx_index > covered[$] + 2) begin
        later++;
        if (later <= 16) begin
          signal_sum += result.signal;
          error_sum += result.error;
          genie_sum += result.genie_error;
        end
      end
      if (result.mer < result.genie_mer - margin) begin
        poor++;
        tb_error($sformatf("%s: sent symbol %0d MER %.2f dB, genie %.2f dB", what, result.tx_index,
                           result.mer, result.genie_mer));
      end
    end
    figures.push_back($sformatf(
                      "%s: %0d symbols judged, %0d after the last step, worst %.2f dB from the genie, %.2f dB against the genie's %.2f dB over the first %0d after it",
                      what, judged, later, judged > 0 ? worst : 0.0,
                      error_sum > 0 ? db(signal_sum / error_sum) : 0.0,
                      genie_sum > 0 ? db(signal_sum / genie_sum) : 0.0,
                      later < 16 ? later : 16));
    expect_that(later >= min_after, $sformatf("%s: %0d symbols out after the last step, %0d needed", what, later, min_after));
    expect_that(poor == 0, $sformatf("%s: %0d symbols more than %.1f dB below the genie", what, poor, margin));
  endtask

  task automatic expect_counts_clean();
    int value;
    read_count(1, value);
    expect_that(value == 0, $sformatf("LOCK_LOST count %0d", value));
    read_count(4, value);
    expect_that(value == 0, $sformatf("DRIFT count %0d", value));
    read_count(11, value);
    expect_that(value == 0, $sformatf("WARM_FAIL count %0d", value));
  endtask

  // Noise alone for a stretch that the lock tests ride out, then the dropouts and warm-start
  // steps of test_warm_step. The first dropout must follow within QUIET_PERIODS symbol periods,
  // and up to it the symbols out are estimated from pilots of the noise, so they are not judged
  // and those that match nothing are not counted against the run. The dropout flushes the rest.
  bit quiet_done;

  task automatic watch_silence();
    int silence_line = int'(stimulus.param["silence_sample"]);
    int resume_line = int'(stimulus.param["silence_end_sample"]);
    int quiet_periods = plusarg_int("QUIET_PERIODS", 6);
    int unmatched_before;
    int checked_before;
    int gap_line = -1;
    foreach (stimulus.dropout_at[line]) if (gap_line < 0) gap_line = int'(line);
    expect_that(gap_line > resume_line && gap_line - resume_line <= quiet_periods * symbol_samples(), $sformatf(
                "the first dropout at input line %0d does not follow the noise within %0d symbol periods",
                gap_line, quiet_periods));
    while (!driver.running) @(posedge clk);
    while (driver.sent < silence_line && driver.running) @(posedge clk);
    unmatched_before = scoreboard.unmatched;
    checked_before = scoreboard.checked;
    expect_that(checked_before > 0, "no output before the noise");
    scoreboard.signal_absent = 1;
    scoreboard.unmatched_allowed_until = 64'hFFFF_FFFF_FFFF_FFFF;
    while (!(driver.in_gap && driver.sent == gap_line) && driver.running) @(posedge clk);
    scoreboard.unmatched_allowed_until = 0;
    scoreboard.signal_absent = 0;
    figures.push_back($sformatf(
                      "noise for %.2f symbol periods from input line %0d: %0d symbols out from it to the dropout, %0d of them unmatched",
                      real'(resume_line - silence_line) / real'(symbol_samples()), silence_line,
                      scoreboard.checked - checked_before, scoreboard.unmatched - unmatched_before));
    scoreboard.unmatched = unmatched_before;
    quiet_done = 1;
  endtask

  task automatic test_warm_noise_step();
    expect_that(stimulus.param["silence_sample"] > 0, "the case has no noise stretch");
    configure_acquisition();
    fork
      watch_silence();
    join_none
    test_warm_step();
    expect_that(quiet_done, "the noise stretch was never passed");
  endtask

  // Steps while tracking. The case places its last step on data symbol HOLD_END_SYMBOL after
  // the four-symbol hold of the step before it. Without a dropout every symbol from
  // JUDGE_BEFORE symbols ahead of the first step is judged. With dropouts the warm start after
  // the last one is judged from its first data symbol, and the step before the last must land
  // on its data symbol STEP_DATA_SYMBOL.
  task automatic test_hold_step();
    int judge_before = plusarg_int("JUDGE_BEFORE", 8);
    int hold_end_symbol = plusarg_int("HOLD_END_SYMBOL", 1);
    int wanted = plusarg_int("STEP_DATA_SYMBOL", 3);
    int min_after = plusarg_int("MIN_AFTER", 8);
    int steps[$];
    int gap_lines[$];
    int first = -1;
    int value;

    case_steps(steps);
    if (steps.size() < 2) finish_test("the case needs at least two steps");
    expect_that(steps[$] - steps[$-1] == 3 + hold_end_symbol, $sformatf(
                "the last step comes %0d symbols after the one before, %0d wanted",
                steps[$] - steps[$-1], 3 + hold_end_symbol));
    foreach (stimulus.dropout_at[line]) gap_lines.push_back(int'(line));
    model.keep_offset_at_gap = 1;
    skip_csi_at_steps(scoreboard, steps);
    firmware.configure(stimulus);
    configure_tracking();
    firmware.commit();
    firmware.enable();
    start_stream();
    fork
      sample_loop_words();
    join_none

    // The end of the stimulus is itself a dropout, so the counts are read before it is seen
    while (driver.running) @(posedge clk);
    read_count(3, value);
    expect_that(value == gap_lines.size(), $sformatf("DROPOUT count %0d, %0d expected", value, gap_lines.size()));
    expect_counts_clean();
    cycles(4 * symbol_cycles());
    warm_sampler_stop = 1;
    pollers_stop = 1;

    if (gap_lines.size() == 0) begin
      foreach (scoreboard.results[r])
        if (first < 0 && scoreboard.results[r].tx_index >= steps[0] - judge_before) first = r;
      expect_that(first >= 0 && scoreboard.results[first].tx_index == steps[0] - judge_before, $sformatf(
                  "output starts at sent symbol %0d, the judged stretch at %0d",
                  first < 0 ? -1 : scoreboard.results[first].tx_index, steps[0] - judge_before));
    end else begin
      real resume_1x = real'(stimulus.timeline(gap_lines[$])) / 2.0;
      foreach (scoreboard.results[r]) begin
        int position = stimulus.find(scoreboard.results[r].tx_index);
        if (first < 0 && position >= 0 && stimulus.symbols[position].boundary > resume_1x) first = r;
      end
      expect_that(first >= 0, "no symbol out after the last dropout");
      if (first >= 0) begin
        int placed = steps[$-1] - scoreboard.results[first].tx_index + 1;
        expect_that(scoreboard.results[first].gap, "first symbol of the warm start without GAP");
        figures.push_back($sformatf(
                          "warm start: first data symbol sent %0d, %.2f symbol periods after the input resumed, steps at data symbols %0d and %0d",
                          scoreboard.results[first].tx_index,
                          warm_start_figure(gap_lines[$], scoreboard.results[first]), placed, placed + 3 + hold_end_symbol));
        expect_that(placed == wanted, $sformatf(
                    "the step before the last lands on data symbol %0d of the warm start, the case must place it on %0d",
                    placed, wanted));
      end
    end
    if (first >= 0)
      judge_steps(scoreboard, gap_lines.size() > 0 ? "warm start" : "tracking", first, scoreboard.results.size() - 1,
                  steps, min_after);
    expect_that(scoreboard.unmatched == 0, $sformatf(
                "%0d output symbols match no transmitted symbol", scoreboard.unmatched));
    figures.push_back(scoreboard.mer_summary());
  endtask

  // Steps on the live channel, a park in the window of sent symbol PARK_AT, a restore as soon
  // as the park's handshake has ended, and the case's last step on data symbol
  // STEP_DATA_SYMBOL after the restore
  task automatic test_restore_step();
    int park_at = plusarg_int("PARK_AT", 0);
    int wanted = plusarg_int("STEP_DATA_SYMBOL", 3);
    int judge_before = plusarg_int("JUDGE_BEFORE", 8);
    int min_after = plusarg_int("MIN_AFTER", 8);
    int steps[$];
    int early[$];
    int position;
    int first = -1;
    int last_before = -1;
    int placed;
    int value;
    longint unsigned park_cycle;
    longint unsigned restore_cycle;
    logic [31:0] data;
    bit error;

    case_steps(steps);
    if (steps.size() < 2) finish_test("the case needs a step before the park and one after the restore");
    for (int i = 0; i + 1 < steps.size(); i++) early.push_back(steps[i]);
    expect_that(park_at > early[$], $sformatf("PARK_AT %0d not after the step at sent symbol %0d", park_at, early[$]));
    // The restore keeps the index offset, and its first symbols span the step
    model.keep_offset_at_gap = 1;
    skip_csi_at_steps(scoreboard, steps);
    scan_setup(1);
    if (scan_case == null) finish_test("no SCAN_CASE given");
    fork
      sample_loop_words(1);
    join_none
    scan_wait_tracking(6);

    // Park, retune, and back
    wait_window_middle(park_at - 1, position);
    expect_that(stimulus.symbols[position].index == park_at, $sformatf(
                "park written in the window of sent symbol %0d, %0d wanted", stimulus.symbols[position].index, park_at));
    park_cycle = cycle;
    scan_write(SCAN_PARK, error);
    expect_that(!error, "PARK in tracking refused");
    wait_request(1, 8 * symbol_cycles(), "the park");
    if (retune_requests < 1) finish_test("no retune request after the park");
    switch_board(scan_board);
    while (retune_acks < 1) @(posedge clk);
    do begin
      cycles(256);
      apb.read_ok(REG_SCAN, data);
    end while (data[0] && cycle - ack_cycle < 4 * symbol_cycles());
    expect_that(!data[0], $sformatf("SCAN reads 0x%02h, the park handshake still busy", data[4:0]));
    restore_cycle = cycle;
    scan_write(SCAN_RESTORE, error);
    expect_that(!error, "RESTORE of slot 0 refused");
    switch_board(live_board);
    wait_request(2, 4 * symbol_cycles(), "the restore");
    while (feed_running) @(posedge clk);
    cycles(4 * symbol_cycles());
    warm_sampler_stop = 1;
    pollers_stop = 1;
    figures.push_back($sformatf("park %0d cycles before the restore, %0d symbols of the scanned channel out",
                                restore_cycle - park_cycle, scan_board.checked));
    expect_counts_clean();
    read_count(10, value);
    expect_that(value == 0, $sformatf("RETUNE_TIMEOUT count %0d", value));
    expect_that(retune_acks == 2, $sformatf("%0d retune acknowledges, 2 expected", retune_acks));

    // The stretch before the park and the one after the restore
    foreach (live_board.results[r]) begin
      if (first < 0 && live_board.results[r].first_cycle > restore_cycle) first = r;
      if (live_board.results[r].first_cycle < restore_cycle) last_before = r;
    end
    begin
      int from = -1;
      foreach (live_board.results[r])
        if (from < 0 && live_board.results[r].tx_index >= early[0] - judge_before) from = r;
      expect_that(from >= 0 && from <= last_before && live_board.results[from].tx_index == early[0] - judge_before,
                  $sformatf("live output before the park starts at sent symbol %0d, the judged stretch at %0d",
                            from < 0 ? -1 : live_board.results[from].tx_index, early[0] - judge_before));
      if (from >= 0 && from <= last_before)
        judge_steps(live_board, "before the park", from, last_before, early, 0);
    end
    expect_that(first >= 0, "no live symbol after the restore");
    if (first >= 0) begin
      expect_that(live_board.results[first].gap, "first symbol after the restore without GAP");
      placed = steps[$] - live_board.results[first].tx_index + 1;
      figures.push_back($sformatf(
                        "first data symbol after the restore: sent %0d, %.2f symbol periods after the input resumed, step at sent symbol %0d, data symbol %0d",
                        live_board.results[first].tx_index, warm_start_figure(resume_line, live_board.results[first]),
                        steps[$], placed));
      expect_that(placed == wanted, $sformatf(
                  "the step lands on data symbol %0d after the restore, the case must place it on %0d", placed, wanted));
      judge_steps(live_board, "after the restore", first, live_board.results.size() - 1, steps, min_after);
    end
    expect_that(live_board.unmatched == 0, $sformatf(
                "%0d live symbols match no transmitted symbol", live_board.unmatched));
    figures.push_back($sformatf("live channel: %s", live_board.mer_summary()));
  endtask
