  // Sleep timing near a boundary, and the output group's power-down behind a slow sink

  // Output framing at every power request of the output group
  bit out_open;
  bit out_on_r;
  int out_requests;
  int out_requests_open;
  int out_beats_after_request;
  longint unsigned out_request_cycle;

  always @(posedge clk) begin
    if (tb_if.rst_n !== 1'b1) begin
      out_open = 0;
      out_on_r = 0;
    end else begin
      if (tb_if.m_tvalid === 1'b1 && tb_if.m_tready === 1'b1) begin
        if (tb_if.m_tuser) out_open = 1;
        else if (tb_if.m_tlast) out_open = 0;
        if (!out_on_r && out_requests > 0) out_beats_after_request++;
      end
      if (out_on_r && tb_if.pwr_req[PWR_GRP_OUT] != PWR_ON) begin
        out_requests++;
        out_request_cycle = cycle;
        if (out_open || tb_if.m_tvalid === 1'b1) out_requests_open++;
      end
      out_on_r = tb_if.pwr_req[PWR_GRP_OUT] == PWR_ON;
    end
  end

  // Sleep behind a slow sink: every drained symbol has left before the output group sleeps
  task automatic test_sleep_out();
    test_sleep();
    figures.push_back($sformatf(
                      "output group asked to sleep %0d times, %0d with a symbol still in the buffer, %0d beats after",
                      out_requests,
                      out_requests_open,
                      out_beats_after_request
                      ));
    expect_that(out_requests > 0, "the output group never left on");
    expect_that(out_requests_open == 0, $sformatf(
                "%0d power requests of the output group with a symbol not yet out",
                out_requests_open
                ));
    expect_that(out_beats_after_request == 0, $sformatf(
                "%0d beats left after the output group's power request", out_beats_after_request));
  endtask

  // Boundaries and window starts as the synchronizer places them, and the APB writes
  longint unsigned race_boundary_cycles[$];
  longint unsigned race_start_cycles[$];
  longint unsigned race_write_cycles[$];

  always @(posedge clk) begin
    if (tb_if.rst_n === 1'b1) begin
`ifndef ERD_TB_GATE
      if (dut.u_acq.at_boundary === 1'b1 && dut.u_acq.timing_valid === 1'b1)
        race_boundary_cycles.push_back(cycle);
      if (dut.u_acq.at_win_start === 1'b1) race_start_cycles.push_back(cycle);
`endif
      if (tb_if.psel && tb_if.penable && tb_if.pwrite) race_write_cycles.push_back(cycle);
    end
  end

  // Clocks from the call of a write to its access phase
  task automatic race_latency(output int latency);
    longint unsigned called;
    int writes = race_write_cycles.size();
    @(posedge clk);
    called = cycle;
    firmware.control(1, 0, 0);
    @(posedge clk);
    latency = race_write_cycles.size() > writes ? int'(race_write_cycles[$] - called) : -1;
    expect_that(latency > 0, "APB access phase not seen");
  endtask

  // Offsets from the boundary: every clock from 1 before it to EDGE after it and from EDGE
  // before the window start to 1 after it, then random clocks in between
  function automatic int race_offset(int number, int span, int edge_clocks);
    int low = edge_clocks + 2;
    if (number < low) return number - 1;
    if (number < 2 * low) return span - edge_clocks + number - low;
    return int'($urandom_range(span - 1, 1));
  endfunction

  // One write placed at an offset from the next boundary. The offset where it landed is
  // measured against the boundary that came, and the span is the last symbol's clocks
  // from its boundary to its window start.
  task automatic race_place(logic [APB_AW-1:0] address, logic [31:0] value, int number,
                            int edge_clocks, int latency, output int landed, output int span,
                            output bit error);
    longint unsigned boundary;
    longint unsigned period;
    longint unsigned planned;
    longint unsigned access;
    longint unsigned actual = 0;
    int seen = race_boundary_cycles.size();
    int offset;

    while (race_boundary_cycles.size() < seen + 2) @(posedge clk);
    boundary = race_boundary_cycles[$];
    while (race_start_cycles.size() == 0 || race_start_cycles[$] < boundary) @(posedge clk);
    span = int'(race_start_cycles[$] - boundary);
    period = boundary - race_boundary_cycles[$-1];
    offset = race_offset(number, span, edge_clocks);
    planned = boundary + period;
    while (cycle + longint'(latency) < planned + longint'(offset)) @(posedge clk);
    apb.write(address, value, error);
    @(posedge clk);
    access = race_write_cycles[$];
    while (cycle < planned + 64) @(posedge clk);
    foreach (race_boundary_cycles[b])
    if (race_boundary_cycles[b] + 64 > planned && race_boundary_cycles[b] < planned + 64)
      actual = race_boundary_cycles[b];
    expect_that(actual != 0, $sformatf("no boundary near the write at offset %0d", offset));
    landed = actual != 0 ? int'(longint'(access) - longint'(actual)) : offset;
  endtask

  // Where the writes landed: at or before the boundary, inside the interval up to the
  // window start, or after it
  int race_early;
  int race_inside;
  int race_late;
  int race_placed[int];
  int race_span;

  function automatic void race_count(int landed, int span);
    race_placed[landed]++;
    race_span = span;
    if (landed <= 0) race_early++;
    else if (landed > span) race_late++;
    else race_inside++;
  endfunction

  function automatic void race_summary(string what, int writes, int edge_clocks, bit sweep = 1);
    figures.push_back($sformatf(
                      "%0d %s writes, %0d at or before the boundary, %0d inside the %0d-clock interval, %0d after the window start, %0d distinct offsets",
                      race_early + race_inside + race_late,
                      what,
                      race_early,
                      race_inside,
                      race_span,
                      race_late,
                      race_placed.size()
                      ));
    expect_that(race_early + race_inside + race_late == writes, $sformatf(
                "%0d of %0d %s writes placed", race_early + race_inside + race_late, writes, what));
    if (!sweep) return;
    expect_that(race_early >= 2 && race_late >= 1 && race_inside >= 2 * edge_clocks, $sformatf(
                "%s writes missed an edge of the interval: %0d early, %0d inside, %0d late",
                what,
                race_early,
                race_inside,
                race_late
                ));
  endfunction

  // CTRL.SLEEP at each offset. Each sleep wakes as soon as the block is asleep, and the next
  // one waits for tracking again.
  task automatic test_sleep_race();
    int sleeps = plusarg_int("RACE_WRITES", 24);
    int edge_clocks = plusarg_int("RACE_EDGE", 8);
    int latency;
    logic [31:0] status;
    bit reached;
    bit error;

    firmware.configure(stimulus);
    configure_tracking();
    firmware.commit();
    firmware.enable();
    start_stream();
    wait_symbols(4, max_cycles);
    expect_that(scoreboard.checked > 0, "no output before the first sleep");
    race_latency(latency);

    for (int sleep = 0; sleep < sleeps && latency > 0 && driver.running; sleep++) begin
      longint unsigned from;
      int landed;
      int span;
      race_place(REG_CTRL, 32'h3, sleep, edge_clocks, latency, landed, span, error);
      race_count(landed, span);

      from = cycle;
      do begin
        cycles(256);
        firmware.read_status(status);
      end while (!status[7] && cycle - from < 12 * symbol_cycles());
      expect_that(status[7], $sformatf("not asleep after the sleep at offset %0d", landed));
      if (!status[7]) break;
      firmware.control(1, 0, 0);
      wait_state(ACQ_TRACK, ACQ_LOCKED, 12 * symbol_cycles(), reached);
      expect_that(reached, $sformatf("no tracking after the wake from offset %0d", landed));
      if (!reached) break;
    end

    cycles(4 * symbol_cycles());
    race_summary("CTRL.SLEEP", sleeps, edge_clocks);
    expect_that(scoreboard.checked > 4 * sleeps, $sformatf(
                "%0d symbols checked over %0d sleeps", scoreboard.checked, sleeps));
  endtask

  // SCAN.PARK, SCAN.RESTORE or a restart commit at each offset. The tuner model answers
  // without changing the input, so the scanned channel is the live one. A park is restored
  // as soon as it has retuned, a restore is written once the scanned channel tracks, and
  // each restart commit flips MODE.AUTO. A short case starts the offsets at RACE_FIRST and
  // names with RACE_LANDED where its last write must land, instead of sweeping the edges.
  // RACE_LANDED_START names that offset from the window start instead of the boundary.
  task automatic test_control_race(string kind);
    int writes = plusarg_int("RACE_WRITES", 8);
    int edge_clocks = plusarg_int("RACE_EDGE", 2);
    int first = plusarg_int("RACE_FIRST", 0);
    int landed_last = plusarg_int("RACE_LANDED", -1000);
    int landed_start = plusarg_int("RACE_LANDED_START", -1000);
    bit sweep = landed_last == -1000 && landed_start == -1000;
    int latency;
    int landed;
    int span;
    logic [31:0] data;
    bit reached;
    bit error;
    bit auto_mode = 0;

    scan_setup(0);
    park_ack_cycles = 64;
    restore_ack_cycles = 64;
    ack_fall_cycles = 16;
    firmware.enable();
    start_stream();
    wait_symbols(4, max_cycles);
    expect_that(scoreboard.checked > 0, "no output before the first write");
    race_latency(latency);

    for (int write = 0; write < writes && latency > 0 && driver.running; write++) begin
      longint unsigned from;
      int requests;

      // Tracking, with a measured rate for the first park
      wait_state(ACQ_TRACK, ACQ_LOCKED, 40 * symbol_cycles(), reached);
      expect_that(reached, $sformatf("no tracking before %s write %0d", kind, write));
      if (!reached) break;
      if (write == 0) cycles(9 * symbol_cycles());

      // Counted only now, because the request of the last restore rises a few clocks
      // after its write and would otherwise pass for the next park's request
      requests = retune_requests;

      case (kind)
        "park": begin
          race_place(REG_SCAN, SCAN_PARK, first + write, edge_clocks, latency, landed, span,
                     error);
          expect_that(!error, $sformatf("PARK at offset %0d refused", landed));
          wait_request(requests + 1, 12 * symbol_cycles(), "the park");
          do begin
            cycles(256);
            apb.read_ok(REG_SCAN, data);
          end while (data[0] && cycle - request_cycle < 4 * symbol_cycles());
          expect_that(retune_requests == requests + 1, $sformatf(
                      "%0d retune requests after the park at offset %0d",
                      retune_requests - requests,
                      landed
                      ));
          expect_that(data[1], $sformatf("slot 0 not valid after the park at offset %0d", landed));
          scan_write(SCAN_RESTORE, error);
          expect_that(!error, $sformatf("RESTORE after the park at offset %0d refused", landed));
        end
        "restore": begin
          scan_write(SCAN_PARK, error);
          expect_that(!error, "PARK refused");
          wait_request(requests + 1, 12 * symbol_cycles(), "the park");
          wait_state(ACQ_TRACK, ACQ_LOCKED, 40 * symbol_cycles(), reached);
          expect_that(reached, "scanned channel never tracked");
          race_place(REG_SCAN, SCAN_RESTORE, first + write, edge_clocks, latency, landed, span,
                     error);
          expect_that(!error, $sformatf("RESTORE at offset %0d refused", landed));
        end
        default: begin
          auto_mode = !auto_mode;
          firmware.set_mode(int'(stimulus.param["mode"]), int'(stimulus.param["guard"]),
                            int'(stimulus.param["bw"]), auto_mode);
          firmware.requested = firmware.copy_shadow();
          race_place(REG_COMMIT, 32'h1, first + write, edge_clocks, latency, landed, span, error);
          firmware.wait_commit();
        end
      endcase
      if (error) break;
      race_count(landed, span);
    end

    wait_state(ACQ_TRACK, ACQ_LOCKED, 40 * symbol_cycles(), reached);
    expect_that(reached, {"no tracking after the last ", kind});
    cycles(4 * symbol_cycles());
    race_summary(kind, writes, edge_clocks, sweep);
    if (landed_last != -1000)
      expect_that(landed == landed_last, $sformatf(
                  "last %s write landed at offset %0d, the case needs %0d", kind, landed, landed_last));
    if (landed_start != -1000)
      expect_that(landed - span == landed_start, $sformatf(
                  "last %s write landed %0d clocks from the window start, the case needs %0d",
                  kind,
                  landed - span,
                  landed_start
                  ));
  endtask

  // Window samples as the window unit takes them, samples held back at its output because
  // the run flag fell in the clock after, window samples that left without timing, and the
  // clocks in which the synchronizer first sees CTRL.ENABLE cleared or CTRL.SLEEP set
  longint unsigned race_sample_last;
  longint unsigned race_sample_before;
  longint unsigned race_stop_cycles[$];
  int race_held;
  int race_untimed;
  bit race_enable_r;
  bit race_sleep_r;
  bit race_win_active;
  int race_win_left;
  int race_acq_state;
  bit race_sleep_warm;

  always @(posedge clk) begin
    if (tb_if.rst_n !== 1'b1) begin
      race_enable_r = 0;
      race_sleep_r  = 0;
    end else begin
`ifndef ERD_TB_GATE
      if (dut.u_acq.u_win.i_valid === 1'b1 &&
          (dut.u_acq.u_win.start === 1'b1 || dut.u_acq.u_win.active_r === 1'b1)) begin
        race_sample_before = race_sample_last;
        race_sample_last   = cycle;
      end
      if (dut.u_acq.u_win.valid_r === 1'b1 && dut.u_acq.u_win.i_run !== 1'b1) race_held++;
      if (dut.u_acq.o_win_valid === 1'b1 && dut.u_acq.o_timing_valid !== 1'b1) race_untimed++;
      if ((race_enable_r && dut.u_acq.i_enable !== 1'b1) ||
          (!race_sleep_r && dut.u_acq.i_sleep === 1'b1))
        race_stop_cycles.push_back(cycle);
      race_enable_r = dut.u_acq.i_enable === 1'b1;
      race_sleep_r = dut.u_acq.i_sleep === 1'b1;
      race_win_active = dut.u_acq.u_win.active_r === 1'b1;
      race_win_left = int'(dut.u_acq.u_win.left_r);
      race_acq_state = int'(dut.u_acq.state);
      race_sleep_warm = dut.u_acq.u_seq.ctl_r.sleep_warm === 1'b1;
`endif
    end
  end

  // A cold restart (CTRL.ENABLE cleared and set while tracking, kind "restart") or a cold
  // sleep (CTRL.SLEEP during cold acquisition, kind "sleep") whose stop the synchronizer sees
  // in the clock of a window sample. The write is placed from the spacing of the last two
  // samples of the window being captured, and a try counts only if the window unit's output
  // gate held a sample back. A restart commit is not placed here, because it is taken at a
  // boundary or without timing, and the last sample of a window comes Ng/8 samples (at least
  // 8) before the boundary.
  task automatic test_race_sample(string kind);
    int writes = plusarg_int("RACE_WRITES", 1);
    int tries = plusarg_int("RACE_TRIES", 4);
    bit sleep_kind = kind == "sleep";
    int latency = -1;
    int landed = 0;
    int attempts = 0;
    int comebacks = 0;
    int checked_before;
    int first;
    longint unsigned called;
    longint unsigned back_cycle = 0;
    logic [31:0] status;
    bit reached;
    bit error;

    firmware.configure(stimulus);
    configure_tracking();
    firmware.commit();
    firmware.enable();

    // Clocks from the call of a CTRL write to the clock in which the synchronizer sees it,
    // from an ENABLE toggle before any input
    @(posedge clk);
    called = cycle;
    apb.write_ok(REG_CTRL, 32'h0);
    cycles(8);
    if (race_stop_cycles.size() > 0) latency = int'(race_stop_cycles[$] - called);
    expect_that(latency > 0 && latency < 16, $sformatf("CTRL write seen after %0d clocks", latency));
    firmware.enable();
    start_stream();

    while (landed < writes && attempts < tries && latency > 0 && driver.running) begin
      longint unsigned entry;
      longint unsigned target;
      int spacing;
      int held_before;
      int state;
      bit placed = 0;

      // A window in flight, in tracking or in cold acquisition before tracking
      if (sleep_kind) begin
        while (driver.running && !(race_acq_state inside {[ACQ_FRAC : ACQ_FRAC2]}))
          @(posedge clk);
      end else begin
        wait_state(ACQ_TRACK, ACQ_LOCKED, 60 * symbol_cycles(), reached);
        expect_that(reached, $sformatf("no tracking before try %0d", attempts));
        if (!reached) break;
      end
      attempts++;

      // Two samples of the same window give the spacing, and the target must leave room
      // for the write and for the window to go on
      while (!placed && driver.running) begin
        entry = cycle;
        while (!(race_sample_before > entry && race_win_active) &&
               driver.running)
          @(posedge clk);
        spacing = int'(race_sample_last - race_sample_before);
        target  = race_sample_last + longint'(spacing);
        while (target < cycle + longint'(latency) + 2) target += longint'(spacing);
        placed = spacing > 0 && spacing < 64 &&
            int'((target - race_sample_last) / longint'(spacing)) + 4 < race_win_left;
        if (!placed) cycles(64);
      end
      state = race_acq_state;
      // Tracking came first, so the acquisition starts again for the next try
      if (sleep_kind && !(state inside {[ACQ_FRAC : ACQ_FRAC2]})) begin
        firmware.control(0, 0, 0);
        cycles(64);
        firmware.control(1, 0, 0);
        continue;
      end
      while (cycle + longint'(latency) < target) @(posedge clk);
      held_before = race_held;
      apb.write(REG_CTRL, sleep_kind ? 32'h3 : 32'h0, error);
      expect_that(!error, {"CTRL write refused in the ", kind, " try"});
      cycles(8);
      figures.push_back($sformatf(
                        "try %0d in ACQ_STATE %0d: stop seen %0d clocks from the planned sample, sample spacing %0d, %0d held back",
                        attempts,
                        state,
                        int'(longint'(race_stop_cycles[$]) - longint'(target)),
                        spacing,
                        race_held - held_before
                        ));
      if (race_held > held_before) landed++;

      // Back to tracking, after the enable or the wake
      if (sleep_kind) begin
        longint unsigned from = cycle;
        expect_that(!race_sleep_warm, "the sleep before tracking was warm");
        do begin
          cycles(256);
          firmware.read_status(status);
        end while (!status[7] && cycle - from < 4 * symbol_cycles());
        expect_that(status[7], "not asleep after the sleep before tracking");
        firmware.control(1, 0, 0);
      end else begin
        cycles(64);
        firmware.control(1, 0, 0);
      end
      wait_state(ACQ_TRACK, ACQ_LOCKED, 60 * symbol_cycles(), reached);
      expect_that(reached, $sformatf("no tracking after the %s of try %0d", kind, attempts));
      if (!reached) break;
      comebacks++;
      back_cycle = cycle;
    end

    // Output again after the last try. Both starts are cold with no batch-driven SCO word, so
    // the output can be held up to tracking symbol 36.
    checked_before = scoreboard.checked;
    while (scoreboard.checked < checked_before + 4 && driver.running &&
           cycle - back_cycle < 48 * symbol_cycles())
      @(posedge clk);
    first = first_result_after(back_cycle);
    expect_that(scoreboard.checked >= checked_before + 4 && first >= 0, $sformatf(
                "%0d symbols out after the last %s", scoreboard.checked - checked_before, kind));
    check_first_after(first, 4, 1.0, {"after the last ", kind});
    expect_that(landed >= writes, $sformatf(
                "%0d of %0d %s writes landed on a window sample in %0d tries",
                landed,
                writes,
                kind,
                attempts
                ));
    expect_that(comebacks == attempts, $sformatf(
                "back to tracking after %0d of %0d tries", comebacks, attempts));
    expect_that(race_untimed == 0, $sformatf(
                "%0d window samples left the window unit without timing", race_untimed));
    figures.push_back($sformatf(
                      "CTRL write seen %0d clocks after its call, %0d of %0d tries landed on a window sample, %0d held back in all, %0d without timing, %s",
                      latency,
                      landed,
                      attempts,
                      race_held,
                      race_untimed,
                      scoreboard.mer_summary()
                      ));
  endtask
