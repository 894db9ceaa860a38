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
    real receiver_re[];
    real receiver_im[];
    real model_re[];
    real model_im[];
    real estimate_re[];
    real estimate_im[];
    real csi_estimate_re[];
    real csi_estimate_im[];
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
        symbol.receiver_re = new[count];
        symbol.receiver_im = new[count];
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
        foreach (symbols[s].eq_re[k]) begin
          if ($fscanf(
                  fd,
                  "%f %f %f %f %f %f %f %f\n",
                  symbols[s].rx_re[k],
                  symbols[s].rx_im[k],
                  symbols[s].eq_re[k],
                  symbols[s].eq_im[k],
                  symbols[s].perfect_re[k],
                  symbols[s].perfect_im[k],
                  symbols[s].receiver_re[k],
                  symbols[s].receiver_im[k]
              ) != 8) begin
            tb_error($sformatf("genie.txt: carrier %0d of symbol %0d is not a row of eight values", k,
                               symbols[s].index));
            $fclose(fd);
            return 0;
          end
        end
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
