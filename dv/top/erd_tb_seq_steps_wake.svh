  // Delay steps spread over a cold start and several wakes, included in erd_tb_top

  // Sleep in the middle of the window of a sent symbol, and wake one period before the input
  // comes back from the gap that follows
  task automatic steps_sleep_wake(int sleep_symbol, int gap_line, string what);
    int position = stimulus.find(sleep_symbol);
    int half = int'(stimulus.param["fft_size"]) / 2;
    longint unsigned sleep_cycle;
    longint unsigned asleep_cycle;
    longint unsigned wake_cycle;
    logic [31:0] status;

    expect_that(position >= 0, $sformatf("%s: sent symbol %0d not in the case", what, sleep_symbol));
    if (position < 0) return;
    while (driver.sent < line_of(stimulus.symbols[position].useful + real'(half)) && driver.running) cycles(8);
    expect_that(driver.sent < gap_line, $sformatf("%s: the gap came before the sleep", what));
    expect_that(scoreboard.checked > 0, $sformatf("%s: no output before the sleep", what));

    model.history_last = last_captured(driver.sent);
    sleep_cycle = cycle;
    firmware.control(1, 1, 0);
    wait_asleep(sleep_cycle, asleep_cycle);

    while (!(driver.in_gap && driver.resume_line == gap_line && driver.resume_cycle < cycle + symbol_cycles()) &&
           driver.running)
      @(posedge clk);
    wake_cycle = cycle;
    firmware.control(1, 0, 0);
    do begin
      cycles(64);
      firmware.read_status(status);
    end while (!status[6] && cycle - wake_cycle < 100_000);
    expect_that(status[6], $sformatf("%s: PWR_READY not set after the wake", what));
    figures.push_back($sformatf("%s at sent symbol %0d, pilots held up to %0d, asleep %0d cycles after the request",
                                what, sleep_symbol, model.history_last, asleep_cycle - sleep_cycle));
  endtask

  // A cold start, then a sleep and a wake for every burst gap of the case. The channel delay
  // steps at the first symbol of every segment after the first, and STEP_DATA_SYMBOLS gives
  // for each step its output symbol in its stretch, counted from 1 at the first symbol out,
  // or 0 for a step that comes before it.
  task automatic test_steps_wake();
    real margin = plusarg_real("MER_MARGIN", 1.0);
    int cfo_bound = plusarg_int("CFO_STEP_BOUND", 0);
    real sco_limit = plusarg_real("SCO_LIMIT_PPM", 10.0);
    int min_after = plusarg_int("MIN_AFTER", 12);
    real truth = true_ratio_ppm();
    int wanted[$];
    int sleeps[$];
    int gap_lines[$];
    int steps[$];
    int firsts[$];
    int middle_steps[$];
    int value;

    plusarg_list("STEP_DATA_SYMBOLS", wanted);
    plusarg_list("SLEEP_AT_SYMBOLS", sleeps);
    foreach (stimulus.dropout_at[line]) gap_lines.push_back(int'(line));
    for (int i = 1; i < stimulus.segment_first.size(); i++) steps.push_back(stimulus.segment_first[i]);
    if (gap_lines.size() == 0 || sleeps.size() != gap_lines.size() || wanted.size() != steps.size())
      finish_test($sformatf("the case has %0d gaps and %0d steps, and %0d sleeps and %0d step placements are given",
                            gap_lines.size(), steps.size(), sleeps.size(), wanted.size()));
    expect_that(cfo_bound > 0, "no CFO_STEP_BOUND given");

    // Steps taken in the middle of a stretch
    foreach (steps[i]) if (wanted[i] != 0) middle_steps.push_back(steps[i]);
    skip_csi_at_steps(scoreboard, middle_steps);

    firmware.configure(stimulus);
    firmware.commit();
    firmware.enable();
    start_stream();
    fork
      sample_loop_words();
    join_none

    model.keep_offset_at_gap = 1;
    foreach (gap_lines[i]) steps_sleep_wake(sleeps[i], gap_lines[i], $sformatf("sleep %0d", i + 1));

    // The end of the stimulus is itself a dropout, so the counts are read before it is seen
    while (driver.running) @(posedge clk);
    read_count(3, value);
    expect_that(value == 0, $sformatf("DROPOUT count %0d", value));
    read_count(11, value);
    expect_that(value == 0, $sformatf("WARM_FAIL count %0d", value));
    read_count(1, value);
    expect_that(value == 0, $sformatf("LOCK_LOST count %0d", value));
    read_count(4, value);
    expect_that(value == 0, $sformatf("DRIFT count %0d", value));
    cycles(4 * symbol_cycles());
    warm_sampler_stop = 1;
    pollers_stop = 1;

    // First output symbol of the cold start and of every wake
    firsts.push_back(scoreboard.results.size() > 0 ? 0 : -1);
    foreach (gap_lines[i]) begin
      real resume_1x = real'(stimulus.timeline(gap_lines[i])) / 2.0;
      int found = -1;
      foreach (scoreboard.results[r]) begin
        int position = stimulus.find(scoreboard.results[r].tx_index);
        if (found < 0 && position >= 0 && stimulus.symbols[position].boundary > resume_1x) found = r;
      end
      firsts.push_back(found);
    end

    foreach (firsts[k]) begin
      int first = firsts[k];
      int last;
      int first_tx;
      int last_tx;
      int from_tx;
      int judged = 0;
      int poor = 0;
      real worst = 100.0;
      real sco_worst = 0;
      int sco_reads = 0;
      int free_worst = 0;
      int free_at = -1;
      string what = k == 0 ? "cold start" : $sformatf("wake %0d", k);

      expect_that(first >= 0, $sformatf("%s: no symbol out", what));
      if (first < 0) continue;
      last = k + 1 < firsts.size() && firsts[k+1] > 0 ? firsts[k+1] - 1 : scoreboard.results.size() - 1;
      first_tx = scoreboard.results[first].tx_index;
      last_tx = scoreboard.results[last].tx_index;
      from_tx = first > 0 ? scoreboard.results[first-1].tx_index + 1 : 0;
      expect_that(scoreboard.results[first].gap, $sformatf("%s: first symbol (sent %0d) without GAP", what, first_tx));
      figures.push_back($sformatf("%s: output from sent symbol %0d to %0d", what, first_tx, last_tx));

      // Placement and CFO word of every step since the last symbol out of the stretch before
      foreach (steps[i]) begin
        int step = steps[i];
        int placed = step - first_tx + 1;
        int change;
        string updates = "";
        if (step < from_tx || (step > last_tx && k + 1 < firsts.size())) continue;
        expect_that(wanted[i] == 0 ? placed <= 0 : placed == wanted[i], $sformatf(
                    "%s: the step at sent symbol %0d lands on output symbol %0d, the case must place it on %0d",
                    what, step, placed, wanted[i]));
        if (placed <= 0) begin
          figures.push_back($sformatf("%s: step at sent symbol %0d, before the first symbol out", what, step));
          continue;
        end
        for (int s = step - 2; s <= step + 4; s++)
          if (warm_cfo_word.exists(s) && warm_cfo_word.exists(s + 1))
            updates = {updates, $sformatf(" %0d", int'($signed(warm_cfo_word[s+1]) - $signed(warm_cfo_word[s])))};
        expect_that(warm_cfo_word.exists(step) && warm_cfo_word.exists(step + 2), $sformatf(
                    "%s: CFO_EST not read around the step at sent symbol %0d", what, step));
        if (!warm_cfo_word.exists(step) || !warm_cfo_word.exists(step + 2)) continue;
        change = int'($signed(warm_cfo_word[step+2]) - $signed(warm_cfo_word[step]));
        figures.push_back($sformatf(
                          "%s: step at sent symbol %0d, output symbol %0d, CFO loop word moved by %0d (%.4f carriers) over it and the next one, bound %0d, per-symbol updates from 2 before:%s",
                          what, step, placed, change, word_carriers(change), cfo_bound, updates));
        expect_that((change < 0 ? -change : change) <= cfo_bound, $sformatf(
                    "%s: the CFO loop word moved by %0d (%.4f carriers) over the step at sent symbol %0d and the next one, bound %0d",
                    what, change, word_carriers(change), step, cfo_bound));
      end

      // CFO word over every other pair of updates, and SCO word on every read
      for (int s = first_tx; s + 2 <= last_tx; s++) begin
        int pair;
        if (!warm_cfo_word.exists(s) || !warm_cfo_word.exists(s + 2)) continue;
        pair = int'($signed(warm_cfo_word[s+2]) - $signed(warm_cfo_word[s]));
        if ((pair < 0 ? -pair : pair) > (free_worst < 0 ? -free_worst : free_worst)) begin
          free_worst = pair;
          free_at = s;
        end
      end
      for (int s = first_tx; s <= last_tx; s++) begin
        real error;
        if (!warm_sco_word.exists(s)) continue;
        error = magnitude(sco_ppm(warm_sco_word[s]) - truth);
        sco_reads++;
        if (error > sco_worst) sco_worst = error;
      end
      figures.push_back($sformatf(
                        "%s: largest CFO word move over two updates %0d at sent %0d, SCO_EST at most %.2f ppm from the true %.2f ppm over %0d reads",
                        what, free_worst, free_at, sco_worst, truth, sco_reads));
      expect_that((free_worst < 0 ? -free_worst : free_worst) <= cfo_bound, $sformatf(
                  "%s: the CFO loop word moved by %0d over the two updates from sent %0d, bound %0d",
                  what, free_worst, free_at, cfo_bound));
      expect_that(sco_reads > 0 && sco_worst <= sco_limit, $sformatf(
                  "%s: SCO_EST %.2f ppm from the truth over %0d reads, limit %.1f", what, sco_worst, sco_reads, sco_limit));

      // Every symbol whose estimates span no step, each on its own
      for (int r = first; r <= last; r++) begin
        erd_result result = scoreboard.results[r];
        real shortfall = result.mer - result.genie_mer;
        if (scoreboard.csi_skip_sent.exists(result.tx_index)) begin
          tb_note($sformatf("%s: sent symbol %0d spans a step: MER %.2f dB, genie %.2f dB (not judged)",
                            what, result.tx_index, result.mer, result.genie_mer));
          continue;
        end
        judged++;
        if (shortfall < worst) worst = shortfall;
        if (shortfall < -margin) begin
          poor++;
          tb_error($sformatf("%s: sent symbol %0d MER %.2f dB, genie %.2f dB",
                             what, result.tx_index, result.mer, result.genie_mer));
        end
      end
      figures.push_back($sformatf("%s: %0d symbols judged, worst %.2f dB from the genie",
                                  what, judged, judged > 0 ? worst : 0.0));
      expect_that(poor == 0, $sformatf("%s: %0d symbols more than %.1f dB below the genie", what, poor, margin));
    end

    // The symbols after the last step, which the earlier steps must not leave unmarked
    begin
      int after = 0;
      int averaged = 0;
      real lowest = 100.0;
      real sum_signal = 0;
      real sum_error = 0;
      real sum_genie = 0;
      foreach (scoreboard.results[r]) begin
        erd_result result = scoreboard.results[r];
        if (result.tx_index <= steps[$] + 2) continue;
        after++;
        if (result.mer < lowest) lowest = result.mer;
        if (averaged < 16) begin
          sum_signal += result.signal;
          sum_error += result.error;
          sum_genie += result.genie_error;
          averaged++;
        end
      end
      figures.push_back($sformatf(
                        "after the last step: %0d symbols, lowest %.2f dB, %.2f dB against the genie's %.2f dB over the first %0d",
                        after, after > 0 ? lowest : 0.0, sum_error > 0 ? db(sum_signal / sum_error) : 0.0,
                        sum_genie > 0 ? db(sum_signal / sum_genie) : 0.0, averaged));
      expect_that(after >= min_after, $sformatf("%0d symbols out after the last step, %0d needed", after, min_after));
    end

    expect_that(scoreboard.unmatched == 0, $sformatf(
                "%0d output symbols match no transmitted symbol", scoreboard.unmatched));
    figures.push_back(scoreboard.mer_summary());
  endtask
