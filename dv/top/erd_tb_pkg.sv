// Testbench classes of erd_top: drivers, firmware, monitor, reference model and scoreboard
package erd_tb_pkg;
  import erd_pkg::*;

  // Shared state
  int unsigned error_count;
  longint unsigned cycle;

  function automatic void tb_error(string message);
    error_count++;
    if (error_count <= 40) $display("[%0d] ERROR %s", cycle, message);
    else if (error_count == 41) $display("[%0d] ERROR further errors not shown", cycle);
  endfunction

  function automatic void tb_note(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic real db(real ratio);
    return 10.0 * $log10(ratio);
  endfunction

  // Generated case: stimulus, ground truth and genie output
  class erd_tx_symbol;
    int index;
    int mode;
    int guard;
    real boundary;
    real useful;
    int kind[];
    real tx_re[];
    real tx_im[];
    real h_re[];
    real h_im[];
    real rx_re[];
    real rx_im[];
    real eq_re[];
    real eq_im[];
    real perfect_re[];
    real perfect_im[];
    real model_re[];
    real model_im[];
    real estimate_re[];
    real estimate_im[];
    int model_first = -1;
    int model_last;
    int model_set;
    int segment;
    int spacing;
    int shift;
    real boost;
  endclass

  class erd_case;
    string dir;
    real param[string];
    int unsigned samples[$];
    int unsigned dropout_at[int unsigned];
    int unsigned map_address[$];
    int unsigned map_position[$];
    erd_tx_symbol symbols[$];
    int fir_set;
    int fir_coefficient[FIR_PHASES][FIR_TAPS];
    bit genie_optional;

    function new(string dir);
      this.dir = dir;
    endfunction

    function automatic int open_file(string name);
      int fd = $fopen({dir, "/", name}, "r");
      if (fd == 0) tb_error($sformatf("cannot open %s/%s", dir, name));
      return fd;
    endfunction

    function automatic bit load();
      int fd;
      int count;
      string key;
      real value;
      int re;
      int im;
      int position;
      int length;

      // Parameters
      fd = open_file("params.txt");
      if (fd == 0) return 0;
      while ($fscanf(fd, "%s %f\n", key, value) == 2) param[key] = value;
      $fclose(fd);

      // Front-end samples and dropouts
      fd = open_file("input.txt");
      if (fd == 0) return 0;
      while ($fscanf(fd, "%d %d\n", re, im) == 2) samples.push_back({im[11:0], re[11:0]});
      $fclose(fd);
      fd = open_file("dropouts.txt");
      if (fd == 0) return 0;
      while ($fscanf(fd, "%d %d\n", position, length) == 2) dropout_at[position] = length;
      $fclose(fd);

      // Carrier map
      fd = open_file("map.txt");
      if (fd == 0) return 0;
      while ($fscanf(
          fd, "%d %d\n", position, length
      ) == 2) begin
        map_address.push_back(position);
        map_position.push_back(length);
      end
      $fclose(fd);

      // Frequency-interpolator set for firmware and the model
      fd = open_file("fir.txt");
      if (fd == 0) return 0;
      begin
        int phase;
        int tap;
        int value;
        while ($fscanf(
            fd, "%d %d %d %d\n", fir_set, phase, tap, value
        ) == 4)
        fir_coefficient[phase][tap] = value;
      end
      $fclose(fd);

      // Transmitted carriers, true channel and genie output
      fd = open_file("symbols.txt");
      if (fd == 0) return 0;
      forever begin
        erd_tx_symbol symbol = new();
        real boundary;
        real useful;
        if ($fscanf(
                fd, "S %d %d %d %f %f\n", symbol.index, symbol.mode, symbol.guard, boundary, useful
            ) != 5)
          break;
        symbol.boundary = boundary;
        symbol.useful = useful;
        count = carriers(mode_e'(symbol.mode));
        symbol.kind = new[count];
        symbol.tx_re = new[count];
        symbol.tx_im = new[count];
        symbol.h_re = new[count];
        symbol.h_im = new[count];
        symbol.rx_re = new[count];
        symbol.rx_im = new[count];
        symbol.eq_re = new[count];
        symbol.eq_im = new[count];
        symbol.perfect_re = new[count];
        symbol.perfect_im = new[count];
        for (int k = 0; k < count; k++)
        void'($fscanf(
            fd,
            "%d %f %f %f %f\n",
            symbol.kind[k],
            symbol.tx_re[k],
            symbol.tx_im[k],
            symbol.h_re[k],
            symbol.h_im[k]
        ));
        symbols.push_back(symbol);
      end
      $fclose(fd);
      load_segments();
      if (genie_optional) begin
        fd = $fopen({dir, "/genie.txt"}, "r");
        if (fd == 0) return samples.size() > 0 && symbols.size() > 0;
      end else begin
        fd = open_file("genie.txt");
        if (fd == 0) return 0;
      end
      foreach (symbols[s]) begin
        int index;
        void'($fscanf(fd, "S %d\n", index));
        if (index != symbols[s].index) tb_error("genie.txt does not follow symbols.txt");
        foreach (symbols[s].eq_re[k])
        void'($fscanf(
            fd,
            "%f %f %f %f %f %f\n",
            symbols[s].rx_re[k],
            symbols[s].rx_im[k],
            symbols[s].eq_re[k],
            symbols[s].eq_im[k],
            symbols[s].perfect_re[k],
            symbols[s].perfect_im[k]
        ));
      end
      $fclose(fd);
      tb_note($sformatf("case %s: %0d samples, %0d symbols", dir, samples.size(), symbols.size()));
      return samples.size() > 0 && symbols.size() > 0;
    endfunction

    // Segments of a case whose transmitter changes bandwidth, map or pilots
    int segment_first[$];
    int segment_sample[$];
    int segment_bw[$];

    function automatic void load_segments();
      int  fd = $fopen({dir, "/segments.txt"}, "r");
      int  number;
      int  first;
      int  sample;
      int  bw;
      real stretch;
      int  spacing;
      int  shift;
      int  boost;
      foreach (symbols[s]) begin
        symbols[s].spacing = int'(param["sp_spacing"]);
        symbols[s].shift   = int'(param["sp_shift"]);
        symbols[s].boost   = param["boost_q14"] / 16384.0;
      end
      if (fd == 0) return;
      while ($fscanf(
          fd, "%d %d %d %d %f %d %d %d\n", number, first, sample, bw, stretch, spacing, shift, boost
      ) == 8) begin
        segment_first.push_back(first);
        segment_sample.push_back(sample);
        segment_bw.push_back(bw);
        foreach (symbols[s]) begin
          if (symbols[s].index < first) continue;
          symbols[s].segment = number;
          symbols[s].spacing = spacing;
          symbols[s].shift   = shift;
          symbols[s].boost   = real'(boost) / 16384.0;
        end
      end
      $fclose(fd);
    endfunction

    // Front-end sample of the uncut stream at which line `line` of input.txt was taken
    function automatic longint timeline(int unsigned line);
      longint removed = 0;
      foreach (dropout_at[position]) if (position <= line) removed += dropout_at[position];
      return longint'(line) + removed;
    endfunction

    // Last transmitted symbol whose guard starts at or before a 1x time of the uncut stream
    function automatic int symbol_at(real time_1x);
      int found = -1;
      foreach (symbols[s]) if (symbols[s].boundary <= time_1x) found = s;
      return found;
    endfunction

    int position_of[int];

    function automatic int find(int index);
      if (position_of.size() != symbols.size()) begin
        position_of.delete();
        foreach (symbols[s]) position_of[symbols[s].index] = s;
      end
      return position_of.exists(index) ? position_of[index] : -1;
    endfunction
  endclass

  // APB4 master
  class erd_apb;
    virtual erd_tb_if vif;
    int unsigned timeout = 64;
    bit busy;

    function new(virtual erd_tb_if vif);
      this.vif = vif;
    endfunction

    task automatic idle();
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.pstrb <= '0;
      vif.pprot <= '0;
    endtask

    // Starts on a clock edge; the setup phase is the next cycle
    task automatic access (input bit write, input logic [APB_AW-1:0] address,
                           input logic [31:0] wdata, input logic [3:0] strobe,
                           output logic [31:0] rdata, output bit error);
      int unsigned waited = 0;
      while (busy) @(posedge vif.clk);
      busy = 1;
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= address;
      vif.pwdata <= wdata;
      vif.pstrb <= write ? strobe : 4'h0;
      vif.pprot <= 3'($urandom);
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (vif.pready !== 1'b1 && waited < timeout);
      if (vif.pready !== 1'b1) tb_error($sformatf("APB access to 0x%03h: no PREADY", address));
      rdata = vif.prdata;
      error = vif.pslverr === 1'b1;
      if (vif.pslverr === 1'bx) tb_error($sformatf("APB access to 0x%03h: PSLVERR is X", address));
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      busy = 0;
    endtask

    task automatic write(logic [APB_AW-1:0] address, logic [31:0] data, output bit error);
      logic [31:0] unused;
      access (1'b1, address, data, 4'hF, unused, error);
    endtask

    task automatic read(logic [APB_AW-1:0] address, output logic [31:0] data, output bit error);
      access (1'b0, address, '0, 4'h0, data, error);
    endtask

    task automatic write_ok(logic [APB_AW-1:0] address, logic [31:0] data);
      bit error;
      write(address, data, error);
      if (error) tb_error($sformatf("write of 0x%08h to 0x%03h refused", data, address));
    endtask

    task automatic read_ok(logic [APB_AW-1:0] address, output logic [31:0] data);
      bit error;
      read(address, data, error);
      if (error) tb_error($sformatf("read of 0x%03h refused", address));
    endtask
  endclass

  // Committed configurations, by epoch
  class erd_config;
    bit restart;
    bit auto_mode;
    int mode;
    int guard;
    int bw;
    int csi_gain;
    int fir_set;
    logic [31:0] pilot = 32'h0000_030C;
    logic [31:0] boost = 32'h0000_5555;
    logic [31:0] trk = 32'h0010_1E01;
    logic [31:0] gain[12];
  endclass

  // Firmware: program, load the map, commit, enable
  class erd_firmware;
    erd_apb apb;
    erd_config shadow;
    erd_config committed[int];
    int epoch;

    function new(erd_apb apb);
      this.apb = apb;
      shadow = new();
      shadow.csi_gain = 'h40;
      foreach (fir_table[0][phase, tap]) fir_table[0][phase][tap] = linear_coefficient(3, phase, tap);
      shadow.gain = '{
          32'h0800_1000,
          32'h0800_1000,
          32'h0800_1000,
          32'h0800_1000,
          32'h1000_2000,
          32'h1000_2000,
          32'h1000_2000,
          32'h1000_2000,
          32'h2000_4000,
          32'h2000_4000,
          32'h2000_4000,
          32'h2000_4000
      };
    endfunction

    function automatic erd_config copy_shadow();
      erd_config config_copy = new();
      config_copy.auto_mode = shadow.auto_mode;
      config_copy.mode = shadow.mode;
      config_copy.guard = shadow.guard;
      config_copy.bw = shadow.bw;
      config_copy.csi_gain = shadow.csi_gain;
      config_copy.fir_set = shadow.fir_set;
      config_copy.gain = shadow.gain;
      config_copy.trk = shadow.trk;
      config_copy.pilot = shadow.pilot;
      config_copy.boost = shadow.boost;
      return config_copy;
    endfunction

    task automatic set_mode(int mode, int guard, int bw, bit auto_mode = 0);
      shadow.mode = mode;
      shadow.guard = guard;
      shadow.bw = bw;
      shadow.auto_mode = auto_mode;
      apb.write_ok(REG_MODE, 32'(mode | (guard << 2) | (bw << 4) | (int'(auto_mode) << 6)));
    endtask

    task automatic set_pilots(int spacing, int shift, int boost_q14);
      shadow.pilot = 32'(spacing | (shift << 8));
      shadow.boost = 32'(boost_q14);
      apb.write_ok(REG_PILOT, shadow.pilot);
      apb.write_ok(REG_BOOST, shadow.boost);
    endtask

    // Tracking batch F + 4M and gear threshold
    task automatic set_trk(int f, int m, int gear_symbols = 16);
      shadow.trk = 32'(f | (m << 8) | (gear_symbols << 16));
      apb.write_ok(REG_TRK, shadow.trk);
    endtask

    // Same gains in both gears of one loop in every mode
    task automatic set_loop_gains(int loop, int kp, int ki);
      for (int mode = 0; mode < 3; mode++)
        for (int gear = 0; gear < 2; gear++) set_gain(mode, loop, gear, 32'((ki << 16) | kp));
    endtask

    // CTRL: ENABLE, SLEEP and PWR_OFF
    task automatic control(bit enable_bit, bit sleep_bit, bit power_off);
      apb.write_ok(REG_CTRL,
                   32'(int'(enable_bit) | (int'(sleep_bit) << 1) | (int'(power_off) << 2)));
    endtask

    task automatic set_csi_gain(int gain);
      shadow.csi_gain = gain;
      apb.write_ok(REG_CSI, 32'(gain));
    endtask

    task automatic set_gain(int mode, int loop, int gear, logic [31:0] value);
      shadow.gain[4*mode+2*loop+gear] = value;
      apb.write_ok(REG_GAIN + 12'(4 * (4 * mode + 2 * loop + gear)), value);
    endtask

    // Coefficients of every set as loaded, for the model
    int fir_table[4][FIR_PHASES][FIR_TAPS];
    bit fir_written[4];

    task automatic set_fir(int set, int coefficient[FIR_PHASES][FIR_TAPS]);
      for (int phase = 0; phase < FIR_PHASES; phase++)
        for (int tap = 0; tap < FIR_TAPS; tap++)
          apb.write_ok(REG_FIR + 12'(4 * (32 * set + 8 * phase + tap)),
                       32'(coefficient[phase][tap] & 'hFFFF));
      fir_table[set] = coefficient;
      fir_written[set] = 1;
    endtask

    // Reset set 0: linear interpolation for the pilot shift of the symbol
    static function int linear_coefficient(int shift, int phase, int tap);
      if (phase >= shift) return 0;
      if (tap == 3) return ((shift - phase) * 16384 + shift / 2) / shift;
      if (tap == 4 && phase > 0) return (phase * 16384 + shift / 2) / shift;
      return 0;
    endfunction

    task automatic select_fir(int set);
      shadow.fir_set = set;
      apb.write_ok(REG_CHE, 32'(set));
    endtask

    // A set other than 0 is loaded and selected; set 0 keeps its reset values
    task automatic load_fir(erd_case stimulus);
      shadow.fir_set = stimulus.fir_set;
      fir_table[stimulus.fir_set] = stimulus.fir_coefficient;
      if (stimulus.fir_set == 0) return;
      for (int phase = 0; phase < FIR_PHASES; phase++)
        for (int tap = 0; tap < FIR_TAPS; tap++)
          apb.write_ok(REG_FIR + 12'(4 * (32 * stimulus.fir_set + 8 * phase + tap)),
                       32'(stimulus.fir_coefficient[phase][tap] & 'hFFFF));
      apb.write_ok(REG_CHE, 32'(stimulus.fir_set));
    endtask

    task automatic load_map(erd_case stimulus);
      map_written = 1;
      foreach (stimulus.map_address[i])
        apb.write_ok(REG_MAP + 12'(4 * stimulus.map_address[i]), 32'(stimulus.map_position[i]));
      apb.write_ok(REG_CP_COUNT, 32'(45 | (89 << 8) | (177 << 16)));
    endtask

    task automatic read_status(output logic [31:0] status);
      apb.read_ok(REG_STATUS, status);
    endtask

    erd_config requested;
    bit map_written;

    task automatic request_commit();
      requested = copy_shadow();
      apb.write_ok(REG_COMMIT, 32'h1);
    endtask

    // Waits until the requested commit is taken
    task automatic wait_commit(int unsigned timeout_cycles = 2_000_000);
      logic [31:0] status;
      longint unsigned start = cycle;
      int expected = (epoch + 1) % 256;
      do read_status(status); while (status[2] && cycle - start < timeout_cycles);
      if (status[2]) begin
        tb_error("commit still pending at timeout");
        return;
      end
      if (status[23:16] != 8'(expected))
        tb_error($sformatf("EPOCH %0d after commit, expected %0d", status[23:16], expected));
      if (committed.exists(epoch)) begin
        requested.restart = map_written || requested.mode != committed[epoch].mode ||
            requested.guard != committed[epoch].guard || requested.bw != committed[epoch].bw ||
            requested.auto_mode != committed[epoch].auto_mode || requested.trk != committed[epoch].trk ||
            requested.pilot != committed[epoch].pilot || requested.boost != committed[epoch].boost;
      end else begin
        requested.restart = 1;
      end
      map_written = 0;
      epoch = expected;
      committed[epoch] = requested;
      tb_note($sformatf(
              "commit taken, epoch %0d, bank %0d, map bank %0d", epoch, status[3], status[4]));
    endtask

    task automatic commit();
      request_commit();
      wait_commit();
    endtask

    task automatic configure(erd_case stimulus);
      logic [31:0] data;
      apb.read_ok(REG_ID, data);
      if (data != ERD_ID) tb_error($sformatf("ID reads 0x%08h", data));
      set_mode(int'(stimulus.param["mode"]), int'(stimulus.param["guard"]),
               int'(stimulus.param["bw"]));
      load_map(stimulus);
      load_fir(stimulus);
      if (stimulus.param["sp_spacing"] != 12 || stimulus.param["sp_shift"] != 3 ||
          stimulus.param["boost_q14"] != 21845)
        set_pilots(int'(stimulus.param["sp_spacing"]), int'(stimulus.param["sp_shift"]),
                   int'(stimulus.param["boost_q14"]));
      foreach (shadow.gain[i]) apb.write_ok(REG_GAIN + 12'(4 * i), shadow.gain[i]);
      apb.write_ok(REG_IRQ_MASK, 32'h1FFF);
    endtask

    task automatic enable(int unsigned timeout_cycles = 200_000);
      logic [31:0] status;
      longint unsigned start = cycle;
      apb.write_ok(REG_CTRL, 32'h1);
      do read_status(status); while (!status[6] && cycle - start < timeout_cycles);
      if (!status[6]) tb_error("PWR_READY not set after enable");
    endtask

    task automatic disable_block();
      apb.write_ok(REG_CTRL, 32'h0);
    endtask
  endclass

  // SRAM power controller: follows each request after a random delay, off the clock edge
  class erd_power_model;
    virtual erd_tb_if vif;
    int unsigned max_delay_ps = 60_000;
    int slow_group = -1;
    int unsigned slow_delay_ps;
    int unsigned slow_count;
    int unsigned changes[PWR_GROUPS];
    int unsigned order_errors;

    function new(virtual erd_tb_if vif);
      this.vif = vif;
    endfunction

    // The next `count` acknowledges of one group take `delay_ps` instead of a random delay
    function automatic void make_slow(int group, int unsigned delay_ps, int unsigned count = 1);
      slow_group = group;
      slow_delay_ps = delay_ps;
      slow_count = count;
    endfunction

    task automatic follow(int group);
      forever begin
        logic [1:0] request;
        @(posedge vif.clk);
        request = vif.pwr_req[group];
        if (request !== vif.pwr_ack[group] && !$isunknown(request)) begin
          if (group == slow_group && slow_count > 0) begin
            slow_count--;
            #(slow_delay_ps);
          end else begin
            #(urange(100, max_delay_ps));
          end
          vif.pwr_ack[group] = request;
        end
      end
    endtask

    // Groups move one at a time in order 0 to 4: a request of group g changes to a state only
    // once group g - 1 acknowledges that state
    task automatic check_order();
      logic [PWR_GROUPS-1:0][1:0] last_request = '0;
      bit was_reset = 1;
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          was_reset = 1;
        end else begin
          for (int g = 0; g < PWR_GROUPS; g++) begin
            if (!was_reset && vif.pwr_req[g] != last_request[g]) begin
              changes[g]++;
              if (g > 0 && vif.pwr_ack[g-1] != vif.pwr_req[g]) begin
                order_errors++;
                tb_error($sformatf(
                         "power group %0d requests state %0d before group %0d acknowledges it",
                         g,
                         vif.pwr_req[g],
                         g - 1
                         ));
              end
            end
          end
          was_reset = 0;
        end
        last_request = vif.pwr_req;
      end
    endtask

    function automatic bit all_acknowledge(pwr_state_e state);
      for (int g = 0; g < PWR_GROUPS; g++)
      if (vif.pwr_req[g] != state || vif.pwr_ack[g] != state) return 0;
      return 1;
    endfunction

    task automatic run();
      for (int g = 0; g < PWR_GROUPS; g++) begin
        automatic int group = g;
        fork
          follow(group);
        join_none
      end
      fork
        check_order();
      join_none
    endtask
  endclass

  // Front-end input: one sample every SPACING clocks, or a random spacing of at least 8
  class erd_input_driver;
    virtual erd_tb_if vif;
    erd_case stimulus;
    int unsigned spacing = 8;
    int unsigned extra = 0;
    int unsigned sent;
    int unsigned limit;
    bit running;
    longint unsigned first_cycle;
    bit in_gap;
    longint unsigned gap_cycle;
    longint unsigned resume_cycle;
    int unsigned resume_line;
    int skew_samples;

    function new(virtual erd_tb_if vif, erd_case stimulus);
      this.vif = vif;
      this.stimulus = stimulus;
      limit = stimulus.samples.size();
    endfunction

    task automatic run(int unsigned from = 0);
      running = 1;
      first_cycle = cycle;
      for (sent = from; sent < limit && running; sent++) begin
        int unsigned gap = spacing + (extra > 0 ? urange(0, extra) : 0);
        if (stimulus.dropout_at.exists(sent)) begin
          int wait_samples = int'(stimulus.dropout_at[sent]) + skew_samples;
          in_gap = 1;
          gap_cycle = cycle;
          resume_cycle = cycle + longint'(wait_samples) * spacing;
          resume_line = sent;
          repeat (wait_samples * spacing) @(posedge vif.clk);
          in_gap = 0;
        end
        vif.s_tvalid <= 1'b1;
        vif.s_tdata  <= stimulus.samples[sent][2*IN_W-1:0];
        @(posedge vif.clk);
        vif.s_tvalid <= 1'b0;
        vif.s_tdata  <= 24'($urandom);
        repeat (gap - 1) @(posedge vif.clk);
      end
      running = 0;
    endtask

    function automatic void stop();
      running = 0;
    endfunction
  endclass

  // One output symbol as seen on the stream
  class erd_symbol;
    logic [AXIS_OUT_W-1:0] header;
    int index;
    int mode;
    int guard;
    int epoch;
    bit gap;
    bit drop;
    int count;
    int re[$];
    int im[$];
    int csi[$];
    int carrier[$];
    longint unsigned first_cycle;
    longint unsigned last_cycle;

    function automatic void decode_header(logic [AXIS_OUT_W-1:0] data);
      header = data;
      index = int'(data[HDR_INDEX_LSB+:SYM_IDX_W]);
      mode = int'(data[HDR_MODE_LSB+:2]);
      guard = int'(data[HDR_GUARD_LSB+:2]);
      epoch = int'(data[HDR_EPOCH_LSB+:EPOCH_W]);
      gap = data[HDR_GAP_BIT];
      drop = data[HDR_DROP_BIT];
    endfunction
  endclass

  // Output monitor with random backpressure
  class erd_out_monitor;
    virtual erd_tb_if vif;
    int unsigned ready_percent = 100;
    int unsigned ready_every = 1;
    longint unsigned stall_from;
    longint unsigned stall_to;
    erd_symbol received[$];
    erd_symbol current;
    int unsigned beats;
    int unsigned partial;
    int unsigned headers;

    function new(virtual erd_tb_if vif);
      this.vif = vif;
    endfunction

    function automatic bit ready_now();
      if (cycle >= stall_from && cycle < stall_to) return 0;
      if (ready_every > 1) return cycle % ready_every == 0;
      return urange(1, 100) <= ready_percent;
    endfunction

    task automatic run();
      vif.m_tready <= 1'b0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          if (current != null) partial++;
          current = null;
        end else if (vif.m_tvalid === 1'b1 && vif.m_tready === 1'b1) begin
          take(vif.m_tdata, vif.m_tuser, vif.m_tlast);
        end
        vif.m_tready <= ready_now();
      end
    endtask

    function automatic void take(logic [AXIS_OUT_W-1:0] data, logic user, logic last);
      beats++;
      if ($isunknown({data, user, last})) tb_error("X on an accepted output beat");
      if (user) begin
        headers++;
        if (current != null) begin
          tb_error($sformatf(
                   "symbol %0d cut after %0d of %0d carriers",
                   current.index,
                   current.count,
                   carriers(
                       mode_e'(current.mode)
                   )
                   ));
          partial++;
        end
        current = new();
        current.decode_header(data);
        current.first_cycle = cycle;
        if (last) tb_error("TLAST on a header beat");
        if (data[AXIS_OUT_W-1:HDR_DROP_BIT+1] != 0)
          tb_error($sformatf("header reserved bits set: 0x%012h", data));
        if (current.mode > 2) tb_error($sformatf("header mode %0d", current.mode));
        return;
      end
      if (current == null) begin
        tb_error("carrier beat without a header");
        return;
      end
      begin
        int expected_count = carriers(mode_e'(current.mode));
        int carrier = int'(data[CAR_INDEX_LSB+:BIN_W]);
        if (carrier != current.count)
          tb_error(
              $sformatf(
              "symbol %0d: carrier index %0d at beat %0d", current.index, carrier, current.count));
        if (data[AXIS_OUT_W-1:CAR_INDEX_LSB+BIN_W] != 0)
          tb_error($sformatf("carrier reserved bits set: 0x%012h", data));
        current.re.push_back(int'($signed(data[CAR_I_LSB+:OUT_W])));
        current.im.push_back(int'($signed(data[CAR_Q_LSB+:OUT_W])));
        current.csi.push_back(int'(data[CAR_CSI_LSB+:CSI_W]));
        current.carrier.push_back(carrier);
        current.count++;
        if (last != (current.count == expected_count))
          tb_error($sformatf(
                   "symbol %0d: TLAST %0d at carrier %0d of %0d",
                   current.index,
                   last,
                   current.count,
                   expected_count
                   ));
        if (last || current.count == expected_count) begin
          current.last_cycle = cycle;
          received.push_back(current);
          current = null;
        end
      end
    endfunction
  endclass

  // Reference model: the expected transaction for one output symbol
  class erd_expectation;
    bit auto_mode;
    int mode;
    int guard;
    int count;
    erd_tx_symbol tx;
    real csi[];
  endclass

  class erd_ref_model;
    erd_case stimulus;
    erd_firmware firmware;
    int index_offset;
    int history_first;
    // Last symbol whose pilots the held symbols of a draining epoch may use
    int history_last = 32'h7FFF_FFFF;
    bit aligned;

    function new(erd_case stimulus, erd_firmware firmware);
      this.stimulus = stimulus;
      this.firmware = firmware;
    endfunction

    // Error vector of an output symbol against transmitted data carriers
    static function automatic void error_vector(erd_symbol symbol, erd_tx_symbol tx,
                                                output real signal, output real error);
      signal = 0;
      error  = 0;
      foreach (tx.kind[k]) begin
        if (tx.kind[k] == 0 && k < symbol.count) begin
          real dre = real'(symbol.re[k]) / 512.0 - tx.tx_re[k];
          real dim = real'(symbol.im[k]) / 512.0 - tx.tx_im[k];
          signal += tx.tx_re[k] ** 2 + tx.tx_im[k] ** 2;
          error += dre ** 2 + dim ** 2;
        end
      end
    endfunction

    // Errors of the genie receiver (pilot-based estimate) and of the true channel
    static function automatic void reference_errors(erd_tx_symbol tx, output real genie_error,
                                                    output real perfect_error);
      genie_error   = 0;
      perfect_error = 0;
      foreach (tx.kind[k]) begin
        if (tx.kind[k] == 0) begin
          genie_error += (tx.model_re[k] - tx.tx_re[k]) ** 2 + (tx.model_im[k] - tx.tx_im[k]) ** 2;
          perfect_error += (tx.perfect_re[k] - tx.tx_re[k]) ** 2 +
              (tx.perfect_im[k] - tx.tx_im[k]) ** 2;
        end
      end
    endfunction

    // Reference sign of every carrier from the PRBS rule, per mode
    int prbs_sign[int][];

    function automatic void make_prbs(int mode);
      int count = carriers(mode_e'(mode));
      logic [PRBS_W-1:0] state = PRBS_W'(int'(stimulus.param["prbs_seed"]));
      logic [PRBS_W-1:0] poly = PRBS_W'(int'(stimulus.param["prbs_poly"]));
      prbs_sign[mode] = new[count];
      for (int k = 0; k < count; k++) begin
        prbs_sign[mode][k] = state[0] ? -1 : 1;
        state = {^(state & poly), state[PRBS_W-1:1]};
      end
    endfunction

    // Genie-synchronized receiver with pilot-based estimation. Pilots are LS estimates at the
    // scattered pilots of symbols first..index+3, interpolated linearly in time between the two
    // latest four symbols apart and in frequency by the programmed polyphase FIR.
    function automatic void genie_equalize(int position, int first, int set = -1);
      erd_tx_symbol tx = stimulus.symbols[position];
      int count = tx.kind.size();
      int shift = tx.shift;
      int grid_size = (count - 1) / shift + 1;
      int last = tx.index + 3 < history_last ? tx.index + 3 : history_last;
      int coefficient[FIR_PHASES][FIR_TAPS];
      real grid_re[] = new[grid_size];
      real grid_im[] = new[grid_size];
      if (set < 0) set = stimulus.fir_set;
      if (set == 0 && !firmware.fir_written[0]) begin
        foreach (coefficient[phase, tap])
          coefficient[phase][tap] = erd_firmware::linear_coefficient(shift, phase, tap);
      end else if (set == stimulus.fir_set) coefficient = stimulus.fir_coefficient;
      else coefficient = firmware.fir_table[set];
      if (tx.model_first == first && tx.model_last == last && tx.model_set == set) return;
      if (!prbs_sign.exists(tx.mode)) make_prbs(tx.mode);

      // Time interpolation per grid position
      for (int m = 0; m < grid_size; m++) begin
        int found = 0;
        int latest[2];
        real value_re[2];
        real value_im[2];
        for (int l = last; l >= first && l >= tx.index - 12 && found < 2; l--) begin
          int source = stimulus.find(l);
          erd_tx_symbol pilot_symbol;
          if (source < 0) continue;
          pilot_symbol = stimulus.symbols[source];
          if ((shift * m) % pilot_symbol.spacing != pilot_symbol.shift * (((l % 4) + 4) % 4)) continue;
          latest[found]   = l;
          value_re[found] = pilot_symbol.rx_re[shift*m] * prbs_sign[tx.mode][shift*m] / pilot_symbol.boost;
          value_im[found] = pilot_symbol.rx_im[shift*m] * prbs_sign[tx.mode][shift*m] / pilot_symbol.boost;
          found++;
        end
        if (found == 0) begin
          tb_error($sformatf("model: no pilot for carrier %0d of symbol %0d", shift * m, tx.index));
        end else if (found == 1 || latest[0] - latest[1] != 4) begin
          grid_re[m] = value_re[0];
          grid_im[m] = value_im[0];
        end else begin
          real older = real'(latest[0] - tx.index) / 4.0;
          grid_re[m] = older * value_re[1] + (1.0 - older) * value_re[0];
          grid_im[m] = older * value_im[1] + (1.0 - older) * value_im[0];
        end
      end

      // Frequency interpolation and zero forcing
      tx.model_re = new[count];
      tx.model_im = new[count];
      tx.estimate_re = new[count];
      tx.estimate_im = new[count];
      for (int c = 0; c < count; c++) begin
        real estimate_re = 0;
        real estimate_im = 0;
        real power;
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          int  m = c / shift - 3 + tap;
          real weight = real'(coefficient[c%shift][tap]) / 16384.0;
          if (m < 0) m = 0;
          if (m > grid_size - 1) m = grid_size - 1;
          estimate_re += weight * grid_re[m];
          estimate_im += weight * grid_im[m];
        end
        tx.estimate_re[c] = estimate_re;
        tx.estimate_im[c] = estimate_im;
        power = estimate_re ** 2 + estimate_im ** 2 + 1e-30;
        tx.model_re[c] = (tx.rx_re[c] * estimate_re + tx.rx_im[c] * estimate_im) / power;
        tx.model_im[c] = (tx.rx_im[c] * estimate_re - tx.rx_re[c] * estimate_im) / power;
      end
      tx.model_first = first;
      tx.model_last  = last;
      tx.model_set   = set;

      // Cross-check with the NumPy genie where both have a full pilot history
      begin
        int numpy_first = position;
        while (numpy_first > 0 && stimulus.symbols[numpy_first-1].mode == tx.mode &&
               stimulus.symbols[numpy_first-1].segment == tx.segment)
        numpy_first--;
        if (stimulus.symbols[numpy_first].index <= first && tx.index >= first + 8 &&
            last == tx.index + 3 && set == stimulus.fir_set) begin
          foreach (tx.kind[k]) begin
            real dre = tx.model_re[k] - tx.eq_re[k];
            real dim = tx.model_im[k] - tx.eq_im[k];
            if (dre ** 2 + dim ** 2 > 1e-6 * (1.0 + tx.eq_re[k] ** 2 + tx.eq_im[k] ** 2)) begin
              tb_error($sformatf(
                       "model and NumPy genie differ on carrier %0d of symbol %0d", k, tx.index));
              break;
            end
          end
        end
      end
    endfunction

    // Find the transmitted symbol; the first one is searched among those of the same pilot phase
    function automatic erd_tx_symbol locate(erd_symbol symbol, bit realign);
      int position;
      if (aligned && !realign) begin
        position = stimulus.find(symbol.index + index_offset);
        return position < 0 ? null : stimulus.symbols[position];
      end
      begin
        real best = -100.0;
        int  best_position = -1;
        foreach (stimulus.symbols[s]) begin
          real signal;
          real error;
          if (stimulus.symbols[s].mode != symbol.mode) continue;
          if (((stimulus.symbols[s].index - symbol.index) % 4 + 4) % 4 != 0) continue;
          error_vector(symbol, stimulus.symbols[s], signal, error);
          if (signal > 0 && db(signal / (error + 1e-12)) > best) begin
            best = db(signal / (error + 1e-12));
            best_position = s;
          end
        end
        if (best_position < 0 || best < 3.0) return null;
        aligned = 1;
        index_offset = stimulus.symbols[best_position].index - symbol.index;
        history_first = stimulus.symbols[best_position].index;
        history_last = 32'h7FFF_FFFF;
        tb_note($sformatf(
                "output index %0d is transmitted symbol %0d (MER %.1f dB)",
                symbol.index,
                stimulus.symbols[best_position].index,
                best
                ));
        return stimulus.symbols[best_position];
      end
    endfunction

    function automatic erd_expectation predict(erd_symbol symbol, bit realign);
      erd_expectation expected = new();
      erd_config config_used;
      if (!firmware.committed.exists(symbol.epoch)) return null;
      config_used = firmware.committed[symbol.epoch];
      expected.auto_mode = config_used.auto_mode;
      expected.mode = config_used.auto_mode ? symbol.mode : config_used.mode;
      expected.guard = config_used.auto_mode ? symbol.guard : config_used.guard;
      expected.count = carriers(mode_e'(expected.mode));
      expected.tx = locate(symbol, realign);
      if (expected.tx != null) begin
        real scale = 8.0 * real'(fft_n(mode_e'(expected.tx.mode))) * stimulus.param["amplitude"];
        genie_equalize(stimulus.find(expected.tx.index), history_first, config_used.fir_set);
        expected.csi = new[expected.tx.kind.size()];
        foreach (expected.csi[k]) begin
          real power = (scale ** 2) *
              (expected.tx.estimate_re[k] ** 2 + expected.tx.estimate_im[k] ** 2);
          expected.csi[k] = real'(config_used.csi_gain) * power / (2.0 ** 36);
          if (expected.csi[k] > 255.0) expected.csi[k] = 255.0;
        end
      end
      return expected;
    endfunction
  endclass

  // Per-symbol record of the scoreboard
  class erd_result;
    int index;
    int tx_index;
    int epoch;
    int mode;
    int guard;
    bit gap;
    bit drop;
    longint unsigned first_cycle;
    real signal;
    real error;
    real genie_error;
    real mer;
    real genie_mer;
    real csi_design;
    real csi_model;
  endclass

  // Scoreboard: headers exactly, carriers by error vector
  class erd_scoreboard;
    erd_ref_model model;
    int checked;
    int unmatched;
    bit signal_absent;
    // Until this cycle a symbol may match nothing and its CSI may miss the model, for a test
    // that measures a loop only after it settles
    longint unsigned unmatched_allowed_until;
    int last_index;
    int last_epoch;
    bit have_last;
    int drop_flags;
    int gap_flags;
    int missing_at_drop;
    real signal;
    real error;
    real genie_error;
    real perfect_error;
    real symbol_mer[$];
    real symbol_genie_mer[$];
    real csi_ratio_low = 1e9;
    real csi_ratio_high = 0;
    real worst_shortfall_db = -100.0;
    erd_result results[$];
    int csi_failures;
    int wrong_mode;

    function new(erd_ref_model model);
      this.model = model;
    endfunction

    // A reset or a restart starts a new sequence
    function automatic void restart();
      have_last = 0;
      model.aligned = 0;
    endfunction

    function automatic void check(erd_symbol symbol);
      erd_expectation expected;
      bit jump;
      checked++;

      // Sequence and flags
      if (have_last) begin
        int step = (symbol.index - last_index) & ((1 << SYM_IDX_W) - 1);
        if (step == 0 || step >= (1 << (SYM_IDX_W - 1)))
          tb_error($sformatf("symbol index %0d after %0d", symbol.index, last_index));
        jump = step != 1;
        if (jump && !symbol.gap && !symbol.drop)
          tb_error($sformatf(
                   "index %0d after %0d without a gap or drop flag", symbol.index, last_index));

        // A restart commit breaks the sequence, any other commit continues it
        if (symbol.epoch != last_epoch && model.firmware.committed.exists(symbol.epoch)) begin
          if (model.firmware.committed[symbol.epoch].restart && !symbol.gap)
            tb_error($sformatf(
                     "first symbol %0d of restart epoch %0d without GAP", symbol.index, symbol.epoch
                     ));
          if (!model.firmware.committed[symbol.epoch].restart && (symbol.gap || jump))
            tb_error(
                $sformatf(
                "symbol %0d: break at the gain-only commit of epoch %0d", symbol.index, symbol.epoch
                ));
        end
        if (symbol.epoch < last_epoch && last_epoch - symbol.epoch < 128)
          tb_error($sformatf("epoch %0d after %0d", symbol.epoch, last_epoch));
        if (symbol.drop && !symbol.gap) missing_at_drop += step - 1;
      end
      if (!have_last && !symbol.gap)
        tb_error($sformatf("first symbol %0d after a start without GAP", symbol.index));
      drop_flags += symbol.drop;
      gap_flags += symbol.gap;
      have_last  = 1;
      last_index = symbol.index;
      last_epoch = symbol.epoch;

      // Header against the committed configuration
      expected   = model.predict(symbol, symbol.gap);
      if (expected == null) begin
        tb_error($sformatf(
                 "symbol %0d carries epoch %0d, never committed", symbol.index, symbol.epoch));
        return;
      end
      if (!expected.auto_mode && (symbol.mode != expected.mode || symbol.guard != expected.guard))
        tb_error($sformatf(
                 "symbol %0d: mode %0d guard %0d, epoch %0d has %0d %0d",
                 symbol.index,
                 symbol.mode,
                 symbol.guard,
                 symbol.epoch,
                 expected.mode,
                 expected.guard
                 ));
      if (symbol.count != expected.count)
        tb_error(
            $sformatf(
            "symbol %0d: %0d carriers, expected %0d", symbol.index, symbol.count, expected.count));
      if (expected.tx != null && expected.auto_mode &&
          (expected.tx.mode != symbol.mode || expected.tx.guard != symbol.guard)) begin
        wrong_mode++;
        tb_error($sformatf(
                 "symbol %0d output as mode %0d guard %0d, transmitted as mode %0d guard %0d",
                 symbol.index,
                 symbol.mode,
                 symbol.guard,
                 expected.tx.mode,
                 expected.tx.guard
                 ));
      end
      if (expected.tx == null) begin
        unmatched++;
        if (!signal_absent && cycle >= unmatched_allowed_until)
          tb_error($sformatf(
                   "symbol %0d (mode %0d guard %0d gap %0d) matches no transmitted symbol",
                   symbol.index,
                   symbol.mode,
                   symbol.guard,
                   symbol.gap
                   ));
        return;
      end

      // Carriers
      begin
        real s;
        real e;
        real g;
        real p;
        real csi_design = 0;
        real csi_model = 0;
        erd_ref_model::error_vector(symbol, expected.tx, s, e);
        erd_ref_model::reference_errors(expected.tx, g, p);
        signal += s;
        error += e;
        genie_error += g;
        perfect_error += p;
        symbol_mer.push_back(db(s / (e + 1e-12)));
        symbol_genie_mer.push_back(db(s / (g + 1e-12)));
        tb_note($sformatf(
                "symbol %0d (sent %0d): MER %.2f dB, genie %.2f dB, true channel %.2f dB",
                symbol.index,
                expected.tx.index,
                db(
                    s / (e + 1e-12)
                ),
                db(
                    s / (g + 1e-12)
                ),
                db(
                    s / (p + 1e-12)
                )
                ));
        if (db(s / (g + 1e-12)) - db(s / (e + 1e-12)) > worst_shortfall_db)
          worst_shortfall_db = db(s / (g + 1e-12)) - db(s / (e + 1e-12));
        // CSI: the symbol averages of the design and of the model's own estimate agree to
        // 2 plus 10 percent of the design's value
        foreach (expected.csi[k]) begin
          if (k < symbol.count) begin
            csi_design += real'(symbol.csi[k]);
            csi_model += expected.csi[k];
          end
        end
        csi_design = csi_design / real'(expected.csi.size());
        csi_model  = csi_model / real'(expected.csi.size());
        if (csi_model > 0) begin
          real ratio = csi_design / csi_model;
          if (ratio < csi_ratio_low) csi_ratio_low = ratio;
          if (ratio > csi_ratio_high) csi_ratio_high = ratio;
        end
        if ((csi_model - csi_design > 2.0 + 0.1 * csi_design ||
             csi_design - csi_model > 2.0 + 0.1 * csi_design) &&
            cycle >= unmatched_allowed_until) begin
          csi_failures++;
          tb_error($sformatf(
                   "symbol %0d: CSI average %.2f, model %.2f", symbol.index, csi_design, csi_model
                   ));
        end
        begin
          erd_result result = new();
          result.index = symbol.index;
          result.tx_index = expected.tx.index;
          result.epoch = symbol.epoch;
          result.mode = symbol.mode;
          result.guard = symbol.guard;
          result.gap = symbol.gap;
          result.drop = symbol.drop;
          result.first_cycle = symbol.first_cycle;
          result.signal = s;
          result.error = e;
          result.genie_error = g;
          result.mer = db(s / (e + 1e-12));
          result.genie_mer = db(s / (g + 1e-12));
          result.csi_design = csi_design;
          result.csi_model = csi_model;
          results.push_back(result);
        end
      end
    endfunction

    // Aggregate MER of the design and of the genie over the symbols sent at or after a 1x time
    function automatic void mer_from(real time_1x, output real mer, output real genie_mer,
                                     output int count);
      real signal_sum = 0;
      real error_sum = 0;
      real genie_sum = 0;
      count = 0;
      foreach (results[i]) begin
        int position = model.stimulus.find(results[i].tx_index);
        if (position < 0 || model.stimulus.symbols[position].boundary < time_1x) continue;
        signal_sum += results[i].signal;
        error_sum += results[i].error;
        genie_sum += results[i].genie_error;
        count++;
      end
      mer = error_sum > 0 ? db(signal_sum / error_sum) : 0.0;
      genie_mer = genie_sum > 0 ? db(signal_sum / genie_sum) : 0.0;
    endfunction

    function automatic int result_of(int tx_index);
      foreach (results[i]) if (results[i].tx_index == tx_index) return i;
      return -1;
    endfunction

    function automatic real mer_db();
      return error > 0 ? db(signal / error) : 0.0;
    endfunction

    function automatic real genie_mer_db();
      return genie_error > 0 ? db(signal / genie_error) : 0.0;
    endfunction

    function automatic real perfect_mer_db();
      return perfect_error > 0 ? db(signal / perfect_error) : 0.0;
    endfunction

    function automatic string mer_summary();
      return $sformatf(
          "MER %.2f dB, genie %.2f dB, true-channel genie %.2f dB over %0d symbols",
          mer_db(),
          genie_mer_db(),
          perfect_mer_db(),
          checked
      );
    endfunction
  endclass
endpackage
