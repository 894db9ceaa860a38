// Four-branch testbench classes: tuners on a common air clock, branch bundles and the combiner
package erd_multi_pkg;
  import erd_pkg::*;
  import erd_tb_pkg::*;

  localparam int unsigned BRANCHES = 4;

  // Front end of one branch. Channel 0 is the home channel. Firmware names the target of the
  // next retune, and a rising request moves the tuner there. Each acknowledge edge follows its
  // request edge after its own delay and lands off the clock edge, as from another clock domain.
  class erd_tuner;
    int id;
    virtual erd_tb_if vif;
    erd_case channels[$];
    int tuned;
    int target;
    int unsigned rise_clocks = 3000;
    int unsigned fall_clocks = 200;
    int unsigned retunes;
    int unsigned presented;
    int unsigned last_slot;
    int switch_parity = -1;
    bit fresh;
    longint unsigned moved_cycle[$];
    int unsigned first_slot[$];

    function new(int id, virtual erd_tb_if vif, erd_case home);
      this.id  = id;
      this.vif = vif;
      channels.push_back(home);
    endfunction

    // Sample of air time slot t on the tuned channel
    function automatic void present(int unsigned slot);
      erd_case source = channels[tuned];
      presented++;
      last_slot = slot;
      if (fresh) begin
        first_slot.push_back(slot);
        fresh = 0;
      end
      if (slot >= source.samples.size()) begin
        idle();
        return;
      end
      vif.s_tvalid <= 1'b1;
      vif.s_tdata  <= source.samples[slot][2*IN_W-1:0];
    endfunction

    function automatic void idle();
      vif.s_tvalid <= 1'b0;
      vif.s_tdata  <= 24'($urandom);
    endfunction

    // The old channel keeps arriving while the tuner settles. The switch is placed in the clock
    // after a sample, so the first sample of the new channel is the next slot on either side
    // of the branch's acknowledge synchronizer. With switch_parity set, that slot also has the
    // given parity, which lets a test put the new channel's guard on an even sample.
    task automatic follow();
      vif.retune_ack = 1'b0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          tuned = 0;
          vif.retune_ack = 1'b0;
        end else if (vif.retune_req === 1'b1 && vif.retune_ack === 1'b0) begin
          int unsigned seen;
          retunes++;
          if (target < 0 || target >= channels.size())
            tb_error($sformatf("branch %0d: retune request with no channel to go to", id));
          repeat (rise_clocks) @(posedge vif.clk);
          seen = presented;
          while (presented == seen || (switch_parity >= 0 && (last_slot + 1) % 2 != switch_parity))
          @(posedge vif.clk);
          #(urange(100, 3000));
          if (target >= 0 && target < channels.size()) tuned = target;
          fresh = 1;
          moved_cycle.push_back(cycle);
          vif.retune_ack = 1'b1;
        end else if (vif.retune_req === 1'b0 && vif.retune_ack === 1'b1) begin
          repeat (fall_clocks) @(posedge vif.clk);
          #(urange(100, 3000));
          vif.retune_ack = 1'b0;
        end
      end
    endtask
  endclass

  // ADC clock shared by every branch: slot t goes to all tuners in the same clock
  class erd_air;
    virtual erd_tb_if clock_vif;
    erd_tuner tuners[$];
    int unsigned spacing = 8;
    int unsigned slot;
    int unsigned limit;
    bit running;

    task automatic run();
      running = 1;
      for (slot = 0; slot < limit && running; slot++) begin
        foreach (tuners[b]) tuners[b].present(slot);
        @(posedge clock_vif.clk);
        foreach (tuners[b]) tuners[b].idle();
        repeat (spacing - 1) @(posedge clock_vif.clk);
      end
      running = 0;
    endtask
  endclass

  // One receive branch: its case, bus agents, models and the symbols it delivered. Symbols whose
  // header comes out while the branch is on the scan channel go to a scoreboard of their own.
  class erd_branch;
    int id;
    virtual erd_tb_if vif;
    erd_case stimulus;
    erd_apb apb;
    erd_firmware firmware;
    erd_power_model power;
    erd_out_monitor monitor;
    erd_ref_model model;
    erd_scoreboard scoreboard;
    erd_tuner tuner;
    erd_symbol symbols[$];
    int tx_index[$];
    erd_case scan_case;
    erd_ref_model scan_model;
    erd_scoreboard scan_board;
    erd_symbol scan_symbols[$];
    longint unsigned scan_from = '1;
    longint unsigned scan_to = '1;
    int unsigned needless_gaps;

    function new(int id, virtual erd_tb_if vif, string dir);
      this.id = id;
      this.vif = vif;
      stimulus = new(dir);
      apb = new(vif);
      firmware = new(apb);
      power = new(vif);
      monitor = new(vif);
      tuner = new(id, vif, stimulus);
    endfunction

    function automatic bit load();
      if (!stimulus.load()) return 0;
      if (stimulus.dropout_at.size() > 0) begin
        tb_error($sformatf("branch %0d: dropouts do not fit the common air clock", id));
        return 0;
      end
      model = new(stimulus, firmware);
      scoreboard = new(model);
      return 1;
    endfunction

    // Second channel, tuner channel 1
    function automatic bit load_scan(string dir);
      scan_case = new(dir);
      if (!scan_case.load()) return 0;
      scan_model = new(scan_case, firmware);
      scan_board = new(scan_model);
      tuner.channels.push_back(scan_case);
      return 1;
    endfunction

    function automatic bit on_scan(erd_symbol symbol);
      return symbol.first_cycle >= scan_from && symbol.first_cycle < scan_to;
    endfunction

    // Scoreboard first, so the record holds the transmitted symbol the model found
    task automatic score_forever();
      forever begin
        @(posedge vif.clk);
        while (monitor.received.size() > 0) begin
          erd_symbol symbol = monitor.received.pop_front();
          int unmatched = scoreboard.unmatched;
          int sent = -1;
          if (on_scan(symbol)) begin
            scan_board.check(symbol);
            scan_symbols.push_back(symbol);
            tb_note($sformatf(
                    "branch %0d: scan channel index %0d, gap %0d, MER %.2f dB",
                    id,
                    symbol.index,
                    symbol.gap,
                    scan_board.symbol_mer.size() > 0 ? scan_board.symbol_mer[$] : 0.0
                    ));
            continue;
          end
          // GAP marks a break, and an index one on from the last is none
          if (symbol.gap && symbols.size() > 0 && symbol.index == symbols[$].index + 1) begin
            needless_gaps++;
            tb_note(
                $sformatf(
                "branch %0d: GAP on index %0d right after %0d", id, symbol.index, symbols[$].index
                ));
          end
          scoreboard.check(symbol);
          if (scoreboard.unmatched == unmatched && model.aligned && stimulus.find(
              symbol.index + model.index_offset
              ) >= 0)
            sent = symbol.index + model.index_offset;
          symbols.push_back(symbol);
          tx_index.push_back(sent);
          tb_note($sformatf(
                  "branch %0d: index %0d, sent %0d, gap %0d, MER %.2f dB",
                  id,
                  symbol.index,
                  sent,
                  symbol.gap,
                  scoreboard.symbol_mer.size() > 0 ? scoreboard.symbol_mer[$] : 0.0
                  ));
        end
      end
    endtask
  endclass

  // Error sums of one receiver over data carriers
  class erd_mer;
    real signal;
    real error;

    function automatic void add(real sent_re, real sent_im, real re, real im);
      signal += sent_re ** 2 + sent_im ** 2;
      error += (re - sent_re) ** 2 + (im - sent_im) ** 2;
    endfunction

    function automatic real db_value();
      return error > 0 ? db(signal / error) : 0.0;
    endfunction
  endclass

  // Output format of the stream applied to a model carrier: 1/512 steps, saturated
  function automatic real output_rail(real value);
    real scaled = value * real'(1 << OUT_FRAC);
    real limit = real'((1 << (OUT_W - 1)) - 1);
    if (scaled > limit) scaled = limit;
    if (scaled < -limit) scaled = -limit;
    return real'($rtoi(scaled + (scaled >= 0 ? 0.5 : -0.5))) / real'(1 << OUT_FRAC);
  endfunction

  // CSI rule of the interface for a channel estimate in front-end LSB per unit carrier
  function automatic real csi_rule(real power_lsb, int size, int gain);
    real value = real'(gain) * (8.0 * size) ** 2 * power_lsb / (2.0 ** 36);
    if (value > 255.0) value = 255.0;
    return real'($rtoi(value + 0.5));
  endfunction

  // Maximum-ratio combiner over the branches' output symbols. Branches are aligned by
  // header index: each run (from a GAP) takes the index offset against a symbol of
  // another branch that arrived within half a symbol period, as a combiner next to the
  // chip would. Carriers are weighted by CSI, x = sum(csi x) / sum(csi), with the plain
  // mean where every CSI is zero. The model applies the same rule to each branch's genie
  // receiver, in the output format and with CSI from the genie's own estimate. A combiner can
  // leave branches out, and then takes only the keys that the left-out branches lack, which are
  // those of a scan.
  class erd_mrc_combiner;
    erd_branch branches[BRANCHES];
    bit used[BRANCHES] = '{default: 1};
    longint unsigned period_cycles;
    int key_of[BRANCHES][$];
    int position_of[int][BRANCHES];
    int keys[$];
    int combined;
    int misaligned;
    int csi_failures;
    int offsets[BRANCHES][$];
    erd_mer output_mer = new();
    erd_mer model_mer = new();
    erd_mer ideal_mer = new();
    erd_mer branch_design[BRANCHES];
    erd_mer branch_model[BRANCHES];
    real csi_ratio_low = 1e9;
    real csi_ratio_high = 0;

    function new();
      foreach (branch_design[b]) begin
        branch_design[b] = new();
        branch_model[b]  = new();
      end
    endfunction

    function automatic int wrap(int value);
      int modulus = 1 << SYM_IDX_W;
      value = value % modulus;
      return value < 0 ? value + modulus : value;
    endfunction

    // Keys in arrival order across branches
    function automatic void align();
      int next[BRANCHES];
      int offset[BRANCHES];
      bit have_offset[BRANCHES];
      forever begin
        int pick = -1;
        longint unsigned earliest = 0;
        erd_symbol symbol;
        foreach (branches[b]) begin
          if (next[b] < branches[b].symbols.size() &&
              (pick < 0 || branches[b].symbols[next[b]].first_cycle < earliest)) begin
            pick = b;
            earliest = branches[b].symbols[next[b]].first_cycle;
          end
        end
        if (pick < 0) break;
        symbol = branches[pick].symbols[next[pick]];

        // A run starts at a GAP: take the offset from the nearest keyed symbol of another branch.
        // A GAP on the next index breaks no run (the branch check counts it), and drained
        // symbols come out early, so it keeps the offset.
        if ((symbol.gap && !(next[pick] > 0 &&
                             symbol.index == branches[pick].symbols[next[pick]-1].index + 1)) ||
            !have_offset[pick]) begin
          longint best_distance = -1;
          int best_key = 0;
          foreach (branches[b]) begin
            if (b == pick) continue;
            for (int s = 0; s < next[b]; s++) begin
              longint distance = longint'(branches[b].symbols[s].first_cycle) - longint'(earliest);
              if (distance < 0) distance = -distance;
              if (key_of[b][s] >= 0 && (best_distance < 0 || distance < best_distance)) begin
                best_distance = distance;
                best_key = key_of[b][s];
              end
            end

            // A branch that restarts a little ahead of the others, as after a scan, finds its
            // partner later in a run that keeps its offset
            for (int s = next[b]; have_offset[b] && s < branches[b].symbols.size(); s++) begin
              longint distance = longint'(branches[b].symbols[s].first_cycle) - longint'(earliest);
              if (branches[b].symbols[s].gap || distance >= longint'(period_cycles / 2)) break;
              if (distance < 0) distance = -distance;
              if (best_distance < 0 || distance < best_distance) begin
                best_distance = distance;
                best_key = wrap(branches[b].symbols[s].index + offset[b]);
              end
            end
          end
          if (best_distance >= 0 && best_distance < longint'(period_cycles / 2)) begin
            offset[pick] = best_key - symbol.index;
            have_offset[pick] = 1;
          end else if (keys.size() == 0) begin
            offset[pick] = 0;
            have_offset[pick] = 1;
          end else begin
            have_offset[pick] = 0;
          end
          if (have_offset[pick]) begin
            offsets[pick].push_back(offset[pick]);
            if (wrap(offset[pick]) % 4 != 0)
              tb_error($sformatf(
                       "branch %0d: index %0d is %0d off the other branches, not a multiple of 4",
                       pick,
                       symbol.index,
                       offset[pick]
                       ));
          end
        end

        if (have_offset[pick]) begin
          int key = wrap(symbol.index + offset[pick]);
          key_of[pick].push_back(key);
          if (!position_of.exists(key)) begin
            keys.push_back(key);
            foreach (position_of[key][b]) position_of[key][b] = -1;
          end
          position_of[key][pick] = next[pick];
        end else begin
          key_of[pick].push_back(-1);
        end
        next[pick]++;
      end
    endfunction

    function automatic void combine_key(int key);
      erd_symbol symbol[BRANCHES];
      erd_tx_symbol tx[BRANCHES];
      int sent = -2;
      int lead = -1;
      int count;
      int size;
      real amplitude[BRANCHES];
      real csi_design_sum[BRANCHES];
      real csi_model_sum[BRANCHES];
      int gain[BRANCHES];

      // Every branch in use must carry the key, and the same transmitted symbol
      foreach (branches[b]) begin
        int position = position_of[key][b];
        if (!used[b] && position >= 0 && branches[b].tx_index[position] >= 0) return;
      end
      foreach (branches[b]) begin
        int position = position_of[key][b];
        int found;
        if (!used[b]) continue;
        if (position < 0) return;
        if (branches[b].tx_index[position] < 0) return;
        if (sent == -2) sent = branches[b].tx_index[position];
        if (branches[b].tx_index[position] != sent) begin
          misaligned++;
          tb_error($sformatf(
                   "key %0d: branch %0d carries transmitted symbol %0d, another branch %0d",
                   key,
                   b,
                   branches[b].tx_index[position],
                   sent
                   ));
          return;
        end
        symbol[b] = branches[b].symbols[position];
        found = branches[b].stimulus.find(sent);
        tx[b] = branches[b].stimulus.symbols[found];
        amplitude[b] = branches[b].stimulus.param["amplitude"];
        gain[b] = branches[b].firmware.committed[symbol[b].epoch].csi_gain;
        csi_design_sum[b] = 0;
        csi_model_sum[b] = 0;
        lead = lead < 0 ? b : lead;
      end
      if (lead < 0) return;
      count = tx[lead].kind.size();
      size  = fft_n(mode_e'(tx[lead].mode));
      combined++;

      for (int k = 0; k < count; k++) begin
        real x_re[BRANCHES];
        real x_im[BRANCHES];
        real w[BRANCHES];
        real m_re[BRANCHES];
        real m_im[BRANCHES];
        real v[BRANCHES];
        real sum_re;
        real sum_im;
        real sum_w;
        real ideal_re = 0;
        real ideal_im = 0;
        real ideal_w = 0;

        foreach (branches[b]) begin
          real model_power;
          real estimate_power = 0;
          x_re[b] = 0;
          x_im[b] = 0;
          w[b] = 0;
          m_re[b] = 0;
          m_im[b] = 0;
          v[b] = 0;
          if (!used[b]) continue;
          model_power = tx[b].model_re[k] ** 2 + tx[b].model_im[k] ** 2;

          // Design output
          x_re[b] = real'(symbol[b].re[k]) / real'(1 << OUT_FRAC);
          x_im[b] = real'(symbol[b].im[k]) / real'(1 << OUT_FRAC);
          w[b] = real'(symbol[b].csi[k]);

          // Genie output; its estimate is rx over the zero-forced carrier
          m_re[b] = output_rail(tx[b].model_re[k]);
          m_im[b] = output_rail(tx[b].model_im[k]);
          if (model_power > 1e-20)
            estimate_power = (tx[b].rx_re[k] ** 2 + tx[b].rx_im[k] ** 2) / model_power;
          v[b] = csi_rule(estimate_power * amplitude[b] ** 2, size, gain[b]);
          csi_design_sum[b] += w[b];
          csi_model_sum[b] += v[b];

          // True channel, unquantized
          begin
            real h_re = tx[b].h_re[k] / amplitude[b];
            real h_im = tx[b].h_im[k] / amplitude[b];
            ideal_re += h_re * tx[b].rx_re[k] + h_im * tx[b].rx_im[k];
            ideal_im += h_re * tx[b].rx_im[k] - h_im * tx[b].rx_re[k];
            ideal_w += h_re ** 2 + h_im ** 2;
          end
        end
        if (tx[lead].kind[k] != 0) continue;

        foreach (branches[b]) begin
          if (!used[b]) continue;
          branch_design[b].add(tx[lead].tx_re[k], tx[lead].tx_im[k], x_re[b], x_im[b]);
          branch_model[b].add(tx[lead].tx_re[k], tx[lead].tx_im[k], m_re[b], m_im[b]);
        end
        weigh(x_re, x_im, w, sum_re, sum_im);
        output_mer.add(tx[lead].tx_re[k], tx[lead].tx_im[k], sum_re, sum_im);
        weigh(m_re, m_im, v, sum_re, sum_im);
        model_mer.add(tx[lead].tx_re[k], tx[lead].tx_im[k], sum_re, sum_im);
        ideal_mer.add(tx[lead].tx_re[k], tx[lead].tx_im[k], ideal_re / ideal_w, ideal_im / ideal_w);
      end

      // CSI on average over the symbol: the model within 2 + 10 % of the read value
      foreach (branches[b]) begin
        real read_mean;
        real model_mean;
        real ratio;
        if (!used[b]) continue;
        read_mean = csi_design_sum[b] / count;
        model_mean = csi_model_sum[b] / count;
        ratio = read_mean > 0 ? model_mean / read_mean : 0.0;
        if (ratio < csi_ratio_low) csi_ratio_low = ratio;
        if (ratio > csi_ratio_high) csi_ratio_high = ratio;
        if (model_mean - read_mean > 2.0 + 0.1 * read_mean ||
            read_mean - model_mean > 2.0 + 0.1 * read_mean) begin
          csi_failures++;
          tb_error($sformatf(
                   "branch %0d, symbol %0d: mean CSI %.2f, model %.2f",
                   b,
                   symbol[b].index,
                   read_mean,
                   model_mean
                   ));
        end
      end
      tb_note($sformatf(
              "key %0d (sent %0d): combined MER %.2f dB, model %.2f dB so far",
              key,
              sent,
              output_mer.db_value(),
              model_mer.db_value()
              ));
    endfunction

    function automatic void weigh(real re[BRANCHES], real im[BRANCHES], real w[BRANCHES],
                                  output real sum_re, output real sum_im);
      real total = 0;
      int  count = 0;
      sum_re = 0;
      sum_im = 0;
      foreach (w[b]) begin
        total += w[b];
        count += int'(used[b]);
      end
      foreach (w[b]) begin
        real weight = total > 0 ? w[b] / total : 1.0 / count;
        if (!used[b]) continue;
        sum_re += weight * re[b];
        sum_im += weight * im[b];
      end
    endfunction

    function automatic void run();
      align();
      foreach (keys[i]) combine_key(keys[i]);
    endfunction

    function automatic real best_branch_db();
      real best = -100.0;
      foreach (branch_design[b])
      if (used[b] && branch_design[b].db_value() > best) best = branch_design[b].db_value();
      return best;
    endfunction
  endclass
endpackage
