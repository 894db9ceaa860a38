// Classes of the erd_fft testbench

package erd_fft_tb_pkg;
  import erd_pkg::*;

  localparam int SPACING = 8;
  localparam int WATCHDOG_BASE = 50_000;

  // A buffer freed this many clocks around a first sample may or may not be
  // seen by the capture decision, so such a first accepts either outcome.
  localparam int SLACK = 3;

  // o_hold may follow the buffer state through up to this many registers
  localparam int HOLD_LAG = 4;

  typedef enum int {
    FATE_OPEN,
    FATE_RELEASED,
    FATE_DISCARDED,
    FATE_ABANDONED,
    FATE_CUT,
    FATE_DROPPED
  } fate_e;

  typedef enum int {
    CUT_NONE,
    CUT_FLUSH,
    CUT_RESET
  } cut_e;

  typedef enum int {
    ORDER_NATURAL,
    ORDER_REVERSE,
    ORDER_RANDOM,
    ORDER_BIT_REVERSED
  } order_e;

  typedef struct {
    longint cycle;
    logic rst_n;
    logic flush;
    logic in_valid;
    logic in_first;
    cplx_t in_data;
    logic [FFT_RD_PORTS-1:0] rd_en;
    logic [FFT_RD_PORTS-1:0][FFT_BUF_W-1:0] rd_buf;
    logic [FFT_RD_PORTS-1:0] release_en;
    logic [FFT_RD_PORTS-1:0][FFT_BUF_W-1:0] release_buf;
    logic overrun;
    logic done;
    logic [FFT_BUF_W-1:0] done_buf;
    sym_tag_t done_tag;
    logic [FFT_RD_PORTS-1:0] rd_valid;
    cplx_t [FFT_RD_PORTS-1:0] rd_data;
    hold_t hold;
  } cycle_sample_t;

  typedef logic [FFT_RD_PORTS-1:0][FFT_BUF_W-1:0] port_bufs_t;
  typedef logic [FFT_RD_PORTS-1:0][BIN_W-1:0] port_bins_t;

  typedef class fft_reader;

  // Error log
  int errors = 0;
  longint now_cycle = 0;

  localparam int ERRORS_SHOWN = 40;
  localparam int ERRORS_MAX = 1000;

  function automatic void error(string message);
    errors++;
    if (errors <= ERRORS_SHOWN) $display("ERROR cycle %0d: %s", now_cycle, message);
    else if (errors == ERRORS_SHOWN + 1)
      $display("ERROR cycle %0d: further errors not shown", now_cycle);
  endfunction

  bit verbose = 0;

  function automatic void trace(string message);
    if (verbose) $display("cycle %0d: %s", now_cycle, message);
  endfunction

  function automatic void note(string message);
    $display("cycle %0d: %s", now_cycle, message);
  endfunction

  function automatic string fate_name(fate_e fate);
    case (fate)
      FATE_OPEN: return "open";
      FATE_RELEASED: return "released";
      FATE_DISCARDED: return "discarded";
      FATE_ABANDONED: return "abandoned";
      FATE_CUT: return "cut";
      default: return "dropped";
    endcase
  endfunction

  class fft_window;
    int index;
    mode_e mode;
    int n;
    string label;
    sym_tag_t tag;
    cplx_t samples[];
    real ref_re[];
    real ref_im[];

    // Stimulus controls
    int gap;
    int spacing = SPACING;
    bit wait_free;
    int abort_after;
    bit hold_result;
    bit read_with_next;
    bit release_fast;
    int release_span;
    int release_permille;
    int min_cuts;
    cut_e cut = CUT_NONE;
    int cut_after_samples = -1;
    bit cut_after_read;
    int cut_delay;
    int cut_length = 1;
    bit cut_armed;
    bit release_after_flush;
    fate_e expected_fate = FATE_RELEASED;

    // Observed
    fate_e fate = FATE_OPEN;
    int sent;
    bit accepted;
    bit deferred;
    bit claimed;
    longint first_cycle = -1;
    longint last_cycle = -1;
    longint start_cycle = -1;
    longint done_cycle = -1;
    longint read_end_cycle = -1;
    longint release_cycle = -1;
    int buffer = -1;
    sym_tag_t done_tag;
    cplx_t result[];
    bit seen[];
    int reads_total;
    int reads_returned;
    bit checked;
    real sqnr_db;
    real max_error;

    function new(int index, mode_e mode, string label);
      this.index = index;
      this.mode = mode;
      this.n = 2048 << int'(mode);
      this.label = label;
      release_span = SPACING * n;
    endfunction

    function bit load(string base);
      int  fd;
      int  re;
      int  im;
      real xr;
      real xi;

      samples = new[n];
      ref_re = new[n];
      ref_im = new[n];
      result = new[n];
      seen = new[n];

      fd = $fopen({base, ".in"}, "r");
      if (fd == 0) return 0;
      for (int i = 0; i < n; i++) begin
        if ($fscanf(fd, "%h %h", re, im) != 2) return 0;
        samples[i].re = mant_t'(re);
        samples[i].im = mant_t'(im);
      end
      $fclose(fd);

      fd = $fopen({base, ".ref"}, "r");
      if (fd == 0) return 0;
      for (int i = 0; i < n; i++) begin
        if ($fscanf(fd, "%f %f", xr, xi) != 2) return 0;
        ref_re[i] = xr;
        ref_im[i] = xi;
      end
      $fclose(fd);
      return 1;
    endfunction

    function string name();
      return $sformatf("window %0d (%0dK %s)", index, n / 1024, label);
    endfunction
  endclass

  // How one result is read back and released
  class read_plan;
    rand int unsigned port;
    rand order_e order;
    rand int unsigned extra_reads;
    rand int unsigned idle_percent;
    rand int unsigned release_permille;

    constraint legal_c {
      port < FFT_RD_PORTS;
      extra_reads <= 256;
      idle_percent <= 50;
      release_permille <= 1000;
    }

    constraint shape_c {
      order dist {
        ORDER_NATURAL := 2,
        ORDER_REVERSE := 1,
        ORDER_RANDOM := 4,
        ORDER_BIT_REVERSED := 2
      };
      idle_percent dist {
        0 := 4,
        [1 : 50] :/ 2
      };
      extra_reads dist {
        0 := 1,
        [1 : 256] :/ 2
      };
      release_permille dist {
        0 := 1,
        1000 := 1,
        [1 : 999] :/ 4
      };
    }
  endclass

  class read_job;
    fft_window window;
    int port;
    int addresses[$];
    int position;
    int idle_percent;
  endclass

  class read_record;
    longint cycle;
    fft_window window;
    int bin;
  endclass

  class fft_scoreboard;
    real sqnr_min_db;
    real worst_db[3];
    string worst_label[3];
    real sum_db[3];
    int count[3];
    longint latency_min[3];
    longint latency_max[3];
    int report_fd;
    string dump_dir;

    function new(real sqnr_min_db, string report_path);
      this.sqnr_min_db = sqnr_min_db;
      for (int m = 0; m < 3; m++) begin
        worst_db[m] = 1.0e9;
        latency_min[m] = -1;
        latency_max[m] = -1;
      end
      report_fd = 0;
      if (report_path != "") report_fd = $fopen(report_path, "w");
    endfunction

    function void check_tag(fft_window w);
      sym_tag_t expected = w.tag;
      sym_tag_t seen = w.done_tag;
      expected.exponent = '0;
      seen.exponent = '0;
      if (seen !== expected) begin
        error($sformatf(
              "%s: o_done_tag %h, expected %h apart from the exponent", w.name(), w.done_tag, w.tag
              ));
      end
    endfunction

    // Latency is counted only when the transform could start at the last sample
    function void record_latency(fft_window w);
      int m = int'(w.mode);
      longint clocks = w.done_cycle - w.last_cycle;
      if (w.start_cycle != w.last_cycle) return;
      if (latency_min[m] < 0 || clocks < latency_min[m]) latency_min[m] = clocks;
      if (clocks > latency_max[m]) latency_max[m] = clocks;
    endfunction

    function int exponent_of(fft_window w);
      logic signed [EXP_W-1:0] exponent = w.done_tag.exponent;
      return int'(exponent);
    endfunction

    function void check_data(fft_window w);
      real signal = 0.0;
      real noise = 0.0;
      real scale = $pow(2.0, real'(exponent_of(w)));
      real peak_error = 0.0;
      int m = int'(w.mode);
      int exponent = exponent_of(w);
      longint clocks = w.done_cycle - w.last_cycle;

      for (int b = 0; b < w.n; b++) begin
        real er = real'(w.result[b].re) * scale - w.ref_re[b];
        real ei = real'(w.result[b].im) * scale - w.ref_im[b];
        real e2 = er * er + ei * ei;
        signal += w.ref_re[b] * w.ref_re[b] + w.ref_im[b] * w.ref_im[b];
        noise += e2;
        if (e2 > peak_error) peak_error = e2;
      end
      // An exact result is given 999 dB, so an all-zero window passes only when exact
      if (noise == 0.0) w.sqnr_db = 999.0;
      else if (signal == 0.0) w.sqnr_db = -999.0;
      else w.sqnr_db = 10.0 * $log10(signal / noise);
      w.max_error = signal > 0.0 ? $sqrt(peak_error / (signal / real'(w.n))) : $sqrt(peak_error);
      w.checked   = 1;

      note($sformatf(
           "%s: exponent %0d, SQNR %.2f dB, largest bin error %.2e of rms, %0d clocks",
           w.name(),
           exponent,
           w.sqnr_db,
           w.max_error,
           clocks
           ));
      if (w.sqnr_db < sqnr_min_db) begin
        error($sformatf("%s: SQNR %.2f dB below %.1f dB", w.name(), w.sqnr_db, sqnr_min_db));
      end

      count[m]++;
      sum_db[m] += w.sqnr_db;
      if (w.sqnr_db < worst_db[m]) begin
        worst_db[m] = w.sqnr_db;
        worst_label[m] = w.label;
      end
      if (dump_dir != "") begin
        int fd = $fopen($sformatf("%s/w%03d.out", dump_dir, w.index), "w");
        $fdisplay(fd, "%0d", exponent);
        for (int b = 0; b < w.n; b++) begin
          cplx_t value = w.result[b];
          mant_t re = value.re;
          mant_t im = value.im;
          $fdisplay(fd, "%0d %0d", re, im);
        end
        $fclose(fd);
      end
      if (report_fd != 0) begin
        $fdisplay(report_fd, "%0d %0d %s %0d %.3f %.3e %0d", w.index, w.n, w.label, exponent,
                  w.sqnr_db, w.max_error, clocks);
      end
    endfunction

    function void summary();
      for (int m = 0; m < 3; m++) begin
        if (count[m] == 0) continue;
        $display(
            "SUMMARY %0dK: %0d results, worst SQNR %.2f dB (%s), mean %.2f dB, clocks last sample to o_done %0d..%0d",
            2 << m, count[m], worst_db[m], worst_label[m], sum_db[m] / count[m], latency_min[m],
            latency_max[m]);
      end
      if (report_fd != 0) $fclose(report_fd);
    endfunction
  endclass

  // Samples every cycle and checks the read latency
  class fft_monitor;
    virtual erd_fft_if vif;
    fft_scoreboard scoreboard;
    fft_reader reader;
    read_record inflight[FFT_RD_PORTS][$];

    function new(virtual erd_fft_if vif, fft_scoreboard scoreboard);
      this.vif = vif;
      this.scoreboard = scoreboard;
    endfunction

    function cycle_sample_t sample (longint cycle);
      cycle_sample_t s;
      s.cycle = cycle;
      s.rst_n = vif.i_rst_n;
      s.flush = vif.i_flush;
      s.in_valid = vif.i_in_valid;
      s.in_first = vif.i_in_first;
      s.in_data = vif.i_in_data;
      s.rd_en = vif.i_rd_en;
      s.rd_buf = vif.i_rd_buf;
      s.release_en = vif.i_release;
      s.release_buf = vif.i_release_buf;
      s.overrun = vif.o_overrun;
      s.done = vif.o_done;
      s.done_buf = vif.o_done_buf;
      s.done_tag = vif.o_done_tag;
      s.rd_valid = vif.o_rd_valid;
      s.rd_data = vif.o_rd_data;
      s.hold = vif.o_hold;
      return s;
    endfunction

    function void clear();
      for (int p = 0; p < FFT_RD_PORTS; p++) inflight[p].delete();
    endfunction

    function void check_reads(cycle_sample_t s);
      if (s.rst_n !== 1'b1) return;
      if (s.rd_en[0] === 1'b1 && s.rd_en[1] === 1'b1 && s.rd_buf[0] == s.rd_buf[1]) begin
        error("both read ports address one buffer");
      end

      for (int p = 0; p < FFT_RD_PORTS; p++) begin
        bit due = inflight[p].size() > 0 && inflight[p][0].cycle + FFT_RD_LAT == s.cycle;
        if (inflight[p].size() > 0 && inflight[p][0].cycle + FFT_RD_LAT < s.cycle) begin
          error($sformatf("port %0d: read lost", p));
          void'(inflight[p].pop_front());
        end
        if (s.rd_valid[p] !== due) begin
          error($sformatf(
                "port %0d: o_rd_valid %b, a read %s issued %0d clocks earlier",
                p,
                s.rd_valid[p],
                due ? "was" : "was not",
                FFT_RD_LAT
                ));
        end
        if (due) begin
          read_record r = inflight[p].pop_front();
          collect(r, s.rd_data[p]);
        end
      end
    endfunction

    function void collect(read_record r, cplx_t data);
      fft_window w = r.window;
      if (w.fate != FATE_OPEN) return;
      if (!w.seen[r.bin]) begin
        w.result[r.bin] = data;
        w.seen[r.bin]   = 1;
      end else if (w.result[r.bin] !== data) begin
        error($sformatf(
              "%s: bin %0d read again as %h, first read %h", w.name(), r.bin, data, w.result[r.bin]
              ));
      end
      w.reads_returned++;
      if (w.reads_returned == w.reads_total) begin
        w.read_end_cycle = now_cycle;
        scoreboard.check_data(w);
        reader.read_complete(w);
      end
    endfunction
  endclass

  // Reads every finished result on one port and releases it later
  class fft_reader;
    virtual erd_fft_if vif;
    fft_monitor monitor;
    read_job jobs[FFT_RD_PORTS][$];
    fft_window pending[$];
    fft_window held[$];
    read_job parked;
    bit quiet;
    bit quick;
    int late_buffers[$];
    longint late_cycle = -1;

    function new(virtual erd_fft_if vif, fft_monitor monitor);
      this.vif = vif;
      this.monitor = monitor;
    endfunction

    function int bit_reverse(int value, int bits);
      int result = 0;
      for (int i = 0; i < bits; i++) result |= ((value >> i) & 1) << (bits - 1 - i);
      return result;
    endfunction

    function void on_done(fft_window w);
      read_plan plan = new;
      read_job job = new;
      int bits = 11 + int'(w.mode);

      // The solver behind randomize() takes a good part of a second per call,
      // so the long SQNR runs pick their few fields directly.
      if (quick) begin
        plan.port  = $urandom_range(FFT_RD_PORTS - 1);
        plan.order = order_e'($urandom_range(ORDER_BIT_REVERSED));
      end else if (plan.randomize() == 0) begin
        error("read plan randomization failed");
      end

      job.window = w;
      job.port = int'(plan.port);
      job.idle_percent = int'(plan.idle_percent);
      for (int b = 0; b < w.n; b++) begin
        case (plan.order)
          ORDER_NATURAL: job.addresses.push_back(b);
          ORDER_REVERSE: job.addresses.push_back(w.n - 1 - b);
          ORDER_BIT_REVERSED: job.addresses.push_back(bit_reverse(b, bits));
          default: job.addresses.push_back(b);
        endcase
      end
      if (plan.order == ORDER_RANDOM) job.addresses.shuffle();
      for (int i = 0; i < int'(plan.extra_reads); i++) begin
        job.addresses.push_back($urandom_range(w.n - 1));
      end

      w.reads_total = job.addresses.size();
      w.reads_returned = 0;
      w.release_cycle = -1;
      w.release_permille = (w.release_fast || quick) ? 0 : int'(plan.release_permille);

      // A parked result is read on the other port alongside the next one
      if (w.read_with_next) begin
        parked = job;
      end else if (parked != null) begin
        parked.port = 1 - job.port;
        jobs[parked.port].push_back(parked);
        jobs[job.port].push_back(job);
        parked = null;
      end else begin
        jobs[job.port].push_back(job);
      end
    endfunction

    // Release between the end of the read and the deadline of the window
    function void read_complete(fft_window w);
      longint earliest = now_cycle + 1;
      longint deadline = w.last_cycle + w.release_span - 64;
      if (w.hold_result) begin
        held.push_back(w);
        return;
      end
      if (deadline < earliest) deadline = earliest;
      w.release_cycle = earliest + ((deadline - earliest) * w.release_permille) / 1000;
      pending.push_back(w);
    endfunction

    function void unhold();
      foreach (held[i]) begin
        held[i].release_cycle = now_cycle + 1 + $urandom_range(2000);
        pending.push_back(held[i]);
      end
      held.delete();
    endfunction

    function void drop_all();
      for (int p = 0; p < FFT_RD_PORTS; p++) jobs[p].delete();
      pending.delete();
      held.delete();
      parked = null;
    endfunction

    // Drive the read and release ports for the next cycle
    function void step();
      logic [FFT_RD_PORTS-1:0] rd_en = '0;
      logic [FFT_RD_PORTS-1:0] release_en = '0;
      port_bufs_t rd_buf = port_bufs_t'($urandom);
      port_bins_t rd_bin = port_bins_t'($urandom);
      port_bufs_t release_buf = port_bufs_t'($urandom);

      if (!quiet) begin
        for (int p = 0; p < FFT_RD_PORTS; p++) begin
          read_job job;
          read_record r;
          if (jobs[p].size() == 0) continue;
          job = jobs[p][0];
          if ($urandom_range(99) < job.idle_percent) continue;
          rd_en[p] = 1'b1;
          rd_buf[p] = FFT_BUF_W'(job.window.buffer);
          rd_bin[p] = BIN_W'(job.addresses[job.position]);
          r = new;
          r.cycle = now_cycle + 1;
          r.window = job.window;
          r.bin = job.addresses[job.position];
          monitor.inflight[p].push_back(r);
          job.position++;
          if (job.position == job.addresses.size()) void'(jobs[p].pop_front());
        end

        // Releases of dropped results, one per port, as a consumer that
        // registered them in the flush clock presents them
        if (late_cycle == now_cycle + 1) begin
          foreach (late_buffers[i]) begin
            if (i >= FFT_RD_PORTS) break;
            release_en[i]  = 1'b1;
            release_buf[i] = FFT_BUF_W'(late_buffers[i]);
          end
          late_buffers.delete();
        end

        for (int i = 0; i < pending.size(); i++) begin
          int p = $urandom_range(FFT_RD_PORTS - 1);
          if (pending[i].release_cycle > now_cycle + 1) continue;
          if (release_en[p]) p = 1 - p;
          if (release_en[p]) continue;
          release_en[p]  = 1'b1;
          release_buf[p] = FFT_BUF_W'(pending[i].buffer);
          pending.delete(i);
          i--;
        end
      end

      vif.i_rd_en <= rd_en;
      vif.i_rd_buf <= rd_buf;
      vif.i_rd_bin <= rd_bin;
      vif.i_release <= release_en;
      vif.i_release_buf <= release_buf;
    endfunction
  endclass

  // Reference occupancy of the three buffers, following the port rules
  class buffer_model;
    fft_reader reader;
    fft_scoreboard scoreboard;
    fft_window capture;
    int capture_count;
    fft_window waiting[$];
    fft_window computing;
    fft_window results[$];
    fft_window firsts[$];

    // Capture decisions waiting for their o_overrun verdict
    fft_window decision_window[$];
    longint decision_cycle[$];
    bit decision_overrun[$];
    bit decision_ambiguous[$];
    bit decision_abandon[$];
    int decision_pulses[$];

    longint freed_cycles[$];
    hold_t expected_hold[$];
    bit last_overrun;
    bit last_reset;
    longint flush_cycle = -1;
    int dropped_buffers[$];
    int late_releases;
    int discards;
    int abandons;
    int ambiguous_count;

    function int occupied();
      int count = waiting.size() + results.size();
      if (capture != null && capture.accepted && (!capture.deferred || capture.claimed)) count++;
      if (computing != null) count += 2;
      return count;
    endfunction

    function int free_buffers();
      return FFT_BUFS - occupied();
    endfunction

    // Free buffers that were already free SLACK clocks ago
    function int settled_free_buffers();
      return free_buffers() - recently_freed(now_cycle - SLACK, now_cycle);
    endfunction

    function int recently_freed(longint from_cycle, longint to_cycle);
      int count = 0;
      foreach (freed_cycles[i])
      if (freed_cycles[i] >= from_cycle && freed_cycles[i] <= to_cycle) count++;
      return count;
    endfunction

    function bit empty();
      return capture == null && waiting.size() == 0 && computing == null && results.size() == 0;
    endfunction

    function hold_t hold_now();
      hold_t h = '0;
      if (capture != null && capture.accepted) begin
        h.bank[capture.tag.bank] = 1'b1;
        h.map_bank[capture.tag.map_bank] = 1'b1;
      end
      foreach (waiting[i]) begin
        h.bank[waiting[i].tag.bank] = 1'b1;
        h.map_bank[waiting[i].tag.map_bank] = 1'b1;
      end
      if (computing != null) begin
        h.bank[computing.tag.bank] = 1'b1;
        h.map_bank[computing.tag.map_bank] = 1'b1;
      end
      foreach (results[i]) begin
        h.bank[results[i].tag.bank] = 1'b1;
        h.map_bank[results[i].tag.map_bank] = 1'b1;
      end
      return h;
    endfunction

    function void end_window(fft_window w, fate_e fate);
      if (w.fate == FATE_OPEN) w.fate = fate;
    endfunction

    // Flush or reset: every window in flight ends here
    function void cut_all();
      if (capture != null) end_window(capture, capture.accepted ? FATE_CUT : FATE_DISCARDED);
      foreach (waiting[i]) end_window(waiting[i], FATE_CUT);
      if (computing != null) end_window(computing, FATE_CUT);
      foreach (results[i]) begin
        end_window(results[i], FATE_DROPPED);
        dropped_buffers.push_back(results[i].buffer);
      end
      capture = null;
      waiting.delete();
      computing = null;
      results.delete();
      reader.drop_all();
    endfunction

    function void update(cycle_sample_t s);
      if (s.rst_n !== 1'b1) begin
        if (last_reset && (s.done !== 1'b0 || s.overrun !== 1'b0 || s.rd_valid !== '0 ||
                           s.hold !== '0)) begin
          error("outputs not idle in reset");
        end
        if (expected_hold.size() >= HOLD_LAG) void'(expected_hold.pop_front());
        if (!last_reset) cut_all();
        decision_window.delete();
        decision_cycle.delete();
        decision_overrun.delete();
        decision_ambiguous.delete();
        decision_abandon.delete();
        decision_pulses.delete();
        firsts.delete();
        last_reset   = 1;
        last_overrun = 0;
        expected_hold.push_back('0);
        return;
      end
      last_reset = 0;

      observe_overrun(s);
      if (s.done === 1'b1) observe_done(s);

      for (int p = 0; p < FFT_RD_PORTS; p++) begin
        if (s.release_en[p] === 1'b1) observe_release(int'(s.release_buf[p]), s.cycle);
      end

      if (s.flush === 1'b1) begin
        if (flush_cycle != s.cycle - 1) dropped_buffers.delete();
        cut_all();
        flush_cycle = s.cycle;
      end

      if (s.in_first === 1'b1) observe_first(s);
      if (s.in_valid === 1'b1) observe_sample(s);

      if (computing == null && waiting.size() > 0 && free_buffers() >= 1) begin
        computing = waiting.pop_front();
        computing.start_cycle = s.cycle;
        trace($sformatf("%s may start its transform", computing.name()));
      end
      if (capture != null && capture.accepted && capture.deferred && !capture.claimed &&
          free_buffers() >= 1) begin
        capture.claimed = 1;
        trace($sformatf("%s takes a buffer", capture.name()));
      end

      resolve_decisions(s.cycle);
      check_hold(s);
      while (freed_cycles.size() > 0 && freed_cycles[0] < s.cycle - 4 * SLACK) begin
        void'(freed_cycles.pop_front());
      end
    endfunction

    function void observe_overrun(cycle_sample_t s);
      bit matched = 0;
      if (s.overrun === 1'b1 && last_overrun) error("o_overrun high for more than one clock");
      last_overrun = s.overrun === 1'b1;
      if (s.overrun !== 1'b1) return;
      trace("o_overrun");
      foreach (decision_cycle[i]) begin
        if (s.cycle >= decision_cycle[i] && s.cycle <= decision_cycle[i] + SLACK) begin
          decision_pulses[i]++;
          matched = 1;
        end
      end
      if (!matched) error("o_overrun without a first sample to discard");
    endfunction

    function void observe_done(cycle_sample_t s);
      fft_window w;
      if (computing != null) begin
        w = computing;
        computing = null;
      end else if (waiting.size() > 0) begin
        w = waiting.pop_front();
        error($sformatf(
              "%s: o_done although no second buffer was free since the last sample", w.name()));
      end else begin
        error("o_done without a window in transform");
        return;
      end
      if (s.done_buf >= FFT_BUFS) error($sformatf("o_done_buf %0d out of range", s.done_buf));
      foreach (results[i]) begin
        if (results[i].buffer == int'(s.done_buf)) begin
          error($sformatf(
                "%s: o_done_buf %0d still holds %s", w.name(), s.done_buf, results[i].name()));
        end
      end
      w.buffer = int'(s.done_buf);
      w.done_cycle = s.cycle;
      w.done_tag = s.done_tag;
      results.push_back(w);
      freed_cycles.push_back(s.cycle);
      trace($sformatf("%s done in buffer %0d", w.name(), w.buffer));
      scoreboard.check_tag(w);
      scoreboard.record_latency(w);
      reader.on_done(w);
    endfunction

    // In the clock after a flush a release may name a result the flush
    // dropped, and it must leave every buffer as the flush left it
    function void observe_release(int buffer, longint cycle);
      if (cycle == flush_cycle + 1) begin
        foreach (dropped_buffers[i]) begin
          if (dropped_buffers[i] == buffer) begin
            trace($sformatf("late release of dropped buffer %0d", buffer));
            dropped_buffers.delete(i);
            late_releases++;
            return;
          end
        end
      end
      foreach (results[i]) begin
        if (results[i].buffer == buffer) begin
          results[i].release_cycle = cycle;
          trace($sformatf("%s released from buffer %0d", results[i].name(), buffer));
          end_window(results[i], FATE_RELEASED);
          results.delete(i);
          freed_cycles.push_back(cycle);
          return;
        end
      end
      error($sformatf("testbench released buffer %0d, which holds no result", buffer));
    endfunction

    function void observe_first(cycle_sample_t s);
      fft_window w;
      bit abandon = 0;
      int free_count;
      bit ambiguous;

      if (firsts.size() == 0) begin
        error("i_in_first from no known window");
        return;
      end
      w = firsts.pop_front();
      w.first_cycle = s.cycle;
      trace($sformatf("%s first sample", w.name()));

      if (capture != null) begin
        abandon = 1;
        end_window(capture, capture.accepted ? FATE_ABANDONED : FATE_DISCARDED);
        capture = null;
      end

      // With no buffer free, a window may wait in the sample FIFO for the
      // source of a running 2K transform, if no other window waits
      free_count = free_buffers();
      ambiguous = free_count >= 1 && free_count - recently_freed(s.cycle - SLACK, s.cycle) < 1;
      w.deferred = free_count == 0 && computing != null && computing.mode == MODE_2K &&
          waiting.size() == 0;
      w.claimed = 0;
      w.accepted = free_count >= 1 || w.deferred;
      if (w.deferred) trace($sformatf("%s waits for a buffer", w.name()));
      capture = w;
      capture_count = 0;

      decision_window.push_back(w);
      decision_cycle.push_back(s.cycle);
      decision_overrun.push_back(abandon || !w.accepted);
      decision_ambiguous.push_back(ambiguous);
      decision_abandon.push_back(abandon);
      decision_pulses.push_back(0);
    endfunction

    function void observe_sample(cycle_sample_t s);
      if (capture == null) begin
        error("i_in_valid outside a window");
        return;
      end
      if (capture.samples[capture_count] !== s.in_data) begin
        error($sformatf(
              "%s: sample %0d driven as %h, not %h",
              capture.name(),
              capture_count,
              s.in_data,
              capture.samples[capture_count]
              ));
      end
      capture_count++;
      if (capture_count == capture.n) begin
        capture.last_cycle = s.cycle;
        trace($sformatf("%s last sample", capture.name()));
        if (capture.accepted) waiting.push_back(capture);
        capture = null;
      end
    endfunction

    // An o_overrun verdict is final SLACK clocks after the first sample
    function void resolve_decisions(longint cycle);
      while (decision_cycle.size() > 0 && decision_cycle[0] + SLACK <= cycle) begin
        fft_window w = decision_window.pop_front();
        longint first_cycle = decision_cycle.pop_front();
        bit predicted = decision_overrun.pop_front();
        bit ambiguous = decision_ambiguous.pop_front();
        bit abandon = decision_abandon.pop_front();
        int pulses = decision_pulses.pop_front();
        bit seen = pulses > 0;

        if (!predicted && !abandon && recently_freed(
                first_cycle + 1, first_cycle + SLACK
            ) > 0) begin
          ambiguous = 1;
        end
        if (predicted && !abandon && recently_freed(first_cycle + 1, first_cycle + SLACK) > 0) begin
          ambiguous = 1;
        end
        if (abandon) abandons++;

        if (seen != predicted) begin
          if (ambiguous && !abandon) begin
            ambiguous_count++;
            note($sformatf(
                 "%s: capture decided within %0d clocks of a freed buffer, %s taken",
                 w.name(),
                 SLACK,
                 seen ? "overrun" : "capture"
                 ));
            adopt(w, !seen);
          end else if (seen) begin
            error($sformatf("%s: o_overrun although a buffer was free", w.name()));
            adopt(w, 0);
          end else begin
            error($sformatf(
                  "%s: no o_overrun although %s",
                  w.name(),
                  abandon ? "the previous window was incomplete" : "no buffer was free"
                  ));
            if (!abandon) adopt(w, 1);
          end
        end
        if (!w.accepted && w.fate == FATE_OPEN) begin
          discards++;
          end_window(w, FATE_DISCARDED);
        end
      end
    endfunction

    // Follow the design where the decision could go either way
    function void adopt(fft_window w, bit accepted);
      if (w.accepted == accepted) return;
      if (capture == w) begin
        w.accepted = accepted;
      end else if (!accepted) begin
        foreach (waiting[i]) if (waiting[i] == w) waiting.delete(i);
        if (computing == w) computing = null;
        w.accepted = 0;
      end
    endfunction

    // A bank bit must follow the model once the model has kept it steady
    function void check_hold(cycle_sample_t s);
      hold_t expected;
      bit steady = expected_hold.size() >= HOLD_LAG;
      if (steady) begin
        expected = expected_hold[expected_hold.size()-1];
        for (int i = expected_hold.size() - HOLD_LAG; i < expected_hold.size(); i++) begin
          if (expected_hold[i] !== expected) steady = 0;
        end
        if (steady && s.hold !== expected) begin
          error($sformatf("o_hold %b, expected %b", s.hold, expected));
        end
      end
      expected_hold.push_back(hold_now());
      if (expected_hold.size() > HOLD_LAG) void'(expected_hold.pop_front());
    endfunction
  endclass

  // Feeds windows at one sample per spacing
  class fft_driver;
    virtual erd_fft_if vif;
    buffer_model model;
    fft_window queue[$];
    fft_window current;
    longint earliest_cycle;
    longint next_cycle;
    bit paused;
    int cuts;

    function new(virtual erd_fft_if vif, buffer_model model);
      this.vif   = vif;
      this.model = model;
    endfunction

    function bit idle();
      return current == null && queue.size() == 0;
    endfunction

    function void stop();
      paused = 1;
    endfunction

    function void resume(longint earliest);
      current = null;
      paused = 0;
      earliest_cycle = earliest;
      cuts++;
    endfunction

    function void step();
      longint cycle = now_cycle + 1;
      logic valid = 1'b0;
      logic first = 1'b0;
      cplx_t data = cplx_t'($urandom);
      sym_tag_t tag = sym_tag_t'({$urandom, $urandom});

      if (!paused && current == null && queue.size() > 0) begin
        fft_window w = queue[0];
        if (cycle >= earliest_cycle + w.gap && cuts >= w.min_cuts &&
            (!w.wait_free || model.settled_free_buffers() >= 1)) begin
          current = queue.pop_front();
          current.sent = 0;
          next_cycle = cycle;
        end
      end

      if (!paused && current != null && cycle >= next_cycle) begin
        valid = 1'b1;
        data  = current.samples[current.sent];
        if (current.sent == 0) begin
          first = 1'b1;
          tag   = current.tag;
          model.firsts.push_back(current);
        end
        current.sent++;
        next_cycle = cycle + current.spacing;
        if (current.sent == current.n || current.sent == current.abort_after) begin
          earliest_cycle = cycle + current.spacing;
          current = null;
        end
      end

      vif.i_in_valid <= valid;
      vif.i_in_first <= first;
      vif.i_in_data  <= data;
      vif.i_in_tag   <= tag;
    endfunction
  endclass

  class fft_env;
    virtual erd_fft_if vif;
    int nmax;
    string scenario;
    fft_window windows[$];
    fft_scoreboard scoreboard;
    fft_monitor monitor;
    fft_reader reader;
    buffer_model model;
    fft_driver driver;
    longint watchdog;

    // Cut in progress
    fft_window cut_window;
    longint cut_cycle = -1;

    function new(virtual erd_fft_if vif, int nmax);
      string manifest;
      string report;
      real   sqnr_min_db;

      this.vif  = vif;
      this.nmax = nmax;
      if (!$value$plusargs("scenario=%s", scenario)) scenario = "stream";
      if (!$value$plusargs("manifest=%s", manifest)) manifest = "manifest.txt";
      if (!$value$plusargs("report=%s", report)) report = "";
      if (!$value$plusargs("sqnr_min=%f", sqnr_min_db)) sqnr_min_db = 40.0;
      verbose = $test$plusargs("verbose");

      scoreboard = new(sqnr_min_db, report);
      if (!$value$plusargs("dump=%s", scoreboard.dump_dir)) scoreboard.dump_dir = "";
      monitor = new(vif, scoreboard);
      reader = new(vif, monitor);
      monitor.reader = reader;
      model = new;
      model.reader = reader;
      model.scoreboard = scoreboard;
      driver = new(vif, model);
      read_manifest(manifest);
      setup();
    endfunction

    function void read_manifest(string path);
      int fd = $fopen(path, "r");
      int index;
      int mode;
      string label;
      string base;

      if (fd == 0) begin
        error($sformatf("cannot open %s", path));
        return;
      end
      while ($fscanf(
          fd, "%d %d %s %s", index, mode, label, base
      ) == 4) begin
        fft_window w = new(index, mode_e'(mode), label);
        if (w.n > nmax) error($sformatf("%s does not fit NMAX %0d", w.name(), nmax));
        if (!w.load(base)) error($sformatf("cannot read the data of %s", w.name()));
        w.tag = sym_tag_t'({$urandom, $urandom});
        w.tag.index = SYM_IDX_W'(100 + index);
        w.tag.mode = mode_e'(mode);
        w.tag.guard = guard_e'($urandom_range(3));
        w.tag.kind = sym_kind_e'($urandom_range(4));
        windows.push_back(w);
      end
      $fclose(fd);
      if (windows.size() == 0) error("no windows to run");
    endfunction

    // Window timing and expected fate of each scenario
    function void setup();
      foreach (windows[i]) begin
        if (i + 1 < windows.size()) windows[i].release_span = SPACING * windows[i+1].n;
      end

      case (scenario)
        "sqnr": reader.quick = 1;
        "stream": ;
        "mixed": begin
          foreach (windows[i]) begin
            windows[i].wait_free = 1;
            windows[i].spacing   = SPACING + $urandom_range(3);
            if ($urandom_range(1)) windows[i].gap = $urandom_range(SPACING * windows[i].n);
          end
        end
        "overrun": setup_overrun();
        "mode_change_hold": setup_mode_change_hold();
        "flush": setup_cuts(CUT_FLUSH);
        "flush_release": setup_flush_release();
        "reset": setup_cuts(CUT_RESET);
        default: error($sformatf("unknown scenario %s", scenario));
      endcase

      foreach (windows[i]) begin
        watchdog += 24 * windows[i].n + windows[i].gap;
      end
      watchdog += WATCHDOG_BASE;
    endfunction

    // Windows 0 and 1 keep their results until window 4 has been offered,
    // so 2 and 4 find no buffer and 3 waits for a second one. Window 6
    // starts while 5 is half captured. Windows 0 and 1 are read together
    // on the two ports.
    function void setup_overrun();
      if (windows.size() < 8) begin
        error("overrun scenario needs eight windows");
        return;
      end
      windows[0].hold_result = 1;
      windows[0].read_with_next = 1;
      windows[1].hold_result = 1;
      windows[2].expected_fate = FATE_DISCARDED;
      windows[4].expected_fate = FATE_DISCARDED;
      windows[5].wait_free = 1;
      windows[5].abort_after = windows[5].n / 2;
      windows[5].expected_fate = FATE_ABANDONED;
    endfunction

    // An 8K window followed by 2K windows a 2K GI 1/32 guard apart, with the
    // 8K result held until the fifth 2K window has started. Every 2K window
    // must still come out.
    function void setup_mode_change_hold();
      if (windows.size() < 7 || windows[0].mode != MODE_8K) begin
        error("mode change scenario needs an 8K window and six 2K windows");
        return;
      end
      windows[0].hold_result = 1;
      for (int i = 1; i < windows.size(); i++) begin
        if (windows[i].mode != MODE_2K) error($sformatf("%s is not 2K", windows[i].name()));
        windows[i].gap = SPACING * 64;
      end
    endfunction

    // Cuts in mid-transform with the next window in capture, in mid-capture,
    // and with only a finished result held. The window after each cut
    // starts in the first clock it may.
    function void setup_cuts(cut_e kind);
      if (windows.size() < 9) begin
        error("cut scenarios need nine windows");
        return;
      end
      windows[0].release_fast = 1;
      windows[1].cut = kind;
      windows[1].cut_after_samples = windows[1].n;
      windows[1].cut_delay = 1000;
      windows[1].cut_length = 1;
      windows[1].expected_fate = FATE_CUT;
      windows[2].expected_fate = FATE_CUT;
      windows[3].release_fast = 1;
      windows[3].min_cuts = 1;
      windows[4].gap = 200;
      windows[4].cut = kind;
      windows[4].cut_after_samples = windows[4].n / 2;
      windows[4].cut_delay = 16;
      windows[4].cut_length = 3;
      windows[4].expected_fate = FATE_CUT;
      windows[5].gap = 200;
      windows[5].release_fast = 1;
      windows[5].min_cuts = 2;
      windows[6].hold_result = 1;
      windows[6].cut = kind;
      windows[6].cut_after_read = 1;
      windows[6].cut_delay = 50;
      windows[6].cut_length = 2;
      windows[6].expected_fate = FATE_DROPPED;
      windows[7].min_cuts = 3;
    endfunction

    // Windows 0 and 1 back to back, so the result of 1 lands in the buffer
    // that the next capture takes first. Both results are held and dropped
    // by a flush, released in the clock after it on both ports, and window 2
    // starts in that same clock.
    function void setup_flush_release();
      if (windows.size() < 5) begin
        error("flush release scenario needs five windows");
        return;
      end
      windows[0].hold_result = 1;
      windows[0].expected_fate = FATE_DROPPED;
      windows[1].hold_result = 1;
      windows[1].cut = CUT_FLUSH;
      windows[1].cut_after_read = 1;
      windows[1].cut_delay = 50;
      windows[1].cut_length = 1;
      windows[1].release_after_flush = 1;
      windows[1].expected_fate = FATE_DROPPED;
      for (int i = 2; i < windows.size(); i++) windows[i].min_cuts = 1;
    endfunction

    function bit finished();
      foreach (windows[i]) if (windows[i].fate == FATE_OPEN) return 0;
      return driver.idle() && cut_cycle < 0;
    endfunction

    // Arm and apply flush and reset cuts
    function void step_cuts();
      logic rst_n = 1'b1;
      logic flush = 1'b0;

      if (cut_window == null) begin
        foreach (windows[i]) begin
          fft_window w = windows[i];
          bit trigger;
          if (w.cut == CUT_NONE || w.cut_armed) continue;
          trigger = w.cut_after_read ? w.read_end_cycle >= 0 :
              (w.sent >= w.cut_after_samples && w.first_cycle >= 0);
          if (!trigger) continue;
          w.cut_armed = 1;
          cut_window  = w;
          cut_cycle   = now_cycle + w.cut_delay;
          note($sformatf("%s cut at cycle %0d for %0d clocks", w.name(), cut_cycle, w.cut_length));
          break;
        end
      end

      // Reads and releases stop early enough to drain before the cut, and no
      // sample shares a clock with it.
      if (cut_window != null) begin
        longint cycle = now_cycle + 1;
        if (cycle >= cut_cycle - 2 * FFT_RD_LAT) reader.quiet = 1;
        if (cycle >= cut_cycle) driver.stop();
        if (cycle >= cut_cycle && cycle < cut_cycle + cut_window.cut_length) begin
          if (cut_window.cut == CUT_FLUSH) flush = 1'b1;
          else rst_n = 1'b0;
        end
        if (cycle == cut_cycle + cut_window.cut_length) begin
          if (cut_window.release_after_flush) begin
            reader.late_buffers = model.dropped_buffers;
            reader.late_cycle   = cycle;
          end
          monitor.clear();
          driver.resume(cycle);
          reader.quiet = 0;
          cut_window = null;
          cut_cycle = -1;
        end
      end

      vif.i_rst_n <= rst_n;
      vif.i_flush <= flush;
    endfunction

    function void step_scenario();
      if (scenario == "overrun" && windows.size() > 4 && windows[4].first_cycle >= 0 &&
          now_cycle == windows[4].first_cycle + 200) begin
        reader.unhold();
      end
      if (scenario == "mode_change_hold" && windows.size() > 5 && windows[5].first_cycle >= 0 &&
          now_cycle == windows[5].first_cycle + 200) begin
        note($sformatf(
             "8K result released %0d clocks after it was done", now_cycle - windows[0].done_cycle));
        reader.unhold();
      end
    endfunction

    task run();
      cycle_sample_t s;
      longint stop_cycle = -1;

      vif.i_rst_n = 1'b0;
      vif.i_flush = 1'b0;
      vif.i_abort = 1'b0;
      vif.i_in_valid = 1'b0;
      vif.i_in_first = 1'b0;
      vif.i_rd_en = '0;
      vif.i_release = '0;
      foreach (windows[i]) driver.queue.push_back(windows[i]);

      // Reset at the start for eight clocks
      for (int i = 0; i < 8; i++) begin
        @(posedge vif.i_clk);
        now_cycle++;
        s = monitor.sample(now_cycle);
        model.update(s);
      end
      vif.i_rst_n <= 1'b1;
      driver.earliest_cycle = now_cycle + 1;

      forever begin
        @(posedge vif.i_clk);
        now_cycle++;
        s = monitor.sample(now_cycle);
        monitor.check_reads(s);
        model.update(s);
        step_scenario();
        step_cuts();
        driver.step();
        reader.step();

        if (stop_cycle < 0 && finished()) stop_cycle = now_cycle + 200;
        if (now_cycle == stop_cycle) break;
        if (errors >= ERRORS_MAX) break;
        if (now_cycle >= watchdog) begin
          error($sformatf("watchdog: no end after %0d clocks", watchdog));
          break;
        end
      end
      report();
    endtask

    function void report();
      foreach (windows[i]) begin
        fft_window w = windows[i];
        if (w.fate != w.expected_fate) begin
          error($sformatf(
                "%s ended %s, expected %s", w.name(), fate_name(w.fate), fate_name(w.expected_fate)
                ));
        end
        if (w.fate == FATE_RELEASED && !w.checked) error($sformatf("%s never checked", w.name()));
      end
      if (!model.empty()) error("buffers still occupied at the end");
      if (scenario == "mode_change_hold") begin
        int held_back = 0;
        foreach (windows[i]) if (windows[i].deferred) held_back++;
        $display("SUMMARY %0d 2K windows waited for a buffer", held_back);
        if (held_back < 2) error($sformatf("only %0d windows waited for a buffer", held_back));
      end
      if (scenario == "flush_release") begin
        $display("SUMMARY %0d releases in the clock after a flush", model.late_releases);
        if (model.late_releases != 2) begin
          error($sformatf("%0d late releases, expected 2", model.late_releases));
        end
      end
      if (scenario == "overrun" && (model.discards != 2 || model.abandons != 1)) begin
        error($sformatf(
              "%0d discards and %0d abandons, expected 2 and 1", model.discards, model.abandons));
      end
      scoreboard.summary();
      $display("%0d capture decisions taken within %0d clocks of a freed buffer",
               model.ambiguous_count, SLACK);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
    endfunction
  endclass

endpackage
