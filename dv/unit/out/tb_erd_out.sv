// Unit testbench of the output framer and symbol buffer
module tb_erd_out;
  import erd_pkg::*;

  parameter int unsigned NMAX = 8192;
  parameter int unsigned SEED = 1;
  // Adds the purge that meets the sink taking the last beat of a symbol
  parameter bit PURGE_RACE = 1'b0;

  // Words of the prefetch FIFO and the read in flight, which the admission
  // check may already count as free, plus one clock of sampling skew
  localparam int unsigned SLACK = 6;
  // A stalled output leaves the prefetch FIFO full with this many words
  localparam int unsigned PREFETCH_WORDS = 4;
  localparam longint unsigned WATCHDOG_CLOCKS = 4_000_000;
  localparam int unsigned OUT_FREE_W = $clog2(NMAX + 2) + 1;
  // Words read from the buffer ahead of the output: prefetch FIFO and read
  localparam int unsigned READ_AHEAD = 5;

  class out_symbol;
    sym_tag_t tag;
    eq_beat_t beats[];
    logic expect_drop;
    logic directed;
    logic expect_admit;
    logic expect_skip;

    function int unsigned words();
      return beats.size() + 1;
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n;
  logic flush;
  logic purge;
  logic sym_start;
  logic in_valid;
  eq_beat_t in_beat;
  sym_tag_t in_tag;
  logic tvalid;
  logic tready;
  logic [AXIS_OUT_W-1:0] tdata;
  logic tuser;
  logic tlast;
  logic ev_drop;
  logic [OUT_FREE_W-1:0] free;
  logic [OUT_FREE_W-1:0] free_prev;
  longint unsigned last_decide_cycle;
  longint unsigned free_checks;
  int unsigned free_lowest;
  hold_t hold;

  always #5 clk = ~clk;

  erd_out #(
      .NMAX(NMAX)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_flush    (flush),
      .i_purge    (purge),
      .i_sym_start(sym_start),
      .i_valid    (in_valid),
      .i_beat     (in_beat),
      .i_tag      (in_tag),
      .o_tvalid   (tvalid),
      .i_tready   (tready),
      .o_tdata    (tdata),
      .o_tuser    (tuser),
      .o_tlast    (tlast),
      .o_ev_drop  (ev_drop),
      .o_free     (free),
      .o_hold     (hold)
  );

  // Scoreboard state
  longint unsigned cycle;
  int unsigned errors;
  int unsigned symbols_sent;
  int unsigned symbols_out;
  int unsigned drops_seen;
  int unsigned drop_flags_seen;
  int unsigned resets;
  int unsigned purges;
  int unsigned purge_drops_owed;
  logic race_taken;
  logic purge_keeps;
  longint unsigned words_admitted;
  longint unsigned words_accepted;
  logic drop_pending;
  out_symbol decide_q[$];
  longint unsigned decide_cycle_q[$];
  longint unsigned decide_outstanding_q[$];
  out_symbol expected_q[$];
  int unsigned out_pos;
  logic prev_stall;
  logic in_reset;
  logic [AXIS_OUT_W-1:0] prev_tdata;
  logic prev_tuser;
  logic prev_tlast;
  longint unsigned last_accept_cycle;

  // Sink control
  int unsigned ready_percent;
  logic ready_hold_low;
  int unsigned ready_budget;

  // Driver state shared with the monitor
  out_symbol sending;
  out_symbol flush_victim;
  int unsigned sent_symbol_index;

  function automatic logic [AXIS_OUT_W-1:0] header_of(out_symbol sym);
    logic [AXIS_OUT_W-1:0] word;
    word = '0;
    word[19:0] = sym.tag.index;
    word[21:20] = sym.tag.mode;
    word[23:22] = sym.tag.guard;
    word[31:24] = sym.tag.epoch;
    word[32] = sym.tag.gap;
    word[33] = sym.tag.drop || sym.expect_drop;
    return word;
  endfunction

  function automatic logic [AXIS_OUT_W-1:0] carrier_of(eq_beat_t beat);
    logic [AXIS_OUT_W-1:0] word;
    word = '0;
    word[11:0] = beat.re;
    word[23:12] = beat.im;
    word[31:24] = beat.csi;
    word[44:32] = beat.carrier;
    return word;
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Monitor and reference model, sampled on the rising edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CLOCKS) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end

    if (!rst_n) begin
      decide_q.delete();
      decide_cycle_q.delete();
      decide_outstanding_q.delete();
      expected_q.delete();
      out_pos = 0;
      drop_pending = 1'b0;
      words_admitted = 0;
      words_accepted = 0;
      prev_stall = 1'b0;
      last_decide_cycle = cycle;
      if (in_reset && (tvalid || ev_drop)) begin
        fail("output active during reset");
      end
      in_reset = 1'b1;
    end else begin
      in_reset = 1'b0;
      // Bank holds cover every symbol still in the buffer
      begin
        hold_t need;
        need = '0;
        foreach (expected_q[i]) begin
          need.bank[expected_q[i].tag.bank] = 1'b1;
          need.map_bank[expected_q[i].tag.map_bank] = 1'b1;
        end
        if ((need & ~hold) != '0) begin
          fail($sformatf("hold %b misses banks %b", hold, need));
        end
        if (expected_q.size() == 0 && decide_q.size() == 0 && hold != '0) begin
          fail($sformatf("hold %b with an empty buffer", hold));
        end
      end

      // A flush takes back the symbol being written, which never reached the
      // output because a symbol is read only once it is complete
      if (flush) begin
        last_decide_cycle = cycle;
        if (flush_victim != null) begin
          for (int i = 0; i < expected_q.size(); i++) begin
            if (expected_q[i] == flush_victim) begin
              if (i == 0 && out_pos != 0) fail("flushed symbol already on the output");
              expected_q.delete(i);
              words_admitted -= flush_victim.words();
              break;
            end
          end
          flush_victim = null;
        end
      end

      // Admission decision, two clocks after the first beat
      if (decide_q.size() != 0 && decide_cycle_q[0] == cycle) begin
        out_symbol sym;
        longint unsigned outstanding;
        longint unsigned words;
        sym = decide_q.pop_front();
        void'(decide_cycle_q.pop_front());
        outstanding = decide_outstanding_q.pop_front();
        words = sym.words();
        last_decide_cycle = cycle;
        if (sym.expect_skip) begin
          if (ev_drop) fail($sformatf("flushed symbol %0d raised a drop", sym.tag.index));
        end else begin
          // The free count of the clock before the decision is what it used
          if (ev_drop != (free_prev < words)) begin
            fail($sformatf(
                 "symbol %0d: drop %b with %0d words free, %0d needed",
                 sym.tag.index,
                 ev_drop,
                 free_prev,
                 words
                 ));
          end
          if (sym.directed && ev_drop == sym.expect_admit) begin
            fail($sformatf(
                 "boundary symbol %0d: drop %b, expected admission %b",
                 sym.tag.index,
                 ev_drop,
                 sym.expect_admit
                 ));
          end
          if (ev_drop) begin
            drops_seen++;
            drop_pending = 1'b1;
            if (outstanding + words <= NMAX) begin
              fail($sformatf(
                   "symbol %0d dropped with %0d words outstanding", sym.tag.index, outstanding));
            end
          end else begin
            if (outstanding + words > NMAX + SLACK) begin
              fail($sformatf(
                   "symbol %0d admitted with %0d words outstanding", sym.tag.index, outstanding));
            end
            sym.expect_drop = drop_pending;
            drop_pending = 1'b0;
            words_admitted += words;
            expected_q.push_back(sym);
          end
        end
      end else if (ev_drop) begin
        if (purge_drops_owed != 0) begin
          purge_drops_owed--;
          drops_seen++;
        end else begin
          fail("drop event without a symbol");
        end
      end

      // Free words against the model, away from admission decisions
      if (free > NMAX) begin
        fail($sformatf("free count %0d above the buffer size", free));
      end
      if (cycle > last_decide_cycle + 2 && decide_q.size() == 0) begin
        longint unsigned outstanding;
        outstanding = words_admitted - words_accepted;
        free_checks++;
        if (longint'(free) < longint'(NMAX) - longint'(outstanding)
            || longint'(free) > longint'(NMAX) - longint'(outstanding) + READ_AHEAD) begin
          fail($sformatf("free count %0d with %0d words outstanding", free, outstanding));
        end
      end
      if (free < free_lowest) begin
        free_lowest = free;
      end
      free_prev = free;

      // First beats enter the model with the outstanding word count
      if (in_valid && in_beat.first) begin
        decide_q.push_back(sending);
        decide_cycle_q.push_back(cycle + 2);
        decide_outstanding_q.push_back(words_admitted - words_accepted);
      end

      // AXI4-Stream stability
      if (prev_stall) begin
        if (!tvalid || tdata != prev_tdata || tuser != prev_tuser || tlast != prev_tlast) begin
          fail("output changed while stalled");
        end
      end
      prev_stall = tvalid && !tready;

      // A purge keeps the symbol whose header has been presented, unless its
      // last beat is taken in the purge clock
      purge_keeps = purge && (tvalid || out_pos != 0) && !(tvalid && tready && tlast);
      prev_tdata = tdata;
      prev_tuser = tuser;
      prev_tlast = tlast;

      // Output beats against the admitted symbols in order
      if (tvalid && tready) begin
        words_accepted++;
        if (ready_budget != 0) begin
          ready_budget--;
        end
        last_accept_cycle = cycle;
        if (expected_q.size() == 0) begin
          fail("output beat with no admitted symbol");
        end else begin
          out_symbol sym;
          logic [AXIS_OUT_W-1:0] want;
          logic want_user;
          logic want_last;
          sym = expected_q[0];
          want_user = out_pos == 0;
          want = want_user ? header_of(sym) : carrier_of(sym.beats[out_pos-1]);
          want_last = !want_user && out_pos == sym.beats.size();
          if (tdata != want || tuser != want_user || tlast != want_last) begin
            fail($sformatf(
                 "symbol %0d beat %0d: got %h user %b last %b, want %h user %b last %b",
                 sym.tag.index,
                 out_pos,
                 tdata,
                 tuser,
                 tlast,
                 want,
                 want_user,
                 want_last
                 ));
          end
          if (want_user && want[33]) begin
            drop_flags_seen++;
          end
          if (want_last) begin
            void'(expected_q.pop_front());
            out_pos = 0;
            symbols_out++;
          end else begin
            out_pos++;
          end
        end
      end

      // Every other admitted symbol is dropped, after the beat taken in the
      // purge clock
      if (purge) begin
        int unsigned kept;
        race_taken = tvalid && tready;
        last_decide_cycle = cycle;
        kept = (purge_keeps && expected_q.size() != 0) ? 1 : 0;
        if (purge_keeps && expected_q.size() == 0) fail("purge with a presented beat of no symbol");
        if (expected_q.size() > kept) drop_pending = 1'b1;
        purge_drops_owed += expected_q.size() - kept;
        while (expected_q.size() > kept) void'(expected_q.pop_back());
        if (kept == 0) out_pos = 0;
        words_admitted = words_accepted + ((kept != 0) ? expected_q[0].words() - out_pos : 0);
        purges++;
      end
    end
  end

  // Sink
  always @(negedge clk) begin
    if (ready_hold_low) begin
      tready <= ready_budget != 0;
    end else begin
      tready <= ($urandom_range(99) < ready_percent);
    end
  end

  // Driver
  task automatic idle(int unsigned clocks);
    repeat (clocks) begin
      @(negedge clk);
      in_valid  <= 1'b0;
      sym_start <= 1'b0;
    end
  endtask

  function automatic out_symbol make_symbol(mode_e mode);
    out_symbol   sym;
    int unsigned k;
    sym = new();
    sym.tag = '0;
    sym.tag.index = SYM_IDX_W'(sent_symbol_index);
    sym.tag.epoch = EPOCH_W'($urandom);
    sym.tag.bank = 1'($urandom);
    sym.tag.map_bank = 1'($urandom);
    sym.tag.mode = mode;
    sym.tag.guard = guard_e'($urandom_range(3));
    sym.tag.kind = KIND_DATA;
    sym.tag.shift = SHIFT_W'($urandom);
    sym.tag.exponent = EXP_W'($urandom);
    sym.tag.gap = ($urandom_range(9) == 0);
    sym.tag.drop = ($urandom_range(19) == 0);
    sym.directed = 1'b0;
    sym.expect_admit = 1'b0;
    sym.expect_skip = 1'b0;
    k = carriers(mode);
    sym.beats = new[k];
    foreach (sym.beats[i]) begin
      sym.beats[i].re = OUT_W'($urandom);
      sym.beats[i].im = OUT_W'($urandom);
      sym.beats[i].csi = CSI_W'($urandom);
      sym.beats[i].carrier = BIN_W'(i);
      sym.beats[i].first = i == 0;
      sym.beats[i].last = i == k - 1;
    end
    sent_symbol_index++;
    return sym;
  endfunction

  // Sends one symbol; gap_percent is the chance of an idle clock between beats.
  // Pass 2 announces every symbol with a start pulse, here with its first beat
  // unless the test has sent it earlier.
  task automatic send(out_symbol sym, int unsigned gap_percent, logic announce = 1'b1);
    foreach (sym.beats[i]) begin
      while (gap_percent != 0 && $urandom_range(
          99
      ) < gap_percent) begin
        @(negedge clk);
        in_valid  <= 1'b0;
        sym_start <= 1'b0;
      end
      @(negedge clk);
      sending = sym;
      in_valid  <= 1'b1;
      sym_start <= announce && i == 0;
      in_beat   <= sym.beats[i];
      in_tag    <= (i == 0) ? sym.tag : sym_tag_t'($urandom);
    end
    symbols_sent++;
  endtask

  task automatic pulse_flush(out_symbol victim);
    @(negedge clk);
    flush_victim = victim;
    flush <= 1'b1;
    @(negedge clk);
    flush <= 1'b0;
  endtask

  task automatic pulse_purge();
    @(negedge clk);
    purge <= 1'b1;
    @(negedge clk);
    purge <= 1'b0;
  endtask

  function automatic mode_e random_mode();
    mode_e mode;
    do begin
      mode = mode_e'($urandom_range(2));
    end while (fft_n(
        mode
    ) > NMAX);
    return mode;
  endfunction

  function automatic mode_e largest_mode();
    return (NMAX >= 8192) ? MODE_8K : (NMAX >= 4096) ? MODE_4K : MODE_2K;
  endfunction

  task automatic wait_drained();
    int unsigned guard_clocks;
    guard_clocks = 0;
    while ((expected_q.size() != 0 || decide_q.size() != 0) && guard_clocks < 200000) begin
      @(negedge clk);
      guard_clocks++;
    end
    if (guard_clocks >= 200000) begin
      fail("buffer never drained");
    end
  endtask

  // Fills the buffer under a stall, drains it to exactly the admission limit
  // of a 2K symbol (or one word short of it) and offers that symbol.
  task automatic boundary_trial(logic expect_admit);
    out_symbol   filler;
    out_symbol   probe;
    int unsigned drain;
    wait_drained();
    ready_budget = 0;
    ready_hold_low = 1'b1;
    filler = make_symbol(largest_mode());
    probe = make_symbol(MODE_2K);
    probe.directed = 1'b1;
    probe.expect_admit = expect_admit;
    send(filler, 0);
    idle(20);
    drain = filler.words() - PREFETCH_WORDS + probe.words() - NMAX - (expect_admit ? 0 : 1);
    ready_budget = drain;
    while (ready_budget != 0) @(negedge clk);
    idle(20);
    send(probe, $urandom_range(0, 10));
    idle(10);
    ready_hold_low = 1'b0;
    wait_drained();
  endtask

  // Purge behind a sink that stopped after taking some words. The symbol whose
  // header was presented stays on the stream, unchanged, and leaves whole once
  // the sink takes again. Every other symbol in the buffer is dropped and
  // counted, and the next symbol carries DROP. A stop at a header after a whole
  // symbol sends the other symbols once that one has gone. The second purge
  // comes with a flush while the sink is still stopped, and drops nothing.
  task automatic purge_trial(int unsigned taken, logic second_purge);
    int unsigned drops_before;
    int unsigned outs_before;
    int unsigned burst;
    int unsigned queued;
    int unsigned position;
    logic [AXIS_OUT_W-1:0] waiting;
    out_symbol first;
    out_symbol sym;
    wait_drained();
    drops_before   = drops_seen;
    outs_before    = symbols_out;
    ready_hold_low = 1'b1;
    ready_budget   = taken;
    burst          = NMAX / (carriers(MODE_2K) + 1);
    first          = make_symbol(MODE_2K);
    send(first, 0);
    if (taken >= first.words()) begin
      while (ready_budget != 0) @(negedge clk);
      idle(10);
    end else begin
      burst--;
    end
    for (int n = 0; n < burst; n++) begin
      send(make_symbol(MODE_2K), 0);
    end
    idle(200);
    queued   = expected_q.size();
    position = taken % first.words();
    if (ready_budget != 0 || !tvalid || queued == 0 || out_pos != position) begin
      fail($sformatf("sink not stopped at word %0d before the purge", position));
    end
    waiting = tdata;
    pulse_purge();
    idle(20);
    if (!tvalid || tdata != waiting || expected_q.size() != 1 || purge_drops_owed != 0) begin
      fail($sformatf(
           "after the purge: tvalid %b, beat %h, was %h, %0d symbols kept, %0d drops not raised",
           tvalid,
           tdata,
           waiting,
           expected_q.size(),
           purge_drops_owed
           ));
    end
    if (drops_seen - drops_before != queued - 1) begin
      fail($sformatf(
           "purge raised %0d drops, %0d expected", drops_seen - drops_before, queued - 1));
    end
    if (second_purge) begin
      drops_before = drops_seen;
      pulse_flush(null);
      pulse_purge();
      idle(20);
      if (drops_seen != drops_before || !tvalid || tdata != waiting) begin
        fail("second purge dropped a symbol or moved the waiting beat");
      end
    end
    ready_hold_low = 1'b0;
    ready_percent  = 100;
    wait_drained();
    if (symbols_out != outs_before + 1 + (taken >= first.words() ? 1 : 0)) begin
      fail($sformatf("held symbol did not leave whole: %0d symbols out", symbols_out - outs_before));
    end
    idle(20);
    sym = make_symbol(random_mode());
    send(sym, 0);
    idle(10);
    wait_drained();
    if (sym.expect_drop != (queued > 1)) begin
      fail($sformatf("after the purge: drop flag %b with %0d symbols purged", sym.expect_drop,
                     queued - 1));
    end
  endtask

  // Purge while a symbol is coming in. It was never presented, so nothing of it
  // may leave, it counts as one drop and the next symbol carries DROP.
  task automatic purge_incoming();
    int unsigned drops_before;
    int unsigned outs_before;
    out_symbol   sym;
    wait_drained();
    drops_before  = drops_seen;
    outs_before   = symbols_out;
    ready_percent = 100;
    sym = make_symbol(random_mode());
    fork
      send(sym, 0);
      begin
        repeat ($urandom_range(8, carriers(sym.tag.mode) - 8)) @(negedge clk);
        pulse_purge();
      end
    join
    idle(20);
    wait_drained();
    if (drops_seen != drops_before + 1 || symbols_out != outs_before || tvalid) begin
      fail($sformatf(
           "purge of a symbol coming in: %0d dropped and %0d out, expected 1 and 0",
           drops_seen - drops_before,
           symbols_out - outs_before
           ));
    end
    sym = make_symbol(random_mode());
    send(sym, 0);
    idle(10);
    wait_drained();
    if (symbols_out != outs_before + 1 || !sym.expect_drop) begin
      fail($sformatf(
           "after the purge: %0d symbols out, drop flag %b, expected 1 and 1",
           symbols_out - outs_before,
           sym.expect_drop
           ));
    end
  endtask

  task automatic reset_for(int unsigned clocks);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n <= 1'b1;
    resets++;
  endtask

  initial begin
    int unsigned drops_before;
    int unsigned flags_before;
    int unsigned outs_before;
    longint unsigned start_cycle;
    int unsigned burst;
    int unsigned burst_words;
    out_symbol sym;

    void'($urandom(SEED));
    cycle = 0;
    in_reset = 1'b0;
    last_decide_cycle = 0;
    free_checks = 0;
    free_lowest = NMAX;
    free_prev = '0;
    errors = 0;
    symbols_sent = 0;
    symbols_out = 0;
    drops_seen = 0;
    drop_flags_seen = 0;
    resets = 0;
    purges = 0;
    purge_drops_owed = 0;
    purge = 1'b0;
    sent_symbol_index = 0;
    ready_percent = 100;
    ready_hold_low = 1'b0;
    ready_budget = 0;
    in_valid = 1'b0;
    flush = 1'b0;
    sym_start = 1'b0;
    flush_victim = null;
    in_beat = '0;
    in_tag = '0;
    tready = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;

    // Random traffic with random backpressure
    $display("phase: random traffic");
    for (int n = 0; n < 24; n++) begin
      ready_percent = (n % 3 == 0) ? 100 : $urandom_range(30, 95);
      send(make_symbol(random_mode()), $urandom_range(0, 1) ? 0 : 20);
      idle($urandom_range(0, 2000));
    end
    ready_percent = 100;
    wait_drained();

    // Back-to-back 2K symbols at one beat per clock, as many as the buffer
    // holds whole. Reading starts once the first is complete and then keeps
    // one beat per clock.
    $display("phase: back to back");
    burst = NMAX / (carriers(MODE_2K) + 1);
    burst_words = 0;
    outs_before = symbols_out;
    drops_before = drops_seen;
    start_cycle = cycle + 1;
    for (int n = 0; n < burst; n++) begin
      sym = make_symbol(MODE_2K);
      burst_words += sym.words();
      send(sym, 0);
    end
    idle(1);
    wait_drained();
    if (drops_seen != drops_before || symbols_out != outs_before + burst) begin
      fail("back-to-back symbols were dropped");
    end
    $display("back to back: %0d words out in %0d clocks from the first beat in", burst_words,
             last_accept_cycle - start_cycle);
    if (last_accept_cycle - start_cycle > burst_words + carriers(MODE_2K) + 8) begin
      fail("output did not keep one beat per clock");
    end

    // Flush: the symbol being written is taken back whole, a symbol that pass 2
    // started before the flush is skipped when it arrives, and the next one
    // goes through
    $display("phase: flush");
    for (int round = 0; round < 4; round++) begin
      ready_percent = (round % 2 == 0) ? 100 : 60;
      outs_before = symbols_out;
      drops_before = drops_seen;
      sym = make_symbol(random_mode());
      fork
        send(sym, round < 2 ? 0 : 10);
        begin
          repeat ($urandom_range(8, carriers(sym.tag.mode) - 8)) @(negedge clk);
          pulse_flush(sym);
        end
      join
      idle($urandom_range(0, 30));
      sym = make_symbol(random_mode());
      sym.expect_skip = 1'b1;
      @(negedge clk);
      sym_start <= 1'b1;
      @(negedge clk);
      sym_start <= 1'b0;
      idle($urandom_range(0, 30));
      pulse_flush(null);
      idle($urandom_range(0, 30));
      send(sym, 0, 1'b0);
      idle($urandom_range(0, 30));
      send(make_symbol(random_mode()), 0);
      idle(10);
      wait_drained();
      if (symbols_out != outs_before + 1 || drops_seen != drops_before) begin
        fail($sformatf(
             "flush round %0d: %0d symbols out and %0d dropped, expected 1 and 0",
             round,
             symbols_out - outs_before,
             drops_seen - drops_before
             ));
      end
    end
    ready_percent = 100;

    // Admission at the exact fill limit
    $display("phase: admission limit");
    boundary_trial(1'b1);
    boundary_trial(1'b0);
    boundary_trial(1'b1);

    // A stall longer than the buffer
    $display("phase: long stall");
    drops_before   = drops_seen;
    flags_before   = drop_flags_seen;
    ready_hold_low = 1'b1;
    for (int n = 0; n < 4; n++) begin
      send(make_symbol(largest_mode()), 0);
      idle(100);
    end
    repeat (2000) @(negedge clk);
    ready_hold_low = 1'b0;
    ready_percent  = 70;
    for (int n = 0; n < 3; n++) begin
      send(make_symbol(random_mode()), 10);
      idle($urandom_range(0, 500));
    end
    ready_percent = 100;
    wait_drained();
    if (drops_seen - drops_before < 3) begin
      fail($sformatf(
           "long stall dropped %0d symbols, expected at least 3", drops_seen - drops_before));
    end
    if (drop_flags_seen == flags_before) begin
      fail("no header carried the drop flag after the stall");
    end

    // Purge behind a sink stopped at the first header, inside the first symbol
    // and at the header of the symbol after a whole one, then purges of a symbol
    // coming in and of an empty buffer
    $display("phase: purge");
    purge_trial(0, 1'b0);
    purge_trial(40, 1'b1);
    purge_trial(carriers(MODE_2K) + 1, 1'b0);
    purge_incoming();
    wait_drained();
    drops_before = drops_seen;
    pulse_purge();
    idle(20);
    if (drops_seen != drops_before || tvalid || free != NMAX) begin
      fail("purge of an empty buffer raised a drop or left words");
    end

    // Purge in the clock in which the sink takes the last beat of a symbol.
    // That symbol has left whole, so it must not count as a drop, and the
    // next header must not carry DROP.
    if (PURGE_RACE) begin
      $display("phase: purge race");
      wait_drained();
      drops_before   = drops_seen;
      outs_before    = symbols_out;
      ready_hold_low = 1'b1;
      sym            = make_symbol(MODE_2K);
      ready_budget   = sym.words() - 1;
      send(sym, 0);
      while (ready_budget != 0) @(negedge clk);
      idle(20);
      if (!tvalid || !tlast) begin
        fail("sink not stalled on the last beat before the purge");
      end
      @(negedge clk);
      #1 ready_budget = 1;
      @(negedge clk);
      purge <= 1'b1;
      @(negedge clk);
      purge <= 1'b0;
      idle(20);
      if (!race_taken) begin
        fail("last beat not taken in the purge clock");
      end
      if (symbols_out != outs_before + 1 || drops_seen != drops_before) begin
        fail($sformatf(
             "purge race: %0d symbols out and %0d dropped, expected 1 and 0",
             symbols_out - outs_before,
             drops_seen - drops_before
             ));
      end
      ready_hold_low = 1'b0;
      ready_percent  = 100;
      sym = make_symbol(random_mode());
      send(sym, 0);
      idle(10);
      wait_drained();
    end

    // Reset while a symbol is coming in, then a symbol in the first clock after
    $display("phase: reset in traffic");
    ready_percent = 60;
    sym = make_symbol(random_mode());
    fork
      send(sym, 5);
      begin
        repeat ($urandom_range(200, 1000)) @(negedge clk);
        reset_for(3);
      end
    join
    sym = make_symbol(random_mode());
    outs_before = symbols_out;
    @(negedge clk);
    rst_n <= 1'b0;
    fork
      send(sym, 0);
      begin
        @(negedge clk);
        rst_n <= 1'b1;
        resets++;
      end
    join
    idle(10);
    wait_drained();
    if (symbols_out != outs_before + 1) begin
      fail("symbol offered in the first clock after reset did not come out");
    end

    // Reset while the output is in the middle of a symbol
    ready_percent = 50;
    send(make_symbol(random_mode()), 0);
    repeat (700) @(negedge clk);
    if (!tvalid || expected_q.size() == 0) begin
      fail("output not in the middle of a symbol at the reset");
    end
    reset_for(2);
    outs_before   = symbols_out;
    ready_percent = 100;
    send(make_symbol(random_mode()), 0);
    idle(10);
    wait_drained();
    if (symbols_out != outs_before + 1) begin
      fail("symbol after a reset did not come out");
    end

    repeat (20) @(negedge clk);
    if (hold != '0 || tvalid) begin
      fail("buffer not empty at the end");
    end

    if (free != NMAX) begin
      fail($sformatf("free count %0d of an empty buffer", free));
    end
    $display(
        "sent %0d symbols, %0d out, %0d dropped, %0d drop flags, %0d resets, %0d purges, %0d free checks, lowest free %0d",
        symbols_sent, symbols_out, drops_seen, drop_flags_seen, resets, purges, free_checks,
        free_lowest);
    if (errors == 0 && symbols_out > 0 && free_checks > 1000 && free_lowest < NMAX / 4 && purges == (PURGE_RACE ? 7 : 6))
    begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
