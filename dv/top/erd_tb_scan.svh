  // Background scan tests with a tuner model, included in erd_tb_top

  localparam logic [31:0] SCAN_PARK = 32'h01;
  localparam logic [31:0] SCAN_RESTORE = 32'h02;
  localparam int unsigned SCAN_SLOT_LSB = 4;
  localparam int unsigned EVENT_WARM_FAIL = 11;
  localparam int unsigned EVENT_RETUNE_TIMEOUT = 10;

  // Tuner model state
  erd_case scan_case;
  erd_ref_model scan_model;
  erd_scoreboard live_board;
  erd_scoreboard scan_board;
  bit tuned_away;
  bit feed_running;
  bit feed_paused;
  int unsigned live_line;
  int unsigned scan_line;
  int unsigned resume_line;
  int pause_line = -1;
  int park_ack_cycles;
  int restore_ack_cycles;
  int ack_fall_cycles;
  int retune_requests;
  int retune_acks;
  int slips_before_scan;
  int unsigned headers_at_request;
  longint unsigned request_cycle;
  longint unsigned ack_cycle;
  longint unsigned switch_cycle;

  // Handshake rules as the tuner sees them. The acknowledge reaches the block through a
  // two-flop synchronizer, so it must have been stable for three samples before the request
  // may move.
  a_retune_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      tb_if.retune_req
  ) |-> !tb_if.retune_ack && !$past(
      tb_if.retune_ack
  ) && !$past(
      tb_if.retune_ack, 2
  ))
  else tb_error("o_retune_req rose while the acknowledge could still read high");

  a_retune_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      tb_if.retune_req
  ) |-> tb_if.retune_ack && $past(
      tb_if.retune_ack
  ) && $past(
      tb_if.retune_ack, 2
  ))
  else tb_error("o_retune_req fell before the acknowledge could read high");

  a_tuner_follows :
  assert property (@(posedge clk) disable iff (!rst_n) tb_if.retune_ack != $past(
      tb_if.retune_ack
  ) |-> tb_if.retune_ack == tb_if.retune_req)
  else tb_error("tuner model moved its acknowledge against the request");

  // Tuner: odd requests tune away to the scanned channel, even ones tune back. The channel
  // changes with the rising acknowledge. A negative delay never acknowledges.
  task automatic tuner_run();
    forever begin
      @(posedge clk);
      if (tb_if.retune_req === 1'b1 && tb_if.retune_ack === 1'b0) begin
        int delay;
        retune_requests++;
        request_cycle = cycle;
        headers_at_request = monitor.headers;
        tb_note($sformatf("retune request %0d", retune_requests));
        delay = retune_requests % 2 == 1 ? park_ack_cycles : restore_ack_cycles;
        if (delay < 0) begin
          while (tb_if.rst_n === 1'b1) @(posedge clk);
          continue;
        end
        cycles(delay);
        #(urange(100, 2 * HALF_PERIOD_PS - 100));
        tuned_away = retune_requests % 2 == 1;
        switch_cycle = cycle;
        tb_if.retune_ack = 1'b1;
        ack_cycle = cycle;
        retune_acks++;
        tb_note($sformatf(
                "retune acknowledged, tuned to the %s channel", tuned_away ? "scanned" : "live"));
      end else if (tb_if.retune_req === 1'b0 && tb_if.retune_ack === 1'b1) begin
        cycles(ack_fall_cycles);
        #(urange(100, 2 * HALF_PERIOD_PS - 100));
        tb_if.retune_ack = 1'b0;
      end
    end
  endtask

  // Front end: one sample slot every 8 clocks. The live transmitter advances in every slot,
  // also while the scanned channel is delivered. The first slot after a channel change is
  // left empty, so that the first sample of a channel never meets the acknowledge in the
  // synchronizer and the count of accepted samples starts at line 0 of the new channel.
  // While paused the front end sends nothing and the live transmitter goes on, and a channel
  // change ends the pause.
  task automatic tuner_feed();
    bit away = 0;
    feed_running = 1;
    while (live_line < stimulus.samples.size() && feed_running) begin
      logic [2*IN_W-1:0] sample;
      bit send = 1;
      if (tuned_away != away) begin
        away = tuned_away;
        send = 0;
        feed_paused = 0;
        if (!away) resume_line = live_line + 1;
      end
      if (feed_paused) begin
        send = 0;
        if (!away && pause_line < 0) pause_line = int'(live_line);
      end
      if (away) begin
        if (scan_line >= scan_case.samples.size()) break;
        sample = send ? scan_case.samples[scan_line][2*IN_W-1:0] : '0;
        if (send) scan_line++;
      end else begin
        sample = stimulus.samples[live_line][2*IN_W-1:0];
      end
      live_line++;
      tb_if.s_tvalid <= send;
      tb_if.s_tdata  <= sample;
      @(posedge clk);
      tb_if.s_tvalid <= 1'b0;
      tb_if.s_tdata  <= 24'($urandom);
      cycles(7);
    end
    feed_running = 0;
  endtask

  // The symbol whose header is out when the switch is made still belongs to the old board
  task automatic switch_board(erd_scoreboard board);
    erd_symbol open_symbol = monitor.current;
    if (open_symbol != null) while (monitor.current == open_symbol) @(posedge clk);
    while (monitor.received.size() > 0) @(posedge clk);
    scoreboard = board;
  endtask

  // An accepted park drains the live channel with the pilots held, as a sleep does
  task automatic scan_write(logic [31:0] value, output bit error);
    int unsigned line = live_line;
    apb.write(REG_SCAN, value, error);
    if (!error && (value & SCAN_PARK) != 0 && !feed_paused) begin
      int held = last_captured(line);
      if (held < model.history_last) model.history_last = held;
      tb_note($sformatf("park: pilots held up to sent symbol %0d", model.history_last));
    end
  endtask

  task automatic scan_setup(bit start_feed);
    string path;
    retune_expected = 1;
    park_ack_cycles = plusarg_int("PARK_ACK_CYCLES", 2000);
    restore_ack_cycles = plusarg_int("RESTORE_ACK_CYCLES", 2000);
    ack_fall_cycles = plusarg_int("ACK_FALL_CYCLES", 300);
    live_board = scoreboard;
    if ($value$plusargs("SCAN_CASE=%s", path)) begin
      scan_case = new(path);
      if (!scan_case.load()) finish_test({"cannot load scanned case ", path});
      scan_model = new(scan_case, firmware);
      scan_board = new(scan_model);
    end
    firmware.configure(stimulus);
    if (plusarg_int("AUTO", 0))
      firmware.set_mode(int'(stimulus.param["mode"]), int'(stimulus.param["guard"]),
                        int'(stimulus.param["bw"]), 1);
    configure_tracking();
    firmware.commit();
    fork
      tuner_run();
    join_none
    if (!start_feed) return;
    firmware.enable();
    fork
      tuner_feed();
    join_none
  endtask

  // Tracking with a measured symbol rate: the timer needs 8 tracked periods
  task automatic scan_wait_tracking(int outputs);
    bit reached;
    logic [31:0] status;
    wait_state(ACQ_TRACK, ACQ_LOCKED, 60 * symbol_cycles(), reached);
    expect_that(reached, "live channel never tracked");
    while (live_board.checked < outputs && feed_running) @(posedge clk);
    firmware.read_status(status);
    expect_that(status[0] && live_board.checked >= outputs, $sformatf(
                "before the park: LOCK %0d, %0d live symbols out", status[0], live_board.checked));
  endtask

  task automatic wait_request(int number, longint unsigned timeout_cycles, string what);
    longint unsigned start = cycle;
    while (retune_requests < number && cycle - start < timeout_cycles) @(posedge clk);
    expect_that(retune_requests >= number, {"no retune request after ", what});
  endtask

  // Offsets read back against a channel's truth
  function automatic real carriers_of(logic [31:0] word, erd_case channel);
    return real'($signed(word)) / (2.0 ** 32) * channel.param["fft_size"];
  endfunction

  function automatic real timing_error(erd_case channel, real estimate, real upto_1x);
    real period = channel.param["fft_size"] + channel.param["guard_length"];
    real best = 1e9;
    foreach (channel.symbols[s]) begin
      real error;
      if (channel.symbols[s].boundary > upto_1x) continue;
      error = estimate - (channel.symbols[s].boundary + 11.0);
      error = error - period * $floor(error / period + 0.5);
      if ((error < 0 ? -error : error) < (best < 0 ? -best : best)) best = error;
    end
    return best;
  endfunction

  // The integer step finds round(cfo) once the fractional part, within half a carrier, is out
  function automatic int integer_offset(erd_case channel);
    return $rtoi($floor(channel.param["cfo_carriers"] + 0.5));
  endfunction

  task automatic check_offsets(erd_case channel, string name, bit full);
    logic [31:0] data;
    real cfo;
    real sco_truth = (1.0 / (1.0 + channel.param["sco_ppm"] * 1e-6) - 1.0) * 1e6;
    real sco;
    real timing;
    int offset;
    int timing_word;
    int slips;

    read_register(REG_CFO_EST, data);
    cfo = carriers_of(data, channel);
    read_register(REG_INT_EST, data);
    offset = int'($signed(data[INT_OFS_W-1:0]));
    expect_that(
        offset == integer_offset(channel), $sformatf(
        "%s: INT_EST %0d, channel offset %.2f carriers", name, offset, channel.param["cfo_carriers"]
        ));
    expect_that(
        cfo - channel.param["cfo_carriers"] < 0.05 && channel.param["cfo_carriers"] - cfo < 0.05,
        $sformatf("%s: CFO_EST %.3f carriers, true %.3f", name, cfo, channel.param["cfo_carriers"]
        ));
    figures.push_back($sformatf(
                      "%s: CFO_EST %.3f carriers (true %.3f), INT_EST %0d",
                      name,
                      cfo,
                      channel.param["cfo_carriers"],
                      offset
                      ));
    if (!full) return;

    // Each slip at this drift moves the window by one sample against the receiver's samples
    read_count(8, slips);
    slips -= slips_before_scan;
    read_register(REG_TIMING_EST, data);
    timing_word = int'(data[13:0]);
    timing = timing_error(channel, real'(timing_word), real'(scan_line) / 2.0);
    expect_that(
        timing < 1.5 + slips && timing > -1.5 - slips &&
            real'(timing_word) < channel.param["fft_size"] + channel.param["guard_length"],
        $sformatf(
        "%s: TIMING_EST %0d, %.2f samples from the nearest true boundary", name, timing_word, timing
        ));
    read_register(REG_SCO_EST, data);
    sco = real'($signed(data)) / (2.0 ** 30) * 1e6;
    expect_that(sco - sco_truth < 4.0 && sco_truth - sco < 4.0, $sformatf(
                "%s: SCO_EST %.2f ppm, true %.2f ppm", name, sco, sco_truth));
    figures.push_back($sformatf(
                      "%s: TIMING_EST %0d (error %.2f samples, %0d slips), SCO_EST %.2f ppm (true %.2f)",
                      name,
                      timing_word,
                      timing,
                      slips,
                      sco,
                      sco_truth
                      ));
    read_register(REG_DETECT, data);
    expect_that(
        int'(data[1:0]) == int'(channel.param["mode"]) &&
                int'(data[3:2]) == int'(channel.param["guard"]) &&
                data[5] == firmware.shadow.auto_mode,
        $sformatf(
        "%s: DETECT 0x%02h, channel mode %0d guard %0d",
        name,
        data[5:0],
        int'(channel.param["mode"]),
        int'(channel.param["guard"])
        ));
  endtask

  // Wait until the live input is halfway through the receiver window of a symbol after
  // `after`, and return that symbol's position in the stimulus
  task automatic wait_window_middle(int after, output int position);
    int fft_size = int'(stimulus.param["fft_size"]);
    int guard_length = int'(stimulus.param["guard_length"]);
    int advance = guard_length / 8 > 8 ? guard_length / 8 : 8;
    real time_1x;
    do begin
      @(posedge clk);
      time_1x  = real'(stimulus.timeline(live_line)) / 2.0;
      position = stimulus.symbol_at(time_1x);
    end while (feed_running && (position <= after ||
               time_1x < stimulus.symbols[position].useful - advance + fft_size / 2 ||
               time_1x > stimulus.symbols[position].useful - advance + 5 * fft_size / 8));
  endtask

  // Park the live channel, acquire the scanned one, restore. With a late acknowledge the
  // tuner stays on the scanned channel for several symbol periods after the restore. With
  // STOP_AT_PARK the front end stops in the clock of the park write, and with STOP_LATE
  // between the two boundaries of the park's wait, each time halfway through a window. The
  // input stays silent until the tuner has moved, so the park must end its wait on the dropout
  // time, drain the held symbols, and the slot timer must carry the live channel through the
  // silence. SCAN_SYMBOLS=0 restores as soon as the park's handshake has ended.
  // STOP_BEFORE_WINDOW moves the stop into a guard, that many input samples before the window
  // opens. RESTORE_AFTER_LOCK restores that many symbol periods after the scanned channel
  // locks, while its output is still held, and RESTORE_LIMIT bounds the warm start after the
  // restore. PARK_AFTER_BATCH parks only once the live loop word is batch-driven.
  task automatic test_scan();
    int scan_symbols = plusarg_int("SCAN_SYMBOLS", 10);
    int after_symbols = plusarg_int("AFTER_SYMBOLS", 6);
    bit late = plusarg_int("LATE_ACK", 0);
    bit stop_late = plusarg_int("STOP_LATE", 0);
    bit stop = plusarg_int("STOP_AT_PARK", 0) || stop_late;
    int request_limit = plusarg_int("REQUEST_LIMIT", 0);
    int stop_before = plusarg_int("STOP_BEFORE_WINDOW", 0);
    int restore_after_lock = plusarg_int("RESTORE_AFTER_LOCK", -1);
    real restore_limit = plusarg_real("RESTORE_LIMIT", 0.0);
    int first_symbols = plusarg_int("FIRST_SYMBOLS", 4);
    int position;
    int last_whole = -1;
    int boundaries_in_wait = 0;
    longint unsigned stop_cycle;
    int dropouts_before;
    real margin = plusarg_real("MER_MARGIN", 1.0);
    int offset_before;
    int headers_at_park;
    int headers_at_restore;
    int drained;
    int live_before;
    int unmatched_before;
    int locks_before;
    int first;
    int value;
    longint unsigned park_cycle;
    longint unsigned restore_cycle;
    logic [31:0] data;
    logic [31:0] status;
    bit error;

    scan_setup(1);
    if (scan_case == null) return;
    scan_wait_tracking(6);
    check_offsets(stimulus, "live before the park", 0);

    // Park: the held symbols drain, then the request rises
    read_count(0, locks_before);
    read_count(8, slips_before_scan);
    read_count(3, dropouts_before);
    offset_before = model.index_offset;
    if (plusarg_int("PARK_AFTER_BATCH", 0)) wait_sco_batch(80 * symbol_cycles());
    if (stop && stop_before > 0) wait_before_window(stop_before, position);
    else if (stop) wait_window_middle(-1, position);
    headers_at_park = monitor.headers;
    park_cycle = cycle;
    stop_cycle = cycle;
    feed_paused = stop && !stop_late;
    scan_write(SCAN_PARK, error);
    expect_that(!error, "PARK in tracking refused");
    if (stop_late) begin
      wait_window_middle(position, position);
      stop_cycle  = cycle;
      feed_paused = 1;
    end
`ifndef ERD_TB_GATE
    foreach (race_boundary_cycles[b])
    if (race_boundary_cycles[b] > park_cycle && race_boundary_cycles[b] <= stop_cycle)
      boundaries_in_wait++;
`else
    expect_that(!stop, "the park stop cases count boundaries on RTL signals");
`endif
    wait_request(1, 8 * symbol_cycles(), "the park");
    if (retune_requests < 1) return;
    drained = headers_at_request - headers_at_park;
    figures.push_back($sformatf(
                      "%0d held symbols out in the %0d cycles from PARK to the request",
                      drained,
                      request_cycle - park_cycle
                      ));
    expect_that(drained >= 3, $sformatf("%0d symbols drained before the retune request", drained));
    if (stop) begin
      int dropouts;
      read_count(3, dropouts);
      expect_that(dropouts == dropouts_before, $sformatf(
                  "DROPOUT counted %0d times for the park as the input stopped",
                  dropouts - dropouts_before
                  ));
      expect_that(boundaries_in_wait == int'(stop_late), $sformatf(
                  "%0d boundaries between the park and the stop, %0d wanted",
                  boundaries_in_wait,
                  int'(stop_late)
                  ));
      expect_that(request_limit > 0 && request_cycle - stop_cycle <= longint'(request_limit),
                  $sformatf(
                  "retune request %0d cycles after the input stopped, limit %0d",
                  request_cycle - stop_cycle,
                  request_limit
                  ));
      figures.push_back($sformatf(
                        "input stopped %0d cycles after the park, %0d boundaries between, retune request %0d cycles after the stop",
                        stop_cycle - park_cycle,
                        boundaries_in_wait,
                        request_cycle - stop_cycle
                        ));
      expect_that(pause_line >= 0, "no input line held back after the stop");
      if (pause_line >= 0) last_whole = last_whole_window(pause_line);
      expect_that(last_whole >= 0, "the stop lies too close to a window end to tell the last whole window");
    end
    firmware.read_status(status);
    expect_that(status[11:8] == ACQ_SCAN, $sformatf("ACQ_STATE %0d while parked", status[11:8]));
    if (stop) check_first_after(first_result_after(park_cycle), drained, margin, "drained after the stop");
    switch_board(scan_board);
    live_before = live_board.checked;

    // Every window captured whole before the stop has left the block, and the window that
    // the stop cut has not
    if (stop && last_whole >= 0) begin
      int first_sent = live_board.results.size() > 0 ? live_board.results[0].tx_index : 0;
      for (int sent = first_sent; sent <= last_whole; sent++)
        expect_that(live_board.result_of(sent) >= 0, $sformatf(
                    "sent symbol %0d, captured whole before the stop, never left the block", sent));
      foreach (live_board.results[i])
        expect_that(live_board.results[i].tx_index <= last_whole, $sformatf(
                    "sent symbol %0d left the block, but the stop cut its window",
                    live_board.results[i].tx_index
                    ));
      expect_that(live_board.drop_flags == 0, $sformatf(
                  "%0d live symbols flagged DROP", live_board.drop_flags));
      figures.push_back($sformatf(
                        "last whole window before the stop: sent symbol %0d, last live output before the request: sent symbol %0d",
                        last_whole,
                        live_board.results.size() > 0 ?
                            live_board.results[live_board.results.size()-1].tx_index : -1
                        ));
    end

    // Scanned channel, cold
    while (retune_acks < 1) @(posedge clk);
    apb.read_ok(REG_SCAN, data);
    expect_that(data[1] && !data[2] && data[4] == 0, $sformatf(
                "SCAN reads 0x%02h after parking into slot 0", data[4:0]));
    if (restore_after_lock >= 0) begin
      wait_scan_lock(restore_after_lock);
      scan_symbols = 0;
    end
    while (scan_board.checked < scan_symbols && feed_running &&
           cycle - ack_cycle < 96 * symbol_cycles())
      @(posedge clk);
    expect_that(
        scan_board.checked >= scan_symbols, $sformatf(
        "%0d symbols of the scanned channel out, %0d expected", scan_board.checked, scan_symbols));
    expect_that(live_board.checked == live_before, "a live symbol was output during the scan");
    if (scan_symbols > 0) begin
      check_offsets(scan_case, "scanned", 1);
      read_count(0, value);
      expect_that(value > locks_before, $sformatf(
                  "LOCK_ACQUIRED count %0d after the scanned channel, %0d before the park",
                  value,
                  locks_before
                  ));
      expect_that(scan_board.results.size() > 0 && scan_board.results[0].gap,
                  "first symbol of the scanned channel without GAP");

      // The scanned channel starts cold at 12 ppm, and the MER target at a sampling-clock
      // offset holds only once the loop has settled, so its MER is reported and not checked
      figures.push_back($sformatf(
                        "scanned channel: %0d symbols, MER %.2f dB, genie %.2f dB",
                        scan_board.checked,
                        scan_board.mer_db(),
                        scan_board.genie_mer_db()
                        ));
    end else begin
      do begin
        cycles(256);
        apb.read_ok(REG_SCAN, data);
      end while (data[0] && cycle - ack_cycle < 4 * symbol_cycles());
      expect_that(!data[0], $sformatf("SCAN reads 0x%02h, the park handshake still busy", data[4:0]));
    end

    // Restore: nothing more of the scanned channel, the live one found at its predicted place
    restore_cycle = cycle;
    scan_write(SCAN_RESTORE, error);
    expect_that(!error, "RESTORE of slot 0 refused");
    headers_at_restore = monitor.headers;
    scan_write(SCAN_RESTORE, error);
    expect_that(error, "RESTORE while the restore is busy accepted");
    switch_board(live_board);
    unmatched_before = live_board.unmatched;
    wait_request(2, 4 * symbol_cycles(), "the restore");
    while (retune_acks < 2 && cycle - restore_cycle < RETUNE_TIMEOUT_CLKS) begin
      cycles(symbol_cycles() / 8);
      read_count(EVENT_WARM_FAIL, value);
      expect_that(value == 0, $sformatf(
                  "WARM_FAIL count %0d before the tuner acknowledged the restore", value));
    end
    figures.push_back(
        $sformatf("restore acknowledged %0d cycles after the write", ack_cycle - restore_cycle));
    if (late && retune_acks >= 2) cover_scan(SCAN_OUTCOME_LATE_ACK);
    expect_that(monitor.headers == headers_at_restore, $sformatf(
                "%0d headers between RESTORE and the tuner acknowledge",
                monitor.headers - headers_at_restore
                ));
    while (live_board.checked < live_before + after_symbols && feed_running &&
           cycle - ack_cycle < 24 * symbol_cycles())
      @(posedge clk);
    feed_running = 0;
    cycles(64);

    // Output after the restore
    expect_that(live_board.checked >= live_before + after_symbols, $sformatf(
                "%0d live symbols after the restore, %0d expected",
                live_board.checked - live_before,
                after_symbols
                ));
    expect_that(
        live_board.unmatched == unmatched_before, $sformatf(
        "%0d symbols after RESTORE match no live symbol", live_board.unmatched - unmatched_before));
    first = -1;
    foreach (live_board.results[i])
      if (first < 0 && live_board.results[i].first_cycle > restore_cycle) first = i;
    expect_that(first >= 0, "no live symbol after the restore");
    read_count(EVENT_WARM_FAIL, value);
    figures.push_back($sformatf("WARM_FAIL count %0d after the restore", value));
    if (!late) expect_that(value == 0, $sformatf("WARM_FAIL count %0d after the restore", value));
    if (first >= 0) begin
      erd_result result = live_board.results[first];
      expect_that(result.gap, "first symbol after the restore without GAP");
      if (value == 0) begin
        if (result.gap && model.index_offset == offset_before) cover_scan(SCAN_OUTCOME_RESTORE);
        expect_that(model.index_offset == offset_before, $sformatf(
                    "index offset %0d after the restore, %0d before: the gap was not counted",
                    model.index_offset,
                    offset_before
                    ));
        figures.push_back($sformatf(
                          "first symbol after the restore: index %0d, sent %0d, GAP, %.2f symbol periods after input resumed",
                          result.index,
                          result.tx_index,
                          warm_start_figure(
                              resume_line, result
                          )
                          ));
      end
      if (restore_limit > 0.0)
        expect_that(warm_start_figure(resume_line, result) <= restore_limit, $sformatf(
                    "first window after the restore %.2f symbol periods after the tuner came back, limit %.1f",
                    warm_start_figure(resume_line, result),
                    restore_limit
                    ));
      check_first_after(first, first_symbols, margin, "after the restore");
    end
    expect_that(live_board.mer_db() >= live_board.genie_mer_db() - margin, $sformatf(
                "live MER %.2f dB, genie %.2f dB", live_board.mer_db(), live_board.genie_mer_db()));
    figures.push_back($sformatf("live channel: %s", live_board.mer_summary()));

    // Restored offsets (INT_EST from the slot) and the handshake at rest
    check_offsets(stimulus, "live after the restore", 0);
    read_count(EVENT_RETUNE_TIMEOUT, value);
    expect_that(value == 0, $sformatf("RETUNE_TIMEOUT count %0d", value));
    firmware.read_status(status);
    apb.read_ok(REG_SCAN, data);
    expect_that(status[11:8] != ACQ_SCAN && !data[0], $sformatf(
                "ACQ_STATE %0d, SCAN 0x%02h after the restore", status[11:8], data[4:0]));
    expect_that(retune_requests == 2 && !tb_if.retune_req, $sformatf(
                "%0d retune requests, request %0d at the end", retune_requests, tb_if.retune_req));
  endtask

  // A retune acknowledge that never comes
  task automatic test_scan_timeout();
    int value;
    logic [31:0] data;
    logic [31:0] status;
    bit error;

    scan_setup(1);
    scan_wait_tracking(6);
    apb.write_ok(REG_IRQ_MASK, 32'h1 << EVENT_RETUNE_TIMEOUT);
    apb.write_ok(REG_IRQ_STATUS, 32'h1FFF);
    cycles(4);
    expect_that(tb_if.irq === 1'b0, "o_irq high before the park");
    scan_write(SCAN_PARK, error);
    expect_that(!error, "PARK in tracking refused");
    wait_request(1, 8 * symbol_cycles(), "the park");
    if (retune_requests < 1) return;

    // Not before 2^18 clocks, then once
    while (cycle < request_cycle + RETUNE_TIMEOUT_CLKS - 2048) @(posedge clk);
    read_count(EVENT_RETUNE_TIMEOUT, value);
    read_register(REG_IRQ_STATUS, data);
    expect_that(value == 0 && !data[EVENT_RETUNE_TIMEOUT] && tb_if.irq === 1'b0, $sformatf(
                "RETUNE_TIMEOUT %0d, IRQ_STATUS 0x%04h 2048 cycles before the timeout", value, data
                ));
    while (cycle < request_cycle + RETUNE_TIMEOUT_CLKS + 2048) @(posedge clk);
    read_count(EVENT_RETUNE_TIMEOUT, value);
    read_register(REG_IRQ_STATUS, data);
    firmware.read_status(status);
    expect_that(value == 1, $sformatf("RETUNE_TIMEOUT count %0d after the timeout", value));
    if (value == 1) cover_scan(SCAN_OUTCOME_TIMEOUT);
    expect_that(data[EVENT_RETUNE_TIMEOUT], $sformatf("IRQ_STATUS 0x%04h after the timeout", data));
    expect_that(tb_if.irq === 1'b1, "o_irq low after the timeout");
    expect_that(
        status[11:8] == ACQ_SCAN && tb_if.retune_req === 1'b1, $sformatf(
        "not parked after the timeout: ACQ_STATE %0d, request %0d", status[11:8], tb_if.retune_req
        ));
    figures.push_back($sformatf(
                      "RETUNE_TIMEOUT %0d, IRQ_STATUS 0x%04h, ACQ_STATE %0d, %0d headers since the request",
                      value,
                      data,
                      status[11:8],
                      monitor.headers - headers_at_request
                      ));
    expect_that(monitor.headers == headers_at_request,
                "output while parked without an acknowledge");

    // Interrupt clears with the bit
    apb.write_ok(REG_IRQ_STATUS, 32'h1 << EVENT_RETUNE_TIMEOUT);
    cycles(4);
    expect_that(tb_if.irq === 1'b0, "o_irq still high after RETUNE_TIMEOUT was cleared");
    feed_running = 0;
  endtask

  task automatic expect_scan_refused(logic [31:0] value, string what);
    bit error;
    int requests = retune_requests;
    scan_write(value, error);
    expect_that(error, $sformatf("%s: SCAN write of 0x%02h accepted", what, value));
    if (error) cover_scan(SCAN_OUTCOME_REFUSAL);
    cycles(1024);
    expect_that(retune_requests == requests, $sformatf(
                "%s: a retune request followed the refused write", what));
  endtask

  // Refused SCAN writes: PSLVERR, no request, slot state kept
  task automatic test_scan_refuse();
    logic [31:0] data;
    logic [31:0] status;
    longint unsigned start;
    int live_before;
    bit error;

    // Disabled, then enabled without input
    scan_setup(0);
    expect_scan_refused(SCAN_PARK, "PARK while disabled");
    firmware.enable();
    cycles(2000);
    expect_scan_refused(SCAN_PARK, "PARK with no input");
    expect_scan_refused(SCAN_RESTORE, "RESTORE from an empty slot");
    fork
      tuner_feed();
    join_none

    // Tracking with a measured symbol rate
    scan_wait_tracking(6);
    expect_scan_refused(SCAN_PARK | SCAN_RESTORE, "PARK with RESTORE");
    expect_scan_refused(SCAN_RESTORE, "RESTORE from empty slot 0");
    expect_scan_refused(SCAN_RESTORE | (32'h1 << SCAN_SLOT_LSB), "RESTORE from empty slot 1");
    apb.read_ok(REG_SCAN, data);
    expect_that(data[2:1] == 0, $sformatf("SCAN 0x%02h after refused writes", data[4:0]));

    // Park into slot 1, a restore while the park is busy
    scan_write(SCAN_PARK | (32'h1 << SCAN_SLOT_LSB), error);
    expect_that(!error, "PARK into slot 1 in tracking refused");
    scan_write(SCAN_RESTORE | (32'h1 << SCAN_SLOT_LSB), error);
    expect_that(error, "RESTORE of the slot being parked accepted");
    wait_request(1, 8 * symbol_cycles(), "the park");
    while (retune_acks < 1) @(posedge clk);
    cycles(64);
    apb.read_ok(REG_SCAN, data);
    expect_that(data[2] && !data[1] && data[4], $sformatf(
                "SCAN reads 0x%02h after parking into slot 1", data[4:0]));
    expect_scan_refused(SCAN_RESTORE, "RESTORE from empty slot 0 while slot 1 is parked");
    expect_scan_refused(SCAN_PARK, "PARK during the cold start of the scanned channel");

    // Sleep while the scanned channel is being acquired: going to sleep, asleep, waking
    firmware.control(1, 1, 0);
    expect_scan_refused(SCAN_RESTORE | (32'h1 << SCAN_SLOT_LSB), "RESTORE while going to sleep");
    start = cycle;
    do firmware.read_status(status); while (!status[7] && cycle - start < 100_000);
    expect_that(status[7], "not asleep after the sleep request");
    expect_scan_refused(SCAN_RESTORE | (32'h1 << SCAN_SLOT_LSB), "RESTORE while asleep");
    firmware.control(1, 0, 0);
    expect_scan_refused(SCAN_RESTORE | (32'h1 << SCAN_SLOT_LSB), "RESTORE while waking");
    start = cycle;
    do firmware.read_status(status); while (!status[6] && cycle - start < 100_000);
    expect_that(status[6] && !status[7], $sformatf("STATUS 0x%08h after the wake", status));
    cycles(256);
    apb.read_ok(REG_SCAN, data);
    expect_that(data[2], $sformatf("SCAN reads 0x%02h after sleep, slot 1 lost", data[4:0]));

    // The restore is taken once awake, unless a refused write started one already
    switch_board(live_board);
    live_before = live_board.checked;
    if (retune_requests == 1) begin
      scan_write(SCAN_RESTORE | (32'h1 << SCAN_SLOT_LSB), error);
      expect_that(!error, "RESTORE of slot 1 refused once awake");
    end
    wait_request(2, 4 * symbol_cycles(), "the restore");
    start = cycle;
    while (live_board.checked == live_before && feed_running &&
           cycle - start < 20 * symbol_cycles())
      @(posedge clk);
    expect_that(live_board.checked > live_before, "no live symbol after the restore");
    figures.push_back($sformatf(
                      "refusals checked, %0d failures, %0d live symbols, %s",
                      failures.size(),
                      live_board.checked,
                      live_board.mer_summary()
                      ));
    feed_running = 0;
  endtask

  // A park in the first symbols of tracking, before the timer has measured 8 periods
  task automatic test_scan_park_early();
    bit reached;
    logic [31:0] data;
    scan_setup(1);
    wait_state(ACQ_TRACK, ACQ_LOCKED, 60 * symbol_cycles(), reached);
    expect_that(reached, "live channel never tracked");
    figures.push_back($sformatf("PARK written %0d live symbols into tracking", live_board.checked));
    expect_scan_refused(SCAN_PARK, "PARK before the symbol rate is measured");
    apb.read_ok(REG_SCAN, data);
    expect_that(data[2:1] == 0, $sformatf("SCAN 0x%02h after the refused park", data[4:0]));
    feed_running = 0;
  endtask

  // Last fall of SCAN.BUSY as the scan unit drives it
  longint unsigned scan_busy_fall_cycle;

`ifndef ERD_TB_GATE
  logic scan_busy_q;

  always @(posedge clk) begin
    if (tb_if.rst_n === 1'b1 && scan_busy_q === 1'b1 && dut.u_acq.o_scan_busy === 1'b0)
      scan_busy_fall_cycle = cycle;
    scan_busy_q = dut.u_acq.o_scan_busy;
  end
`endif

  // CTRL.ENABLE cleared while a park waits for its boundaries with the input running, then
  // while a park whose input stopped at the write waits for the FFT or its drain. Each park
  // must end with the disable, with SCAN idle, no slot valid and no retune request, and the
  // branch must acquire the live channel cold once enabled again. FIRST_PHASE=1 runs the
  // stopped case alone.
  task automatic test_scan_park_disable();
    int first_phase = plusarg_int("FIRST_PHASE", 0);
    int after_symbols = plusarg_int("AFTER_SYMBOLS", 4);
    int stop_wait = plusarg_int("STOP_WAIT_CYCLES", 6000);
    real margin = plusarg_real("MER_MARGIN", 1.0);
    int position;
    int live_before;
    int unmatched_before;
    int first;
    int value;
    int scan_state;
    longint unsigned park_cycle;
    longint unsigned disable_cycle;
    longint unsigned enable_cycle;
    logic [31:0] data;
    logic [31:0] status;
    bit error;

    scan_setup(1);
    retune_expected = 0;
    scan_wait_tracking(6);

    for (int phase = first_phase; phase < 2; phase++) begin
      bit stopped = phase == 1;
      string what = stopped ? "input stopped" : "input running";

      // Park, then disable before the drain has ended
      if (stopped) wait_window_middle(-1, position);
      park_cycle  = cycle;
      feed_paused = stopped;
      scan_write(SCAN_PARK, error);
      expect_that(!error, {what, ": PARK in tracking refused"});
      cycles(stopped ? stop_wait : symbol_cycles() / 2);
      scan_state = -1;
`ifndef ERD_TB_GATE
      scan_state = int'(dut.u_acq.u_scan.state_r);
      if (stopped)
        expect_that(scan_state inside {2, 3}, $sformatf(
                    "%s: park in scan state %0d at the disable, waiting for the FFT or its drain expected",
                    what,
                    scan_state
                    ));
      else
        expect_that(scan_state == 1, $sformatf(
                    "%s: park in scan state %0d at the disable, waiting for its boundaries expected",
                    what,
                    scan_state
                    ));
`endif
      firmware.control(0, 0, 0);
      cycles(4);
      disable_cycle = race_write_cycles[$];
`ifndef ERD_TB_GATE
      expect_that(scan_busy_fall_cycle > disable_cycle && scan_busy_fall_cycle <= disable_cycle + 2,
                  $sformatf(
                  "%s: SCAN.BUSY fell %0d clocks after the access phase of the disable, 2 allowed",
                  what,
                  longint'(scan_busy_fall_cycle) - longint'(disable_cycle)
                  ));
`endif
      apb.read_ok(REG_SCAN, data);
      expect_that(!data[0] && data[2:1] == 0, $sformatf(
                  "%s: SCAN reads 0x%02h just after the disable, idle with no slot expected",
                  what,
                  data[4:0]
                  ));

      // Longer than the park would have taken to its request
      cycles(2 * symbol_cycles());
      apb.read_ok(REG_SCAN, data);
      firmware.read_status(status);
      expect_that(
          !data[0] && data[2:1] == 0 && status[11:8] == ACQ_IDLE, $sformatf(
          "%s: SCAN 0x%02h, ACQ_STATE %0d two symbol periods after the disable",
          what,
          data[4:0],
          status[11:8]
          ));
      expect_that(retune_requests == 0 && tb_if.retune_req === 1'b0, $sformatf(
                  "%s: %0d retune requests after the disabled park", what, retune_requests));
      figures.push_back($sformatf(
                        "%s: disabled %0d clocks after PARK in scan state %0d, BUSY fell %0d clocks after the write, then SCAN 0x%02h, ACQ_STATE %0d",
                        what,
                        disable_cycle - park_cycle,
                        scan_state,
                        longint'(scan_busy_fall_cycle) - longint'(disable_cycle),
                        data[4:0],
                        status[11:8]
                        ));

      // Enabled again: a cold start on the live channel
      feed_paused = 0;
      live_before = live_board.checked;
      unmatched_before = live_board.unmatched;
      enable_cycle = cycle;
      firmware.control(1, 0, 0);
      while (live_board.checked < live_before + after_symbols + 2 && feed_running &&
             cycle - enable_cycle < 52 * symbol_cycles())
        @(posedge clk);
      expect_that(live_board.checked >= live_before + after_symbols + 2, $sformatf(
                  "%s: %0d live symbols after the enable, %0d expected",
                  what,
                  live_board.checked - live_before,
                  after_symbols + 2
                  ));
      expect_that(live_board.unmatched == unmatched_before, $sformatf(
                  "%s: %0d symbols after the enable match no live symbol",
                  what,
                  live_board.unmatched - unmatched_before
                  ));
      first = first_result_after(enable_cycle);
      expect_that(first >= 0, {what, ": no live symbol after the enable"});
      if (first >= 0) begin
        expect_that(live_board.results[first].gap, {what, ": first symbol after the enable without GAP"});
        check_first_after(first, after_symbols, margin, {what, ", after the enable"});
        figures.push_back($sformatf(
                          "%s: first symbol %.1f symbol periods after the enable, %s",
                          what,
                          real'(live_board.results[first].first_cycle - enable_cycle) /
                              real'(symbol_cycles()),
                          live_board.mer_summary()
                          ));
      end
      if (!stopped) scan_wait_tracking(live_board.checked + 2);
    end

    read_count(EVENT_RETUNE_TIMEOUT, value);
    expect_that(value == 0, $sformatf("RETUNE_TIMEOUT count %0d", value));
    feed_running = 0;
  endtask

  // Wake with the tuner on the live channel: a cold start there must output after_symbols
  // symbols, the first with GAP and each within 1 dB of the genie
  task automatic wake_to_live(int after_symbols, output int live_before);
    longint unsigned wake_cycle;
    int first = -1;
    live_before = live_board.checked;
    firmware.control(1, 0, 0);
    wake_cycle = cycle;
    // The cold start takes about 37 symbol periods to its first output, with the SCO
    // hold released at tracking symbol 9, so the wait allows 52
    while (live_board.checked < live_before + after_symbols && feed_running &&
           cycle - wake_cycle < 52 * symbol_cycles())
      @(posedge clk);
    expect_that(live_board.checked >= live_before + after_symbols, $sformatf(
                "%0d live symbols after the wake, %0d expected",
                live_board.checked - live_before,
                after_symbols
                ));
    foreach (live_board.results[i])
      if (first < 0 && live_board.results[i].first_cycle > wake_cycle) first = i;
    if (first >= 0) begin
      expect_that(live_board.results[first].gap, "first symbol after the wake without GAP");
      check_first_after(first, after_symbols, 1.0, "after the wake");
    end
  endtask

  // CTRL.SLEEP written just after a park, with a tuner that never acknowledges. The sleep waits
  // for the park drain and is taken once the park waits for the tuner. The request stays high
  // through the sleep, and the wake is a cold start on the live channel, where the tuner stayed.
  task automatic test_scan_sleep();
    int asleep_limit = plusarg_int("ASLEEP_LIMIT", 4400);
    int after_symbols = plusarg_int("AFTER_SYMBOLS", 4);
    int headers_at_park;
    int live_before;
    int value;
    longint unsigned asleep_cycle;
    logic [31:0] data;
    logic [31:0] status;
    bit error;

    scan_setup(1);
    scan_wait_tracking(6);
    headers_at_park = monitor.headers;
    scan_write(SCAN_PARK, error);
    expect_that(!error, "PARK in tracking refused");
    firmware.control(1, 1, 0);
    wait_request(1, 8 * symbol_cycles(), "the park");
    if (retune_requests < 1) return;
    expect_that(headers_at_request - headers_at_park >= 3, $sformatf(
                "%0d symbols drained before the retune request",
                headers_at_request - headers_at_park
                ));

    // Asleep while the request waits
    do firmware.read_status(status);
    while (!status[7] && cycle - request_cycle < RETUNE_TIMEOUT_CLKS);
    asleep_cycle = cycle;
    apb.read_ok(REG_SCAN, data);
    figures.push_back($sformatf(
                      "%0d symbols drained, asleep %0d clocks after the retune request, request %0d, SCAN 0x%02h",
                      headers_at_request - headers_at_park,
                      asleep_cycle - request_cycle,
                      tb_if.retune_req,
                      data[4:0]
                      ));
    expect_that(status[7], "not asleep with the park waiting for the tuner");
    if (!status[7]) return;
    expect_that(asleep_cycle - request_cycle <= longint'(asleep_limit), $sformatf(
                "asleep %0d clocks after the retune request, %0d allowed",
                asleep_cycle - request_cycle,
                asleep_limit
                ));
    expect_that(tb_if.retune_req === 1'b1, "retune request dropped without an acknowledge");
    expect_that(data[0] && data[1], $sformatf(
                "SCAN reads 0x%02h asleep, the handshake busy and slot 0 valid expected", data[4:0]));

    // Wake: cold start on the live channel, the handshake still open
    wake_to_live(after_symbols, live_before);
    read_count(EVENT_RETUNE_TIMEOUT, value);
    apb.read_ok(REG_SCAN, data);
    figures.push_back($sformatf(
                      "after the wake: %0d live symbols, RETUNE_TIMEOUT %0d, request %0d, SCAN 0x%02h, %s",
                      live_board.checked - live_before,
                      value,
                      tb_if.retune_req,
                      data[4:0],
                      live_board.mer_summary()
                      ));
    expect_that(value == 1, $sformatf("RETUNE_TIMEOUT count %0d", value));
    expect_that(tb_if.retune_req === 1'b1 && data[0] && data[1], $sformatf(
                "request %0d, SCAN 0x%02h after the wake, the open handshake expected",
                tb_if.retune_req,
                data[4:0]
                ));
    expect_scan_refused(SCAN_PARK, "PARK while the last park waits for the tuner");
    feed_running = 0;
  endtask

  // CTRL.SLEEP written while a restore waits for a tuner that answers only after the block is
  // asleep. The restore must load nothing and keep its slot, and the wake is a cold start on
  // the live channel, to which the tuner has come back.
  task automatic test_scan_sleep_restore();
    int after_symbols = plusarg_int("AFTER_SYMBOLS", 4);
    int live_before;
    int value;
    logic [31:0] data;
    logic [31:0] status;
    bit error;

    scan_setup(1);
    scan_wait_tracking(6);
    scan_write(SCAN_PARK, error);
    expect_that(!error, "PARK in tracking refused");
    wait_request(1, 8 * symbol_cycles(), "the park");
    if (retune_requests < 1) return;
    switch_board(scan_board);
    while (retune_acks < 1) @(posedge clk);
    do apb.read_ok(REG_SCAN, data);
    while (data[0] && cycle - ack_cycle < 4 * symbol_cycles());
    expect_that(!data[0] && data[1], $sformatf("SCAN reads 0x%02h after the park", data[4:0]));

    // Restore, then a sleep before the acknowledge
    scan_write(SCAN_RESTORE, error);
    expect_that(!error, "RESTORE of slot 0 refused");
    wait_request(2, 4 * symbol_cycles(), "the restore");
    if (retune_requests < 2) return;
    firmware.control(1, 1, 0);
    do firmware.read_status(status);
    while (!status[7] && retune_acks < 2);
    expect_that(status[7] && retune_acks < 2, $sformatf(
                "ASLEEP %0d with %0d acknowledges, asleep before the restore's acknowledge expected",
                status[7],
                retune_acks
                ));

    // The late acknowledge ends the handshake and loads nothing
    while (retune_acks < 2) @(posedge clk);
    do apb.read_ok(REG_SCAN, data);
    while (data[0] && cycle - ack_cycle < symbol_cycles());
    firmware.read_status(status);
    read_count(EVENT_WARM_FAIL, value);
    figures.push_back($sformatf(
                      "restore acknowledged while asleep: SCAN 0x%02h, ASLEEP %0d, ACQ_STATE %0d, request %0d",
                      data[4:0],
                      status[7],
                      status[11:8],
                      tb_if.retune_req
                      ));
    expect_that(!data[0] && data[1], $sformatf(
                "SCAN reads 0x%02h after the overtaken restore, slot 0 valid and idle expected",
                data[4:0]
                ));
    expect_that(status[7] && status[11:8] == ACQ_SLEEP, $sformatf(
                "STATUS 0x%08h after the overtaken restore, still asleep expected", status));
    expect_that(!tb_if.retune_req, "retune request high after the acknowledge");

    // Wake: cold start on the live channel
    switch_board(live_board);
    wake_to_live(after_symbols, live_before);
    read_count(EVENT_WARM_FAIL, value);
    expect_that(value == 0, $sformatf("WARM_FAIL count %0d, the overtaken restore verified", value));
    apb.read_ok(REG_SCAN, data);
    figures.push_back($sformatf(
                      "after the wake: %0d live symbols, SCAN 0x%02h, %s",
                      live_board.checked - live_before,
                      data[4:0],
                      live_board.mer_summary()
                      ));
    expect_that(data[1], $sformatf("SCAN reads 0x%02h after the wake, slot 0 lost", data[4:0]));
    feed_running = 0;
  endtask
