  // Timing and delay steps and a failed integer search, included in erd_tb_top

  // Event counter watch: the cycle and input line of the first rise of one counter, the
  // highest DELAY_EST before it and the largest SCO_EST, with the estimates logged once per
  // symbol period
  longint unsigned event_seen_cycle;
  int unsigned event_seen_line;
  real delay_est_high;
  real delay_est_last;
  real sco_ppm_peak;

  task automatic watch_event(int event_index);
    int last = 0;
    int polls = 0;
    event_seen_cycle = 0;
    delay_est_high   = -1000.0;
    sco_ppm_peak     = 0.0;
    forever begin
      int value;
      logic [31:0] delay;
      logic [31:0] sco;
      logic [31:0] cfo;
      real sco_ppm;
      cycles(symbol_cycles() / 16);
      if (pollers_stop) break;
      read_count(event_index, value);
      if (value > last && event_seen_cycle == 0) begin
        event_seen_cycle = cycle;
        event_seen_line  = driver.sent;
      end
      last = value;
      read_register(REG_DELAY_EST, delay);
      read_register(REG_SCO_EST, sco);
      delay_est_last = real'($signed(delay[15:0])) / 256.0;
      sco_ppm = real'($signed(sco)) / 1073.741824;
      if (event_seen_cycle == 0 && delay_est_last > delay_est_high)
        delay_est_high = delay_est_last;
      if (sco_ppm > sco_ppm_peak || -sco_ppm > sco_ppm_peak)
        sco_ppm_peak = sco_ppm < 0 ? -sco_ppm : sco_ppm;
      if (polls++ % 16 == 0) begin
        read_register(REG_CFO_EST, cfo);
        tb_note($sformatf(
                "input line %0d: DELAY_EST %.2f samples, SCO_EST %.1f ppm, CFO_EST 0x%08h, event count %0d",
                driver.sent,
                delay_est_last,
                sco_ppm,
                cfo,
                value
                ));
      end
    end
  endtask

  // Aggregate MER of the design and of the model over a range of results
  function automatic string mer_of(int first, int last, output real mer, output real genie_mer);
    real signal_sum = 0;
    real error_sum = 0;
    real genie_sum = 0;
    for (int i = first; i <= last; i++) begin
      signal_sum += scoreboard.results[i].signal;
      error_sum += scoreboard.results[i].error;
      genie_sum += scoreboard.results[i].genie_error;
    end
    mer = error_sum > 0 ? db(signal_sum / error_sum) : 0.0;
    genie_mer = genie_sum > 0 ? db(signal_sum / genie_sum) : 0.0;
    return $sformatf("MER %.2f dB, model %.2f dB over %0d symbols", mer, genie_mer, last - first + 1);
  endfunction

  // Aggregate over the results sent before the step whose estimate uses no pilot after it,
  // or over those sent far enough after it that the model's estimate uses no pilot before it
  function automatic string mer_side(int step_index, bit after_step, output real mer,
                                     output real genie_mer, output int count);
    real signal_sum = 0;
    real error_sum = 0;
    real genie_sum = 0;
    count = 0;
    foreach (scoreboard.results[i]) begin
      int sent = scoreboard.results[i].tx_index;
      if (after_step ? sent < step_index + 3 : sent + 3 >= step_index) continue;
      signal_sum += scoreboard.results[i].signal;
      error_sum += scoreboard.results[i].error;
      genie_sum += scoreboard.results[i].genie_error;
      count++;
    end
    mer = error_sum > 0 ? db(signal_sum / error_sum) : 0.0;
    genie_mer = genie_sum > 0 ? db(signal_sum / genie_sum) : 0.0;
    return $sformatf("MER %.2f dB, model %.2f dB over %0d symbols", mer, genie_mer, count);
  endfunction

  // The channel delay steps by less than the guard while tracking. Slips move the window after
  // it, and the loops must not take the step as a frequency or sampling error.
  task automatic test_delay_step();
    real margin = plusarg_real("MER_MARGIN", 1.0);
    int step_index = stimulus.segment_first[1];
    int drifts;
    int losses;
    int slips;
    int count;
    int poor = 0;
    real mer;
    real genie_mer;
    string summary;

    scoreboard.csi_skip_first = step_index - 3;
    scoreboard.csi_skip_last = step_index + 2;
    firmware.configure(stimulus);
    firmware.commit();
    firmware.enable();
    start_stream();
    fork
      watch_event(4);
    join_none
    while (driver.running) @(posedge clk);
    cycles(4 * symbol_cycles());
    pollers_stop = 1;

    read_count(4, drifts);
    read_count(1, losses);
    read_count(8, slips);
    foreach (scoreboard.results[i])
    if (scoreboard.results[i].tx_index >= step_index + 3 &&
        scoreboard.results[i].mer < scoreboard.results[i].genie_mer - 3.0)
      poor++;
    figures.push_back($sformatf(
                      "SLIP %0d, DELAY_EST up to %.2f samples and %.2f at the end, SCO_EST up to %.1f ppm, DRIFT %0d, LOCK_LOST %0d",
                      slips,
                      delay_est_high,
                      delay_est_last,
                      sco_ppm_peak,
                      drifts,
                      losses
                      ));
    expect_that(losses == 0, $sformatf("LOCK_LOST %0d after a delay step", losses));
    expect_that(slips > 0, "no slip after a delay step");
    expect_that(delay_est_last <= 1.5 && delay_est_last >= -1.5, $sformatf(
                "DELAY_EST %.2f samples at the end, the window did not follow", delay_est_last));

    summary = mer_side(step_index, 0, mer, genie_mer, count);
    figures.push_back({"before the step: ", summary});
    expect_that(count >= 4 && mer >= genie_mer - margin, {"before the step: ", summary});
    summary = mer_side(step_index, 1, mer, genie_mer, count);
    figures.push_back($sformatf("after the step: %s, %0d of them more than 3 dB below the model",
                                summary, poor));
    expect_that(count >= 8 && mer >= genie_mer - margin, {"after the step: ", summary});
    figures.push_back(scoreboard.mer_summary());
  endtask

  // A channel delay step below the hold limit while tracking. The fit reads such a step as
  // drift, so SCO_EST is read once per symbol period and held to the SCO target of the truth
  // across the step and the slips that follow it.
  task automatic test_delay_step_sco();
    real margin = plusarg_real("MER_MARGIN", 1.0);
    real limit = plusarg_real("SCO_LIMIT_PPM", 2.0);
    int settle = plusarg_int("SETTLE_SYMBOLS", 4);
    int step_index = stimulus.segment_first[1];
    int unsigned step_line = stimulus.segment_sample[1];
    real truth = (1.0 / (1.0 + stimulus.param["sco_ppm"] * 1e-6) - 1.0) * 1e6;
    real period = real'(symbol_samples());
    int unsigned read_lines[$];
    real read_errors[$];
    real cfo_errors[$];
    real cfo_worst_before = 0;
    real cfo_worst_after = 0;
    real worst_before = 0;
    real worst_after = 0;
    real worst_at_slip = 0;
    int worst_read = -1;
    int before_reads = 0;
    int after_reads = 0;
    int drifts;
    int losses;
    int slips;
    int count;
    int poor = 0;
    real mer;
    real genie_mer;
    real signal_sum = 0;
    real error_sum = 0;
    real genie_sum = 0;
    real delay_end;
    string summary;
    bit reached;
    logic [31:0] data;

    scoreboard.csi_skip_first = step_index - 3;
    scoreboard.csi_skip_last = step_index + 2;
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
    cycles(settle * symbol_cycles());

    // SCO_EST and CFO_EST once per symbol period
    while (driver.running) begin
      read_register(REG_SCO_EST, data);
      read_lines.push_back(driver.sent);
      read_errors.push_back(real'($signed(data)) / (2.0 ** 30) * 1e6 - truth);
      read_register(REG_CFO_EST, data);
      cfo_errors.push_back(real'($signed(data)) / (2.0 ** 32) * stimulus.param["fft_size"] -
                           stimulus.param["cfo_carriers"]);
      if ($test$plusargs("SCO_TRACE"))
        tb_note($sformatf(
                "input line %0d: SCO_EST %.3f ppm, CFO_EST %.4f carriers from the truth",
                read_lines[$],
                read_errors[$],
                cfo_errors[$]
                ));
      cycles(symbol_cycles());
    end
    cycles(4 * symbol_cycles());
    pollers_stop = 1;
    read_count(4, drifts);
    read_count(1, losses);
    read_count(8, slips);
    read_register(REG_DELAY_EST, data);
    delay_end = real'($signed(data[15:0])) / 256.0;

    // Loop words before and after the step
    foreach (read_errors[i]) begin
      real size = read_errors[i] < 0 ? -read_errors[i] : read_errors[i];
      real cfo_size = cfo_errors[i] < 0 ? -cfo_errors[i] : cfo_errors[i];
      if (read_lines[i] < step_line) begin
        before_reads++;
        if (size > worst_before) worst_before = size;
        if (cfo_size > cfo_worst_before) cfo_worst_before = cfo_size;
      end else begin
        if (cfo_size > cfo_worst_after) cfo_worst_after = cfo_size;
        after_reads++;
        if (size > worst_after) begin
          worst_after = size;
          worst_read  = i;
        end
      end
    end
    figures.push_back($sformatf(
                      "SCO_EST from the true %.2f ppm: at most %.2f ppm over %0d periods before the step, %.2f ppm over %0d after it (%.1f periods after the step)",
                      truth,
                      worst_before,
                      before_reads,
                      worst_after,
                      after_reads,
                      worst_read < 0 ? -1.0 : real'(read_lines[worst_read] - step_line) / period
                      ));
    figures.push_back($sformatf(
                      "CFO_EST from the true %.3f carriers: at most %.4f carriers before the step, %.4f after it (not judged)",
                      stimulus.param["cfo_carriers"],
                      cfo_worst_before,
                      cfo_worst_after
                      ));
    expect_that(before_reads >= 4, $sformatf(
                "%0d SCO_EST reads in tracking before the step, at least 4 needed", before_reads));
    expect_that(worst_before <= limit, $sformatf(
                "SCO_EST %.2f ppm from the truth before the step, limit %.1f", worst_before, limit));
    expect_that(after_reads >= 16, $sformatf(
                "%0d SCO_EST reads after the step, at least 16 needed", after_reads));
    expect_that(worst_after <= limit, $sformatf(
                "SCO_EST %.2f ppm from the truth %.1f symbol periods after a delay step below the hold limit, limit %.1f",
                worst_after,
                worst_read < 0 ? -1.0 : real'(read_lines[worst_read] - step_line) / period,
                limit
                ));

    // Slips that the delay estimate commands after the step
    foreach (slip_lines[n]) begin
      real worst = 0;
      foreach (read_errors[i]) begin
        real size = read_errors[i] < 0 ? -read_errors[i] : read_errors[i];
        if (read_lines[i] >= slip_lines[n] && read_lines[i] < slip_lines[n] + 4 * symbol_samples() &&
            size > worst)
          worst = size;
      end
      if (worst > worst_at_slip) worst_at_slip = worst;
      tb_note($sformatf(
              "slip seen at input line %0d, %.1f periods after the step: SCO_EST up to %.2f ppm from the truth in the next four periods",
              slip_lines[n],
              (real'(slip_lines[n]) - real'(step_line)) / period,
              worst
              ));
    end
    figures.push_back($sformatf(
                      "SLIP %0d, SCO_EST up to %.2f ppm from the truth within four periods of a slip, DELAY_EST %.2f samples at the end, DRIFT %0d, LOCK_LOST %0d",
                      slips,
                      worst_at_slip,
                      delay_end,
                      drifts,
                      losses
                      ));
    expect_that(slips > 0, "no slip after a delay step");
    expect_that(delay_end <= 1.5 && delay_end >= -1.5, $sformatf(
                "DELAY_EST %.2f samples at the end, the window did not follow", delay_end));
    expect_that(drifts == 0, $sformatf("DRIFT %0d after a delay step inside the guard", drifts));
    expect_that(losses == 0, $sformatf("LOCK_LOST %0d after a delay step", losses));

    // Every symbol out carries its own data. The channel estimates of the three symbols before
    // the step and the three from it mix pilots of both channels, as the model's do, so those
    // six are only reported.
    expect_that(scoreboard.unmatched == 0, $sformatf(
                "%0d output symbols match no transmitted symbol", scoreboard.unmatched));
    foreach (scoreboard.results[i]) begin
      erd_result result = scoreboard.results[i];
      if (result.tx_index >= step_index - 3 && result.tx_index <= step_index + 2) begin
        signal_sum += result.signal;
        error_sum += result.error;
        genie_sum += result.genie_error;
        tb_note($sformatf("sent symbol %0d next to the step: MER %.2f dB, model %.2f dB",
                          result.tx_index, result.mer, result.genie_mer));
        continue;
      end
      if (result.mer < result.genie_mer - 3.0) begin
        poor++;
        tb_error($sformatf("sent symbol %0d: MER %.2f dB, model %.2f dB", result.tx_index,
                           result.mer, result.genie_mer));
      end
    end
    expect_that(poor == 0, $sformatf("%0d symbols more than 3 dB below the model", poor));
    summary = mer_side(step_index, 0, mer, genie_mer, count);
    figures.push_back({"before the step: ", summary});
    expect_that(count >= 4 && mer >= genie_mer - margin, {"before the step: ", summary});
    summary = mer_side(step_index, 1, mer, genie_mer, count);
    figures.push_back({"after the step: ", summary});
    expect_that(count >= 8 && mer >= genie_mer - margin, {"after the step: ", summary});
    figures.push_back($sformatf(
                      "the six symbols whose estimates span the step (not judged): MER %.2f dB, model %.2f dB",
                      error_sum > 0 ? db(signal_sum / error_sum) : 0.0,
                      genie_sum > 0 ? db(signal_sum / genie_sum) : 0.0
                      ));
    figures.push_back(scoreboard.mer_summary());
  endtask

  // The transmitter's timing steps later by more than the guard while tracking, at the first
  // symbol of the case's second segment. The symbols between the step and the event see the
  // previous symbol in their window, so only those before and after are judged.
  task automatic test_drift();
    real margin = plusarg_real("MER_MARGIN", 1.0);
    int min_after = plusarg_int("MIN_AFTER", 4);
    int step_index = stimulus.segment_first[1];
    real step_1x = real'(stimulus.segment_sample[1]) / 2.0;
    int period = int'(fft_n(mode_e'(int'(stimulus.param["mode"])))) +
        int'(stimulus.param["guard_length"]);
    int drifts;
    int warm_fails;
    int losses;
    int slips;
    int after_first = -1;
    int before_last = -1;
    real event_1x;
    real mer;
    real genie_mer;
    string summary;
    logic [31:0] sticky;

    scoreboard.csi_skip_first = step_index - 3;
    scoreboard.csi_skip_last = 32'h7FFF_FFFF;
    firmware.configure(stimulus);
    firmware.commit();
    firmware.enable();
    start_stream();
    fork
      poll_verify();
      watch_event(4);
    join_none
    fork
      begin
        int position;
        while (event_seen_cycle == 0 && driver.running) cycles(256);
        position = stimulus.symbol_at(real'(stimulus.timeline(event_seen_line)) / 2.0);
        if (event_seen_cycle > 0 && position >= 0)
          scoreboard.csi_skip_last = stimulus.symbols[position].index;
      end
    join_none
    while (driver.running) @(posedge clk);
    cycles(4 * symbol_cycles());
    pollers_stop = 1;

    // Event, counters and the way back
    read_count(4, drifts);
    read_count(11, warm_fails);
    read_count(1, losses);
    read_count(8, slips);
    read_register(REG_IRQ_STATUS, sticky);
    event_1x = real'(stimulus.timeline(event_seen_line)) / 2.0;
    figures.push_back($sformatf(
                      "DRIFT %0d, seen %.2f symbol periods after the step, DELAY_EST up to %.2f samples before it, SLIP %0d, SCO_EST up to %.1f ppm, warm verifies %0d, WARM_FAIL %0d, LOCK_LOST %0d",
                      drifts,
                      event_seen_cycle > 0 ? (event_1x - step_1x) / real'(period) : -1.0,
                      delay_est_high,
                      slips,
                      sco_ppm_peak,
                      verify_entries,
                      warm_fails,
                      losses
                      ));
    expect_that(drifts == 1, $sformatf("DRIFT counted %0d times for one step", drifts));
    expect_that(sticky[4], "IRQ_STATUS.DRIFT not set");
    expect_that(event_seen_cycle == 0 || event_1x > step_1x, "DRIFT raised before the step");

    // The first symbol out after the event starts the recovered sequence
    foreach (scoreboard.results[i]) begin
      if (event_seen_cycle > 0 && scoreboard.results[i].first_cycle > event_seen_cycle &&
          after_first < 0)
        after_first = i;
      if (scoreboard.results[i].tx_index + 3 < step_index) before_last = i;
    end
    expect_that(after_first >= 0, "no symbol out after DRIFT");
    if (after_first >= 0) begin
      erd_result first = scoreboard.results[after_first];
      erd_tx_symbol tx = stimulus.symbols[stimulus.find(first.tx_index)];
      int guard_samples = int'(guard_len(mode_e'(tx.mode), guard_e'(tx.guard)));
      real lead = guard_samples < 64 ? 8.0 : real'(guard_samples / 8);
      figures.push_back($sformatf(
                        "first symbol after DRIFT sent as %0d, its window %.2f symbol periods after the event",
                        first.tx_index,
                        (tx.useful - lead - event_1x) / real'(period)
                        ));
      expect_that(first.gap, $sformatf("symbol %0d, first after DRIFT, without GAP", first.index));

      // A symbol in flight at the event is flushed, so nothing captured before it follows
      for (int i = after_first; i < scoreboard.results.size(); i++) begin
        erd_tx_symbol later = stimulus.symbols[stimulus.find(scoreboard.results[i].tx_index)];
        expect_that(later.boundary > event_1x - real'(period) / 8.0, $sformatf(
                    "symbol %0d sent at 1x sample %.0f, before the DRIFT at %.0f, is out after it",
                    scoreboard.results[i].index,
                    later.boundary,
                    event_1x
                    ));
      end

      // Good symbols after the recovery
      expect_that(scoreboard.results.size() - after_first >= min_after, $sformatf(
                  "%0d symbols out after DRIFT, %0d needed",
                  scoreboard.results.size() - after_first,
                  min_after
                  ));
      summary = mer_of(after_first, scoreboard.results.size() - 1, mer, genie_mer);
      figures.push_back({"after DRIFT: ", summary});
      expect_that(mer >= genie_mer - margin, {"after DRIFT: ", summary});
      check_first_after(after_first, 4, margin, "after DRIFT");
    end

    // Good symbols before the step, and the ones whose estimate spans it
    expect_that(before_last >= 3, $sformatf(
                "%0d symbols out before the step reached the estimate", before_last + 1));
    if (before_last >= 0) begin
      summary = mer_of(0, before_last, mer, genie_mer);
      figures.push_back({"before the step: ", summary});
      expect_that(mer >= genie_mer - margin, {"before the step: ", summary});
    end
    if (after_first > before_last + 1) begin
      summary = mer_of(before_last + 1, after_first - 1, mer, genie_mer);
      figures.push_back({"between the step and the event (not judged): ", summary});
    end
    figures.push_back(scoreboard.mer_summary());
  endtask

  // Boundaries with valid timing, failed integer searches and cold launches, as the
  // synchronizer sees them
  int int_boundaries;
  int int_fail_boundaries[$];
  longint unsigned int_fail_cycles[$];
  longint unsigned int_fail_offsets[$];
  longint unsigned int_boundary_cycle;
  longint unsigned launch_cycles[$];

`ifndef ERD_TB_GATE
  always @(posedge clk) begin
    if (tb_if.rst_n === 1'b1) begin
      if (dut.u_acq.at_boundary === 1'b1 && dut.u_acq.timing_valid === 1'b1) begin
        int_boundaries++;
        int_boundary_cycle = cycle;
      end
      if (dut.u_acq.o_events.int_fail === 1'b1) begin
        int_fail_boundaries.push_back(int_boundaries);
        int_fail_cycles.push_back(cycle);
        int_fail_offsets.push_back(cycle - int_boundary_cycle);
      end
      if (dut.u_acq.launch === 1'b1) launch_cycles.push_back(cycle);
    end
  end
`endif

  // The retry rule: a failed search is searched again from the next boundary, so failures of
  // one acquisition come exactly three boundaries apart, and the fourth failure in a row
  // launches a cold acquisition in the clock of its event
  function automatic void check_int_retries(int fails);
    string spacing = "";
    int launches_between = 0;
    longint launch_after = -1;
    for (int i = 1; i < fails && i < int_fail_boundaries.size(); i++) begin
      int apart = int_fail_boundaries[i] - int_fail_boundaries[i-1];
      spacing = {spacing, $sformatf(" %0d", apart)};
      expect_that(apart == 3, $sformatf(
                  "INT_FAIL %0d came %0d boundaries after the one before, 3 expected", i + 1, apart));
    end
    expect_that(int_fail_cycles.size() >= fails, $sformatf(
                "%0d INT_FAIL pulses seen at the synchronizer, %0d expected",
                int_fail_cycles.size(),
                fails
                ));
    if (int_fail_cycles.size() < fails) return;
    foreach (launch_cycles[l]) begin
      if (launch_cycles[l] > int_fail_cycles[0] && launch_cycles[l] < int_fail_cycles[fails-1])
        launches_between++;
      if (launch_cycles[l] >= int_fail_cycles[fails-1] && launch_after < 0)
        launch_after = longint'(launch_cycles[l] - int_fail_cycles[fails-1]);
    end
    figures.push_back($sformatf(
                      "INT_FAIL boundaries apart:%s, cold launch %0d clocks after INT_FAIL %0d",
                      spacing,
                      launch_after,
                      fails
                      ));
    begin
      string offsets = "";
      for (int i = 0; i < fails; i++)
        offsets = {offsets, $sformatf(" %0d", int_fail_offsets[i])};
      figures.push_back($sformatf(
                        "INT_FAIL clocks after the boundary before it:%s, symbol period %0d clocks",
                        offsets,
                        symbol_cycles()
                        ));
    end
    expect_that(launches_between == 0, $sformatf(
                "%0d cold launches between the first and INT_FAIL %0d", launches_between, fails));
    if (fails == 4)
      expect_that(launch_after == 0, $sformatf(
                  "cold launch %0d clocks after the fourth INT_FAIL, 0 expected", launch_after));
  endfunction

  // Integer search against a carrier map that the transmitter does not use, then a restart
  // commit of the right map
  task automatic test_int_fail();
    int fails_wanted = plusarg_int("INT_FAILS", 2);
    int fail_periods = plusarg_int("FAIL_PERIODS", 40);
    bit recover = plusarg_int("INT_RECOVER", 1) != 0;
    int min_symbols = plusarg_int("MIN_SYMBOLS", 6);
    real margin = plusarg_real("MER_MARGIN", 1.0);
    int count = int'(stimulus.param["carriers"]);
    int mode = int'(stimulus.param["mode"]);
    int base = mode == 0 ? 0 : mode == 1 ? 64 : 192;
    int entries = mode == 0 ? 45 : mode == 1 ? 89 : 177;
    int fails = 0;
    int locks;
    longint unsigned fail_cycles[$];
    longint unsigned start;
    bit [15:0] states_seen = '0;
    bit lock_seen = 0;
    logic [31:0] status;
    logic [31:0] sticky;
    logic [31:0] data;

    // Evenly spaced list of the mode's length, clear of both band edges
    firmware.configure(stimulus);
    for (int i = 0; i < entries; i++)
      apb.write_ok(REG_MAP + 12'(4 * (base + i)), 32'(19 + (i * (count - 39)) / (entries - 1)));
    firmware.commit();
    firmware.enable();
    start_stream();

    // Failed searches while nothing leaves
    start = cycle;
    while (fails < fails_wanted && cycle - start < longint'(fail_periods) * symbol_cycles()) begin
      int value;
      cycles(symbol_cycles() / 8);
      firmware.read_status(status);
      states_seen[status[11:8]] = 1'b1;
      lock_seen |= status[0];
      read_count(7, value);
      if (value > fails) fail_cycles.push_back(cycle);
      fails = value;
    end
    read_register(REG_IRQ_STATUS, sticky);
    read_count(0, locks);
    begin
      string states = "";
      for (int s = 0; s < 16; s++) if (states_seen[s]) states = {states, $sformatf(" %0d", s)};
      figures.push_back($sformatf(
                        "INT_FAIL %0d in %.1f symbol periods with the wrong map, %s apart, ACQ_STATE seen%s, LOCK_ACQUIRED %0d, %0d symbols out",
                        fails,
                        real'(cycle - start) / real'(symbol_cycles()),
                        fail_cycles.size() > 1 ? $sformatf(
                            "%.2f periods",
                            real'(fail_cycles[1] - fail_cycles[0]) / real'(symbol_cycles())
                        ) : "not twice",
                        states,
                        locks,
                        scoreboard.checked
                        ));
    end
    expect_that(fails >= fails_wanted, $sformatf(
                "INT_FAIL %0d within %0d symbol periods, %0d expected",
                fails,
                fail_periods,
                fails_wanted
                ));
    check_int_retries(fails_wanted);
    expect_that(sticky[7], "IRQ_STATUS.INT_FAIL not set");
    expect_that(!lock_seen && locks == 0, "LOCK set with a carrier map the transmitter does not use");
    expect_that(!states_seen[ACQ_TRACK] && !states_seen[ACQ_LOCKED],
                "tracking reached with a carrier map the transmitter does not use");
    expect_that(scoreboard.checked == 0, $sformatf(
                "%0d symbols out after a failed integer search", scoreboard.checked));

    // The right map, and acquisition to output
    if (!recover) begin
      driver.stop();
      figures.push_back("recovery after the map commit not run (+INT_RECOVER=0)");
      return;
    end
    firmware.load_map(stimulus);
    firmware.commit();
    wait_symbols(min_symbols, longint'(plusarg_int("RECOVER_PERIODS", fail_periods)) * symbol_cycles());
    driver.stop();
    read_register(REG_INT_EST, data);
    figures.push_back($sformatf(
                      "after the map commit: %0d symbols out, INT_EST %0d (sent %.2f carriers), %s",
                      scoreboard.checked,
                      $signed(data[6:0]),
                      stimulus.param["cfo_carriers"],
                      scoreboard.mer_summary()
                      ));
    expect_that(scoreboard.checked >= min_symbols, $sformatf(
                "%0d symbols out after the map commit, %0d expected",
                scoreboard.checked,
                min_symbols
                ));
    expect_that(int'($signed(data[6:0])) == $rtoi($floor(stimulus.param["cfo_carriers"] + 0.5)),
                $sformatf("INT_EST %0d", $signed(data[6:0])));
    if (scoreboard.checked > 0)
      expect_that(scoreboard.mer_db() >= scoreboard.genie_mer_db() - margin, $sformatf(
                  "MER %.2f dB, model %.2f dB", scoreboard.mer_db(), scoreboard.genie_mer_db()));
  endtask
