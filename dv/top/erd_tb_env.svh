  // Test helpers shared by every sequence, included in erd_tb_top

  function automatic int plusarg_int(string name, int default_value);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  function automatic real plusarg_real(string name, real default_value);
    real value;
    if ($value$plusargs({name, "=%f"}, value)) return value;
    return default_value;
  endfunction

  function automatic void expect_that(bit condition, string what);
    if (!condition) begin
      failures.push_back(what);
      tb_error(what);
    end
  endfunction

  function automatic void finish_test(string reason);
    if (finished) return;
    finished = 1;
    foreach (figures[i]) $display("FIGURE %s", figures[i]);
    if (error_count == 0 && failures.size() == 0 && reason == "")
      $display("RESULT PASS %s", figures.size() > 0 ? figures[0] : test_name);
    else if (reason != "") $display("RESULT FAIL %s", reason);
    else if (failures.size() > 0) $display("RESULT FAIL %s", failures[0]);
    else $display("RESULT FAIL %0d checker errors", error_count);
    $finish;
  endfunction

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset(int unsigned length);
    tb_if.rst_n <= 1'b0;
    cycles(length);
    tb_if.rst_n <= 1'b1;
  endtask

  // Drains the monitor into the scoreboard
  task automatic score_forever();
    forever begin
      @(posedge clk);
      while (monitor.received.size() > 0) scoreboard.check(monitor.received.pop_front());
    end
  endtask

  // Power model loops. They live here rather than in the class because a wait on the interface
  // instance is a static trigger, while one on a virtual interface is polled on every scheduler
  // pass. Each loop sleeps while nothing can happen and then acts on the next clock edge, exactly
  // where the per-clock loop acted.
  task automatic power_follow(int group);
    forever begin
      while (tb_if.pwr_req[group] === tb_if.pwr_ack[group] || $isunknown(tb_if.pwr_req[group]))
        @(tb_if.pwr_req or tb_if.pwr_ack);
      @(posedge clk);
      power.follow_edge(group);
    end
  endtask

  task automatic power_order();
    forever begin
      logic [PWR_GROUPS-1:0][1:0] seen;
      @(posedge clk);
      power.check_edge();
      seen = tb_if.pwr_req;
      if (!power.was_reset)
        while (tb_if.rst_n === 1'b1 && tb_if.pwr_req === seen) @(tb_if.pwr_req or tb_if.rst_n);
    end
  endtask

  task automatic start_power_model();
    // With +PWR_SYNC a controller in its own clock domain acknowledges instead
    if ($test$plusargs("PWR_SYNC")) start_power_sync();
    else
      for (int g = 0; g < PWR_GROUPS; g++) begin
        automatic int group = g;
        fork
          power_follow(group);
        join_none
      end
    fork
      power_order();
    join_none
  endtask

  task automatic wait_symbols(int count, longint unsigned timeout_cycles);
    longint unsigned start = cycle;
    while (scoreboard.checked < count && cycle - start < timeout_cycles) @(posedge clk);
  endtask

  task automatic start_stream();
    driver.running = 1;
    fork
      driver.run(driver.sent);
    join_none
  endtask

  function automatic int symbol_samples();
    return (int'(stimulus.param["fft_size"]) + int'(stimulus.param["guard_length"])) * 2;
  endfunction

  function automatic int symbol_cycles();
    return (int'(stimulus.param["fft_size"]) + int'(stimulus.param["guard_length"])) * 2 *
        (driver.spacing + driver.extra / 2);
  endfunction

  task automatic read_register(logic [APB_AW-1:0] address, output logic [31:0] data);
    apb.read_ok(address, data);
  endtask

  // Per-carrier CSI: the figure of every test with spread CSI, and in a multipath case at least
  // one judged symbol, so the check cannot pass by never running
  function automatic void check_csi_shape();
    if (scoreboard == null) return;
    if (scoreboard.csi_carrier_symbols > 0) figures.push_back(scoreboard.csi_summary());
    if (stimulus.param.exists("delay_spread_us") && stimulus.param["delay_spread_us"] > 0.0 &&
        scoreboard.checked > 0)
      expect_that(scoreboard.csi_carrier_symbols > 0, $sformatf(
                  "multipath case, %0d symbols out, none with spread CSI", scoreboard.checked));
  endfunction

  // Event counters and status
  function automatic int period_1x(int mode, int guard);
    return int'(fft_n(mode_e'(mode)) + guard_len(mode_e'(mode), guard_e'(guard)));
  endfunction

  task automatic read_count(int event_index, output int value);
    logic [31:0] data;
    read_register(REG_COUNT + 12'(4 * event_index), data);
    value = int'(data[15:0]);
  endtask

  task automatic wait_state(int low, int high, longint unsigned timeout_cycles, output bit reached);
    logic [31:0] status;
    longint unsigned start = cycle;
    do begin
      cycles(256);
      firmware.read_status(status);
    end while ((int'(status[11:8]) < low || int'(status[11:8]) > high) &&
               cycle - start < timeout_cycles);
    reached = int'(status[11:8]) >= low && int'(status[11:8]) <= high;
  endtask

  // Tracking batch, SCO seed and SCO loop gains from plusargs, left at reset values when absent
  task automatic configure_tracking();
    int f = plusarg_int("TRK_F", 0);
    int m = plusarg_int("TRK_M", 0);
    int kp = plusarg_int("SCO_KP", -1);
    int ki = plusarg_int("SCO_KI", -1);
    int seed = plusarg_int("SCO_SEED", -1);
    int lock_frac = plusarg_int("LOCK_FRAC", 0);
    logic [31:0] acq;
    if (f > 0 && m > 0) firmware.set_trk(f, m, plusarg_int("TRK_GEAR", 16));
    if (seed >= 0) firmware.set_sco_seed(seed != 0);
    if (kp >= 0 && ki >= 0) firmware.set_loop_gains(LOOP_SCO, kp, ki);

    // Lock threshold
    if (lock_frac > 0) begin
      read_register(REG_ACQ, acq);
      acq[11:4] = 8'(lock_frac);
      apb.write_ok(REG_ACQ, acq);
      tb_note($sformatf("ACQ 0x%08h", acq));
    end
  endtask

  // Input lines at which an event counter went up, polled a few times per symbol
  int unsigned slip_lines[$];
  int verify_entries;
  bit pollers_stop;

  task automatic poll_slips();
    int last = 0;
    forever begin
      int value;
      cycles(symbol_cycles() / 8);
      if (pollers_stop) break;
      read_count(8, value);
      if (value > last) slip_lines.push_back(driver.sent);
      last = value;
    end
  endtask

  // DETECT once per symbol period, for the gear cover points
  task automatic poll_gear();
    logic [31:0] data;
    forever begin
      cycles(symbol_cycles());
      if (pollers_stop) break;
      read_register(REG_DETECT, data);
    end
  endtask

  task automatic poll_verify();
    logic [31:0] status;
    bit in_verify = 0;
    forever begin
      cycles(symbol_cycles() / 16);
      if (pollers_stop) break;
      firmware.read_status(status);
      if (status[11:8] == ACQ_VERIFY && !in_verify) verify_entries++;
      in_verify = status[11:8] == ACQ_VERIFY;
    end
  endtask

  // Symbol periods from the first input after a break to the first data window of the new
  // burst. The window starts Ng/8 samples, at least 8, before the end of the guard.
  function automatic real warm_start_figure(int unsigned resume_line, erd_result first);
    int position = stimulus.find(first.tx_index);
    erd_tx_symbol tx;
    real resume_1x = real'(stimulus.timeline(resume_line)) / 2.0;
    int guard_samples;
    int lead;
    if (position < 0) return 1e9;
    tx = stimulus.symbols[position];
    guard_samples = int'(guard_len(mode_e'(tx.mode), guard_e'(tx.guard)));
    lead = guard_samples / 8 < 8 ? 8 : guard_samples / 8;
    return (tx.useful - real'(lead) - resume_1x) / real'(period_1x(tx.mode, tx.guard));
  endfunction

  function automatic int first_result_after(longint unsigned from_cycle);
    foreach (scoreboard.results[i]) if (scoreboard.results[i].first_cycle > from_cycle) return i;
    return -1;
  endfunction

  // The first symbols after a break each within the margin of the genie
  function automatic void check_first_after(int first, int count, real margin, string what);
    for (int i = first; i >= 0 && i < first + count && i < scoreboard.results.size(); i++)
    expect_that(scoreboard.results[i].mer >= scoreboard.results[i].genie_mer - margin, $sformatf(
                "%s: symbol %0d (sent %0d) MER %.2f dB, genie %.2f dB",
                what,
                scoreboard.results[i].index,
                scoreboard.results[i].tx_index,
                scoreboard.results[i].mer,
                scoreboard.results[i].genie_mer
                ));
  endfunction
