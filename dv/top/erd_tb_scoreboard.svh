  // Scoreboard and its per-symbol results

  // Per-symbol record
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
    // Transmitted symbols whose CSI is not judged, as a range or a set, for a test whose
    // channel steps
    int csi_skip_first = 1;
    int csi_skip_last = 0;
    bit csi_skip_sent[int];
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
    // Header cycle and best candidate MER of every symbol that matched nothing
    longint unsigned unmatched_cycle[$];
    real unmatched_best_db[$];
    int csi_failures;
    int wrong_mode;

    // Per-carrier CSI
    real csi_correlation_min = 0.95;
    real csi_spread_min = 8.0;
    int csi_carrier_symbols;
    int csi_carrier_failures;
    real csi_correlation_low = 1.0;
    real csi_correlation_sum;
    real csi_shifted_high = -1.0;

    // Per-carrier CSI of the design and the model, appended per symbol with +CSI_DUMP=file
    string csi_dump_path;

    function new(erd_ref_model model);
      this.model = model;
      if (!$value$plusargs("CSI_DUMP=%s", csi_dump_path)) csi_dump_path = "";
    endfunction

    function automatic void dump_csi(erd_symbol symbol, erd_expectation expected);
      int fd;
      if (csi_dump_path == "") return;
      fd = $fopen(csi_dump_path, "a");
      if (fd == 0) begin
        tb_error($sformatf("cannot open CSI dump %s", csi_dump_path));
        csi_dump_path = "";
        return;
      end
      $fdisplay(fd, "S %0d %0d %0d", symbol.index, expected.tx.index, symbol.epoch);
      foreach (expected.csi[k]) begin
        if (k < symbol.count) $fdisplay(fd, "%0d %0d %.4f", k, symbol.csi[k], expected.csi[k]);
      end
      $fclose(fd);
    endfunction

    // Correlation over the carriers of the design's CSI with the model's, moved by shift carriers
    static function automatic real csi_correlation(erd_symbol symbol, erd_expectation expected,
                                                   int shift, output real spread);
      real design_sum = 0;
      real model_sum = 0;
      real design_square = 0;
      real model_square = 0;
      real product = 0;
      real design_variance;
      real model_variance;
      int count = 0;
      for (int k = 0; k < symbol.count; k++) begin
        real measured;
        real predicted;
        if (k + shift < 0 || k + shift >= expected.csi.size()) continue;
        measured = real'(symbol.csi[k]);
        predicted = expected.csi[k+shift];
        design_sum += measured;
        model_sum += predicted;
        design_square += measured ** 2;
        model_square += predicted ** 2;
        product += measured * predicted;
        count++;
      end
      spread = 0;
      if (count < 2) return 0.0;
      design_variance = design_square / count - (design_sum / count) ** 2;
      model_variance = model_square / count - (model_sum / count) ** 2;
      if (model_variance > 0) spread = $sqrt(model_variance);
      if (design_variance <= 0 || model_variance <= 0) return 0.0;
      return (product / count - design_sum * model_sum / real'(count) ** 2) /
          $sqrt(design_variance * model_variance);
    endfunction

    // Only a symbol whose model CSI spreads by csi_spread_min units or more is judged. In AWGN
    // the spread is estimation noise of a few units, which the design's rounding blurs (0.96 in
    // top_dropout at 2 units). In 8K the first output symbol's noise alone can pass the bound
    // (about 9 units), and then only a model of the receiver's own window and interpolator
    // matches it. The best correlation must also be at shift 0, because a smooth channel can
    // pass the bound with CSI one carrier off.
    function automatic void check_csi_carriers(erd_symbol symbol, erd_expectation expected);
      real spread;
      real aligned = csi_correlation(symbol, expected, 0, spread);
      int best_shift = 0;
      real best = aligned;
      real shifted = -1.0;
      if (spread < csi_spread_min || cycle < unmatched_allowed_until) return;
      for (int shift = -3; shift <= 3; shift++) begin
        real unused;
        real moved;
        if (shift == 0) continue;
        moved = csi_correlation(symbol, expected, shift, unused);
        if (moved > shifted) shifted = moved;
        if (moved > best) begin
          best = moved;
          best_shift = shift;
        end
      end
      csi_carrier_symbols++;
      csi_correlation_sum += aligned;
      if (shifted > csi_shifted_high) csi_shifted_high = shifted;
      if (aligned < csi_correlation_low) csi_correlation_low = aligned;
      if (aligned < csi_correlation_min || best_shift != 0) begin
        csi_carrier_failures++;
        tb_error($sformatf(
                 "symbol %0d: CSI correlation %.4f with the model over the carriers, best %.4f at shift %0d",
                 symbol.index,
                 aligned,
                 best,
                 best_shift
                 ));
      end
    endfunction

    function automatic string csi_summary();
      if (csi_carrier_symbols == 0) return "CSI per carrier: no symbol with spread CSI";
      return $sformatf(
          "CSI per carrier: correlation with the model %.4f lowest, %.4f mean over %0d symbols, at most %.4f with the model 1 to 3 carriers off",
          csi_correlation_low,
          csi_correlation_sum / csi_carrier_symbols,
          csi_carrier_symbols,
          csi_shifted_high
      );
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
        unmatched_cycle.push_back(symbol.first_cycle);
        unmatched_best_db.push_back(model.best_db);
        if (!signal_absent && cycle >= unmatched_allowed_until && !model.searching)
          tb_error($sformatf(
                   "symbol %0d (mode %0d guard %0d gap %0d) matches no transmitted symbol, best candidate %.1f dB",
                   symbol.index,
                   symbol.mode,
                   symbol.guard,
                   symbol.gap,
                   model.best_db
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
        bit csi_judged;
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
        dump_csi(symbol, expected);
        csi_judged = (expected.tx.index < csi_skip_first || expected.tx.index > csi_skip_last) &&
            !csi_skip_sent.exists(expected.tx.index);
        if (csi_judged) check_csi_carriers(symbol, expected);
        if ((csi_model - csi_design > 2.0 + 0.1 * csi_design ||
             csi_design - csi_model > 2.0 + 0.1 * csi_design) &&
            cycle >= unmatched_allowed_until && csi_judged) begin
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
