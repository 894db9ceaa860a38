  // Channel delay steps early in a warm start, included in erd_tb_top

  // Loop words read as the input passes the middle of each sent symbol's window, by sent index
  logic [31:0] warm_cfo_word[int];
  logic [31:0] warm_sco_word[int];
  bit warm_sampler_stop;

  // Input line at which the uncut stream reaches a 1x time
  function automatic int unsigned line_of(real time_1x);
    longint position = longint'(2.0 * time_1x);
    longint removed = 0;
    foreach (stimulus.dropout_at[line])
      if (longint'(line) + removed + longint'(stimulus.dropout_at[line]) <= position)
        removed += longint'(stimulus.dropout_at[line]);
    return 32'(position - removed);
  endfunction

  function automatic int unsigned input_line(bit live);
    return live ? live_line : driver.sent;
  endfunction

  function automatic bit input_running(bit live);
    return live ? feed_running : driver.running;
  endfunction

  // The CFO update of a symbol comes after its window has ended and before the middle of the
  // next window, so the word read at the middle of window s holds every update up to s - 1.
  // With live set the input comes from the tuner feed of a scan, and reads between the park's
  // request and the restore's acknowledge are left out because they belong to the scanned channel.
  task automatic sample_loop_words(bit live = 0);
    int half = int'(stimulus.param["fft_size"]) / 2;
    foreach (stimulus.symbols[s]) begin
      int unsigned line = line_of(stimulus.symbols[s].useful + real'(half));
      logic [31:0] data;
      if (line < input_line(live)) continue;
      while (input_line(live) < line && input_running(live) && !warm_sampler_stop) cycles(8);
      if (!input_running(live) || warm_sampler_stop) break;
      if (live && (retune_requests % 2 == 1 || retune_acks != retune_requests)) continue;
      read_register(REG_CFO_EST, data);
      warm_cfo_word[stimulus.symbols[s].index] = data;
      read_register(REG_SCO_EST, data);
      warm_sco_word[stimulus.symbols[s].index] = data;
    end
  endtask

  // The CSI of the six symbols around each step mixes both channels, as in the model
  function automatic void skip_csi_at_steps(erd_scoreboard board, int steps[$]);
    foreach (steps[i]) for (int sent = steps[i] - 3; sent <= steps[i] + 2; sent++) board.csi_skip_sent[sent] = 1;
  endfunction

  // Colon-separated list of integers from a plusarg, such as +STEP_DATA_SYMBOLS=3:5
  function automatic void plusarg_list(string name, ref int values[$]);
    string text;
    int value = 0;
    bit digits = 0;
    values.delete();
    if (!$value$plusargs({name, "=%s"}, text)) return;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == ":") begin
        if (digits) values.push_back(value);
        value  = 0;
        digits = 0;
      end else begin
        value  = 10 * value + int'(text[i]) - int'("0");
        digits = 1;
      end
    end
    if (digits) values.push_back(value);
  endfunction

  function automatic real word_carriers(int word);
    return real'(word) / (2.0 ** 32) * stimulus.param["fft_size"];
  endfunction

  task automatic wait_asleep(longint unsigned from, output longint unsigned asleep_cycle);
    logic [31:0] status;
    do begin
      cycles(256);
      firmware.read_status(status);
    end while (!status[7] && cycle - from < 4 * (longint'(1) << 17));
    expect_that(status[7], "STATUS.ASLEEP not set after the sleep request");
    asleep_cycle = status[7] ? cycle : 0;
  endtask

  // Gaps in the input, each followed by a warm start in which the channel delay steps at the
  // first symbol of the case's next segment. A gap is a dropout, or with SLEEP_GAP a burst gap
  // that the block sleeps through, and SLEEP_AFTER_STEP puts the block to sleep after the last
  // step, so that the held symbols drain.
  task automatic test_warm_step();
    real margin = plusarg_real("MER_MARGIN", 1.0);
    int cfo_bound = plusarg_int("CFO_STEP_BOUND", 0);
    real sco_limit = plusarg_real("SCO_LIMIT_PPM", 10.0);
    int min_after = plusarg_int("MIN_AFTER", 8);
    int expect_dropouts = plusarg_int("EXPECT_DROPOUTS", 0);
    bit sleep_gap = plusarg_int("SLEEP_GAP", 0) != 0;
    real sleep_lead = plusarg_real("SLEEP_LEAD", 2.5);
    int sleep_after_step = plusarg_int("SLEEP_AFTER_STEP", 0);
    bit expect_pull_in = plusarg_int("EXPECT_PULL_IN", 0) != 0;
    int half = int'(stimulus.param["fft_size"]) / 2;
    real truth = true_ratio_ppm();
    int wanted[$];
    int gap_lines[$];
    int steps[$];
    int firsts[$];
    int value;
    int drained = 0;
    longint unsigned sleep_cycle = 0;
    longint unsigned asleep_cycle = 0;
    logic [31:0] status;
    logic [31:0] data;

    plusarg_list("STEP_DATA_SYMBOLS", wanted);
    foreach (stimulus.dropout_at[line]) gap_lines.push_back(int'(line));
    for (int i = 1; i < stimulus.segment_first.size(); i++) steps.push_back(stimulus.segment_first[i]);
    if (gap_lines.size() == 0 || steps.size() != gap_lines.size() || wanted.size() != steps.size())
      finish_test($sformatf(
                  "the case has %0d gaps and %0d steps, and %0d step placements are given, one each expected",
                  gap_lines.size(),
                  steps.size(),
                  wanted.size()
                  ));
    expect_that(cfo_bound > 0, "no CFO_STEP_BOUND given");

    firmware.configure(stimulus);
    firmware.commit();
    firmware.enable();
    start_stream();
    fork
      sample_loop_words();
    join_none

    // Gaps and the requests around them
    model.keep_offset_at_gap = 1;
    foreach (gap_lines[i]) begin
      if (sleep_gap && i == 0) begin
        longint unsigned wake_cycle;
        while (driver.sent + int'(sleep_lead * symbol_samples()) < gap_lines[i] && driver.running)
          @(posedge clk);
        expect_that(scoreboard.checked > 0, "no output before the sleep");
        model.history_last = last_captured(driver.sent);
        sleep_cycle = cycle;
        firmware.control(1, 1, 0);
        wait_asleep(sleep_cycle, asleep_cycle);
        while (!(driver.in_gap && driver.resume_cycle < cycle + symbol_cycles()) && driver.running)
          @(posedge clk);
        wake_cycle = cycle;
        firmware.control(1, 0, 0);
        do begin
          cycles(64);
          firmware.read_status(status);
        end while (!status[6] && cycle - wake_cycle < 100_000);
        expect_that(status[6], "PWR_READY not set after the wake");
        figures.push_back($sformatf("asleep %0d cycles after the request, woken %.2f symbol periods before the input resumed",
                                    asleep_cycle - sleep_cycle,
                                    real'(driver.resume_cycle - wake_cycle) / real'(symbol_cycles())));
      end else begin
        while (!(driver.in_gap && driver.sent == gap_lines[i]) && driver.running) @(posedge clk);
        expect_that(i > 0 || scoreboard.checked > 0, "no output before the first dropout");
        if (expect_pull_in && i == 0) begin
          read_register(REG_DETECT, data);
          expect_that(!data[DETECT_SCO_BATCH] && !data[DETECT_SCO_STEADY], $sformatf(
                      "DETECT 0x%02h at the dropout, the SCO loop is past its pull-in gear", data[7:0]));
        end
      end

      // The symbols of the warm start before it have all left by now
      scoreboard.csi_skip_first = steps[i] - 3;
      scoreboard.csi_skip_last  = steps[i] + 2;
    end

    // Sleep some symbols after the last step, in the middle of that symbol's window
    if (sleep_after_step > 0) begin
      int position = stimulus.find(steps[$] + sleep_after_step);
      expect_that(position >= 0, $sformatf("sent symbol %0d not in the case", steps[$] + sleep_after_step));
      if (position >= 0) begin
        int unsigned line = line_of(stimulus.symbols[position].useful + real'(half));
        while (driver.sent < line && driver.running) cycles(8);
      end
      model.history_last = last_captured(driver.sent);
      sleep_cycle = cycle;
      firmware.control(1, 1, 0);
      tb_note($sformatf("sleep requested, pilots held up to sent symbol %0d", model.history_last));
      wait_asleep(sleep_cycle, asleep_cycle);
      cycles(symbol_cycles());
      drained = scoreboard.checked - (first_result_after(sleep_cycle) < 0 ? scoreboard.checked :
                                      first_result_after(sleep_cycle));
      figures.push_back($sformatf("sleep %0d symbols after the step, asleep %0d cycles after the request, %0d symbols drained",
                                  sleep_after_step, asleep_cycle - sleep_cycle, drained));
      expect_that(drained >= 3, $sformatf("%0d symbols drained, the 3 held expected", drained));
    end

    // The end of the stimulus is itself a dropout, so the counts are read before it is seen
    while (driver.running) @(posedge clk);
    read_count(3, value);
    expect_that(value == expect_dropouts, $sformatf("DROPOUT count %0d, %0d expected", value, expect_dropouts));
    read_count(11, value);
    expect_that(value == 0, $sformatf("WARM_FAIL count %0d", value));
    read_count(1, value);
    expect_that(value == 0, $sformatf("LOCK_LOST count %0d", value));
    read_count(4, value);
    expect_that(value == 0, $sformatf("DRIFT count %0d", value));
    cycles(4 * symbol_cycles());
    warm_sampler_stop = 1;
    pollers_stop = 1;

    // First data symbol of every warm start
    foreach (gap_lines[i]) begin
      real resume_1x = real'(stimulus.timeline(gap_lines[i])) / 2.0;
      int found = -1;
      foreach (scoreboard.results[r]) begin
        int position = stimulus.find(scoreboard.results[r].tx_index);
        if (found < 0 && position >= 0 && stimulus.symbols[position].boundary > resume_1x) found = r;
      end
      firsts.push_back(found);
    end

    foreach (gap_lines[i]) begin
      int first = firsts[i];
      int last;
      int step = steps[i];
      int placed;
      int judged = 0;
      int after = 0;
      int poor = 0;
      real worst = 100.0;
      real worst_after = 100.0;
      real sum_signal = 0;
      real sum_error = 0;
      real sum_genie = 0;
      int averaged = 0;
      real sco_before = 0;
      real sco_after = 0;
      int sco_reads = 0;
      int change;
      int free_worst = 0;
      int free_at = -1;
      string updates = "";
      string what = $sformatf("warm start %0d", i + 1);

      expect_that(first >= 0, $sformatf("%s: no symbol out after the gap", what));
      if (first < 0) continue;
      last = i + 1 < firsts.size() && firsts[i+1] > 0 ? firsts[i+1] - 1 : scoreboard.results.size() - 1;

      // Start and placement of the step
      expect_that(scoreboard.results[first].gap, $sformatf(
                  "%s: first symbol (sent %0d) without GAP", what, scoreboard.results[first].tx_index));
      placed = step - scoreboard.results[first].tx_index + 1;
      figures.push_back($sformatf(
                        "%s: first data symbol sent %0d, %.2f symbol periods after the input resumed, step at sent symbol %0d, data symbol %0d",
                        what,
                        scoreboard.results[first].tx_index,
                        warm_start_figure(gap_lines[i], scoreboard.results[first]),
                        step,
                        placed
                        ));
      expect_that(placed == wanted[i], $sformatf(
                  "%s: the step lands on data symbol %0d, the case must place it on %0d", what, placed, wanted[i]));

      // CFO loop across the step symbol and the next one, and over every other pair of
      // updates of the warm start
      for (int s = scoreboard.results[first].tx_index; s + 2 <= scoreboard.results[last].tx_index; s++) begin
        int pair;
        if (!warm_cfo_word.exists(s) || !warm_cfo_word.exists(s + 2)) continue;
        pair = int'($signed(warm_cfo_word[s+2]) - $signed(warm_cfo_word[s]));
        if (s == step) change = pair;
        else if ((s + 1 < step || s > step + 1) && (pair < 0 ? -pair : pair) > (free_worst < 0 ? -free_worst : free_worst)) begin
          free_worst = pair;
          free_at = s;
        end
      end
      for (int s = step - 2; s <= step + 4; s++)
        if (warm_cfo_word.exists(s) && warm_cfo_word.exists(s + 1))
          updates = {updates, $sformatf(" %0d", int'($signed(warm_cfo_word[s+1]) - $signed(warm_cfo_word[s])))};
      expect_that(warm_cfo_word.exists(step) && warm_cfo_word.exists(step + 2), $sformatf(
                  "%s: CFO_EST not read around the step", what));
      if (warm_cfo_word.exists(step) && warm_cfo_word.exists(step + 2)) begin
        figures.push_back($sformatf(
                          "%s: CFO loop word moved by %0d (%.4f carriers) across the step symbol and the next one, bound %0d; per-symbol updates from step - 2:%s; largest move over two other symbols %0d at sent %0d",
                          what,
                          change,
                          word_carriers(change),
                          cfo_bound,
                          updates,
                          free_worst,
                          free_at
                          ));
        expect_that((change < 0 ? -change : change) <= cfo_bound, $sformatf(
                    "%s: the CFO loop word moved by %0d (%.4f carriers) across the step symbol and the next one, bound %0d",
                    what,
                    change,
                    word_carriers(change),
                    cfo_bound
                    ));
      end
      expect_that((free_worst < 0 ? -free_worst : free_worst) <= cfo_bound, $sformatf(
                  "%s: the CFO loop word moved by %0d over the two symbols from sent %0d, away from the step, bound %0d",
                  what,
                  free_worst,
                  free_at,
                  cfo_bound
                  ));

      // SCO loop word from the first data symbol of the warm start
      for (int s = scoreboard.results[first].tx_index; s <= scoreboard.results[last].tx_index; s++) begin
        real error;
        if (!warm_sco_word.exists(s)) continue;
        error = magnitude(sco_ppm(warm_sco_word[s]) - truth);
        sco_reads++;
        if (s < step && error > sco_before) sco_before = error;
        if (s >= step && error > sco_after) sco_after = error;
      end
      figures.push_back($sformatf(
                        "%s: SCO_EST at most %.2f ppm from the true %.2f ppm before the step and %.2f ppm from the step on, over %0d reads, limit %.1f",
                        what,
                        sco_before,
                        truth,
                        sco_after,
                        sco_reads,
                        sco_limit
                        ));
      expect_that(sco_reads > 0, $sformatf("%s: no SCO_EST read", what));
      expect_that(sco_before <= sco_limit && sco_after <= sco_limit, $sformatf(
                  "%s: SCO_EST %.2f ppm from the truth before the step and %.2f ppm from it on, limit %.1f",
                  what,
                  sco_before,
                  sco_after,
                  sco_limit
                  ));

      // Every symbol but the six whose estimates span the step, each on its own
      for (int r = first; r <= last; r++) begin
        erd_result result = scoreboard.results[r];
        real shortfall = result.mer - result.genie_mer;
        if (result.tx_index >= step - 3 && result.tx_index <= step + 2) begin
          tb_note($sformatf("%s: sent symbol %0d spans the step: MER %.2f dB, genie %.2f dB (not judged)",
                            what, result.tx_index, result.mer, result.genie_mer));
          continue;
        end
        judged++;
        if (shortfall < worst) worst = shortfall;
        if (result.tx_index > step + 2) begin
          after++;
          if (result.mer < worst_after) worst_after = result.mer;
          if (averaged < 16) begin
            sum_signal += result.signal;
            sum_error += result.error;
            sum_genie += result.genie_error;
            averaged++;
          end
        end
        if (shortfall < -margin) begin
          poor++;
          tb_error($sformatf("%s: sent symbol %0d (data symbol %0d) MER %.2f dB, genie %.2f dB",
                             what,
                             result.tx_index,
                             result.tx_index - scoreboard.results[first].tx_index + 1,
                             result.mer,
                             result.genie_mer));
        end
      end
      figures.push_back($sformatf(
                        "%s: %0d symbols judged, %0d of them after the step, worst %.2f dB from the genie, lowest after the step %.2f dB, %.2f dB against the genie's %.2f dB over the first %0d after it",
                        what,
                        judged,
                        after,
                        judged > 0 ? worst : 0.0,
                        after > 0 ? worst_after : 0.0,
                        sum_error > 0 ? db(sum_signal / sum_error) : 0.0,
                        sum_genie > 0 ? db(sum_signal / sum_genie) : 0.0,
                        averaged
                        ));
      expect_that(after >= min_after, $sformatf(
                  "%s: %0d symbols out after the step, %0d needed", what, after, min_after));
      expect_that(poor == 0, $sformatf(
                  "%s: %0d symbols more than %.1f dB below the genie", what, poor, margin));
    end

    expect_that(scoreboard.unmatched == 0, $sformatf(
                "%0d output symbols match no transmitted symbol", scoreboard.unmatched));
    figures.push_back(scoreboard.mer_summary());
  endtask
