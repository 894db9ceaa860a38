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
    // First symbol whose pilots the design can hold after a restart of its history, set by a
    // test that knows where tracking began
    int history_floor = 32'h8000_0000;
    bit aligned;
    // MER of the best candidate in the last search, for the report of an unmatched symbol
    real best_db;
    // A warm start counts every transmitter symbol of its gap, so a test of warm starts can
    // keep the index offset at a GAP instead of searching. The search needs 3 dB, which a
    // first symbol whose estimate spans a delay step does not reach, even in the genie.
    bit keep_offset_at_gap;
    // A cold start whose first estimates span a delay step can leave its first symbols below
    // the 3 dB of the search. With search_after_miss set, such a symbol is listed by its output
    // index and the search goes on with the next one.
    bit search_after_miss;
    bit searching;
    int missed_index[$];
    int search_start;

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

    // Symbols whose pilots each grid position takes, latest first, and the time weight of the
    // older one. The genie's pilots and the receiver's share them.
    int  pilot_found[];
    int  pilot_source[][2];
    real pilot_older[];

    function automatic void find_pilots(erd_tx_symbol tx, int first, int last, int grid_size);
      pilot_found  = new[grid_size];
      pilot_source = new[grid_size];
      pilot_older  = new[grid_size];
      for (int m = 0; m < grid_size; m++) begin
        int latest[2];
        for (int l = last; l >= first && l >= tx.index - 12 && pilot_found[m] < 2; l--) begin
          int source = stimulus.find(l);
          erd_tx_symbol pilot_symbol;
          if (source < 0) continue;
          pilot_symbol = stimulus.symbols[source];
          if ((tx.shift * m) % pilot_symbol.spacing != pilot_symbol.shift * (((l % 4) + 4) % 4)) continue;
          latest[pilot_found[m]] = l;
          pilot_source[m][pilot_found[m]] = source;
          pilot_found[m]++;
        end
        if (pilot_found[m] == 0)
          tb_error($sformatf("model: no pilot for carrier %0d of symbol %0d", tx.shift * m, tx.index));
        else if (pilot_found[m] == 2 && latest[0] - latest[1] != 4) pilot_found[m] = 1;
        // A symbol past its latest pilot, as a drained one can be, takes that pilot alone
        if (pilot_found[m] == 2 && latest[0] <= tx.index) pilot_found[m] = 1;
        if (pilot_found[m] == 2) pilot_older[m] = real'(latest[0] - tx.index) / 4.0;
      end
    endfunction

    // Channel estimate from one pilot source, the genie's carriers or the receiver's: linear in
    // time between the pilots found above, then the polyphase FIR across the grid
    function automatic void interpolate(erd_tx_symbol tx, int coefficient[FIR_PHASES][FIR_TAPS],
                                        bit receiver_view, output real estimate_re[],
                                        output real estimate_im[]);
      int count = tx.kind.size();
      int shift = tx.shift;
      int grid_size = pilot_found.size();
      real grid_re[] = new[grid_size];
      real grid_im[] = new[grid_size];

      // Time interpolation
      for (int m = 0; m < grid_size; m++) begin
        real value_re[2];
        real value_im[2];
        for (int i = 0; i < pilot_found[m]; i++) begin
          erd_tx_symbol pilot_symbol = stimulus.symbols[pilot_source[m][i]];
          real pilot_re;
          real pilot_im;
          pilot_re = receiver_view ? pilot_symbol.receiver_re[shift*m] : pilot_symbol.rx_re[shift*m];
          pilot_im = receiver_view ? pilot_symbol.receiver_im[shift*m] : pilot_symbol.rx_im[shift*m];
          // The receiver takes the ramp of its early window out before interpolating
          if (receiver_view) begin
            real turn = advance_turn(pilot_symbol, shift * m, count);
            real rotated_re = pilot_re * $cos(turn) - pilot_im * $sin(turn);
            pilot_im = pilot_re * $sin(turn) + pilot_im * $cos(turn);
            pilot_re = rotated_re;
          end
          value_re[i] = pilot_re * prbs_sign[tx.mode][shift*m] / pilot_symbol.boost;
          value_im[i] = pilot_im * prbs_sign[tx.mode][shift*m] / pilot_symbol.boost;
        end
        if (pilot_found[m] == 1) begin
          grid_re[m] = value_re[0];
          grid_im[m] = value_im[0];
        end else if (pilot_found[m] == 2) begin
          grid_re[m] = pilot_older[m] * value_re[1] + (1.0 - pilot_older[m]) * value_re[0];
          grid_im[m] = pilot_older[m] * value_im[1] + (1.0 - pilot_older[m]) * value_im[0];
        end
      end

      // Frequency interpolation
      estimate_re = new[count];
      estimate_im = new[count];
      for (int c = 0; c < count; c++) begin
        real sum_re = 0;
        real sum_im = 0;
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          int  m = c / shift - 3 + tap;
          real weight = real'(coefficient[c%shift][tap]) / 16384.0;
          if (m < 0) m = 0;
          if (m > grid_size - 1) m = grid_size - 1;
          sum_re += weight * grid_re[m];
          sum_im += weight * grid_im[m];
        end
        estimate_re[c] = sum_re;
        estimate_im[c] = sum_im;
        if (receiver_view) begin
          real turn = -advance_turn(tx, c, count);
          estimate_re[c] = sum_re * $cos(turn) - sum_im * $sin(turn);
          estimate_im[c] = sum_re * $sin(turn) + sum_im * $cos(turn);
        end
      end
    endfunction

    // Phase that removes the ramp of a window started Ng/8 samples (at least 8) early from
    // carrier k, whose bin is k - (K - 1)/2
    static function automatic real advance_turn(erd_tx_symbol symbol, int k, int count);
      int size = 2048 << symbol.mode;
      int advance = (size >> (5 - symbol.guard)) / 8;
      if (advance < 8) advance = 8;
      return 2.0 * 3.14159265358979 * real'((k - (count - 1) / 2) * advance) / real'(size);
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
      if (set < 0) set = stimulus.fir_set;
      if (set == 0 && !firmware.fir_written[0]) begin
        foreach (coefficient[phase, tap])
          coefficient[phase][tap] = erd_firmware::linear_coefficient(shift, phase, tap);
      end else if (set == stimulus.fir_set) coefficient = stimulus.fir_coefficient;
      else coefficient = firmware.fir_table[set];
      if (tx.model_first == first && tx.model_last == last && tx.model_set == set) return;
      if (!prbs_sign.exists(tx.mode)) make_prbs(tx.mode);

      find_pilots(tx, first, last, grid_size);
      interpolate(tx, coefficient, 0, tx.estimate_re, tx.estimate_im);
      interpolate(tx, coefficient, 1, tx.csi_estimate_re, tx.csi_estimate_im);

      // Zero forcing
      tx.model_re = new[count];
      tx.model_im = new[count];
      for (int c = 0; c < count; c++) begin
        real power = tx.estimate_re[c] ** 2 + tx.estimate_im[c] ** 2 + 1e-30;
        tx.model_re[c] = (tx.rx_re[c] * tx.estimate_re[c] + tx.rx_im[c] * tx.estimate_im[c]) / power;
        tx.model_im[c] = (tx.rx_im[c] * tx.estimate_re[c] - tx.rx_re[c] * tx.estimate_im[c]) / power;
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
      best_db = -100.0;
      if (aligned && !realign && !searching) begin
        position = stimulus.find(symbol.index + index_offset);
        return position < 0 ? null : stimulus.symbols[position];
      end
      if (aligned && keep_offset_at_gap) begin
        position = stimulus.find(symbol.index + index_offset);
        if (position < 0) return null;
        history_first = stimulus.symbols[position].index;
        history_last  = 32'h7FFF_FFFF;
        tb_note($sformatf("output index %0d is transmitted symbol %0d, index offset kept at the gap",
                          symbol.index, stimulus.symbols[position].index));
        return stimulus.symbols[position];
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
        best_db = best;
        if (realign || !searching) search_start = symbol.index;
        if (best_position < 0 || best < 3.0) begin
          if (search_after_miss) begin
            searching = 1;
            missed_index.push_back(symbol.index);
          end
          return null;
        end
        index_offset = stimulus.symbols[best_position].index - symbol.index;
        // The first start after reset has no batch-driven SCO word, so its output waits for
        // the SCO release, at least nine data symbols into tracking, while pass 1 goes on.
        // The pilots of the four symbols before the first output are then held, and they are
        // all that the two latest values of every position can use.
        history_first = search_start + index_offset - (aligned ? 0 : 4);
        searching = 0;
        if (history_first < history_floor) history_first = history_floor;
        aligned = 1;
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
