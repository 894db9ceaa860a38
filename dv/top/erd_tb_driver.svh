  // Drivers: APB, firmware, power model and input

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
    logic [31:0] trk = 32'h0110_1E01;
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
          32'h0000_C000,
          32'h0000_8000,
          32'h1000_2000,
          32'h1000_2000,
          32'h0000_C000,
          32'h0000_8000,
          32'h2000_4000,
          32'h2000_4000,
          32'h0000_C000,
          32'h0000_8000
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
      shadow.trk = 32'(f | (m << 8) | (gear_symbols << 16)) | (shadow.trk & 32'h0100_0000);
      apb.write_ok(REG_TRK, shadow.trk);
    endtask

    // SCO seed of a cold acquisition
    task automatic set_sco_seed(bit enable);
      shadow.trk[24] = enable;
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

  // SRAM power controller. Each request bit crosses into the controller on its own, after a
  // random delay off the clock edge, and the controller moves the group to every value it sees
  // and acknowledges that value. Outside reset a value that is neither the old nor the new request
  // is an error, because such a controller would act on it.
  class erd_power_model;
    virtual erd_tb_if vif;
    int unsigned max_delay_ps = 60_000;
    int slow_group = -1;
    int unsigned slow_delay_ps;
    int unsigned slow_count;
    int unsigned changes[PWR_GROUPS];
    int unsigned order_errors;
    int unsigned passing_errors;
    longint unsigned reset_cycle;

    function new(virtual erd_tb_if vif);
      this.vif = vif;
    endfunction

    // The next `count` acknowledges of one group take `delay_ps` instead of a random delay
    function automatic void make_slow(int group, int unsigned delay_ps, int unsigned count = 1);
      slow_group = group;
      slow_delay_ps = delay_ps;
      slow_count = count;
    endfunction

    // Answers a request seen on this clock edge, each changed bit after its own delay
    task automatic follow_edge(int group);
      logic [1:0] from = vif.pwr_ack[group];
      logic [1:0] request = vif.pwr_req[group];
      int unsigned delay_ps;
      int unsigned first_ps;
      int first_bit;
      bit after_reset;
      if (request === from || $isunknown(request)) return;

      // Reset drops every request to off at once, so a passing value is allowed there
      after_reset = cycle <= reset_cycle + 2;
      if (group == slow_group && slow_count > 0) begin
        slow_count--;
        delay_ps = slow_delay_ps;
      end else begin
        delay_ps = urange(100, max_delay_ps);
      end
      if ($countones(request ^ from) > 1) begin
        first_bit = int'(urange(0, 1));
        first_ps = urange(100, delay_ps);
        #(first_ps);
        vif.pwr_ack[group][first_bit] = request[first_bit];
        if (!after_reset) begin
          passing_errors++;
          tb_error($sformatf(
                   "power group %0d acts on %s on the way from %s to %s",
                   group,
                   state_name(vif.pwr_ack[group]),
                   state_name(from),
                   state_name(request)
                   ));
        end
        #(delay_ps - first_ps);
      end else begin
        #(delay_ps);
      end
      vif.pwr_ack[group] = request;
    endtask

    static function automatic string state_name(logic [1:0] value);
      pwr_state_e state = pwr_state_e'(value);
      if (value inside {PWR_OFF, PWR_RET, PWR_ON}) return state.name();
      return $sformatf("the undefined value %b", value);
    endfunction

    // Groups move in order 0 to 4. A request of group g moves only towards the state that group
    // g - 1 acknowledges, and stops at retention between on and off.
    logic [PWR_GROUPS-1:0][1:0] last_request = '0;
    bit was_reset = 1;

    static function automatic bit on_the_way(logic [1:0] from, logic [1:0] to, logic [1:0] ahead);
      if (to == ahead) return 1;
      return to == PWR_RET && ((from == PWR_ON && ahead == PWR_OFF)
          || (from == PWR_OFF && ahead == PWR_ON));
    endfunction

    function automatic void check_edge();
      if (vif.rst_n !== 1'b1) begin
        was_reset = 1;
        reset_cycle = cycle;
      end else begin
        for (int g = 0; g < PWR_GROUPS; g++) begin
          if (!was_reset && vif.pwr_req[g] != last_request[g]) begin
            changes[g]++;
            if (g > 0 && !on_the_way(last_request[g], vif.pwr_req[g], vif.pwr_ack[g-1])) begin
              order_errors++;
              tb_error($sformatf(
                       "power group %0d requests %s while group %0d acknowledges %s",
                       g,
                       state_name(vif.pwr_req[g]),
                       g - 1,
                       state_name(vif.pwr_ack[g-1])
                       ));
            end
          end
        end
        was_reset = 0;
      end
      last_request = vif.pwr_req;
    endfunction

    // Per-clock loops, for a bench that does not call the edge tasks from its own module
    task automatic run();
      for (int g = 0; g < PWR_GROUPS; g++) begin
        automatic int group = g;
        fork
          forever begin
            @(posedge vif.clk);
            follow_edge(group);
          end
        join_none
      end
      fork
        forever begin
          @(posedge vif.clk);
          check_edge();
        end
      join_none
    endtask

    function automatic bit all_acknowledge(pwr_state_e state);
      for (int g = 0; g < PWR_GROUPS; g++)
      if (vif.pwr_req[g] != state || vif.pwr_ack[g] != state) return 0;
      return 1;
    endfunction

    function automatic bit acknowledges(int group, pwr_state_e state);
      return vif.pwr_req[group] == state && vif.pwr_ack[group] == state;
    endfunction
  endclass

  // Front-end input: one sample every SPACING clocks, or a random spacing of at least 8
  class erd_input_driver;
    virtual erd_tb_if vif;
    erd_case stimulus;
    int unsigned spacing = 8;
    int unsigned extra = 0;
    int unsigned period_ps;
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
        skip_edges(gap - 1);
      end
      running = 0;
    endtask

    function automatic void stop();
      running = 0;
    endfunction

    // Same as repeat (count) @(posedge vif.clk) from a clock edge, with one delay to the middle
    // of the last cycle. The last edge is still taken as an event, so the caller resumes in the
    // edge's time slot and never a delay tick ahead of the clock.
    task automatic skip_edges(int unsigned count);
      if (count == 0) return;
      if (count > 1) #(longint'(count) * period_ps - period_ps / 2);
      @(posedge vif.clk);
    endtask
  endclass
