  // Blind detection and automatic mode sequences, included in erd_tb_top

  // Blind mode and guard detection at a cold start, with wrong MODE fields
  task automatic test_blind();
    int mode = int'(stimulus.param["mode"]);
    int guard = int'(stimulus.param["guard"]);
    int want = plusarg_int("MIN_SYMBOLS", 4);
    real margin = plusarg_real("MER_MARGIN", 1.0);
    logic [31:0] data;
    firmware.configure(stimulus);
    firmware.set_mode(NMAX > 2048 ? (mode + 1) % 3 : mode, (guard + 2) % 4,
                      int'(stimulus.param["bw"]), 1);
    firmware.commit();
    firmware.enable();
    start_stream();
    while (scoreboard.checked < want && driver.running) @(posedge clk);
    if (scoreboard.checked < want) wait_symbols(want, 4 * symbol_cycles());
    driver.stop();
    read_register(REG_STATUS, data);
    figures.push_back($sformatf("STATUS 0x%08h at the end", data));
    read_register(REG_DETECT, data);
    figures.push_back($sformatf(
                      "DETECT 0x%02h (mode %0d guard %0d detected %0d), sent mode %0d guard %0d",
                      data[5:0],
                      data[1:0],
                      data[3:2],
                      data[5],
                      mode,
                      guard
                      ));
    expect_that(data[5] && int'(data[1:0]) == mode && int'(data[3:2]) == guard, $sformatf(
                "DETECT 0x%02h for mode %0d guard %0d", data[5:0], mode, guard));
    expect_that(scoreboard.checked >= want, $sformatf("%0d symbols out", scoreboard.checked));
    if (scoreboard.results.size() > 0) begin
      expect_that(
          scoreboard.results[0].mode == mode && scoreboard.results[0].guard == guard, $sformatf(
          "first header mode %0d guard %0d", scoreboard.results[0].mode, scoreboard.results[0].guard
          ));
      expect_that(scoreboard.mer_db() >= scoreboard.genie_mer_db() - margin, $sformatf(
                  "MER %.2f dB, genie %.2f dB", scoreboard.mer_db(), scoreboard.genie_mer_db()));
    end
    figures.push_back(scoreboard.mer_summary());
  endtask

  // Detected pair, read twice per symbol period, and how often it changed
  int pair_changes;

  task automatic poll_detect();
    int last_pair = -1;
    pair_changes = 0;
    forever begin
      logic [31:0] data;
      cycles(symbol_cycles() / 2);
      if (pollers_stop) break;
      read_register(REG_DETECT, data);
      if (data[5]) begin
        if (last_pair >= 0 && int'(data[3:0]) != last_pair) pair_changes++;
        last_pair = int'(data[3:0]);
      end
    end
  endtask

  // Transmitter mode change in automatic mode: no firmware action
  task automatic test_auto_change();
    real margin = plusarg_real("MER_MARGIN", 1.0);
    int  final_mode;
    int  final_guard;
    int  after = 0;
    int  earlier = 0;
    int  lost;
    int  value;
    logic [31:0] sticky;
    real signal = 0;
    real error = 0;
    real genie = 0;
    firmware.configure(stimulus);
    firmware.set_mode(int'(stimulus.param["mode"]), int'(stimulus.param["guard"]),
                      int'(stimulus.param["bw"]), 1);
    firmware.commit();
    firmware.enable();
    start_stream();
    fork
      poll_detect();
    join_none
    while (driver.running) @(posedge clk);
    cycles(4 * symbol_cycles());
    pollers_stop = 1;
    final_mode  = stimulus.symbols[stimulus.symbols.size()-1].mode;
    final_guard = stimulus.symbols[stimulus.symbols.size()-1].guard;
    foreach (scoreboard.results[i]) begin
      int position = stimulus.find(scoreboard.results[i].tx_index);
      if (position >= 0 && scoreboard.results[i].mode == final_mode &&
          scoreboard.results[i].guard == final_guard &&
          stimulus.symbols[position].boundary * 2.0 >= stimulus.param["switch_sample"]) begin
        after++;
        signal += scoreboard.results[i].signal;
        error += scoreboard.results[i].error;
        genie += scoreboard.results[i].genie_error;
      end else if (position >= 0 &&
                   stimulus.symbols[position].boundary * 2.0 < stimulus.param["switch_sample"]) begin
        earlier++;
      end
    end
    // Either the monitor or the lock test may see the change first, and both
    // re-acquire with detection in automatic mode
    read_count(5, value);
    read_count(1, lost);
    figures.push_back($sformatf(
                      "MODE_CHANGE %0d, LOCK_LOST %0d, %0d gap flags, %0d symbols after the change, MER %.2f dB, genie %.2f dB",
                      value,
                      lost,
                      scoreboard.gap_flags,
                      after,
                      error > 0 ? db(
                          signal / error
                      ) : 0.0,
                      genie > 0 ? db(
                          signal / genie
                      ) : 0.0
                      ));
    expect_that(value + lost >= 1, "neither MODE_CHANGE nor LOCK_LOST counted");

    // MODE_CHANGE once for every acquisition that ended in another pair than the one lost
    read_register(REG_IRQ_STATUS, sticky);
    figures.push_back($sformatf(
                      "MODE_CHANGE %0d, IRQ_STATUS.MODE_CHANGE %0d, %0d changes of the detected pair",
                      value,
                      sticky[5],
                      pair_changes
                      ));
    expect_that(pair_changes >= 1, "DETECT never showed another pair");
    expect_that(value == pair_changes && sticky[5] == (pair_changes > 0), $sformatf(
                "MODE_CHANGE %0d and its status bit %0d for %0d changes of the detected pair",
                value,
                sticky[5],
                pair_changes
                ));
    // One GAP for the first output of each acquisition that delivered symbols
    expect_that(scoreboard.gap_flags >= (earlier > 0 ? 2 : 1), $sformatf(
                "%0d gap flags, %0d symbols out before the change", scoreboard.gap_flags, earlier));
    expect_that(after >= 4, $sformatf("%0d symbols out in the new mode", after));
    expect_that(scoreboard.wrong_mode == 0, $sformatf(
                "%0d symbols output under the wrong mode", scoreboard.wrong_mode));
    if (after > 0)
      expect_that(
          db(signal / error) >= db(signal / genie) - margin, $sformatf(
          "MER %.2f dB in the new mode, genie %.2f dB", db(signal / error), db(signal / genie)));
    figures.push_back(scoreboard.mer_summary());
  endtask
