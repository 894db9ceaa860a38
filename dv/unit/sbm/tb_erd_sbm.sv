// Unit testbench of pass 2, the three-symbol delay, drains and SRAM power
module tb_erd_sbm;
  import erd_pkg::*;

  parameter int unsigned NMAX = 2048;
  parameter int unsigned SEED = 1;

  localparam int unsigned PWR_TIMEOUT_CLKS = 4096;
  localparam int unsigned DRAIN_TIMEOUT_CLKS = 1 << 17;
  localparam int unsigned OUT_FREE_W = $clog2(NMAX + 2) + 1;
  // Clocks from a first beat leaving pass 2 to its admission in erd_out,
  // longer than the equalizer and framer take
  localparam int unsigned ADMIT_LATENCY = 24;
  // Clocks with room in the output buffer after which a drain pass must run
  localparam int unsigned DRAIN_REACTION = 8;
  localparam int unsigned DELAY_SYMBOLS = 3;
  // Clocks a pass may take beyond one per carrier when never stalled
  localparam int unsigned PASS_SLACK = 16;
  // Clocks after the release and the last beat before the next symbol may come
  localparam int unsigned PASS_END_CLOCKS = 16;
  localparam longint unsigned WATCHDOG_CLOCKS = 6_000_000;

  class data_symbol;
    sym_tag_t tag;
    int unsigned buffer;
    cplx_t carrier_values[];
    longint unsigned start_cycle;
  endclass

  logic clk = 1'b0;
  logic rst_n;
  logic flush;
  logic pass1_done;
  logic [FFT_BUF_W-1:0] pass1_buf;
  sym_tag_t pass1_tag;
  logic fft_rd_en;
  logic [FFT_BUF_W-1:0] fft_rd_buf;
  logic [BIN_W-1:0] fft_rd_bin;
  logic fft_rd_valid;
  cplx_t fft_rd_data;
  logic fft_release;
  logic [FFT_BUF_W-1:0] fft_release_buf;
  logic est_start;
  sym_tag_t est_tag;
  logic y_valid;
  logic y_ready;
  car_beat_t y_beat;
  sym_tag_t y_tag;
  logic [PWR_GROUPS-1:0][1:0] pwr_req;
  logic [PWR_GROUPS-1:0][1:0] pwr_ack;
  logic pwr_ready;
  logic pwr_sleep;
  logic pwr_off;
  logic pwr_down;
  logic drain;
  logic drain_done;
  logic [OUT_FREE_W-1:0] out_free;
  logic out_empty;
  logic out_taken;
  logic ev_pwr_timeout;
  hold_t hold;

  always #5 clk = ~clk;

  erd_sbm #(
      .NMAX(NMAX)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_flush          (flush),
      .i_drain          (drain),
      .o_drain_done     (drain_done),
      .i_out_free       (out_free),
      .i_out_empty      (out_empty),
      .i_out_taken      (out_taken),
      .i_pass1_done     (pass1_done),
      .i_pass1_buf      (pass1_buf),
      .i_pass1_tag      (pass1_tag),
      .o_fft_rd_en      (fft_rd_en),
      .o_fft_rd_buf     (fft_rd_buf),
      .o_fft_rd_bin     (fft_rd_bin),
      .i_fft_rd_valid   (fft_rd_valid),
      .i_fft_rd_data    (fft_rd_data),
      .o_fft_release    (fft_release),
      .o_fft_release_buf(fft_release_buf),
      .o_est_start      (est_start),
      .o_est_tag        (est_tag),
      .o_y_valid        (y_valid),
      .i_y_ready        (y_ready),
      .o_y              (y_beat),
      .o_y_tag          (y_tag),
      .o_pwr_req        (pwr_req),
      .i_pwr_ack        (pwr_ack),
      .o_pwr_ready      (pwr_ready),
      .i_pwr_sleep      (pwr_sleep),
      .i_pwr_off        (pwr_off),
      .o_pwr_down       (pwr_down),
      .o_out_purge      (),
      .o_out_held       (),
      .o_ev_pwr_timeout (ev_pwr_timeout),
      .o_hold           (hold)
  );

  longint unsigned cycle;
  int unsigned errors;

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // FFT buffers and read port, FFT_RD_LAT clocks from address to data
  cplx_t fft_mem[FFT_BUFS][NMAX];
  logic [FFT_BUFS-1:0] buffer_owned;
  logic [FFT_RD_LAT-1:0] rd_pipe_en;
  logic [FFT_RD_LAT-1:0][FFT_BUF_W-1:0] rd_pipe_buf;
  logic [FFT_RD_LAT-1:0][BIN_W-1:0] rd_pipe_bin;
  longint unsigned release_cycle[FFT_BUFS];

  always @(posedge clk) begin
    rd_pipe_en  <= {rd_pipe_en[FFT_RD_LAT-2:0], fft_rd_en && rst_n};
    rd_pipe_buf <= {rd_pipe_buf[FFT_RD_LAT-2:0], fft_rd_buf};
    rd_pipe_bin <= {rd_pipe_bin[FFT_RD_LAT-2:0], fft_rd_bin};
  end

  assign fft_rd_valid = rd_pipe_en[FFT_RD_LAT-1];
  assign fft_rd_data = fft_rd_valid ?
      fft_mem[rd_pipe_buf[FFT_RD_LAT-1]][rd_pipe_bin[FFT_RD_LAT-1]] : cplx_t'($urandom);

  // Power acknowledge model: each group follows its request after a delay
  // that the test sets, at a time unrelated to the clock edge. A group marked
  // in ack_via_retention passes through retention on its way to on.
  int unsigned ack_delay[PWR_GROUPS];
  logic [PWR_GROUPS-1:0] ack_via_retention;
  longint unsigned req_change_cycle[PWR_GROUPS];

  for (genvar group = 0; group < PWR_GROUPS; group++) begin : g_ack
    initial begin
      forever begin
        @(posedge clk);
        if (pwr_ack[group] != pwr_req[group]) begin
          logic [1:0] target;
          target = pwr_req[group];
          if (target == PWR_ON && ack_via_retention[group]) begin
            #(ack_delay[group] * 5 + $urandom_range(1, 9));
            pwr_ack[group] = PWR_RET;
            #(ack_delay[group] * 5 + $urandom_range(1, 9));
          end else begin
            #(ack_delay[group] * 10 + $urandom_range(1, 9));
          end
          pwr_ack[group] = target;
        end
      end
    end
  end

  // Power checks
  int unsigned timeouts_seen;
  int unsigned timeouts_expected;
  int unsigned timeout_group;
  logic [PWR_GROUPS-1:0][1:0] prev_req;
  logic prev_rst_n;
  pwr_state_e sleep_state;

  always @(posedge clk) begin
    prev_req   <= pwr_req;
    prev_rst_n <= rst_n;
    if (!rst_n) begin
      if (!prev_rst_n && (pwr_req != {PWR_GROUPS{PWR_OFF}} || pwr_ready)) begin
        fail("power requests not off in reset");
      end
    end else begin
      for (int group = 0; group < PWR_GROUPS; group++) begin
        if (prev_rst_n && pwr_req[group] != prev_req[group]) begin
          req_change_cycle[group] = cycle;
          if (pwr_ack[group] != prev_req[group]) begin
            fail($sformatf("group %0d request moved before its acknowledge", group));
          end
          if (!$onehot(pwr_req[group] ^ prev_req[group])) begin
            fail($sformatf("group %0d request moved from %0d to %0d in one step", group,
                           prev_req[group], pwr_req[group]));
          end
          if (!(pwr_req[group] inside {PWR_OFF, PWR_RET, PWR_ON})) begin
            fail($sformatf("group %0d requested the undefined state %0d", group, pwr_req[group]));
          end
          if (pwr_req[group] == PWR_ON) begin
            for (int ahead = 0; ahead < group; ahead++) begin
              if (pwr_ack[ahead] != PWR_ON || pwr_req[ahead] != PWR_ON) begin
                fail($sformatf("group %0d raised before group %0d was on", group, ahead));
              end
            end
          end else begin
            // Between on and off a request rests in retention
            sleep_state = !pwr_sleep ? PWR_ON : pwr_off ? PWR_OFF : PWR_RET;
            if (pwr_req[group] != sleep_state && !(pwr_req[group] == PWR_RET
                && prev_req[group] != PWR_RET && prev_req[group] != sleep_state)) begin
              fail($sformatf(
                   "group %0d requested %0d against the sleep controls", group, pwr_req[group]));
            end
            if (prev_req[group] == PWR_ON) begin
              for (int ahead = 0; ahead < group; ahead++) begin
                if (pwr_req[ahead] == PWR_ON || pwr_ack[ahead] != pwr_req[ahead]) begin
                  fail($sformatf("group %0d left on before group %0d was asleep", group, ahead));
                end
              end
            end
          end
        end
      end
      if (pwr_ready) begin
        for (int group = 0; group < PWR_GROUPS; group++) begin
          if (pwr_req[group] != PWR_ON || pwr_ack[group] != PWR_ON) begin
            fail("ready while a group is not on");
          end
        end
      end
      if (pwr_down) begin
        for (int group = 0; group < PWR_GROUPS; group++) begin
          if (pwr_req[group] == PWR_ON || pwr_ack[group] != pwr_req[group]) begin
            fail("down while a group is not asleep");
          end
        end
      end
      if ((y_valid || fft_rd_en) && pwr_req != {PWR_GROUPS{PWR_ON}}) begin
        fail("pass 2 running while a power group is not requested on");
      end
      if (ev_pwr_timeout) begin
        timeouts_seen++;
        if (timeout_group >= PWR_GROUPS) begin
          fail("timeout event with no slow acknowledge");
        end else if (cycle < req_change_cycle[timeout_group] + PWR_TIMEOUT_CLKS ||
                     cycle > req_change_cycle[timeout_group] + PWR_TIMEOUT_CLKS + 8) begin
          fail($sformatf(
               "timeout event %0d clocks after the request", cycle - req_change_cycle[timeout_group]
               ));
        end
      end
    end
  end

  // Delay model and stream scoreboard
  data_symbol held_q[$];
  data_symbol stream_q[$];
  int unsigned beat_index;
  int unsigned est_starts_pending;
  int unsigned symbols_in;
  int unsigned symbols_out;
  int unsigned flushes;
  logic prev_stall;
  car_beat_t prev_beat;
  longint unsigned last_beat_cycle;
  int unsigned worst_excess;

  // Output buffer model: a symbol is admitted whole if its words fit when its
  // first beat arrives and dropped otherwise, and the sink reads one word
  // every sink_period clocks (never when 0)
  int unsigned out_used;
  int unsigned sink_period;
  int unsigned sink_count;
  int unsigned out_admits;
  int unsigned out_drops;
  longint unsigned admit_due_q[$];
  int unsigned admit_words_q[$];
  logic [3:0][OUT_FREE_W-1:0] free_history;

  always @(posedge clk) begin
    out_taken <= 1'b0;
    if (sink_period != 0) begin
      sink_count++;
      if (sink_count >= sink_period) begin
        sink_count = 0;
        if (out_used > 0) begin
          out_used--;
          out_taken <= 1'b1;
        end
      end
    end
    while (admit_due_q.size() != 0 && admit_due_q[0] <= cycle) begin
      int unsigned words;
      void'(admit_due_q.pop_front());
      words = admit_words_q.pop_front();
      if (NMAX - out_used >= words) begin
        out_used += words;
        out_admits++;
      end else begin
        out_drops++;
      end
    end
    out_free <= OUT_FREE_W'(NMAX - out_used);
    out_empty <= out_used == 0;
    free_history <= {free_history[2:0], out_free};
  end

  // Drain checks
  logic drain_pending;
  logic drain_waiting;
  longint unsigned drain_wait_start;
  int unsigned drain_room_clocks;
  int unsigned drains;
  int unsigned drain_dones;
  int unsigned drain_timeouts;

  function automatic int unsigned symbol_words(mode_e mode);
    return carriers(mode) + 1;
  endfunction

  function automatic void offer(data_symbol sym, logic with_flush);
    if (with_flush) begin
      held_q.delete();
    end else begin
      if (held_q.size() == DELAY_SYMBOLS) begin
        stream_q.push_back(held_q.pop_front());
      end
      held_q.push_back(sym);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end

    if (!rst_n) begin
      prev_stall = 1'b0;
    end else begin
      // FFT port use
      if (fft_rd_en) begin
        if (!buffer_owned[fft_rd_buf]) begin
          fail($sformatf("read of FFT buffer %0d that pass 2 does not own", fft_rd_buf));
        end
      end
      if (fft_release) begin
        if (!buffer_owned[fft_release_buf]) begin
          fail($sformatf("release of FFT buffer %0d that pass 2 does not own", fft_release_buf));
        end
        buffer_owned[fft_release_buf]  = 1'b0;
        release_cycle[fft_release_buf] = cycle;
        // A released buffer is free for the next window at once
        for (int bin = 0; bin < NMAX; bin++) begin
          fft_mem[fft_release_buf][bin] = cplx_t'($urandom);
        end
      end

      // A flush frees every FFT buffer
      if (flush) begin
        buffer_owned = '0;
      end

      // Estimate start, once per streamed symbol and ahead of its first beat
      if (est_start && drain_pending && est_starts_pending < stream_q.size()) begin
        longint unsigned waited;
        waited = cycle - drain_wait_start;
        if (free_history[1] < symbol_words(stream_q[est_starts_pending].tag.mode)) begin
          drain_timeouts++;
          if (waited < DRAIN_TIMEOUT_CLKS || waited > DRAIN_TIMEOUT_CLKS + 64) begin
            fail($sformatf("drain pass without room started after %0d clocks", waited));
          end
        end
        drain_waiting = 1'b0;
      end
      if (drain_pending && drain_waiting && stream_q.size() > est_starts_pending
          && out_free >= symbol_words(
              stream_q[est_starts_pending].tag.mode
          )) begin
        drain_room_clocks++;
        if (drain_room_clocks > DRAIN_REACTION + 16) begin
          fail("drain pass waits although the output buffer has room");
          drain_room_clocks = 0;
        end
      end else begin
        drain_room_clocks = 0;
      end
      if (drain_pending && pwr_req != {PWR_GROUPS{PWR_ON}}) begin
        fail("power walk started during a drain");
      end
      if (drain_done) begin
        drain_dones++;
        if (!drain_pending) begin
          fail("drain done without a drain");
        end
        if (stream_q.size() != 0) begin
          fail($sformatf("drain done with %0d symbols still due", stream_q.size()));
        end
        drain_pending = 1'b0;
      end

      if (est_start) begin
        if (est_starts_pending >= stream_q.size()) begin
          fail("estimate start without a held symbol");
        end else if (est_tag != stream_q[est_starts_pending].tag) begin
          fail($sformatf(
               "estimate start for symbol %0d, expected %0d",
               est_tag.index,
               stream_q[est_starts_pending].tag.index
               ));
        end
        est_starts_pending++;
      end

      // Valid/ready stability
      if (prev_stall && (!y_valid || y_beat != prev_beat)) begin
        fail("o_y changed while stalled");
      end
      prev_stall = y_valid && !y_ready;
      prev_beat  = y_beat;

      if (y_valid && y_ready) begin
        if (stream_q.size() == 0) begin
          fail("beat with no symbol due");
        end else begin
          data_symbol  sym;
          int unsigned count;
          sym   = stream_q[0];
          count = carriers(sym.tag.mode);
          if (est_starts_pending == 0) begin
            fail("beat before its estimate start");
          end
          if (y_tag != sym.tag) begin
            fail($sformatf("o_y_tag index %0d, expected %0d", y_tag.index, sym.tag.index));
          end
          if (y_beat.value != sym.carrier_values[beat_index] ||
              y_beat.exponent != sym.tag.exponent || y_beat.carrier != BIN_W'(beat_index) ||
              y_beat.first != (beat_index == 0) || y_beat.last != (beat_index == count - 1)) begin
            fail($sformatf(
                 "symbol %0d carrier %0d: got %h exp %0d k %0d f%b l%b, want %h exp %0d",
                 sym.tag.index,
                 beat_index,
                 y_beat.value,
                 int'(y_beat.exponent),
                 y_beat.carrier,
                 y_beat.first,
                 y_beat.last,
                 sym.carrier_values[beat_index],
                 int'(sym.tag.exponent)
                 ));
          end
          if (beat_index == 0) begin
            admit_due_q.push_back(cycle + ADMIT_LATENCY);
            admit_words_q.push_back(symbol_words(sym.tag.mode));
          end
          if (beat_index == count - 1) begin
            if (drain_pending) begin
              drain_waiting = 1'b1;
              drain_wait_start = cycle;
            end
            void'(stream_q.pop_front());
            est_starts_pending--;
            beat_index = 0;
            symbols_out++;
            last_beat_cycle = cycle;
          end else begin
            beat_index++;
          end
        end
      end
    end
  end

  // Bank holds: every held symbol and the ones in pass 2, checked mid-cycle
  // so that the model and the unit have both taken the last edge
  always @(negedge clk) begin
    if (rst_n) begin
      hold_t need;
      need = '0;
      foreach (held_q[i]) begin
        need.bank[held_q[i].tag.bank] = 1'b1;
        need.map_bank[held_q[i].tag.map_bank] = 1'b1;
      end
      foreach (stream_q[i]) begin
        need.bank[stream_q[i].tag.bank] = 1'b1;
        need.map_bank[stream_q[i].tag.map_bank] = 1'b1;
      end
      if ((need & ~hold) != '0) begin
        fail($sformatf("hold %b misses banks %b", hold, need));
      end
    end
  end

  // Sink
  int unsigned ready_percent;

  always @(negedge clk) begin
    y_ready <= $urandom_range(99) < ready_percent;
  end

  // Driver
  int unsigned next_index;
  int unsigned next_buffer;
  logic flush_with_next;

  function automatic int unsigned free_buffer();
    for (int n = 0; n < FFT_BUFS; n++) begin
      int unsigned buffer;
      buffer = (next_buffer + n) % FFT_BUFS;
      if (!buffer_owned[buffer]) begin
        next_buffer = (buffer + 1) % FFT_BUFS;
        return buffer;
      end
    end
    return FFT_BUFS;
  endfunction

  function automatic data_symbol make_symbol(mode_e mode);
    data_symbol  sym;
    int unsigned n;
    int unsigned centre;
    sym = new();
    sym.tag = '0;
    sym.tag.index = SYM_IDX_W'(next_index);
    sym.tag.epoch = EPOCH_W'($urandom);
    sym.tag.bank = 1'($urandom);
    sym.tag.map_bank = 1'($urandom);
    sym.tag.mode = mode;
    sym.tag.guard = guard_e'($urandom_range(3));
    sym.tag.kind = KIND_DATA;
    sym.tag.shift = SHIFT_W'($urandom);
    sym.tag.exponent = EXP_W'($urandom);
    next_index++;
    n = fft_n(mode);
    centre = (carriers(mode) - 1) / 2;
    sym.buffer = free_buffer();
    sym.carrier_values = new[carriers(mode)];
    for (int bin = 0; bin < n; bin++) begin
      fft_mem[sym.buffer][bin] = cplx_t'($urandom);
    end
    foreach (sym.carrier_values[k]) begin
      sym.carrier_values[k] = fft_mem[sym.buffer][(k+n-centre)%n];
    end
    return sym;
  endfunction

  // Offers one symbol after pass 1, optionally with a flush in the same clock
  task automatic offer_symbol(data_symbol sym, logic with_flush);
    @(negedge clk);
    buffer_owned[sym.buffer]  = 1'b1;
    release_cycle[sym.buffer] = 0;
    pass1_done <= 1'b1;
    pass1_buf <= FFT_BUF_W'(sym.buffer);
    pass1_tag <= sym.tag;
    flush <= with_flush;
    @(posedge clk);
    sym.start_cycle = cycle;
    offer(sym, with_flush);
    symbols_in++;
    @(negedge clk);
    pass1_done <= 1'b0;
    pass1_tag <= sym_tag_t'($urandom);
    flush <= 1'b0;
  endtask

  // Waits for the pass to finish as seen at the ports
  task automatic wait_pass(data_symbol sym, logic check_rate);
    int unsigned count;
    while (buffer_owned[sym.buffer] || stream_q.size() != 0) @(negedge clk);
    if (check_rate) begin
      count = carriers(sym.tag.mode);
      if (held_q.size() >= 1 && release_cycle[sym.buffer] - sym.start_cycle > count + PASS_SLACK)
      begin
        fail($sformatf(
             "pass 2 of symbol %0d took %0d clocks to read %0d carriers",
             sym.tag.index,
             release_cycle[sym.buffer] - sym.start_cycle,
             count
             ));
      end
      if (last_beat_cycle > sym.start_cycle) begin
        if (last_beat_cycle - sym.start_cycle > count + PASS_SLACK) begin
          fail($sformatf(
               "pass 2 of symbol %0d streamed in %0d clocks",
               sym.tag.index,
               last_beat_cycle - sym.start_cycle
               ));
        end
        if (last_beat_cycle - sym.start_cycle > count + worst_excess) begin
          worst_excess = int'(last_beat_cycle - sym.start_cycle) - count;
        end
      end
    end
    repeat (PASS_END_CLOCKS + $urandom_range(0, 50)) @(negedge clk);
  endtask

  task automatic run_symbols(int unsigned count, mode_e mode, logic check_rate);
    data_symbol sym;
    for (int n = 0; n < count; n++) begin
      sym = make_symbol(mode);
      offer_symbol(sym, 1'b0);
      wait_pass(sym, check_rate);
    end
  endtask

  task automatic flush_now();
    @(negedge clk);
    flush <= 1'b1;
    @(posedge clk);
    held_q.delete();
    flushes++;
    @(negedge clk);
    flush <= 1'b0;
  endtask

  // Drains the delay and checks that exactly the held symbols came out
  task automatic drain_now(int unsigned expect_out);
    int unsigned outs_before;
    int unsigned dones_before;
    longint unsigned start;
    outs_before  = symbols_out;
    dones_before = drain_dones;
    if (held_q.size() != expect_out) begin
      fail($sformatf("testbench holds %0d symbols, expected %0d", held_q.size(), expect_out));
    end
    @(negedge clk);
    drain <= 1'b1;
    @(posedge clk);
    while (held_q.size() != 0) begin
      stream_q.push_back(held_q.pop_front());
    end
    drain_pending = 1'b1;
    drain_waiting = 1'b1;
    drain_wait_start = cycle;
    drains++;
    @(negedge clk);
    drain <= 1'b0;
    start = cycle;
    while (drain_pending && cycle - start < 4 * DRAIN_TIMEOUT_CLKS + 8 * NMAX * 4) begin
      @(negedge clk);
    end
    if (drain_pending) begin
      fail("drain did not finish");
      drain_pending = 1'b0;
    end else if (expect_out == 0 && cycle - start > 4) begin
      fail($sformatf("drain of an empty delay took %0d clocks", cycle - start));
    end
    $display("drain of %0d symbols took %0d clocks, sink period %0d", expect_out, cycle - start,
             sink_period);
    if (symbols_out != outs_before + expect_out || drain_dones != dones_before + 1) begin
      fail($sformatf(
           "drain put out %0d symbols and %0d done pulses, expected %0d and 1",
           symbols_out - outs_before,
           drain_dones - dones_before,
           expect_out
           ));
    end
    repeat (4) @(negedge clk);
    if (hold != '0) begin
      fail($sformatf("bank holds %b kept after a drain", hold));
    end
  endtask

  // Sleep, with retention or off, and wake; slow_group acknowledges late
  task automatic sleep_now(logic off, int unsigned slow_group, int unsigned slow_delay);
    longint unsigned start;
    for (int group = 0; group < PWR_GROUPS; group++) begin
      ack_delay[group] = (group == slow_group) ? slow_delay : $urandom_range(1, 200);
    end
    @(negedge clk);
    pwr_off   <= off;
    pwr_sleep <= 1'b1;
    start = cycle;
    // The delay RAMs lose what they held once their group leaves on
    while (pwr_req[PWR_GRP_SBM] == PWR_ON && cycle - start < 100000) @(negedge clk);
    held_q.delete();
    while (!pwr_down && cycle - start < 100000) @(negedge clk);
    if (!pwr_down) begin
      fail("sleep did not finish");
    end
    for (int group = 0; group < PWR_GROUPS; group++) begin
      if (pwr_req[group] != (off ? PWR_OFF : PWR_RET)) begin
        fail($sformatf("group %0d asleep in state %0d", group, pwr_req[group]));
      end
    end
    if (pwr_ready) begin
      fail("ready while asleep");
    end
    repeat (4) @(negedge clk);
    if (hold != '0) begin
      fail($sformatf("bank holds %b kept in sleep", hold));
    end
  endtask

  task automatic wake_now(int unsigned slow_group, int unsigned slow_delay);
    longint unsigned start;
    for (int group = 0; group < PWR_GROUPS; group++) begin
      ack_delay[group] = (group == slow_group) ? slow_delay : $urandom_range(1, 200);
      ack_via_retention[group] = 1'b0;
    end
    @(negedge clk);
    pwr_sleep <= 1'b0;
    start = cycle;
    while (!pwr_ready && cycle - start < 100000) @(negedge clk);
    if (!pwr_ready) begin
      fail("wake did not finish");
    end
    if (pwr_down) begin
      fail("down while awake");
    end
  endtask

  task automatic power_up(int unsigned slow_group, int unsigned slow_delay);
    longint unsigned start;
    for (int group = 0; group < PWR_GROUPS; group++) begin
      ack_delay[group] = (group == slow_group) ? slow_delay : $urandom_range(20, 300);
      ack_via_retention[group] = 1'($urandom);
    end
    start = cycle;
    while (!pwr_ready && cycle - start < 100000) @(negedge clk);
    if (!pwr_ready) begin
      fail("power-up did not finish");
    end
  endtask

  task automatic reset_dut(int unsigned clocks);
    for (int group = 0; group < PWR_GROUPS; group++) begin
      ack_delay[group] = $urandom_range(1, 300);
    end
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (clocks) @(negedge clk);
    held_q.delete();
    stream_q.delete();
    drain_pending = 1'b0;
    buffer_owned = '0;
    beat_index = 0;
    est_starts_pending = 0;
    rst_n <= 1'b1;
  endtask

  function automatic mode_e largest_mode();
    return (NMAX >= 8192) ? MODE_8K : (NMAX >= 4096) ? MODE_4K : MODE_2K;
  endfunction

  function automatic mode_e random_mode();
    mode_e mode;
    do begin
      mode = mode_e'($urandom_range(2));
    end while (fft_n(
        mode
    ) > NMAX);
    return mode;
  endfunction

  initial begin
    data_symbol sym;
    int unsigned outs_before;
    int unsigned start_timeouts;
    int unsigned slow_steps;
    int unsigned slow_group;
    int unsigned start_drops;
    int unsigned start_drain_timeouts;
    logic old_bank;
    logic old_map_bank;

    void'($urandom(SEED));
    cycle = 0;
    errors = 0;
    symbols_in = 0;
    symbols_out = 0;
    flushes = 0;
    timeouts_seen = 0;
    timeouts_expected = 0;
    timeout_group = PWR_GROUPS;
    next_index = 0;
    next_buffer = 0;
    worst_excess = 0;
    beat_index = 0;
    est_starts_pending = 0;
    buffer_owned = '0;
    ready_percent = 100;
    flush = 1'b0;
    drain = 1'b0;
    pwr_sleep = 1'b0;
    pwr_off = 1'b0;
    out_used = 0;
    sink_period = 1;
    sink_count = 0;
    out_admits = 0;
    out_drops = 0;
    drain_pending = 1'b0;
    drain_waiting = 1'b0;
    drain_room_clocks = 0;
    drains = 0;
    drain_dones = 0;
    drain_timeouts = 0;
    pass1_done = 1'b0;
    pass1_buf = '0;
    pass1_tag = '0;
    for (int group = 0; group < PWR_GROUPS; group++) begin
      ack_delay[group] = 1;
    end
    pwr_ack = {PWR_GROUPS{PWR_OFF}};
    ack_via_retention = '0;
    prev_rst_n = 1'b1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;

    // Power-up with one group slower than the timeout. It goes from off to on
    // through retention, so both of its acknowledges are late.
    $display("phase: power-up with a slow acknowledge");
    slow_group = $urandom_range(PWR_GROUPS - 1);
    timeout_group = slow_group;
    start_timeouts = timeouts_seen;
    power_up(slow_group, PWR_TIMEOUT_CLKS + 600);
    timeouts_expected += 2;
    timeout_group = PWR_GROUPS;
    if (timeouts_seen - start_timeouts != 2) begin
      fail($sformatf("%0d timeout events for two slow acknowledges", timeouts_seen - start_timeouts
           ));
    end

    // Steady stream at full rate, then with random backpressure
    $display("phase: full rate");
    run_symbols(8, largest_mode(), 1'b1);
    $display("phase: backpressure");
    for (int n = 0; n < 10; n++) begin
      ready_percent = $urandom_range(20, 95);
      run_symbols(1, largest_mode(), 1'b0);
    end
    ready_percent = 100;

    // Flush while idle: the next three symbols only fill the delay
    $display("phase: flush while idle");
    flush_now();
    outs_before = symbols_out;
    run_symbols(3, largest_mode(), 1'b1);
    if (symbols_out != outs_before) begin
      fail("output during the three symbols after a flush");
    end
    run_symbols(2, largest_mode(), 1'b1);
    if (symbols_out != outs_before + 2) begin
      fail("delay did not resume output after refilling");
    end

    // Flush during a pass: the streamed symbol completes, the buffer goes back
    $display("phase: flush during a pass");
    run_symbols(2, largest_mode(), 1'b0);
    for (int n = 0; n < 3; n++) begin
      ready_percent = 60;
      sym = make_symbol(largest_mode());
      outs_before = symbols_out;
      offer_symbol(sym, 1'b0);
      repeat ($urandom_range(20, 1500)) @(negedge clk);
      flush_now();
      wait_pass(sym, 1'b0);
      if (symbols_out != outs_before + 1) begin
        fail("symbol streaming at the flush was not completed");
      end
      ready_percent = 100;
      run_symbols(3, largest_mode(), 1'b0);
      if (symbols_out != outs_before + 1) begin
        fail("output during the refill after a flush in a pass");
      end
    end

    // Flush in the same clock as pass 1 done
    $display("phase: flush with pass 1 done");
    sym = make_symbol(largest_mode());
    offer_symbol(sym, 1'b1);
    wait_pass(sym, 1'b0);
    outs_before = symbols_out;
    run_symbols(4, largest_mode(), 1'b1);
    if (symbols_out != outs_before + 1) begin
      fail("delay not empty after a flush with pass 1 done");
    end

    // Mixed modes where the build has more than one
    if (NMAX > 2048) begin
      $display("phase: mode changes");
      for (int n = 0; n < 8; n++) begin
        ready_percent = (n % 2 == 0) ? 100 : 70;
        run_symbols(1, random_mode(), 1'b0);
      end
      ready_percent = 100;
      flush_now();
    end

    // Reset in the middle of a pass, then power-up again from acknowledges
    // still on
    $display("phase: reset during a pass");
    run_symbols(3, largest_mode(), 1'b0);
    ready_percent = 70;
    sym = make_symbol(largest_mode());
    offer_symbol(sym, 1'b0);
    repeat ($urandom_range(50, 1000)) @(negedge clk);
    reset_dut(3);
    ready_percent = 100;
    power_up(PWR_GROUPS, 0);
    outs_before = symbols_out;
    run_symbols(4, largest_mode(), 1'b1);
    if (symbols_out != outs_before + 1) begin
      fail("delay not empty after a reset");
    end

    // Reset of one clock in the middle of a pass with every group on
    $display("phase: reset of one clock");
    run_symbols(3, largest_mode(), 1'b0);
    ready_percent = 70;
    sym = make_symbol(largest_mode());
    offer_symbol(sym, 1'b0);
    repeat ($urandom_range(50, 1000)) @(negedge clk);
    if (pwr_req != {PWR_GROUPS{PWR_ON}} || pwr_ack != {PWR_GROUPS{PWR_ON}}) begin
      fail("a power group is not on before the reset");
    end
    reset_dut(1);
    ready_percent = 100;
    power_up(PWR_GROUPS, 0);
    outs_before = symbols_out;
    run_symbols(4, largest_mode(), 1'b1);
    if (symbols_out != outs_before + 1) begin
      fail("delay not empty after a reset of one clock");
    end

    // Drain of 0 to 3 held symbols into a fast sink
    $display("phase: drain, fast sink");
    ready_percent = 100;
    sink_period   = 1;
    for (int held = 0; held <= DELAY_SYMBOLS; held++) begin
      flush_now();
      run_symbols(held, largest_mode(), 1'b0);
      drain_now(held);
      outs_before = symbols_out;
      run_symbols(3, largest_mode(), 1'b0);
      if (symbols_out != outs_before) begin
        fail("output during the refill after a drain");
      end
      held_q.delete();
      flush_now();
    end

    // Drain into a sink taking one word every 8 clocks, after a burst that
    // leaves the output buffer busy, with backpressure on the way
    $display("phase: drain, slow sink");
    sink_period   = 8;
    ready_percent = 80;
    // Symbols come one symbol period apart at most as fast as the sink
    // empties the buffer, and the last one is still in the buffer at the drain
    start_drops   = out_drops;
    for (int n = 0; n < 5; n++) begin
      while (out_used != 0) @(negedge clk);
      run_symbols(1, largest_mode(), 1'b0);
    end
    if (out_used == 0) begin
      fail("output buffer empty at the drain");
    end
    drain_now(DELAY_SYMBOLS);
    if (out_drops != start_drops) begin
      fail($sformatf("%0d symbols dropped draining into a slow sink", out_drops - start_drops));
    end
    ready_percent = 100;
    while (out_used != 0) @(negedge clk);

    // Drain into a stalled sink: each pass waits out the timeout, then goes
    // and is dropped
    $display("phase: drain, stalled sink");
    sink_period = 0;
    run_symbols(3, largest_mode(), 1'b0);
    out_used = NMAX - 8;
    start_drops = out_drops;
    start_drain_timeouts = drain_timeouts;
    drain_now(DELAY_SYMBOLS);
    if (out_drops - start_drops != DELAY_SYMBOLS
        || drain_timeouts - start_drain_timeouts != DELAY_SYMBOLS) begin
      fail($sformatf(
           "stalled sink: %0d drops and %0d timed out passes, expected %0d",
           out_drops - start_drops,
           drain_timeouts - start_drain_timeouts,
           DELAY_SYMBOLS
           ));
    end
    out_used = 0;
    sink_period = 1;

    // Drain into a sink that still takes, one word every 40,000 clocks, with the
    // buffer four words short of room. The wait outlasts DRAIN_TIMEOUT_CLKS, so
    // only a wait that restarts at every word taken keeps the first pass from
    // going without room. The sink then speeds up for the other two.
    $display("phase: drain, very slow sink");
    run_symbols(3, largest_mode(), 1'b0);
    sink_period = 40_000;
    out_used = NMAX - symbol_words(largest_mode()) + 4;
    start_drops = out_drops;
    start_drain_timeouts = drain_timeouts;
    fork
      drain_now(DELAY_SYMBOLS);
      begin
        repeat (5 * 40_000) @(negedge clk);
        sink_period = 1;
      end
    join
    if (out_drops != start_drops || drain_timeouts != start_drain_timeouts) begin
      fail($sformatf(
           "very slow sink: %0d drops and %0d passes without room, expected none",
           out_drops - start_drops,
           drain_timeouts - start_drain_timeouts
           ));
    end
    while (out_used != 0) @(negedge clk);

    // Sleep in retention after a drain, then wake
    $display("phase: sleep in retention");
    run_symbols(4, largest_mode(), 1'b0);
    drain_now(DELAY_SYMBOLS);
    sleep_now(1'b0, PWR_GROUPS, 0);
    wake_now(PWR_GROUPS, 0);
    outs_before = symbols_out;
    run_symbols(4, largest_mode(), 1'b1);
    if (symbols_out != outs_before + 1) begin
      fail("delay not empty after a wake");
    end

    // Sleep with the RAMs off while symbols are held, which drops them
    $display("phase: sleep off with symbols held");
    sleep_now(1'b1, PWR_GROUPS, 0);
    wake_now(PWR_GROUPS, 0);
    outs_before = symbols_out;
    run_symbols(4, largest_mode(), 1'b0);
    if (symbols_out != outs_before + 1) begin
      fail("symbols held across a power-off");
    end

    // Slow acknowledges on the way down and up, one timeout each. Retention
    // takes one step each way and off two, through retention.
    $display("phase: acknowledge timeouts in sleep and wake");
    run_symbols(3, largest_mode(), 1'b0);
    drain_now(DELAY_SYMBOLS);
    for (int round = 0; round < 2; round++) begin
      slow_steps = round + 1;
      slow_group = $urandom_range(PWR_GROUPS - 1);
      timeout_group = slow_group;
      start_timeouts = timeouts_seen;
      sleep_now(1'(round), slow_group, PWR_TIMEOUT_CLKS + 600);
      timeouts_expected += slow_steps;
      slow_group = $urandom_range(PWR_GROUPS - 1);
      timeout_group = slow_group;
      wake_now(slow_group, PWR_TIMEOUT_CLKS + 300);
      timeouts_expected += slow_steps;
      timeout_group = PWR_GROUPS;
      if (timeouts_seen - start_timeouts != 2 * slow_steps) begin
        fail($sformatf("%0d timeout events for %0d slow acknowledges",
                       timeouts_seen - start_timeouts, 2 * slow_steps));
      end
    end

    // Sleep and wake changed half way through the walks
    $display("phase: interrupted sleep and wake");
    for (int round = 0; round < 4; round++) begin
      for (int group = 0; group < PWR_GROUPS; group++) begin
        ack_delay[group] = $urandom_range(20, 100);
      end
      @(negedge clk);
      pwr_off   <= 1'($urandom);
      pwr_sleep <= 1'b1;
      repeat ($urandom_range(30, 1200)) @(negedge clk);
      held_q.delete();
      wake_now(PWR_GROUPS, 0);
    end

    // Sleep asked for during a drain waits for the drain to end
    $display("phase: sleep during a drain");
    sink_period = 8;
    run_symbols(3, largest_mode(), 1'b0);
    fork
      drain_now(DELAY_SYMBOLS);
      begin
        repeat (20) @(negedge clk);
        pwr_off   <= 1'b0;
        pwr_sleep <= 1'b1;
      end
    join
    while (!pwr_down) @(negedge clk);
    wake_now(PWR_GROUPS, 0);
    sink_period = 1;
    run_symbols(3, largest_mode(), 1'b0);
    drain_now(DELAY_SYMBOLS);

    // Restart commit: the symbols of the old epoch drain under their own
    // banks, which are free once the drain is done, and the new epoch
    // refills the delay without touching them
    $display("phase: restart drain");
    old_bank = 1'($urandom);
    old_map_bank = 1'($urandom);
    for (int n = 0; n < DELAY_SYMBOLS + 1; n++) begin
      sym = make_symbol(largest_mode());
      sym.tag.bank = old_bank;
      sym.tag.map_bank = old_map_bank;
      offer_symbol(sym, 1'b0);
      wait_pass(sym, 1'b0);
    end
    drain_now(DELAY_SYMBOLS);
    while (y_valid) @(negedge clk);
    repeat (PASS_END_CLOCKS) @(negedge clk);
    if (hold != '0) fail($sformatf("hold %b after the restart drain", hold));
    outs_before = symbols_out;
    for (int n = 0; n < DELAY_SYMBOLS + 1; n++) begin
      sym = make_symbol(largest_mode());
      sym.tag.bank = !old_bank;
      sym.tag.map_bank = !old_map_bank;
      offer_symbol(sym, 1'b0);
      while (buffer_owned[sym.buffer]) begin
        if (hold.bank[old_bank] || hold.map_bank[old_map_bank]) begin
          fail($sformatf("new epoch holds the old banks (hold %b)", hold));
        end
        @(negedge clk);
      end
      wait_pass(sym, 1'b0);
    end
    if (symbols_out != outs_before + 1) begin
      fail($sformatf("%0d symbols out of the new epoch, expected 1", symbols_out - outs_before));
    end
    drain_now(DELAY_SYMBOLS);

    repeat (50) @(negedge clk);
    if (buffer_owned != '0) begin
      fail("FFT buffers still owned at the end");
    end
    if (timeouts_seen != timeouts_expected) begin
      fail($sformatf("%0d timeout events, expected %0d", timeouts_seen, timeouts_expected));
    end

    $display(
        "sent %0d symbols, %0d out, %0d flushes, %0d power timeouts, worst pass excess %0d, %0d drains, %0d drain timeouts, %0d buffer drops",
        symbols_in, symbols_out, flushes, timeouts_seen, worst_excess, drains, drain_timeouts,
        out_drops);
    if (errors == 0 && symbols_out > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
