// Unit testbench of erd_plt with FFT-buffer and carrier-map models
`timescale 1ns / 1ps

module tb_erd_plt;
  import erd_pkg::*;

  localparam int unsigned NMAX = 8192;
  localparam int unsigned WATCHDOG_CYCLES = 600000;
  localparam int unsigned IDLE_LIMIT = 40000;
  localparam real CPE_TOL = 4.0;
  // The sub-band de-ramp leaves a CPE bias that grows with the drift, about
  // 2.3 degrees rms at 2.05 samples per symbol over random pilot maps and
  // channels, so 6 degrees is allowed against the applied phase
  localparam real TRUTH_TOL = 1092.0;
  localparam real CORR_TOL = 0.002;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_bank_t [1:0] bank;
  logic clear = 1'b0;
  logic flush = 1'b0;
  logic loop_reset = 1'b0;
  logic ctx_load = 1'b0;
  logic ctx_data_held = 1'b0;
  logic sco_release = 1'b0;
  logic [SYM_IDX_W-1:0] sco_release_index = '0;
  logic sco_batch = 1'b0;

  logic map_rd_en;
  logic map_rd_bank;
  logic [MAP_AW-1:0] map_rd_addr;
  logic [BIN_W-1:0] map_rd_data;

  logic fft_done = 1'b0;
  logic [FFT_BUF_W-1:0] fft_done_buf = '0;
  sym_tag_t fft_done_tag;
  logic [FFT_RD_PORTS-1:0] rd_en;
  logic [FFT_RD_PORTS-1:0][FFT_BUF_W-1:0] rd_buf;
  logic [FFT_RD_PORTS-1:0][BIN_W-1:0] rd_bin;
  logic [FFT_RD_PORTS-1:0] rd_valid;
  cplx_t [FFT_RD_PORTS-1:0] rd_data;
  logic release_valid;
  logic [FFT_BUF_W-1:0] release_buf;

  logic pass1_done;
  logic [FFT_BUF_W-1:0] pass1_buf;
  sym_tag_t pass1_tag;
  logic sp_valid;
  car_beat_t sp;
  sym_tag_t sp_tag;
  logic cpe_valid;
  logic signed [ANGLE_W-1:0] cpe;
  sym_tag_t cpe_tag;
  logic int_done;
  logic int_ok;
  logic signed [INT_OFS_W-1:0] int_offset;
  logic phase_done;
  logic [1:0] phase;
  logic lock_valid;
  logic [31:0] lock_corr;
  logic [31:0] lock_energy;
  logic seed_valid;
  logic signed [RATIO_W-1:0] seed;
  logic data_held;
  hold_t hold;

  erd_plt #(
      .NMAX(NMAX)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_flush          (flush),
      .i_bank           (bank),
      .i_clear          (clear),
      .i_loop_reset     (loop_reset),
      .i_ctx_load       (ctx_load),
      .i_ctx_data_held  (ctx_data_held),
      .i_release        (sco_release),
      .i_release_index  (sco_release_index),
      .i_sco_batch      (sco_batch),
      .o_map_rd_en      (map_rd_en),
      .o_map_rd_bank    (map_rd_bank),
      .o_map_rd_addr    (map_rd_addr),
      .i_map_rd_data    (map_rd_data),
      .i_fft_done       (fft_done),
      .i_fft_done_buf   (fft_done_buf),
      .i_fft_done_tag   (fft_done_tag),
      .o_fft_rd_en      (rd_en),
      .o_fft_rd_buf     (rd_buf),
      .o_fft_rd_bin     (rd_bin),
      .i_fft_rd_valid   (rd_valid),
      .i_fft_rd_data    (rd_data),
      .o_fft_release    (release_valid),
      .o_fft_release_buf(release_buf),
      .o_pass1_done     (pass1_done),
      .o_pass1_buf      (pass1_buf),
      .o_pass1_tag      (pass1_tag),
      .o_sp_valid       (sp_valid),
      .o_sp             (sp),
      .o_sp_tag         (sp_tag),
      .o_cpe_valid      (cpe_valid),
      .o_cpe            (cpe),
      .o_cpe_tag        (cpe_tag),
      .o_int_done       (int_done),
      .o_int_ok         (int_ok),
      .o_int_offset     (int_offset),
      .o_phase_done     (phase_done),
      .o_phase          (phase),
      .o_lock_valid     (lock_valid),
      .o_lock_corr      (lock_corr),
      .o_lock_energy    (lock_energy),
      .o_seed_valid     (seed_valid),
      .o_seed           (seed),
      .o_data_held      (data_held),
      .o_hold           (hold)
  );

  always #1.5625 clk = !clk;

  // Verdict
  string dir;
  string result_path;
  int errors = 0;
  int checks = 0;
  int counts[string];
  bit seed_off = 1'b0;
  real worst_cpe = 0.0;
  real worst_cpe_share = 0.0;
  real worst_corr = 0.0;
  real worst_truth = 0.0;
  real worst_noise = 0.0;
  real worst_seed = 0.0;
  real worst_seed_truth = 0.0;
  string flush_points = "";

  task automatic finish(string reason);
    int fd;
    fd = $fopen(result_path, "w");
    if (errors == 0 && checks > 0 && reason == "") begin
      $fdisplay(fd, "PASS");
      $fdisplay(
          fd,
          "%0d checks: %0d pilots, %0d CPE (worst %0.2f LSB, %0.2f of its tolerance, %0.1f LSB from applied, correlation %0.5f, noise alone %0.3f of energy), %0d integer, %0d SCO seeds and %0d refinements (worst %0.3f ppm from the model, model at most %0.2f ppm from the true drift), %0d phase, %0d pass-1, %0d held, %0d park holds",
          checks, counts["sp"], counts["cpe"], worst_cpe, worst_cpe_share, worst_truth, worst_corr,
          worst_noise, counts["int"], counts["seed"] - counts["refine"], counts["refine"], worst_seed,
          worst_seed_truth, counts["phase"], counts["pass1"], counts["held"],
          counts["park_held"]);
      if (counts["flush"] > 0) begin
        $fdisplay(fd, "%0d flushes, unit state at each:%s", counts["flush"], flush_points);
      end
      if (seed_off) begin
        $fdisplay(fd, "TRK.SEED 0: %0d reliable integer results, %0d seeds", counts["unseeded"],
                  counts["seed"]);
      end
    end else begin
      $fdisplay(fd, "FAIL");
      $fdisplay(fd, "%0d of %0d checks failed %s", errors, checks, reason);
    end
    $fclose(fd);
    $display("erd_plt: %0d checks, %0d errors %s", checks, errors, reason);
    $finish;
  endtask

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) begin
        $display("erd_plt: FAIL at %0t: %s", $time, what);
      end
    end
  endtask

  int unsigned cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES) begin
      errors++;
      finish("(watchdog)");
    end
  end

  // Expected results
  string exp_sp[$];
  string exp_cpe[$];
  string exp_int[$];
  string exp_seed[$];
  string seed_pending[$];
  string exp_phase[$];
  string exp_pass1[$];

  task automatic read_lines(string name, ref string lines[$]);
    int fd;
    string line;
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) begin
      finish({"(missing ", name, ")"});
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() > 1) begin
        lines.push_back(line);
      end
    end
    $fclose(fd);
  endtask

  // Carrier map, one clock read latency
  logic [BIN_W-1:0] map_mem[MAP_DEPTH];
  logic expect_map_bank = 1'b0;

  always @(posedge clk) begin
    if (map_rd_en) begin
      map_rd_data <= map_mem[map_rd_addr];
      if (map_rd_bank != expect_map_bank) begin
        check(1'b0, "carrier map read from the wrong bank");
      end
    end
  end

  // FFT buffers, FFT_RD_LAT clocks read latency on both ports
  logic [31:0] buf_mem[FFT_BUFS][NMAX];
  logic [31:0] load_mem[NMAX];
  bit owned[FFT_BUFS];
  bit search_open = 1'b0;
  bit search_bank = 1'b0;
  logic [FFT_RD_LAT-1:0] pipe_valid[FFT_RD_PORTS];
  cplx_t pipe_data[FFT_RD_PORTS][FFT_RD_LAT];

  always @(posedge clk) begin
    for (int p = 0; p < int'(FFT_RD_PORTS); p++) begin
      pipe_valid[p]   <= {pipe_valid[p][FFT_RD_LAT-2:0], rd_en[p] && rst_n};
      pipe_data[p][0] <= cplx_t'(buf_mem[rd_buf[p]][rd_bin[p]]);
      for (int s = 1; s < int'(FFT_RD_LAT); s++) begin
        pipe_data[p][s] <= pipe_data[p][s-1];
      end
      if (rd_en[p] && rst_n) begin
        if (!owned[rd_buf[p]]) begin
          check(1'b0, $sformatf("port %0d reads buffer %0d, which is not held", p, rd_buf[p]));
        end
      end
    end
    if (rd_en[1] && rst_n && !search_open) begin
      check(1'b0, "port 1 read outside an integer search");
    end
  end

  always_comb begin
    for (int p = 0; p < int'(FFT_RD_PORTS); p++) begin
      rd_valid[p] = pipe_valid[p][FFT_RD_LAT-1];
      rd_data[p]  = pipe_data[p][FFT_RD_LAT-1];
    end
  end

  // Completion of each symbol: pass 1 for data, release or result otherwise
  int outstanding = 0;
  sym_kind_e buf_kind[FFT_BUFS];
  bit data_in_flight[int];

  always @(posedge clk) begin
    if (rst_n) begin
      if (release_valid) begin
        check(owned[release_buf], $sformatf("release of buffer %0d, which is not held", release_buf
              ));
        owned[release_buf] <= 1'b0;
        if (buf_kind[release_buf] == KIND_PHASE_A || buf_kind[release_buf] == KIND_PHASE_B) begin
          outstanding <= outstanding - 1;
        end

        // A data buffer comes back here only while a cold start or a restore holds the output
        if (buf_kind[release_buf] == KIND_DATA) begin
          string line;
          int held, gap, buf_id, index;
          counts["held"]++;
          check(exp_pass1.size() > 0, $sformatf("data buffer %0d released, no symbol expected",
                                                release_buf));
          if (exp_pass1.size() > 0) begin
            line = exp_pass1.pop_front();
            void'($sscanf(line, "%d %d %d %d", held, gap, buf_id, index));
            check(held != 0 && release_buf == FFT_BUF_W'(buf_id), $sformatf(
                  "data buffer %0d released, expected %s", release_buf, line));
            data_in_flight.delete(index);
          end
          outstanding <= outstanding - 1;
        end
      end
      if (pass1_done) begin
        string line;
        int held, gap, buf_id, index;
        counts["pass1"]++;
        check(exp_pass1.size() > 0, "unexpected pass-1 done");
        if (exp_pass1.size() > 0) begin
          line = exp_pass1.pop_front();
          void'($sscanf(line, "%d %d %d %d", held, gap, buf_id, index));
          check(held == 0 && pass1_buf == FFT_BUF_W'(buf_id) && pass1_tag.index == SYM_IDX_W'(index)
                && pass1_tag.gap == gap[0], $sformatf(
                "pass 1 of buffer %0d index %0d gap %0d, expected %s",
                pass1_buf,
                pass1_tag.index,
                pass1_tag.gap,
                line
                ));
        end
        check(pass1_tag.kind == KIND_DATA, "pass-1 done for a symbol that is not data");
        data_in_flight.delete(int'(pass1_tag.index));
        owned[pass1_buf] <= 1'b0;
        outstanding <= outstanding - 1;
      end
      if (int_done) begin
        search_open <= 1'b0;
        outstanding <= outstanding - 1;
      end
    end
  end

  // Scattered pilots
  always @(posedge clk) begin
    if (rst_n && sp_valid) begin
      string line;
      int k, re, im, first, last, exponent;
      counts["sp"]++;
      if (exp_sp.size() == 0) begin
        check(1'b0, "unexpected scattered pilot");
      end else begin
        line = exp_sp.pop_front();
        void'($sscanf(line, "%d %d %d %d %d %d", k, re, im, first, last, exponent));
        check(
            sp.carrier == BIN_W'(k) && sp.value.re == MANT_W'(re) && sp.value.im == MANT_W'(im)
              && sp.first == first[0] && sp.last == last[0] && sp.exponent == EXP_W'(exponent)
              && sp_tag.kind == KIND_DATA,
            $sformatf(
            "pilot k=%0d (%0d,%0d) f%0d l%0d e%0d, expected %s",
            sp.carrier,
            sp.value.re,
            sp.value.im,
            sp.first,
            sp.last,
            sp.exponent,
            line
            ));
      end
    end
  end

  // CPE and lock metric
  always @(posedge clk) begin
    if (rst_n && cpe_valid) begin
      string line;
      real angle, corr, energy, truth, diff, rel, gain, tolerance;
      int signal;
      counts["cpe"]++;
      check(lock_valid, "CPE without lock metric");
      if (exp_cpe.size() == 0) begin
        check(1'b0, "unexpected CPE");
      end else begin
        line = exp_cpe.pop_front();
        check($sscanf(line, "%f %f %f %f %d %f", angle, corr, energy, truth, signal, gain) == 6, {
              "unreadable CPE line: ", line});

        // Without signal in both symbols the sub-band sums can nearly cancel, and then every LSB
        // of slope error moves the CPE by the model's gain, so the tolerance grows with it.
        tolerance = (signal == 0 && gain > 1.0) ? CPE_TOL * gain : CPE_TOL;
        diff = real'(cpe) - angle;
        while (diff > 32768.0) diff -= 65536.0;
        while (diff < -32768.0) diff += 65536.0;
        check(diff <= tolerance && diff >= -tolerance, $sformatf(
              "CPE %0d, expected %0.3f within %0.1f LSB", cpe, angle, tolerance));
        worst_cpe = (diff > worst_cpe) ? diff : (-diff > worst_cpe) ? -diff : worst_cpe;
        rel = ((diff < 0.0) ? -diff : diff) / tolerance;
        worst_cpe_share = (rel > worst_cpe_share) ? rel : worst_cpe_share;
        check(real'(lock_energy) == energy, $sformatf(
              "lock energy %0d, expected %0.0f", lock_energy, energy));
        rel = (real'(lock_corr) - corr) / corr;
        worst_corr = (rel > worst_corr) ? rel : (-rel > worst_corr) ? -rel : worst_corr;
        check(rel <= CORR_TOL && rel >= -CORR_TOL, $sformatf(
              "lock correlation %0d, expected %0.1f", lock_corr, corr));
        check(cpe_tag.kind == KIND_DATA, "CPE tag not data");

        // Against the phase applied by the generator, and the default lock threshold of one half
        if (signal != 0) begin
          diff = real'(cpe) - truth;
          while (diff > 32768.0) diff -= 65536.0;
          while (diff < -32768.0) diff += 65536.0;
          check(diff <= TRUTH_TOL && diff >= -TRUTH_TOL, $sformatf(
                "CPE %0d of symbol %0d, applied common phase %0.1f", cpe, cpe_tag.index, truth));
          worst_truth = (diff > worst_truth) ? diff : (-diff > worst_truth) ? -diff : worst_truth;
          check(2.0 * real'(lock_corr) >= real'(lock_energy), $sformatf(
                "lock correlation %0d of symbol %0d below half the energy %0d",
                lock_corr,
                cpe_tag.index,
                lock_energy
                ));
        end else begin
          rel = real'(lock_corr) / real'(lock_energy);
          worst_noise = (rel > worst_noise) ? rel : worst_noise;
          check(2.0 * real'(lock_corr) < real'(lock_energy), $sformatf(
                "noise alone in symbol %0d reaches lock: correlation %0d, energy %0d",
                cpe_tag.index,
                lock_corr,
                lock_energy
                ));
        end
      end
    end
    if (rst_n && lock_valid && !cpe_valid) begin
      check(1'b0, "lock metric without CPE");
    end
  end

  // Integer search and phase test
  always @(posedge clk) begin
    if (rst_n && int_done) begin
      string line;
      int offset, ok, truth, must;
      real ratio;
      counts["int"]++;
      if (exp_int.size() == 0) begin
        check(1'b0, "unexpected integer result");
      end else begin
        line = exp_int.pop_front();
        void'($sscanf(line, "%d %d %f %d %d", offset, ok, ratio, truth, must));
        check(int_ok == ok[0], $sformatf("integer reliability %0d, expected %s", int_ok, line));
        check(int_offset == INT_OFS_W'(offset), $sformatf(
              "integer offset %0d, expected %s", int_offset, line));
        if (must != 0) begin
          check(int_ok && int_offset == INT_OFS_W'(truth), $sformatf(
                "integer offset %0d reliable %0d, applied offset %0d", int_offset, int_ok, truth));
        end
        if (int_ok && ok != 0 && (seed_off || !bank[search_bank].trk_seed)) begin
          counts["unseeded"]++;
        end else if (int_ok && ok != 0) begin
          check(exp_seed.size() != 0 && exp_seed[0].substr(0, 0) == "S",
                "reliable integer result without an expected SCO seed");
          if (exp_seed.size() != 0) seed_pending.push_back(exp_seed.pop_front());
        end
      end
    end

    // The seed follows its search by the reciprocal's latency. We allow 0.2 % of the
    // model and 200 LSB (0.19 ppm) for the 15-bit mantissas and the CORDIC angles.
    if (rst_n && seed_valid) begin
      real model;
      real truth;
      real error;
      string kind;
      counts["seed"]++;
      if (seed_pending.size() == 0) begin
        check(1'b0, $sformatf("unexpected SCO seed %0d", seed));
      end else begin
        void'($sscanf(seed_pending.pop_front(), "%s %f %f", kind, model, truth));
        if (kind == "R") counts["refine"]++;
        error = (real'(seed) - model) / 1073.741824;
        if (error < 0.0) error = -error;
        if (error > worst_seed) worst_seed = error;
        if ((model - truth) / 1073.741824 > worst_seed_truth) worst_seed_truth = (model - truth) / 1073.741824;
        if ((truth - model) / 1073.741824 > worst_seed_truth) worst_seed_truth = (truth - model) / 1073.741824;
        check(error * 1073.741824 <= 0.002 * (model < 0.0 ? -model : model) + 200.0, $sformatf(
              "SCO seed %0d, model %.1f", seed, model));
      end
    end
    if (rst_n && phase_done) begin
      string line;
      int expected;
      counts["phase"]++;
      if (exp_seed.size() != 0 && exp_seed[0].substr(0, 0) == "R") seed_pending.push_back(exp_seed.pop_front());
      if (exp_phase.size() == 0) begin
        check(1'b0, "unexpected phase result");
      end else begin
        line = exp_phase.pop_front();
        void'($sscanf(line, "%d", expected));
        check(phase == 2'(expected), $sformatf("phase %0d, expected %0d", phase, expected));
      end
    end
  end

  // Bank holds: every held symbol must show its bank
  always @(posedge clk) begin
    if (rst_n && outstanding > 0 && hold == '0) begin
      check(1'b0, "symbols in flight but no bank held");
    end
  end

  // Nothing may leave the unit in the clock after a flush
  logic flush_r = 1'b0;

  always @(posedge clk) begin
    flush_r <= flush && rst_n;
    if (flush_r) begin
      check(
          !release_valid && !pass1_done && !sp_valid && !cpe_valid && !lock_valid && !int_done
              && !phase_done,
          "release or result in the clock after a flush");
    end
  end

  // Stimulus
  int unsigned done_cycle = 0;

  function automatic int last_field(string line);
    int start = 0;
    int value;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " ") begin
        start = i + 1;
      end
    end
    void'($sscanf(line.substr(start, line.len() - 1), "%d", value));
    return value;
  endfunction

  // Expectations of flushed data symbols end with their index
  task automatic drop_flushed(ref string lines[$]);
    string kept[$];
    foreach (lines[i]) begin
      if (!data_in_flight.exists(last_field(lines[i]))) begin
        kept.push_back(lines[i]);
      end
    end
    lines = kept;
  endtask

  task automatic flush_unit(int delay, int with_clear);
    bit busy;
    string point;
    if (cycles > done_cycle + delay) begin
      check(1'b0, $sformatf("flush point %0d passed before it was reached", delay));
    end
    while (cycles < done_cycle + delay) @(posedge clk);
    flush <= 1'b1;
    clear <= with_clear[0];
    @(posedge clk);
    busy = u_dut.state_r != 0 || u_dut.pend_valid_r != '0 || u_dut.a_held_r || u_dut.u_phase.a_valid_r;
    check(busy, $sformatf("flush %0d clocks after the last symbol found the unit idle", delay));
    counts["flush"]++;
    point = u_dut.state_r.name();
    if (u_dut.u_cpe.u_band.state_r != 0) begin
      point = {point, "+finish"};
    end
    if (u_dut.cordic_live_r != '0) begin
      point = {point, "+cordic"};
    end
    flush_points = {flush_points, " ", point};
    flush <= 1'b0;
    clear <= 1'b0;
    @(negedge clk);
    drop_flushed(exp_sp);
    drop_flushed(exp_cpe);
    drop_flushed(exp_pass1);
    seed_pending.delete();
    data_in_flight.delete();
    for (int b = 0; b < int'(FFT_BUFS); b++) begin
      owned[b] = 1'b0;
    end
    outstanding = 0;
    search_open = 1'b0;
  endtask

  task automatic wait_idle();
    int unsigned waited = 0;
    while (outstanding != 0) begin
      @(posedge clk);
      waited++;
      if (waited > IDLE_LIMIT) begin
        errors++;
        finish("(symbol never completed)");
      end
    end
  endtask

  task automatic issue(string line);
    int kind, buf_id, mode, index, shift, exponent, bank_sel, map_bank, wait_before;
    string name;
    sym_tag_t tag;
    void'($sscanf(
        line,
        "sym %d %d %d %d %d %d %d %d %d %s",
        kind,
        buf_id,
        mode,
        index,
        shift,
        exponent,
        bank_sel,
        map_bank,
        wait_before,
        name
    ));
    if (wait_before != 0) begin
      wait_idle();
    end
    while (owned[buf_id]) @(posedge clk);
    $readmemh({dir, "/", name}, load_mem);
    buf_mem[buf_id] = load_mem;
    tag = '0;
    tag.index = SYM_IDX_W'(index);
    tag.bank = bank_sel[0];
    tag.map_bank = map_bank[0];
    tag.mode = mode_e'(mode);
    tag.kind = sym_kind_e'(kind);
    tag.shift = SHIFT_W'(shift);
    tag.exponent = EXP_W'(exponent);
    expect_map_bank = map_bank[0];
    @(posedge clk);
    owned[buf_id] <= 1'b1;
    buf_kind[buf_id] <= tag.kind;
    if (tag.kind == KIND_INT_B) begin
      search_open <= 1'b1;
      search_bank = tag.bank;
    end
    fft_done <= 1'b1;
    fft_done_buf <= FFT_BUF_W'(buf_id);
    fft_done_tag <= tag;
    @(posedge clk);
    fft_done <= 1'b0;
    done_cycle = cycles;
    if (tag.kind == KIND_DATA) begin
      data_in_flight[index] = 1'b1;
    end
    // Counted once the design has taken the result, which is when its hold appears
    if (tag.kind != KIND_INT_A) begin
      outstanding <= outstanding + 1;
    end
    repeat (3) @(posedge clk);
  endtask

  task automatic setup_bank(int which, int seed);
    bank[which] = '0;
    bank[which].mode = MODE_2K;
    bank[which].sp_spacing = 5'd12;
    bank[which].sp_shift = 5'd3;
    bank[which].boost = BOOST_4_3;
    bank[which].prbs_poly = 11'h005;
    bank[which].prbs_seed = PRBS_W'(seed);
    bank[which].cp_count_2k = 7'd45;
    bank[which].cp_count_4k = 8'd89;
    bank[which].cp_count_8k = 9'd177;
    bank[which].trk_seed = !seed_off;
  endtask

  initial begin
    string script[$];
    if (!$value$plusargs("dir=%s", dir)) begin
      dir = ".";
    end
    if (!$value$plusargs("result=%s", result_path)) begin
      result_path = "plt.result";
    end
    counts["sp"] = 0;
    counts["cpe"] = 0;
    counts["int"] = 0;
    counts["seed"] = 0;
    counts["refine"] = 0;
    counts["unseeded"] = 0;
    counts["phase"] = 0;
    counts["pass1"] = 0;
    counts["flush"] = 0;
    counts["held"] = 0;
    counts["park_held"] = 0;
    for (int b = 0; b < int'(FFT_BUFS); b++) begin
      owned[b] = 1'b0;
    end
    for (int p = 0; p < int'(FFT_RD_PORTS); p++) begin
      pipe_valid[p] = '0;
    end
    fft_done_tag = '0;
    seed_off = $test$plusargs("SEED_OFF");
    setup_bank(0, 'h7FF);
    setup_bank(1, 'h2A5);
    $readmemh({dir, "/map.hex"}, map_mem);
    read_lines("script.txt", script);
    read_lines("expect_sp.txt", exp_sp);
    read_lines("expect_cpe.txt", exp_cpe);
    read_lines("expect_int.txt", exp_int);
    read_lines("expect_seed.txt", exp_seed);

    // With TRK.SEED at 0 every seed and refinement is unexpected
    if (seed_off) exp_seed.delete();
    read_lines("expect_phase.txt", exp_phase);
    read_lines("expect_pass1.txt", exp_pass1);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    foreach (script[i]) begin
      if (script[i].substr(0, 4) == "clear") begin
        wait_idle();
        @(posedge clk);
        clear <= 1'b1;
        @(posedge clk);
        clear <= 1'b0;
      end else if (script[i].substr(0, 9) == "loop_reset") begin
        // A launch comes long after the seed of the search before it
        wait_idle();
        for (int n = 0; n < 500 && seed_pending.size() != 0; n++) @(posedge clk);
        @(posedge clk);
        loop_reset <= 1'b1;
        @(posedge clk);
        loop_reset <= 1'b0;
      end else if (script[i].substr(0, 7) == "ctx_load") begin
        int on, held;
        void'($sscanf(script[i], "ctx_load %d %d", on, held));
        wait_idle();
        @(posedge clk);
        ctx_load      <= 1'b1;
        ctx_data_held <= held[0];
        sco_batch     <= on[0];
        @(posedge clk);
        ctx_load      <= 1'b0;
        ctx_data_held <= 1'b0;
        repeat (4) @(posedge clk);
      end else if (script[i].substr(0, 8) == "park_held") begin
        // The hold that a park would save into its slot, once a release has settled
        int held;
        void'($sscanf(script[i], "park_held %d", held));
        wait_idle();
        repeat (16) @(posedge clk);
        counts["park_held"]++;
        check(data_held == held[0], $sformatf("output hold for a park %0d, expected %0d", data_held, held));
      end else if (script[i].substr(0, 7) == "trk_seed") begin
        int which, on;
        void'($sscanf(script[i], "trk_seed %d %d", which, on));
        wait_idle();
        bank[which].trk_seed = on[0];
      end else if (script[i].substr(0, 6) == "release") begin
        int index;
        void'($sscanf(script[i], "release %d", index));
        wait_idle();
        @(posedge clk);
        sco_release <= 1'b1;
        sco_release_index <= SYM_IDX_W'(index);
        @(posedge clk);
        sco_release <= 1'b0;
        repeat (4) @(posedge clk);
      end else if (script[i].substr(0, 8) == "sco_batch") begin
        int on;
        void'($sscanf(script[i], "sco_batch %d", on));
        wait_idle();
        sco_batch <= on[0];
        repeat (4) @(posedge clk);
      end else if (script[i].substr(0, 4) == "flush") begin
        int delay, with_clear;
        void'($sscanf(script[i], "flush %d %d", delay, with_clear));
        flush_unit(delay, with_clear);
      end else begin
        issue(script[i]);
      end
    end
    wait_idle();
    repeat (50) @(posedge clk);
    for (int i = 0; i < 500 && seed_pending.size() != 0; i++) @(posedge clk);

    check(exp_sp.size() == 0, $sformatf("%0d scattered pilots never came", exp_sp.size()));
    check(exp_cpe.size() == 0, $sformatf("%0d CPE values never came", exp_cpe.size()));
    check(exp_int.size() == 0, $sformatf("%0d integer results never came", exp_int.size()));
    check(exp_seed.size() == 0 && seed_pending.size() == 0, $sformatf(
          "%0d SCO seeds never came", exp_seed.size() + seed_pending.size()));
    check(exp_phase.size() == 0, $sformatf("%0d phase results never came", exp_phase.size()));
    if (seed_off) begin
      check(counts["unseeded"] > 0, "no reliable integer result with TRK.SEED at 0");
    end
    check(exp_pass1.size() == 0, $sformatf("%0d pass-1 completions never came", exp_pass1.size()));
    for (int b = 0; b < int'(FFT_BUFS); b++) begin
      check(!owned[b], $sformatf("buffer %0d never released", b));
    end
    check(hold == '0, "bank still held at the end");
    finish("");
  end

endmodule
