  // Sleep, wake and power handshake sequences, included in erd_tb_top

  // Sleep and wake: drain, power states, warm start and its figure
  task automatic test_sleep();
    bit power_off = plusarg_int("PWR_OFF", 0);
    bit stall_drain = plusarg_int("STALL_DRAIN", 0);
    bit stop_sink = plusarg_int("STOP_SINK", 0);
    int stop_inside = plusarg_int("STOP_INSIDE", 0);
    bit wake_held = plusarg_int("WAKE_HELD", 0);
    bit wake = plusarg_int("WAKE", 1);
    bit sleep_at_gap = plusarg_int("SLEEP_AT_GAP", 0);
    int asleep_limit = plusarg_int("ASLEEP_LIMIT", 0);
    int expect_warm_fail = plusarg_int("EXPECT_WARM_FAIL", 0);
    real warm_limit = plusarg_real("WARM_LIMIT", 4.0);
    real margin = plusarg_real("MER_MARGIN", 1.0);
    pwr_state_e sleep_state = power_off ? PWR_OFF : PWR_RET;
    int gap_line = -1;
    int checked_at_sleep;
    int offset_before;
    int first;
    int value;
    int drops;
    int drained;
    int resume_line;
    int last_window = -1;
    int last_taken = -1;
    int drops_at_sleep;
    int dropouts_at_sleep;
    int beats_at_resume;
    int last_whole = -1;
    int held_index = -1;
    int held_beats = 0;
    bit held_seen = 0;
    bit held_at_asleep = 0;
    longint unsigned sleep_cycle;
    longint unsigned asleep_cycle = 0;
    longint unsigned first_drop_cycle = 0;
    longint unsigned wake_cycle;
    longint unsigned timeout;
    logic [31:0] status;

    monitor.ready_every = plusarg_int("READY_EVERY", 1);
    driver.skew_samples = plusarg_int("GAP_SKEW", 0);
    foreach (stimulus.dropout_at[line]) if (gap_line < 0) gap_line = int'(line);
    firmware.configure(stimulus);
    configure_tracking();
    firmware.commit();
    firmware.enable();
    start_stream();

    // Sleep SLEEP_LEAD symbols (2.5) before the burst ends, or when it ends, or after some output
    if (sleep_at_gap) begin
      expect_that(gap_line >= 0, "SLEEP_AT_GAP needs a case with a burst gap");
      last_whole = last_whole_window(gap_line);
      expect_that(last_whole >= 0, "the burst gap lies too close to a window end to tell the last whole window");
      while (!driver.in_gap && driver.running) @(posedge clk);
      cycles(plusarg_int("SLEEP_DELAY", 0));
    end else if (gap_line >= 0) begin
      while (driver.sent + int'(plusarg_real("SLEEP_LEAD", 2.5) * symbol_samples()) < gap_line)
        @(posedge clk);
    end else begin
      wait_symbols(plusarg_int("SLEEP_AT_SYMBOLS", 4), max_cycles);
    end
    expect_that(scoreboard.checked > 0, "no output before the sleep request");

    // The stalled sink starts right after a whole symbol was taken, so the buffer is empty
    if (stall_drain) begin
      int received = monitor.received.size() + scoreboard.checked;
      while (monitor.received.size() + scoreboard.checked == received) @(posedge clk);
      monitor.stall_from = cycle;
      monitor.stall_to   = cycle + 3 * (longint'(1) << 17) + 2 * symbol_cycles();
    end
    // A request in the middle of a window stops capture at the next boundary, so that window
    // is the last one. The sink stops for good after the symbol before it, which leaves the
    // last window waiting at its header when the output group is due to go down. With
    // STOP_INSIDE it stops inside the symbol before instead, so that the last window finds no
    // room and is dropped while the symbol on the stream is held.
    if (stop_sink) begin
      int fft_size = int'(stimulus.param["fft_size"]);
      int position;
      real time_1x;
      do begin
        @(posedge clk);
        time_1x  = real'(stimulus.timeline(driver.sent)) / 2.0;
        position = stimulus.symbol_at(time_1x);
      end while (position < 0 || time_1x < stimulus.symbols[position].useful + fft_size / 4 ||
                 time_1x > stimulus.symbols[position].useful + 3 * fft_size / 4);
      last_window = stimulus.symbols[position].index;
      monitor.stop_after_index = (last_window - 1 - model.index_offset) & ((1 << SYM_IDX_W) - 1);
      monitor.stop_inside = stop_inside;
      held_index = stop_inside > 0 ? last_window - 1 : last_window;
    end
    read_count(2, drops_at_sleep);
    read_count(3, dropouts_at_sleep);
    checked_at_sleep = scoreboard.checked;
    offset_before = model.index_offset;
    sleep_cycle = cycle;

    // The drained symbols have only the pilots held when capture stops
    model.history_last = !sleep_at_gap ? last_captured(driver.sent) :
        last_whole >= 0 ? last_whole : 32'h7FFF_FFFF;
    tb_note($sformatf("pilots held up to sent symbol %0d", model.history_last));
    firmware.control(1, 1, power_off);
    tb_note("sleep requested");

    // Drain and power down. The burst-end case polls finely because its limit is short.
    timeout = 4 * (longint'(1) << 17) + 8 * symbol_cycles();
    do begin
      cycles(sleep_at_gap ? 16 : 256);
      firmware.read_status(status);
      read_count(2, value);
      if (value > drops_at_sleep && first_drop_cycle == 0) first_drop_cycle = cycle;
      if (status[12]) held_seen = 1;
    end while (!status[7] && cycle - sleep_cycle < timeout);
    expect_that(status[7], "STATUS.ASLEEP not set after the sleep request");
    if (status[7]) asleep_cycle = cycle;
    held_at_asleep = status[12];

    // A sink stopped with a beat waiting keeps the output group on through the sleep. The
    // stalled drain may end its stall before the output group's wait runs out.
    if (stop_sink || (stall_drain && held_at_asleep)) begin
      for (int g = 0; g < PWR_GRP_OUT; g++)
        expect_that(power.acknowledges(g, sleep_state), $sformatf(
                    "asleep with power requests %p, acknowledges %p, groups 0 to 3 expected at %0d",
                    tb_if.pwr_req,
                    tb_if.pwr_ack,
                    sleep_state
                    ));
      expect_that(held_at_asleep && power.acknowledges(PWR_GRP_OUT, PWR_ON), $sformatf(
                  "asleep with OUT_HELD %0d and output group request %0d, acknowledge %0d",
                  held_at_asleep,
                  tb_if.pwr_req[PWR_GRP_OUT],
                  tb_if.pwr_ack[PWR_GRP_OUT]
                  ));
    end else begin
      expect_that(power.all_acknowledge(sleep_state), $sformatf(
                  "asleep with power requests %p, acknowledges %p, expected all %0d",
                  tb_if.pwr_req,
                  tb_if.pwr_ack,
                  sleep_state
                  ));
      expect_that(!held_seen, "OUT_HELD set during a sleep with an active sink");
    end
    cycles(symbol_cycles() + 2 * int'(carriers(mode_e'(int'(stimulus.param["mode"]))
           )) * monitor.ready_every);
    drained = scoreboard.checked - checked_at_sleep;
    read_count(2, drops);
    figures.push_back($sformatf(
                      "asleep %0d cycles after the request, %0d symbols drained, %0d dropped",
                      asleep_cycle - sleep_cycle,
                      drained,
                      drops
                      ));
    if (stop_sink) begin
      int symbol_carriers = int'(carriers(mode_e'(int'(stimulus.param["mode"]))));
      int expected_drops = stop_inside > 0 ? 1 : 0;
      foreach (scoreboard.results[i])
        if (scoreboard.results[i].first_cycle < monitor.stall_from)
          last_taken = scoreboard.results[i].tx_index;
      expect_that(monitor.stall_from > sleep_cycle && last_taken == held_index - 1, $sformatf(
                  "sink stopped after sent symbol %0d, %0d planned", last_taken, held_index - 1));
      if (stop_inside > 0)
        expect_that(monitor.current != null && monitor.current.count == stop_inside, $sformatf(
                    "sink not stopped after carrier %0d of sent symbol %0d", stop_inside, held_index
                    ));

      // Only a symbol whose header never reached the stream may be dropped. With the sink
      // stopped inside a symbol, the last window waits for room and is dropped at the drain
      // timeout.
      expect_that(drops - drops_at_sleep == expected_drops, $sformatf(
                  "%0d symbols dropped after the sink stopped, %0d expected",
                  drops - drops_at_sleep,
                  expected_drops
                  ));
      if (expected_drops > 0)
        expect_that(first_drop_cycle >= monitor.stall_from + (longint'(1) << 17), $sformatf(
                    "first drop %0d cycles after the sink stopped, before the drain timeout",
                    first_drop_cycle - monitor.stall_from
                    ));

      // Once the sink takes again the held symbol leaves whole and nothing after it, and the
      // output group then goes down. With WAKE_HELD the sink takes again only after the wake.
      held_beats = symbol_carriers + 1 - (stop_inside > 0 ? stop_inside + 1 : 0);
      if (!wake_held) begin
        beats_at_resume = monitor.beats;
        monitor.stall_to = cycle;
        cycles(4 * symbol_carriers);
        firmware.read_status(status);
        expect_that(monitor.beats - beats_at_resume == held_beats && !tb_if.m_tvalid, $sformatf(
                    "%0d beats left the output after the sink took again, the %0d of the held symbol expected",
                    monitor.beats - beats_at_resume,
                    held_beats
                    ));
        expect_that(scoreboard.result_of(held_index) >= 0, $sformatf(
                    "held sent symbol %0d never left whole", held_index));
        expect_that(monitor.partial == 0, $sformatf("%0d symbols cut short", monitor.partial));
        expect_that(status[7] && !status[12] && power.all_acknowledge(sleep_state), $sformatf(
                    "STATUS 0x%08h, power requests %p, acknowledges %p after the held symbol left",
                    status,
                    tb_if.pwr_req,
                    tb_if.pwr_ack
                    ));
        figures.push_back($sformatf(
                          "sink stopped after sent symbol %0d%s, %0d dropped, OUT_HELD %0d when asleep, held symbol %0d out whole with %0d beats after the sink took again, output group down",
                          last_taken,
                          stop_inside > 0 ? $sformatf(" and %0d carriers", stop_inside) : "",
                          drops - drops_at_sleep,
                          held_at_asleep,
                          held_index,
                          monitor.beats - beats_at_resume
                          ));
      end else begin
        figures.push_back($sformatf(
                          "sink stopped after sent symbol %0d%s, %0d dropped, OUT_HELD %0d when asleep",
                          last_taken,
                          stop_inside > 0 ? $sformatf(" and %0d carriers", stop_inside) : "",
                          drops - drops_at_sleep,
                          held_at_asleep
                          ));
      end
    end else if (stall_drain) begin
      // The symbol after the last one taken waits at its header, so each drained symbol finds
      // no room and is dropped at its drain timeout. The waiting symbol must leave whole once
      // the stall ends.
      expect_that(drops == 3, $sformatf(
                  "%0d drained symbols dropped by the stalled sink, 3 expected", drops));
      expect_that(first_drop_cycle >= sleep_cycle + (longint'(1) << 17), $sformatf(
                  "first drop %0d cycles after the sleep request, before the drain timeout",
                  first_drop_cycle - sleep_cycle
                  ));
      while (cycle < monitor.stall_to + 4 * int'(carriers(mode_e'(int'(stimulus.param["mode"])))))
        @(posedge clk);
      firmware.read_status(status);
      drained = scoreboard.checked - checked_at_sleep;
      expect_that(monitor.current == null && monitor.partial == 0 && drained == 1, $sformatf(
                  "%0d symbols out after the sleep request, %0d cut short, 1 whole expected",
                  drained,
                  monitor.partial
                  ));
      expect_that(!status[12] && power.all_acknowledge(sleep_state), $sformatf(
                  "STATUS 0x%08h, power requests %p after the stall ended", status, tb_if.pwr_req));
      figures.push_back($sformatf(
                        "OUT_HELD %0d when asleep, the waiting symbol out whole after the stall",
                        held_at_asleep));
    end else if (sleep_at_gap) begin
      // The input stopped before the second boundary. The window cut by the gap is abandoned,
      // every window captured whole before the gap still leaves the block, and the sleep
      // itself raises no DROPOUT.
      int first_drained = first_result_after(sleep_cycle);
      int first_sent = scoreboard.results.size() > 0 ? scoreboard.results[0].tx_index : 0;
      for (int sent = first_sent; sent <= last_whole; sent++)
        expect_that(scoreboard.result_of(sent) >= 0, $sformatf(
                    "sent symbol %0d, captured whole before the gap, never left the block", sent));
      foreach (scoreboard.results[i])
        expect_that(scoreboard.results[i].tx_index <= last_whole, $sformatf(
                    "sent symbol %0d left the block, but the gap cut its window",
                    scoreboard.results[i].tx_index
                    ));
      expect_that(drained >= 3, $sformatf("%0d symbols drained, the 3 held expected", drained));
      check_first_after(first_drained, drained, margin, "drained after the burst end");
      figures.push_back($sformatf(
                        "last whole window before the gap: sent symbol %0d, last output before the wake: sent symbol %0d",
                        last_whole,
                        scoreboard.results.size() > 0 ?
                            scoreboard.results[scoreboard.results.size()-1].tx_index : -1
                        ));
      read_count(3, value);
      expect_that(value == dropouts_at_sleep, $sformatf(
                  "DROPOUT count %0d after the sleep request, %0d before", value, dropouts_at_sleep));
      expect_that(drops == 0 && scoreboard.drop_flags == 0, $sformatf(
                  "%0d symbols dropped by the output buffer", drops));
      expect_that(asleep_limit > 0 && asleep_cycle - sleep_cycle <= asleep_limit, $sformatf(
                  "asleep %0d cycles after the request, limit %0d",
                  asleep_cycle - sleep_cycle,
                  asleep_limit
                  ));
    end else begin
      expect_that(drained >= 3, $sformatf("%0d symbols drained, the 3 held expected", drained));
      expect_that(drops == 0 && scoreboard.drop_flags == 0, $sformatf(
                  "%0d symbols dropped during the drain", drops));
    end
    if (!wake) begin
      driver.stop();
      figures.push_back(scoreboard.mer_summary());
      return;
    end

    // Wake one symbol before the input resumes
    if (gap_line >= 0) begin
      while (!(driver.in_gap && driver.resume_cycle < cycle + symbol_cycles()) &&
             driver.sent <= gap_line && driver.running)
      @(posedge clk);
    end else begin
      cycles(plusarg_int("SLEEP_SYMBOLS", 4) * symbol_cycles());
    end
    wake_cycle = cycle;
    fork
      poll_verify();
    join_none
    firmware.control(1, 0, power_off);
    do begin
      cycles(64);
      firmware.read_status(status);
    end while (!status[6] && cycle - wake_cycle < 100_000);
    expect_that(status[6], "PWR_READY not set after wake");
    expect_that(power.all_acknowledge(PWR_ON), "not every group on after wake");

    // A wake with the output group held: the waiting beat stays through the wake, and once the
    // sink takes again, a symbol period later, the held symbol leaves whole before the new burst
    if (stop_sink && wake_held) begin
      int symbol_carriers = int'(carriers(mode_e'(int'(stimulus.param["mode"]))));
      expect_that(!status[12] && tb_if.m_tvalid && ((monitor.current == null) == (stop_inside == 0)),
                  $sformatf(
                  "STATUS 0x%08h and o_m_axis_tvalid %0d at the wake with the output group held",
                  status,
                  tb_if.m_tvalid
                  ));
      cycles(symbol_cycles());
      beats_at_resume = monitor.beats;
      monitor.stall_to = cycle;
      cycles(4 * symbol_carriers);
      expect_that(monitor.beats - beats_at_resume == held_beats, $sformatf(
                  "%0d beats left the output after the sink took again, the %0d of the held symbol expected",
                  monitor.beats - beats_at_resume,
                  held_beats
                  ));
      expect_that(scoreboard.result_of(held_index) >= 0 && monitor.partial == 0, $sformatf(
                  "held sent symbol %0d not out whole after the wake", held_index));
      figures.push_back($sformatf(
                        "woken with the output group held, held symbol %0d out whole with %0d beats after the sink took again",
                        held_index,
                        monitor.beats - beats_at_resume
                        ));
    end
    resume_line = gap_line >= 0 ? gap_line : int'(driver.sent);
    while (driver.running) @(posedge clk);
    cycles(4 * symbol_cycles());
    pollers_stop = 1;

    // First burst symbol after wake: GAP, warm-start figure, first symbols' MER
    first = first_result_after(wake_cycle);
    // The held symbol leaves after the wake, but it belongs to the burst before
    if (wake_held && first >= 0 && scoreboard.results[first].tx_index == held_index)
      first = first + 1 < scoreboard.results.size() ? first + 1 : -1;
    if (first < 0) begin
      int dropouts;
      int warm_fails;
      int losses;
      read_count(3, dropouts);
      read_count(11, warm_fails);
      read_count(1, losses);
      expect_that(0, $sformatf(
                  "no symbol after wake (DROPOUT %0d, WARM_FAIL %0d, LOCK_LOST %0d)",
                  dropouts,
                  warm_fails,
                  losses
                  ));
      return;
    end
    expect_that(scoreboard.results[first].gap, "first symbol after wake without GAP");
    if (stall_drain || (stop_sink && stop_inside > 0))
      expect_that(scoreboard.results[first].drop,
                  "first symbol after the stalled drain without DROP");
    if (stop_sink && stop_inside == 0)
      expect_that(!scoreboard.results[first].drop,
                  "first symbol after the wake with DROP, but nothing was dropped");
    if (stop_sink)
      foreach (scoreboard.results[i])
        if (scoreboard.results[i].first_cycle > monitor.stall_from)
          expect_that(scoreboard.results[i].tx_index > last_window ||
                      scoreboard.results[i].tx_index == held_index, $sformatf(
                      "sent symbol %0d came out after the sink stopped", scoreboard.results[i].tx_index
                      ));
    read_count(11, value);
    expect_that(value == expect_warm_fail, $sformatf(
                "WARM_FAIL count %0d, expected %0d", value, expect_warm_fail));
    if (expect_warm_fail == 0) begin
      real figure = warm_start_figure(resume_line, scoreboard.results[first]);
      figures.push_back($sformatf(
                        "warm start %.2f symbol periods from input resuming to the first data window (sent symbol %0d)",
                        figure,
                        scoreboard.results[first].tx_index
                        ));
      expect_that(figure <= warm_limit, $sformatf(
                  "warm start took %.2f symbol periods, limit %.1f", figure, warm_limit));
      if (value == 0 && scoreboard.results[first].gap) cover_break(BREAK_WARM_SUCCESS);
      expect_that(model.index_offset == offset_before, $sformatf(
                  "symbol index offset %0d after wake, %0d before: the index did not count through the gap",
                  model.index_offset,
                  offset_before
                  ));
    end else begin
      if (value == expect_warm_fail) cover_break(BREAK_WARM_FAILURE);
      read_count(0, value);
      expect_that(value >= 2, $sformatf("LOCK_ACQUIRED count %0d, a second lock expected", value));
      figures.push_back($sformatf(
                        "%0d entries into warm verify seen, WARM_FAIL raised, cold start locked again",
                        verify_entries
                        ));
    end
    check_first_after(first, 4, margin, "after wake");
    read_count(9, value);
    expect_that(value == 0, $sformatf("PWR_TIMEOUT count %0d", value));
    expect_that(scoreboard.mer_db() >= scoreboard.genie_mer_db() - margin, $sformatf(
                "MER %.2f dB, genie %.2f dB", scoreboard.mer_db(), scoreboard.genie_mer_db()));
    figures.push_back(scoreboard.mer_summary());
  endtask

  // Last transmitted symbol that a sleep or park written at input line `line` still lets the
  // block capture, the one whose guard starts before the request as the block sees it, 22
  // front-end samples late. Its pipeline can put the block a few samples further back, short
  // of a boundary just before that point, and the model then holds one symbol of pilots more
  // than the block.
  function automatic int last_captured(int unsigned line);
    real time_1x = (real'(stimulus.timeline(line)) - 22.0) / 2.0;
    int position = stimulus.symbol_at(time_1x);
    return position < 0 ? 32'h7FFF_FFFF : stimulus.symbols[position].index;
  endfunction

  // Last transmitted symbol whose receiver window lies whole before the input line at which a
  // gap starts, from the stimulus alone. The window starts max(Ng/8, 8) samples before the end
  // of the guard. A window end within Ng/4 of the gap is left undecided (-1), because the
  // receiver's timing may put the window on either side.
  function automatic int last_whole_window(int line);
    real gap_1x = real'(stimulus.timeline(line - 1) + 1) / 2.0;
    int fft_size = int'(stimulus.param["fft_size"]);
    int guard_length = int'(stimulus.param["guard_length"]);
    int advance = guard_length / 8 > 8 ? guard_length / 8 : 8;
    real margin = real'(guard_length) / 4.0;
    int found = -1;
    foreach (stimulus.symbols[s]) begin
      real window_end = stimulus.symbols[s].useful - real'(advance) + real'(fft_size);
      if (window_end > gap_1x - margin && window_end < gap_1x + margin) return -1;
      if (window_end <= gap_1x) found = stimulus.symbols[s].index;
    end
    return found;
  endfunction

  // Power handshake alone: slow acknowledges, timeouts, retention and off
  task automatic test_power();
    longint unsigned start;
    logic [31:0] status;
    int value;
    power.max_delay_ps = plusarg_int("PWR_MAX_DELAY_NS", 2000) * 1000;
    firmware.enable();

    // Sleep with group 2 acknowledging after 6,000 clocks
    foreach (power.changes[g]) power.changes[g] = 0;
    power.make_slow(2, 6000 * 2 * HALF_PERIOD_PS);
    start = cycle;
    firmware.control(1, 1, 0);
    do begin
      cycles(64);
      firmware.read_status(status);
    end while (!status[7] && cycle - start < 40_000);
    expect_that(status[7], "not asleep after a slow acknowledge");
    expect_that(cycle - start >= 6000, $sformatf(
                "ASLEEP %0d cycles after the request, before the slow acknowledge", cycle - start));
    expect_that(power.all_acknowledge(PWR_RET), "asleep without every group in retention");
    read_count(9, value);
    expect_that(value == 1, $sformatf("PWR_TIMEOUT count %0d after one slow sleep", value));
    if (status[7])
      figures.push_back($sformatf("asleep after %0d cycles with one slow group", cycle - start));

    // Wake with group 3 slow
    power.make_slow(3, 5000 * 2 * HALF_PERIOD_PS);
    start = cycle;
    firmware.control(1, 0, 0);
    do begin
      cycles(64);
      firmware.read_status(status);
    end while (!status[6] && cycle - start < 40_000);
    expect_that(status[6] && !status[7], $sformatf("STATUS 0x%08h after a slow wake", status));
    expect_that(power.all_acknowledge(PWR_ON), "awake without every group on");
    read_count(9, value);
    expect_that(value == 2, $sformatf("PWR_TIMEOUT count %0d after a slow wake", value));
    read_register(REG_IRQ_STATUS, status);
    expect_that(status[9], "PWR_TIMEOUT not raised in IRQ_STATUS");

    // Off and on again with random delays
    for (int round = 0; round < 3; round++) begin
      firmware.control(1, 1, 1);
      start = cycle;
      do begin
        cycles(64);
        firmware.read_status(status);
      end while (!status[7] && cycle - start < 40_000);
      expect_that(status[7] && power.all_acknowledge(PWR_OFF), "not asleep with every group off");
      firmware.control(1, 0, 1);
      start = cycle;
      do begin
        cycles(64);
        firmware.read_status(status);
      end while (!status[6] && cycle - start < 40_000);
      expect_that(status[6] && power.all_acknowledge(PWR_ON), "not on again after power-off");
    end
    read_count(9, value);
    expect_that(value == 2, $sformatf("PWR_TIMEOUT count %0d with fast acknowledges", value));
    // Retention, on, then three rounds of off and on
    foreach (power.changes[g])
      expect_that(power.changes[g] == 8, $sformatf(
                  "power group %0d changed its request %0d times, 8 expected", g, power.changes[g]
                  ));
    figures.push_back($sformatf(
                      "%0d request changes per group, %0d order errors, PWR_TIMEOUT %0d",
                      power.changes[0],
                      power.order_errors,
                      value
                      ));
  endtask
