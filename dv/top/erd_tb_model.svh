  // Reference model and the genie equalizer

  // Expected transaction for one output symbol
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
    // latest four symbols apart and in frequency by the programmed polyphase FIR. The same
    // interpolation over the pilots as the receiver takes them gives the estimate for the CSI.
    function automatic void genie_equalize(int position, int first, int set = -1);
      erd_tx_symbol tx = stimulus.symbols[position];
      int count = tx.kind.size();
      int shift = tx.shift;
      int grid_size = (count - 1) / shift + 1;
      int last = tx.index + 3 < history_last ? tx.index + 3 : history_last;
      int coefficient[FIR_PHASES][FIR_TAPS];
      real grid_re[] = new[grid_size];
      real grid_im[] = new[grid_size];
      real view_re[] = new[grid_size];
      real view_im[] = new[grid_size];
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
        real seen_re[2];
        real seen_im[2];
        for (int l = last; l >= first && l >= tx.index - 12 && found < 2; l--) begin
          int source = stimulus.find(l);
          erd_tx_symbol pilot_symbol;
          if (source < 0) continue;
          pilot_symbol = stimulus.symbols[source];
          if ((shift * m) % pilot_symbol.spacing != pilot_symbol.shift * (((l % 4) + 4) % 4)) continue;
          latest[found]   = l;
          value_re[found] = pilot_symbol.rx_re[shift*m] * prbs_sign[tx.mode][shift*m] / pilot_symbol.boost;
          value_im[found] = pilot_symbol.rx_im[shift*m] * prbs_sign[tx.mode][shift*m] / pilot_symbol.boost;
          seen_re[found]  = pilot_symbol.receiver_re[shift*m] * prbs_sign[tx.mode][shift*m] / pilot_symbol.boost;
          seen_im[found]  = pilot_symbol.receiver_im[shift*m] * prbs_sign[tx.mode][shift*m] / pilot_symbol.boost;
          found++;
        end
        if (found == 0) begin
          tb_error($sformatf("model: no pilot for carrier %0d of symbol %0d", shift * m, tx.index));
        end else if (found == 1 || latest[0] - latest[1] != 4) begin
          grid_re[m] = value_re[0];
          grid_im[m] = value_im[0];
          view_re[m] = seen_re[0];
          view_im[m] = seen_im[0];
        end else begin
          real older = real'(latest[0] - tx.index) / 4.0;
          grid_re[m] = older * value_re[1] + (1.0 - older) * value_re[0];
          grid_im[m] = older * value_im[1] + (1.0 - older) * value_im[0];
          view_re[m] = older * seen_re[1] + (1.0 - older) * seen_re[0];
          view_im[m] = older * seen_im[1] + (1.0 - older) * seen_im[0];
        end
      end

      // Frequency interpolation and zero forcing
      tx.model_re = new[count];
      tx.model_im = new[count];
      tx.estimate_re = new[count];
      tx.estimate_im = new[count];
      tx.csi_estimate_re = new[count];
      tx.csi_estimate_im = new[count];
      for (int c = 0; c < count; c++) begin
        real estimate_re = 0;
        real estimate_im = 0;
        real csi_re = 0;
        real csi_im = 0;
        real power;
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          int  m = c / shift - 3 + tap;
          real weight = real'(coefficient[c%shift][tap]) / 16384.0;
          if (m < 0) m = 0;
          if (m > grid_size - 1) m = grid_size - 1;
          estimate_re += weight * grid_re[m];
          estimate_im += weight * grid_im[m];
          csi_re += weight * view_re[m];
          csi_im += weight * view_im[m];
        end
        tx.estimate_re[c] = estimate_re;
        tx.estimate_im[c] = estimate_im;
        tx.csi_estimate_re[c] = csi_re;
        tx.csi_estimate_im[c] = csi_im;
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
              (expected.tx.csi_estimate_re[k] ** 2 + expected.tx.csi_estimate_im[k] ** 2);
          expected.csi[k] = real'(config_used.csi_gain) * power / (2.0 ** 36);
          if (expected.csi[k] > 255.0) expected.csi[k] = 255.0;
        end
      end
      return expected;
    endfunction
  endclass
