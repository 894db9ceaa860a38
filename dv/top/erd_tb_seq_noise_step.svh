  // Channel delay step at the cold start after a loss of lock, included in erd_tb_top

  // The signal gives way to noise for a few periods once the SCO word is batch-driven. Lock is
  // lost, and the cold start keeps the word, so it holds no output and its first symbol out is
  // its first data symbol. The channel delay steps at the first symbol of the case's second
  // segment, which must be data symbol STEP_DATA_SYMBOLS of that tracking.
  task automatic test_noise_step();
    real margin = plusarg_real("MER_MARGIN", 1.0);
    int cfo_bound = plusarg_int("CFO_STEP_BOUND", 0);
    real sco_limit = plusarg_real("SCO_LIMIT_PPM", 10.0);
    int wanted = plusarg_int("STEP_DATA_SYMBOLS", 0);
    int min_after = plusarg_int("MIN_AFTER", 16);
    int silence_line = int'(stimulus.param["silence_sample"]);
    int resume_line = int'(stimulus.param["silence_end_sample"]);
    int period = symbol_samples();
    real truth = true_ratio_ppm();
    real resume_1x = real'(resume_line) / 2.0;
    int step;
    int batch_line = -1;
    int unmatched_quiet;
    int lost;
    int lost_at_resume;
    int value;
    int first = -1;
    int last;
    int placed;
    int first_sent;
    erd_result probe = new();
    int early = 0;
    int judged = 0;
    int after = 0;
    int poor = 0;
    int averaged = 0;
    int first_judged = -1;
    int change = 0;
    int free_worst = 0;
    int free_at = -1;
    int missed_out = 0;
    real worst = 100.0;
    real worst_after = 100.0;
    real low_first = 100.0;
    real high_first = -100.0;
    real sum_signal = 0;
    real sum_error = 0;
    real sum_genie = 0;
    real sco_worst = 0;
    real cfo_end;
    int sco_reads = 0;
    string updates = "";
    string batch_figure;
    logic [31:0] detect;
    logic [31:0] sco_at_resume;
    logic [31:0] data;

    expect_that(resume_line > silence_line && silence_line > 0, "the case has no silence after the start");
    expect_that(stimulus.segment_first.size() == 2, $sformatf(
                "the case has %0d segments, two expected", stimulus.segment_first.size()));
    expect_that(wanted > 0 && cfo_bound > 0, "STEP_DATA_SYMBOLS and CFO_STEP_BOUND must be given");
    if (resume_line <= silence_line || silence_line <= 0 || stimulus.segment_first.size() != 2) return;
    step = stimulus.segment_first[1];

    firmware.configure(stimulus);
    configure_acquisition();
    configure_tracking();
    firmware.commit();
    firmware.enable();
    start_stream();
    fork
      sample_loop_words();
    join_none

    // Batch-driven word before the noise
    do begin
      cycles(symbol_cycles() / 4);
      read_register(REG_DETECT, detect);
      if (detect[DETECT_SCO_BATCH] && batch_line < 0) batch_line = int'(driver.sent);
    end while (driver.sent < silence_line && driver.running);
    expect_that(batch_line >= 0, "DETECT.SCO_BATCH still clear when the noise began");
    batch_figure = $sformatf("SCO_BATCH read set at input line %0d, %.1f symbol periods before the noise",
                             batch_line, real'(silence_line - batch_line) / real'(period));
    expect_that(scoreboard.checked >= 4, $sformatf("%0d symbols out before the noise", scoreboard.checked));

    // Noise alone
    scoreboard.signal_absent = 1;
    unmatched_quiet = scoreboard.unmatched;
    while (driver.sent < resume_line && driver.running) @(posedge clk);
    scoreboard.signal_absent = 0;
    unmatched_quiet = scoreboard.unmatched - unmatched_quiet;
    scoreboard.unmatched -= unmatched_quiet;
    read_count(1, lost_at_resume);
    read_register(REG_SCO_EST, sco_at_resume);
    read_register(REG_DETECT, detect);
    expect_that(lost_at_resume >= 1, "no LOCK_LOST in the noise");
    expect_that(detect[DETECT_SCO_BATCH], "DETECT.SCO_BATCH cleared by the loss of lock");

    // The first symbols of the new tracking take pilots from both sides of the step and can
    // stay below the search's 3 dB, even in the genie, so the search goes on until one matches
    model.search_after_miss = 1;
    skip_csi_at_steps(scoreboard, '{step});

    while (driver.running) @(posedge clk);
    read_count(1, lost);
    expect_that(lost == lost_at_resume, $sformatf("LOCK_LOST count %0d after the signal returned, %0d before",
                                                  lost, lost_at_resume));
    read_count(4, value);
    expect_that(value == 0, $sformatf("DRIFT count %0d", value));
    read_register(REG_CFO_EST, data);
    cfo_end = word_carriers(int'($signed(data))) - stimulus.param["cfo_carriers"];
    cycles(4 * symbol_cycles());
    warm_sampler_stop = 1;

    // First data symbol of the new tracking and the place of the step
    foreach (scoreboard.results[r]) begin
      int position = stimulus.find(scoreboard.results[r].tx_index);
      if (first < 0 && position >= 0 && stimulus.symbols[position].boundary > resume_1x) first = r;
    end
    expect_that(!model.searching, "no output symbol after the signal returned matched a sent one");
    foreach (model.missed_index[m]) begin
      int sent = model.missed_index[m] + model.index_offset;
      tb_note($sformatf("output index %0d (sent %0d) matched nothing in the search", model.missed_index[m], sent));
      if (sent < step - 3 || sent > step + 2) missed_out++;
    end
    expect_that(missed_out == 0, $sformatf(
                "%0d symbols matched nothing outside the six whose estimates span the step", missed_out));
    scoreboard.unmatched -= model.missed_index.size();
    expect_that(scoreboard.unmatched == 0, $sformatf(
                "%0d output symbols match no transmitted symbol", scoreboard.unmatched));
    expect_that(first >= 0, "no symbol out after the signal returned");
    if (first < 0 || model.searching) return;
    last = scoreboard.results.size() - 1;
    first_sent = model.missed_index.size() > 0 ? model.missed_index[0] + model.index_offset :
                 scoreboard.results[first].tx_index;
    probe.tx_index = first_sent;
    placed = step - first_sent + 1;
    figures.push_back($sformatf(
                      "LOCK_LOST %0d, first data symbol sent %0d, %.2f symbol periods after the signal returned, %0d symbols matched nothing, step at sent symbol %0d, data symbol %0d",
                      lost, first_sent, warm_start_figure(resume_line, probe), model.missed_index.size(), step, placed));
    expect_that(placed == wanted, $sformatf("the step lands on data symbol %0d, the case must place it on %0d",
                                            placed, wanted));
    expect_that(model.missed_index.size() > 0 || scoreboard.results[first].gap, $sformatf(
                "first symbol (sent %0d) after the signal returned without GAP", first_sent));
    figures.push_back(batch_figure);

    // CFO loop across the step symbol and the next one, and over every other pair of updates
    for (int s = first_sent; s + 2 <= scoreboard.results[last].tx_index; s++) begin
      int pair;
      if (!warm_cfo_word.exists(s) || !warm_cfo_word.exists(s + 2)) continue;
      pair = int'($signed(warm_cfo_word[s+2]) - $signed(warm_cfo_word[s]));
      if (s == step) change = pair;
      else if ((s + 1 < step || s > step + 1) && (pair < 0 ? -pair : pair) > (free_worst < 0 ? -free_worst : free_worst)) begin
        free_worst = pair;
        free_at = s;
      end
    end
    for (int s = step - 2; s <= step + 6; s++)
      if (warm_cfo_word.exists(s) && warm_cfo_word.exists(s + 1))
        updates = {updates, $sformatf(" %0d", int'($signed(warm_cfo_word[s+1]) - $signed(warm_cfo_word[s])))};
    expect_that(warm_cfo_word.exists(step) && warm_cfo_word.exists(step + 2), "CFO_EST not read around the step");
    figures.push_back($sformatf(
                      "CFO loop word moved by %0d (%.4f carriers) across the step symbol and the next one, bound %0d; per-symbol updates from step - 2:%s; largest move over two other symbols %0d at sent %0d; CFO_EST %.4f carriers from the truth at the end",
                      change, word_carriers(change), cfo_bound, updates, free_worst, free_at, cfo_end));
    expect_that((change < 0 ? -change : change) <= cfo_bound, $sformatf(
                "the CFO loop word moved by %0d (%.4f carriers) across the step symbol and the next one, bound %0d",
                change, word_carriers(change), cfo_bound));
    expect_that((free_worst < 0 ? -free_worst : free_worst) <= cfo_bound, $sformatf(
                "the CFO loop word moved by %0d over the two symbols from sent %0d, away from the step, bound %0d",
                free_worst, free_at, cfo_bound));

    // SCO word kept through the cold start
    foreach (warm_sco_word[s]) begin
      real error;
      if (s < first_sent) continue;
      error = magnitude(sco_ppm(warm_sco_word[s]) - truth);
      sco_reads++;
      if (error > sco_worst) sco_worst = error;
    end
    figures.push_back($sformatf(
                      "SCO_EST %.2f ppm from the true %.2f ppm when the signal returned, at most %.2f ppm over %0d reads from the first data symbol, limit %.1f",
                      sco_ppm(sco_at_resume) - truth, truth, sco_worst, sco_reads, sco_limit));
    expect_that(sco_reads > 0 && sco_worst <= sco_limit, $sformatf(
                "SCO_EST %.2f ppm from the truth around the step, limit %.1f", sco_worst, sco_limit));

    // Every symbol but those sent in the four periods before the noise and the six whose
    // estimates span the step, each on its own
    foreach (scoreboard.results[r]) begin
      erd_result result = scoreboard.results[r];
      int position = stimulus.find(result.tx_index);
      real line = position < 0 ? 0.0 : 2.0 * stimulus.symbols[position].boundary;
      real shortfall = result.mer - result.genie_mer;
      if (line >= real'(silence_line - 4 * period) && line < real'(resume_line)) continue;
      if (result.tx_index >= step - 3 && result.tx_index <= step + 2) begin
        tb_note($sformatf("sent symbol %0d spans the step: MER %.2f dB, genie %.2f dB (not judged)",
                          result.tx_index, result.mer, result.genie_mer));
        continue;
      end
      judged++;
      if (r < first) early++;
      if (shortfall < worst) worst = shortfall;
      if (result.tx_index > step + 2) begin
        after++;
        if (first_judged < 0) first_judged = r;
        if (result.mer < worst_after) worst_after = result.mer;
        if (averaged < 16) begin
          if (result.mer < low_first) low_first = result.mer;
          if (result.mer > high_first) high_first = result.mer;
          sum_signal += result.signal;
          sum_error += result.error;
          sum_genie += result.genie_error;
          averaged++;
        end
      end
      if (shortfall < -margin) begin
        poor++;
        tb_error($sformatf("sent symbol %0d MER %.2f dB, genie %.2f dB", result.tx_index, result.mer,
                           result.genie_mer));
      end
    end
    figures.push_back($sformatf(
                      "%0d symbols judged, %0d before the noise and %0d after the step, worst %.2f dB from the genie, first after the step (sent %0d) %.2f dB against %.2f, lowest after the step %.2f dB, the first %0d after it %.2f to %.2f dB, %.2f dB together against the genie's %.2f dB",
                      judged, early, after, judged > 0 ? worst : 0.0,
                      first_judged < 0 ? -1 : scoreboard.results[first_judged].tx_index,
                      first_judged < 0 ? 0.0 : scoreboard.results[first_judged].mer,
                      first_judged < 0 ? 0.0 : scoreboard.results[first_judged].genie_mer,
                      after > 0 ? worst_after : 0.0,
                      averaged, low_first, high_first,
                      sum_error > 0 ? db(sum_signal / sum_error) : 0.0,
                      sum_genie > 0 ? db(sum_signal / sum_genie) : 0.0));
    expect_that(early >= 4, $sformatf("%0d symbols judged before the noise", early));
    expect_that(after >= min_after, $sformatf("%0d symbols out after the step, %0d needed", after, min_after));
    expect_that(poor == 0, $sformatf("%0d symbols more than %.1f dB below the genie", poor, margin));
    figures.push_back(scoreboard.mer_summary());
  endtask
