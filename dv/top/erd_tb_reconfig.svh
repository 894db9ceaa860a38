// Live reconfiguration tests of erd_top, included in erd_tb_top

  // Boundary strobe and COMMIT access phases, in the clock of the sampling edge. No port shows
  // the symbol boundary, so the directed boundary test times its writes from dut.boundary.
  longint unsigned boundary_cycles[$];
  int unsigned boundary_sent[$];
  longint unsigned commit_access_cycles[$];

  always @(posedge clk) begin
`ifndef ERD_TB_GATE
    if (rst_n && dut.boundary === 1'b1) begin
      boundary_cycles.push_back(cycle);
      boundary_sent.push_back(driver.sent);
    end
`endif
    if (rst_n && tb_if.psel && tb_if.penable && tb_if.pwrite && tb_if.paddr == REG_COMMIT)
      commit_access_cycles.push_back(cycle);
  end

  // Transmitted symbol whose guard starts nearest to front-end sample `sent`, with the
  // resampler's delay of 22 front-end samples taken off
  function automatic int symbol_near(int unsigned sent);
    real time_1x = (real'(sent) - 22.0) / 2.0;
    real best = 1e30;
    int  found = -1;
    foreach (stimulus.symbols[s]) begin
      real distance = stimulus.symbols[s].boundary - time_1x;
      if (distance < 0) distance = -distance;
      if (distance < best) begin
        best  = distance;
        found = stimulus.symbols[s].index;
      end
    end
    return found;
  endfunction

  function automatic int results_in_epoch(int epoch);
    int count = 0;
    foreach (scoreboard.results[i]) count += scoreboard.results[i].epoch == epoch;
    return count;
  endfunction

  // Commit taken: the start of the last STATUS read that showed it pending, the end of the
  // first that showed it taken, and the input count then
  longint unsigned taken_cycle;
  int unsigned taken_sent;
  longint unsigned pending_cycle;

  task automatic commit_marked(int unsigned timeout_cycles = 2_000_000);
    logic [31:0] status;
    longint unsigned start;
    firmware.request_commit();
    start = cycle;
    pending_cycle = start;
    do begin
      longint unsigned started = cycle;
      firmware.read_status(status);
      if (status[2]) pending_cycle = started;
    end while (status[2] && cycle - start < timeout_cycles);
    taken_cycle = cycle;
    taken_sent  = driver.sent;
    firmware.wait_commit();
  endtask

  // Held symbols of the old epoch drain under it. If the symbol five before the boundary went
  // out under the old epoch, the one in pass 2 and the three held after it must too, and
  // nothing from the boundary on.
  function automatic void check_drained(int boundary_symbol, int old_epoch, string what);
    int earlier = scoreboard.result_of(boundary_symbol - 5);
    int late = 0;
    if (earlier < 0 || scoreboard.results[earlier].epoch != old_epoch) begin
      figures.push_back($sformatf("%s: old epoch not in steady output, drain not checked", what));
      return;
    end
    for (int l = boundary_symbol - 4; l < boundary_symbol; l++) begin
      int found = scoreboard.result_of(l);
      expect_that(found >= 0 && scoreboard.results[found].epoch == old_epoch, $sformatf(
                  "%s: held symbol %0d not drained under epoch %0d", what, l, old_epoch));
    end
    foreach (scoreboard.results[i])
    late += scoreboard.results[i].epoch == old_epoch && scoreboard.results[i].tx_index >= boundary_symbol;
    expect_that(late == 0, $sformatf(
                "%s: %0d symbols from boundary symbol %0d on under the old epoch",
                what,
                late,
                boundary_symbol
                ));
  endfunction

  // MER of every symbol of an epoch within the margin of the model, from both sides
  function automatic void check_epoch_mer(int epoch, real margin, int skip_first = 0);
    int seen = 0;
    foreach (scoreboard.results[i]) begin
      erd_result result = scoreboard.results[i];
      if (result.epoch != epoch) continue;
      seen++;
      if (seen <= skip_first) continue;
      expect_that(
          result.mer >= result.genie_mer - margin && result.mer <= result.genie_mer + margin,
          $sformatf(
          "epoch %0d, symbol %0d (sent %0d): MER %.2f dB, model %.2f dB",
          epoch,
          result.index,
          result.tx_index,
          result.mer,
          result.genie_mer
          ));
    end
  endfunction

  function automatic void epoch_mer(int epoch, output real mer, output real genie_mer);
    real signal = 0;
    real error = 0;
    real genie = 0;
    foreach (scoreboard.results[i]) begin
      if (scoreboard.results[i].epoch != epoch) continue;
      signal += scoreboard.results[i].signal;
      error += scoreboard.results[i].error;
      genie += scoreboard.results[i].genie_error;
    end
    mer = error > 0 ? db(signal / error) : 0.0;
    genie_mer = genie > 0 ? db(signal / genie) : 0.0;
  endfunction

  // Lock while input still arrives, because the end of the stimulus is itself a dropout
  task automatic check_lock_near_end();
    logic [31:0] status;
    while (driver.running && driver.limit - driver.sent > symbol_samples()) @(posedge clk);
    firmware.read_status(status);
    expect_that(status[0], "no lock one symbol before the end of the input");
  endtask

  // Firmware follows the transmitter: the restart commit is asked for half a symbol before
  // the switch, so it is taken at the boundary of the first symbol of the new segment
  task automatic wait_switch(int segment);
    int lead = symbol_samples() * 6 / 10;
    while (driver.sent + lead < stimulus.segment_sample[segment] && driver.running) @(posedge clk);
  endtask

  // Bandwidth 8, 7 and 6 MHz with the front end fixed at the 8 MHz rate
  task automatic test_bandwidth();
    int segments = stimulus.segment_first.size();
    int boundary_symbol[$];
    int epochs[$];
    int restarts_before;
    int restarts;
    int locks;

    // W0 and 1/W0 in Q2.30: 7/8 and 8/7 for 7 MHz, 3/4 and 4/3 for 6 MHz
    firmware.configure(stimulus);
    apb.write_ok(REG_RATIO + 12'h4, 32'h3800_0000);
    apb.write_ok(REG_RATIO + 12'h8, 32'h3000_0000);
    apb.write_ok(REG_RECIP + 12'h4, 32'h4924_9249);
    apb.write_ok(REG_RECIP + 12'h8, 32'h5555_5555);
    firmware.commit();
    epochs.push_back(firmware.epoch);
    read_count(6, restarts_before);
    firmware.enable();
    start_stream();

    for (int segment = 1; segment < segments; segment++) begin
      wait_switch(segment);
      firmware.set_mode(0, int'(stimulus.param["guard"]), stimulus.segment_bw[segment]);
      commit_marked();
      boundary_symbol.push_back(symbol_near(taken_sent));
      model.history_last = boundary_symbol[$] - 1;
      epochs.push_back(firmware.epoch);
      tb_note($sformatf(
              "bandwidth %0d taken at sent symbol %0d, transmitter switched at %0d",
              stimulus.segment_bw[segment],
              boundary_symbol[$],
              stimulus.segment_first[segment]
              ));
    end
    check_lock_near_end();
    while (driver.running) @(posedge clk);
    cycles(4 * symbol_cycles());

    // Every epoch locks and outputs symbols of its own bandwidth
    read_count(0, locks);
    read_count(6, restarts);
    expect_that(locks >= segments, $sformatf("%0d locks for %0d bandwidths", locks, segments));
    expect_that(restarts == restarts_before + segments - 1, $sformatf(
                "RESTART count %0d, expected %0d", restarts, restarts_before + segments - 1));
    foreach (scoreboard.results[i]) begin
      erd_result result = scoreboard.results[i];
      int segment = stimulus.symbols[stimulus.find(result.tx_index)].segment;
      expect_that(stimulus.segment_bw[segment] == firmware.committed[result.epoch].bw, $sformatf(
                  "symbol %0d (sent %0d) of bandwidth %0d output under epoch %0d with bandwidth %0d",
                  result.index,
                  result.tx_index,
                  stimulus.segment_bw[segment],
                  result.epoch,
                  firmware.committed[result.epoch].bw
                  ));
    end
    foreach (epochs[e]) begin
      real mer;
      real genie_mer;
      int  count = results_in_epoch(epochs[e]);
      epoch_mer(epochs[e], mer, genie_mer);
      figures.push_back($sformatf(
                        "bandwidth %0d: %0d symbols, MER %.2f dB, model %.2f dB",
                        firmware.committed[epochs[e]].bw,
                        count,
                        mer,
                        genie_mer
                        ));
      expect_that(count >= 4, $sformatf(
                  "%0d symbols under bandwidth %0d", count, firmware.committed[epochs[e]].bw));
      expect_that(count == 0 || mer >= genie_mer - 1.0, $sformatf(
                  "bandwidth %0d: MER %.2f dB, model %.2f dB",
                  firmware.committed[epochs[e]].bw,
                  mer,
                  genie_mer
                  ));
    end
    foreach (boundary_symbol[b])
      check_drained(boundary_symbol[b], epochs[b], $sformatf("bandwidth commit %0d", b + 1));
  endtask

  // Gain-only commits with the COMMIT access phase one clock before, in and one clock after
  // the boundary clock
  task automatic test_commit_boundary();
    int offsets[3] = '{0, -1, 1};
    int latency;
    int boundary_symbol[3];
    int epochs[3];
    logic [31:0] status;
    firmware.configure(stimulus);
    firmware.commit();
    firmware.enable();
    start_stream();
    wait_symbols(2, 60 * symbol_cycles());

    // Clocks from the call of an access to its access phase
    begin
      longint unsigned called;
      int accesses = commit_access_cycles.size();
      @(posedge clk);
      called = cycle;
      apb.write_ok(REG_COMMIT, 32'h0);
      @(posedge clk);
      latency = commit_access_cycles.size() > accesses ?
          int'(commit_access_cycles[$] - called) : -1;
      expect_that(latency > 0, "COMMIT access phase not seen");
    end

    // The bank of the last commit stays held for about five boundaries, and a request in that
    // time waits for it, so every directed write comes six boundaries after the last commit
    foreach (offsets[i]) begin
      longint unsigned period;
      longint unsigned target;
      longint unsigned access;
      int nearest;
      int placed;
      int taking;
      int seen = boundary_cycles.size();
      firmware.set_csi_gain(i % 2 == 0 ? 'h20 : 'h80);

      // Two boundaries give the period, which has no slip without SCO
      while (boundary_cycles.size() < seen + 6) @(posedge clk);
      period = boundary_cycles[$] - boundary_cycles[$-1];
      target = boundary_cycles[$] + period + longint'(offsets[i]);
      while (cycle + longint'(latency) < target) @(posedge clk);
      firmware.requested = firmware.copy_shadow();
      apb.write_ok(REG_COMMIT, 32'h1);
      @(posedge clk);
      access = commit_access_cycles[$];
      pending_cycle = access;
      do begin
        longint unsigned started = cycle;
        firmware.read_status(status);
        if (status[2]) pending_cycle = started;
      end while (status[2] && cycle - access < 3 * period);
      taken_cycle = cycle;
      firmware.wait_commit();
      epochs[i] = firmware.epoch;

      // The nearest boundary takes the commit if the access phase is in or before its clock
      nearest   = -1;
      foreach (boundary_cycles[b])
      if (boundary_cycles[b] + 2 >= access && boundary_cycles[b] <= access + 2) nearest = b;
      expect_that(nearest >= 0, $sformatf(
                  "no boundary within two clocks of the COMMIT access phase at %0d", access));
      if (nearest < 0) continue;
      placed = int'(access) - int'(boundary_cycles[nearest]);
      expect_that(placed == offsets[i], $sformatf(
                  "access phase placed %0d clocks from the boundary, %0d wanted", placed, offsets[i]
                  ));
      taking = placed <= 0 ? nearest : nearest + 1;
      while (boundary_cycles.size() <= taking) @(posedge clk);
      boundary_symbol[i] = symbol_near(boundary_sent[taking]);
      figures.push_back($sformatf(
                        "access phase %0d clocks from a boundary: seen pending %0d and taken %0d clocks from the %s boundary",
                        placed,
                        int'(pending_cycle) - int'(boundary_cycles[taking]),
                        int'(taken_cycle) - int'(boundary_cycles[taking]),
                        taking == nearest ? "same" : "next"
                        ));
      expect_that(
          pending_cycle <= boundary_cycles[taking] + 2 &&
                  taken_cycle + 2 >= boundary_cycles[taking],
          $sformatf(
          "commit with access phase %0d clocks from the boundary: pending at %0d, taken by %0d, boundary %0d",
          placed,
          pending_cycle,
          taken_cycle,
          boundary_cycles[taking]
          ));
    end
    while (driver.running) @(posedge clk);
    cycles(4 * symbol_cycles());

    // The symbol starting at the taking boundary is the first of the new epoch
    foreach (offsets[i]) begin
      int first = scoreboard.result_of(boundary_symbol[i]);
      int last = scoreboard.result_of(boundary_symbol[i] - 1);
      expect_that(
          first >= 0 && scoreboard.results[first].epoch == epochs[i], $sformatf(
          "sent symbol %0d at the boundary not under epoch %0d", boundary_symbol[i], epochs[i]));
      expect_that(last >= 0 && scoreboard.results[last].epoch == epochs[i] - 1, $sformatf(
                  "sent symbol %0d before the boundary not under epoch %0d",
                  boundary_symbol[i] - 1,
                  epochs[i] - 1
                  ));
    end
    expect_that(scoreboard.gap_flags == 1 && scoreboard.drop_flags == 0, $sformatf(
                "%0d gap and %0d drop flags", scoreboard.gap_flags, scoreboard.drop_flags));
    figures.push_back($sformatf(
                      "CSI %.2f..%.2f of model, %s",
                      scoreboard.csi_ratio_low,
                      scoreboard.csi_ratio_high,
                      scoreboard.mer_summary()
                      ));
  endtask

  // Restart commit of the carrier map or of the pilot pattern and boost, then a gain-only
  // commit that must keep the new map
  task automatic test_restart(bit map_change);
    int boundary_symbol;
    int old_epoch;
    int new_epoch;
    int restarts_before;
    int restarts;
    int locks;
    int losses;
    int first_new;
    logic [31:0] status;
    logic [31:0] status_after;
    bit error;
    firmware.configure(stimulus);
    firmware.commit();
    firmware.enable();
    start_stream();
    wait_symbols(4, 60 * symbol_cycles());
    read_count(6, restarts_before);

    // New configuration into the shadow and the idle map bank, then the commit
    wait_switch(1);
    if (map_change) begin
      int fd = $fopen({stimulus.dir, "/map_1.txt"}, "r");
      int address;
      int position;
      expect_that(fd != 0, "no second carrier map in the case");
      while (fd != 0 && $fscanf(
          fd, "%d %d\n", address, position
      ) == 2)
      apb.write_ok(REG_MAP + 12'(4 * address), 32'(position));
      if (fd != 0) $fclose(fd);
      firmware.map_written = 1;
    end else begin
      erd_tx_symbol later = stimulus.symbols[stimulus.find(stimulus.segment_first[1])];
      firmware.set_pilots(later.spacing, later.shift, int'(later.boost * 16384.0 + 0.5));
    end
    old_epoch = firmware.epoch;
    commit_marked();
    new_epoch = firmware.epoch;
    boundary_symbol = symbol_near(taken_sent);
    model.history_last = boundary_symbol - 1;
    tb_note($sformatf(
            "restart taken at sent symbol %0d, transmitter switched at %0d",
            boundary_symbol,
            stimulus.segment_first[1]
            ));

    // The old map bank is held by the drain, so the map window is closed
    firmware.read_status(status);
    if (map_change) begin
      expect_that(status[5], "MAP_BUSY clear right after a restart commit with held symbols");
      if (status[5]) begin
        apb.write(REG_MAP + 12'h100, 32'h0000_0123, error);
        firmware.read_status(status_after);
        expect_that(error || !status_after[5], "MAP write accepted while MAP_BUSY");
        if (!error) begin
          firmware.map_written = 1;
          tb_note("MAP write accepted; the gain-only commit below becomes a restart");
        end
      end
    end

    // New epoch locks and goes on, then a gain-only commit
    wait_symbols(scoreboard.checked + 8, 40 * symbol_cycles());
    first_new = -1;
    foreach (scoreboard.results[i])
      if (first_new < 0 && scoreboard.results[i].epoch == new_epoch) first_new = i;
    expect_that(first_new >= 0, $sformatf("no symbol of restart epoch %0d", new_epoch));
    if (first_new >= 0)
      expect_that(scoreboard.results[first_new].gap,
                  "first symbol of the restart epoch without GAP");
    firmware.read_status(status);
    firmware.set_csi_gain('h20);
    commit_marked();
    firmware.read_status(status_after);
    expect_that(status_after[4] == status[4], $sformatf(
                "gain-only commit moved the map bank from %0d to %0d", status[4], status_after[4]));
    check_lock_near_end();
    while (driver.running) @(posedge clk);
    cycles(4 * symbol_cycles());

    // Counters, lock and output of both epochs after the restart
    read_count(6, restarts);
    read_count(0, locks);
    read_count(1, losses);
    expect_that(restarts == restarts_before + 1, $sformatf(
                "RESTART count %0d, expected %0d", restarts, restarts_before + 1));
    expect_that(locks == 2 && losses == 0, $sformatf(
                "%0d locks and %0d losses, expected 2 and 0", locks, losses));
    foreach (firmware.committed[epoch]) begin
      real mer;
      real genie_mer;
      int  count = results_in_epoch(epoch);
      if (epoch == 0) continue;
      epoch_mer(epoch, mer, genie_mer);
      figures.push_back(
          $sformatf(
          "epoch %0d: %0d symbols, MER %.2f dB, model %.2f dB", epoch, count, mer, genie_mer));
      expect_that(count >= 2, $sformatf("%0d symbols in epoch %0d", count, epoch));
      expect_that(count == 0 || mer >= genie_mer - 1.0, $sformatf(
                  "epoch %0d: MER %.2f dB, model %.2f dB", epoch, mer, genie_mer));
    end
    check_drained(boundary_symbol, old_epoch, map_change ? "map restart" : "pilot restart");
  endtask

  // Interpolator-set and gain commits under traffic, none of which may break the sequence
  task automatic test_commit_nogap();
    int boundary_symbol[$];
    int epochs[$];
    int scaled[FIR_PHASES][FIR_TAPS];
    bit error;

    // Set 2 is linear interpolation at 3/4 gain, so the output grows by 4/3 and a symbol
    // equalized with the wrong set cannot pass for one of the right set
    foreach (scaled[phase, tap]) scaled[phase][tap] = firmware.fir_table[0][phase][tap] * 3 / 4;
    firmware.configure(stimulus);
    firmware.commit();
    firmware.enable();
    start_stream();
    wait_symbols(3, 60 * symbol_cycles());
    for (int step = 0; step < 4 && driver.running; step++) begin
      cycles(urange(1, symbol_cycles()));
      case (step)
        0: begin
          firmware.select_fir(0);
          firmware.set_csi_gain('h20);
        end
        1: begin
          firmware.set_fir(2, scaled);
          firmware.select_fir(2);
          firmware.set_loop_gains(LOOP_CFO, 'h0C00, 'h0800);
          firmware.set_csi_gain('h80);
        end
        2: begin
          firmware.set_loop_gains(LOOP_SCO, 'h0C00, 'h0800);
          firmware.set_csi_gain('h40);
        end
        default: begin
          firmware.select_fir(1);
          firmware.set_csi_gain('h60);
        end
      endcase
      commit_marked();
      epochs.push_back(firmware.epoch);
      boundary_symbol.push_back(symbol_near(taken_sent));
      if (step == 1) begin
        apb.write(REG_FIR + 12'(4 * (32 * 2 + 3)), 32'h0000_1000, error);
        expect_that(error, "FIR set 2 written while the active bank selects it");
        apb.write(REG_FIR + 12'(4 * 3), 32'h0000_1000, error);
        expect_that(error, "FIR set 0 written while the idle bank selects it");
        apb.write(REG_FIR + 12'(4 * (32 * 3 + 3)), 32'h0000_0000, error);
        expect_that(!error, "FIR set 3 refused while no bank selects it");
      end
      wait_symbols(scoreboard.checked + 3, 10 * symbol_cycles());
    end
    while (driver.running) @(posedge clk);
    cycles(4 * symbol_cycles());

    // One gap at the start, no drop, each epoch from its boundary symbol with its own set
    expect_that(scoreboard.gap_flags == 1 && scoreboard.drop_flags == 0, $sformatf(
                "%0d gap and %0d drop flags", scoreboard.gap_flags, scoreboard.drop_flags));
    foreach (epochs[e]) begin
      int  first = scoreboard.result_of(boundary_symbol[e]);
      int  last = scoreboard.result_of(boundary_symbol[e] - 1);
      real mer;
      real genie_mer;
      epoch_mer(epochs[e], mer, genie_mer);
      figures.push_back($sformatf(
                        "epoch %0d (FIR set %0d, CSI gain 0x%0h): %0d symbols from sent symbol %0d, MER %.2f dB, model %.2f dB",
                        epochs[e],
                        firmware.committed[epochs[e]].fir_set,
                        firmware.committed[epochs[e]].csi_gain,
                        results_in_epoch(
                            epochs[e]
                        ),
                        boundary_symbol[e],
                        mer,
                        genie_mer
                        ));
      expect_that(
          first >= 0 && scoreboard.results[first].epoch == epochs[e], $sformatf(
          "sent symbol %0d at the boundary not under epoch %0d", boundary_symbol[e], epochs[e]));
      expect_that(last >= 0 && scoreboard.results[last].epoch == epochs[e] - 1, $sformatf(
                  "sent symbol %0d before the boundary not under epoch %0d",
                  boundary_symbol[e] - 1,
                  epochs[e] - 1
                  ));
      check_epoch_mer(epochs[e], 1.5);
    end
    figures.push_back($sformatf(
                      "CSI %.2f..%.2f of model, %0d CSI failures",
                      scoreboard.csi_ratio_low,
                      scoreboard.csi_ratio_high,
                      scoreboard.csi_failures
                      ));
  endtask
