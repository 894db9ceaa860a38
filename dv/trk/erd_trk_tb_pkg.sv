// Classes of the erd_trk testbench: stimulus, reference model and checks
package erd_trk_tb_pkg;
  import erd_pkg::*;

  localparam real TWO_PI = 6.283185307179586;
  localparam real TWO_16 = 65536.0;
  localparam real TWO_30 = 1073741824.0;
  localparam real TWO_31 = 2147483648.0;
  localparam real TWO_32 = 4294967296.0;

  // Bounds of the specification, in output LSBs
  localparam real SCO_EST_MAX = 429497.0;
  localparam real RATIO_ADJ_MAX = 322123.0;
  localparam real DELAY_MAX = 127.0 * 256.0;
  localparam int unsigned SLIP_MAX = 4;

  // Scoreboard tolerances
  localparam real FIT_A_TOL = 16.0;  // 2^16 per turn, modulo a turn
  localparam real FIT_B_TOL = 512.0;  // 2^32 per turn per carrier, plus FIT_B_REL of |b|
  localparam real FIT_B_REL = 1.0 / 4096.0;
  localparam real SCO_TOL = 107.0;  // 0.1 ppm in Q2.30, plus SCO_REL of |estimate|
  localparam real SCO_REL = 0.01;
  localparam real WORD_STEP_TOL = 1.0;  // per loop update, plus the propagated error terms
  localparam real WORD_BASE_TOL = 4.0;
  localparam real DELAY_TOL = 12.0;  // 1/256 sample
  localparam real DRIFT_WORD_TOL = 2.0;  // per-symbol SCO error, LSB of the 16-bit drift word

  // Decision margins the stimulus keeps away from every threshold
  localparam real DELAY_MARGIN = 16.0;  // 1/256 sample
  localparam real UNWRAP_MARGIN = 0.1;  // turn

  function automatic real wrap_turn(real x);
    return x - $floor(x + 0.5);
  endfunction

  function automatic real clip(real x, real limit);
    if (x > limit) return limit;
    if (x < -limit) return -limit;
    return x;
  endfunction

  function automatic real abs_r(real x);
    return x < 0.0 ? -x : x;
  endfunction

  function automatic int round_away(real x);
    return x >= 0.0 ? int'($floor(x + 0.5)) : -int'($floor(-x + 0.5));
  endfunction

  // Two's-complement value of the low 16 bits
  function automatic int angle16(int x);
    return int'(signed'(16'(x)));
  endfunction

  function automatic real gain_q16(logic [GAIN_W-1:0] g);
    return real'(g) / TWO_16;
  endfunction

  // Seeded generator, independent of the simulator's own random state
  class trk_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function real uniform();
      return real'(next() >> 11) / 9007199254740992.0;
    endfunction

    function int range(int lo, int hi);
      return lo + int'((next() >> 16) % 64'(hi - lo + 1));
    endfunction

    function real normal();
      real u1;
      real u2;
      u1 = uniform();
      if (u1 < 1.0e-300) u1 = 1.0e-300;
      u2 = uniform();
      return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
    endfunction
  endclass

  typedef enum int {
    STEP_SYMBOL,
    STEP_CLEAR,
    STEP_LOOP_RESET,
    STEP_COLD,
    STEP_FORGET,
    STEP_IDLE
  } step_e;

  // One symbol, or one control step between symbols
  class trk_txn;
    step_e step;
    string label;
    bit track_en = 1'b1;
    bit lock = 1'b1;
    sym_tag_t tag;
    int carriers[$];
    int re[$];
    int im[$];
    int cpe;
    int delay;
    bit cpe_first;
    int gap_max = 11;
    int period;
    // Absolute check of the intercept against the true phase change
    bit abs_a_check;
    real abs_a_true;
    real abs_a_limit;
    // Residual check of the SCO loop word once the fit has stopped
    real sco_true_ppm;
    real residual_limit_ppm;
  endclass

  // What the model expects after one step
  class trk_expect;
    step_e step;
    string label;
    int index;
    bit moved;
    bit fit_valid;
    real fit_a;
    real fit_b;
    bit sco_valid;
    real sco_est;
    real sco_tol;
    bit slip_valid;
    int slip_count;
    bit drift;
    real freq;
    real freq_tol;
    real freq_bound;
    real ratio;
    real ratio_tol;
    bit gear;
    bit check_delay;
    real delay;
    real cfo_step;
    bit abs_a_check;
    real abs_a_true;
    real abs_a_limit;
    bit residual_check;
    real sco_true_ppm;
    real residual_limit_ppm;
  endclass

  // What the monitor saw during one step
  class trk_obs;
    int fit_a[$];
    int fit_b[$];
    int sco[$];
    int slip[$];
    int drifts;
    int freq_changes;
    int ratio_changes;
    longint freq_max_abs;
    longint ratio_max_abs;
    int freq;
    int ratio;
    trk_status_t status;
    longint latency;
  endclass

  // Floating-point model of erd_trk as the specification states it
  class trk_model;
    cfg_bank_t bank[2];
    // Deliberate model faults, to show that the checks catch them (0 = none)
    int fault;
    real last_a_raw;

    real u_cfo;
    real e_cfo_prev;
    real e_tol_prev;
    real u_sco;
    real e_sco_prev;
    real s_tol_prev;

    // SCO batches and gears
    localparam real PULL_CLAMP = 107374.0;
    int sco_gear;
    int sco_gear_count;
    int sco_last_gear;
    bit sco_forgotten;
    int sco_forgotten_batches;
    bit sco_fresh;
    bit sco_have_last;
    int sco_last;
    bit sco_open;
    int sco_start;
    int sco_len;
    bit sco_pull;
    bit sco_bad;
    real sco_sre[int];
    real sco_sim[int];
    real sco_fits[$];
    real tol_cfo;
    real tol_sco;
    bit gear;
    int lock_count;

    trk_txn store[int];
    int shift_of[int];

    int batch_n;
    int skip_left;
    bit accept_have;
    real accept_drift;
    bit step_have;
    int step_index;
    int step_delay;
    // Eight times the mean absolute delay change, kept through every start,
    // and the pair it takes at the next delay
    int delay_spread;
    bit spread_pend_valid;
    int spread_pend_size;

    bit have_delay;
    real ds;
    real dref;
    bit slip_pending;
    bit drift_pending;

    int last_n = 2048;
    int ambiguous;
    string ambiguous_note;
    real min_unwrap_margin = 0.5;
    int fits;
    int batches;
    int sco_symbol_updates;
    int sco_batch_updates;
    int sco_batches_dropped;
    int cfo_cpe_in_gear1;
    int delay_changes;
    int symbols_skipped;

    function new();
      delay_spread = 8 * 4 * 256;
      reset_loops();
      clear_histories();
    endfunction

    function void reset_loops();
      u_cfo   = 0.0;
      u_sco   = 0.0;
      tol_cfo = 0.0;
      tol_sco = 0.0;
      sco_gear = 0;
      sco_gear_count = 0;
      sco_last_gear = 0;
      sco_forgotten = 1'b0;
    endfunction

    function void clear_histories();
      store.delete();
      shift_of.delete();
      batch_n = 0;
      skip_left = 0;
      accept_have = 1'b0;
      accept_drift = 0.0;
      step_have = 1'b0;
      spread_pend_valid = 1'b0;
      have_delay = 1'b0;
      ds = 0.0;
      dref = 0.0;
      slip_pending = 1'b0;
      drift_pending = 1'b0;
      e_cfo_prev = 0.0;
      e_tol_prev = 0.0;
      e_sco_prev = 0.0;
      s_tol_prev = 0.0;
      gear = 1'b0;
      lock_count = 0;
      source_reset();
    endfunction

    // A clear or a start restarts the SCO batches and clears e(n-1)
    function void source_reset();
      sco_fresh = 1'b1;
      sco_have_last = 1'b0;
      sco_open = 1'b0;
      sco_sre.delete();
      sco_sim.delete();
      sco_fits.delete();
    endfunction

    // Slope of the batch sums in three passes, as the batch error in ppm
    function real batch_slope(mode_e mode, int nfft, int period);
      int  keys[$];
      int  lag = 16 << int'(mode);
      real cr = 0.0;
      real ci = 0.0;
      real dx = 0.0;
      real b0;
      real xbar = 0.0;
      real ar = 0.0;
      real ai = 0.0;
      real a0;
      real num = 0.0;
      real den = 0.0;
      real b;
      int  kc = centre_carrier(mode);
      foreach (sco_sre[k]) keys.push_back(k);
      if (keys.size() <= lag) begin
        flag("SCO batch with too few positions");
        return 0.0;
      end
      for (int i = lag; i < keys.size(); i++) begin
        cr += sco_sre[keys[i]] * sco_sre[keys[i-lag]] + sco_sim[keys[i]] * sco_sim[keys[i-lag]];
        ci += sco_sim[keys[i]] * sco_sre[keys[i-lag]] - sco_sre[keys[i]] * sco_sim[keys[i-lag]];
      end
      dx = real'(keys[lag] - keys[0]);
      b0 = $atan2(ci, cr) / dx;
      foreach (keys[i]) xbar += real'(keys[i] - kc);
      xbar /= real'(keys.size());
      foreach (keys[i]) begin
        real ph = -b0 * (real'(keys[i] - kc) - xbar);
        ar += sco_sre[keys[i]] * $cos(ph) - sco_sim[keys[i]] * $sin(ph);
        ai += sco_sre[keys[i]] * $sin(ph) + sco_sim[keys[i]] * $cos(ph);
      end
      a0 = $atan2(ai, ar);
      foreach (keys[i]) begin
        real xi = real'(keys[i] - kc) - xbar;
        real r = $atan2(sco_sim[keys[i]], sco_sre[keys[i]]) - a0 - b0 * xi;
        r = TWO_PI * wrap_turn(r / TWO_PI);
        if (abs_r(abs_r(r) - TWO_PI / 2.0) < 0.05) flag("SCO batch residual within 0.05 rad of a wrap");
        num += xi * r;
        den += xi * xi;
      end
      b = b0 + num / den;
      return -b * real'(nfft) / (TWO_PI * 4.0 * real'(period)) * 1.0e6;
    endfunction

    // Centre of the 8 ppm bin where the fits first reach half their number
    function real fit_median();
      int counts[64];
      int need;
      int cum = 0;
      foreach (counts[i]) counts[i] = 0;
      foreach (sco_fits[i]) begin
        int b = $rtoi($floor(sco_fits[i] / 8.0)) + 32;
        if (b < 0) b = 0;
        if (b > 63) b = 63;
        counts[b]++;
      end
      need = (sco_fits.size() + 1) / 2;
      for (int i = 0; i < 64; i++) begin
        cum += counts[i];
        if (cum >= need) return real'(i - 32) * 8.0 + 4.0;
      end
      return 4.0;
    endfunction

    function void flag(string what);
      ambiguous++;
      if (ambiguous_note == "") ambiguous_note = what;
      $display("erd_trk_tb: stimulus too close to a decision threshold: %s", what);
    endfunction

    // A pair needs the shift of every symbol between, so every one must have been seen
    function bit pair_ok(int older, int newer);
      if (!store.exists(older)) return 1'b0;
      for (int i = older + 1; i < newer; i++) begin
        if (!shift_of.exists(i)) return 1'b0;
      end
      return 1'b1;
    endfunction

    function int net_shift(int older, int newer);
      int total = 0;
      for (int i = older + 1; i <= newer; i++) begin
        if (shift_of.exists(i)) total += shift_of[i];
      end
      return total;
    endfunction

    // Least-squares fit of the pilot phase of s against r. Each angle is
    // unwrapped against a line through the strongest pilot, with the slope of
    // the neighbour products over the pilot spacing.
    function void fit_pair(trk_txn s, trk_txn r, int delta, output real a, output real b);
      int  ir = 0;
      int  n = 0;
      int  nfft = fft_n(s.tag.mode);
      int  kc = centre_carrier(s.tag.mode);
      int  spacing = 0;
      int  anchor = 0;
      int  runner_up = -1;
      real zr[$];
      real zi[$];
      real theta[$];
      real xs[$];
      real mag[$];
      real cr = 0.0;
      real ci = 0.0;
      real slope = 0.0;
      real sx = 0.0;
      real sxx = 0.0;
      real sp = 0.0;
      real sxp = 0.0;
      real margin = 0.5;
      for (int is = 0; is < s.carriers.size(); is++) begin
        real pr;
        real pi;
        while (ir < r.carriers.size() && r.carriers[ir] < s.carriers[is]) ir++;
        if (ir >= r.carriers.size()) break;
        if (r.carriers[ir] != s.carriers[is]) continue;
        pr = real'(s.re[is]) * real'(r.re[ir]) + real'(s.im[is]) * real'(r.im[ir]);
        pi = real'(s.im[is]) * real'(r.re[ir]) - real'(s.re[is]) * real'(r.im[ir]);
        zr.push_back(pr);
        zi.push_back(pi);
        theta.push_back($atan2(pi, pr) / TWO_PI);
        xs.push_back(real'(s.carriers[is] - kc));
        mag.push_back($sqrt(pr * pr + pi * pi));
      end
      n = theta.size();
      if (n < 2) begin
        a = 0.0;
        b = 0.0;
        flag("fit with fewer than two common pilots");
        return;
      end

      // Line slope from the neighbour products of the common spacing
      for (int i = 1; i < n; i++) begin
        int gap = int'(xs[i] - xs[i-1]);
        if (i == 1) spacing = gap;
        if (gap == spacing) begin
          cr += zr[i] * zr[i-1] + zi[i] * zi[i-1];
          ci += zi[i] * zr[i-1] - zr[i] * zi[i-1];
        end
      end
      if (cr != 0.0 || ci != 0.0) slope = $atan2(ci, cr) / TWO_PI / real'(spacing);

      // Strongest pilot, and a near tie that the design might pick instead
      for (int i = 1; i < n; i++) if (mag[i] > mag[anchor]) anchor = i;
      for (int i = 0; i < n; i++)
        if (i != anchor && mag[i] >= 0.99 * mag[anchor] && (runner_up < 0 || mag[i] > mag[runner_up]))
          runner_up = i;

      for (int i = 0; i < n; i++) begin
        real line;
        real dev;
        real q;
        line = theta[anchor] + slope * (xs[i] - xs[anchor]);
        dev = wrap_turn(theta[i] - line);
        if (0.5 - abs_r(dev) < margin) margin = 0.5 - abs_r(dev);
        q = (fault == 7) ? line + dev + xs[i] * real'(delta) / real'(nfft)
                         : line + dev - xs[i] * real'(delta) / real'(nfft);
        sx += xs[i];
        sxx += xs[i] * xs[i];
        sp += q;
        sxp += xs[i] * q;
      end
      if (runner_up >= 0)
        margin -= abs_r(wrap_turn(theta[runner_up] - theta[anchor] - slope * (xs[runner_up] - xs[anchor])));
      if (margin < min_unwrap_margin) min_unwrap_margin = margin;
      if (margin < UNWRAP_MARGIN)
        flag($sformatf("pilot within %0.3f turn of a half turn from the unwrap line", margin));
      b = (real'(n) * sxp - sx * sp) / (real'(n) * sxx - sx * sx);
      last_a_raw = (sp - b * sx) / real'(n);
      a = wrap_turn(last_a_raw);
      fits++;
    endfunction

    // Smoothed delay after a candidate input, without changing the state
    function void delay_next(int d, int shift, output real ds_new, output real dref_new);
      if (!have_delay) begin
        ds_new   = real'(d);
        dref_new = real'(d);
      end else begin
        ds_new = ds;
        if (shift != 0) ds_new -= real'(shift) * 256.0;
        ds_new += (real'(d) - ds_new) / ((fault == 5) ? 4.0 : 8.0);
        dref_new = dref;
      end
    endfunction

    // Distance of the window-drift decisions from their thresholds, 1/256 sample
    function real delay_margin(int d, int shift, guard_e guard, mode_e mode);
      real ds_new;
      real dref_new;
      real e;
      real m;
      real half_guard;
      delay_next(d, shift, ds_new, dref_new);
      e = abs_r(ds_new - dref_new);
      half_guard = real'(guard_len(mode, guard)) * 128.0;
      m = abs_r(e - 256.0);
      if (abs_r(e - half_guard) < m) m = abs_r(e - half_guard);
      for (int k = 1; k <= int'(SLIP_MAX); k++) begin
        real bound;
        bound = (real'(k) + 0.5) * 256.0;
        if (abs_r(e - bound) < m) m = abs_r(e - bound);
      end
      return m;
    endfunction

    function trk_expect step(trk_txn t);
      trk_expect x;
      x = new;
      x.step = t.step;
      x.label = t.label;
      x.index = int'(t.tag.index);
      x.abs_a_check = t.abs_a_check;
      x.abs_a_true = t.abs_a_true;
      x.abs_a_limit = t.abs_a_limit;
      if (t.step != STEP_SYMBOL && !t.lock) begin
        gear = 1'b0;
        lock_count = 0;
      end
      case (t.step)
        // A clear leaves the loop words and the SCO gear alone
        STEP_CLEAR: clear_histories();
        STEP_LOOP_RESET, STEP_COLD: begin
          clear_histories();
          reset_loops();
        end
        // A forget alone drops the SCO gear and every batch up to the next
        // start, and leaves the words and sums alone
        STEP_FORGET: begin
          sco_gear = 0;
          sco_gear_count = 0;
          sco_fresh = 1'b1;
          sco_forgotten = 1'b1;
        end
        STEP_SYMBOL: if (t.track_en && t.tag.kind == KIND_DATA) process(t, x);
        default: ;
      endcase
      x.freq = u_cfo;
      x.freq_tol = WORD_BASE_TOL + tol_cfo;
      x.freq_bound = TWO_31 / real'(last_n);
      x.ratio = u_sco;
      x.ratio_tol = WORD_BASE_TOL + tol_sco;
      x.gear = gear;
      return x;
    endfunction

    function void process(trk_txn t, trk_expect x);
      int s = int'(t.tag.index);
      int nfft = fft_n(t.tag.mode);
      int period = nfft + guard_len(t.tag.mode, t.tag.guard);
      cfg_bank_t cfg = bank[t.tag.bank];
      bit gear_used;
      bit jump;
      bit delay_jump;
      bit delay_mark;
      bit skip;
      real a4 = 0.0;
      real a4_raw = 0.0;
      real b4 = 0.0;
      real e_turns;
      real e_word;
      real e_tol;
      real kp;
      real ki;
      real du;
      int f = int'(cfg.trk_f);
      int m = int'(cfg.trk_m);

      x.moved = 1'b1;
      last_n  = nfft;

      // Lock and gear in effect for this symbol
      if (!t.lock) begin
        gear = 1'b0;
        lock_count = 0;
      end
      gear_used = gear;

      store[s] = t;
      shift_of[s] = int'(t.tag.shift);
      if (store.exists(s - 200)) store.delete(s - 200);

      // D = 4 fit, whenever s - 4 is in the store, a ring of the last eight
      // symbols. Fault 12 brings back the old store, which kept only the F
      // references of a batch with F = 5..8 and M > 2.
      if (pair_ok(s - 4, s) &&
          (fault != 12 || !(f >= 5 && f <= 8 && m > 2) || (batch_n >= 4 && batch_n <= f + 3))) begin
        fit_pair(t, store[s-4], net_shift(s - 4, s), a4, b4);
        a4_raw = last_a_raw;
        x.fit_valid = 1'b1;
        x.fit_a = a4;
        x.fit_b = b4;
      end

      // A four-symbol drift beyond 800 ppm of the period, or one more than
      // 250 ppm away from the last accepted fit, is a channel delay step.
      // Neither loop takes this symbol or the next three, and the batch that
      // holds it gives no estimate. The first fit after the hold becomes the
      // new reference untested.
      jump = 1'b0;
      if (x.fit_valid) begin
        real drift = b4 * real'(nfft);
        real limit = 4.0 * real'(period) * 800.0e-6;
        real step_limit = 4.0 * real'(period) * 250.0e-6;
        if (abs_r(abs_r(drift) - limit) < 0.01 * limit) flag("fit drift within 1% of the delay step limit");
        jump = abs_r(drift) > limit;
        if (accept_have) begin
          real change = abs_r(drift - accept_drift);
          if (abs_r(change - step_limit) < 0.01 * step_limit)
            flag("fit within 1% of the step limit from the accepted fit");
          jump = jump || change > step_limit;
        end
      end

      // The channel delay of the symbol against that of the previous data
      // symbol, with the window shift taken off, marks a step beyond the same
      // 250 ppm window. The test is in force while the fit test has no
      // reference and during a hold, where it starts the hold again. The
      // first symbol after a start has no previous delay.
      delay_jump = 1'b0;
      if (step_have && s == step_index + 1) begin
        int size = t.delay + int'(t.tag.shift) * 256 - step_delay;
        real change;
        real window = 4.0 * real'(period) * 250.0e-6;
        if (size < 0) size = -size;
        change = real'(size) / 256.0;
        if ((!accept_have || skip_left > 0) && abs_r(change - window) < 0.01 * window)
          flag("delay change within 1% of the step window");
        // A change must also exceed four times the mean change
        delay_jump = change > window && 2 * size > delay_spread;
      end

      // The spread takes the previous linked pair at this delay, counting a
      // change at four times the mean at most. The bench fails no lock test,
      // so every linked pair teaches it.
      if (step_have) begin
        if (spread_pend_valid)
          delay_spread = delay_spread + (spread_pend_size < delay_spread / 2 ? spread_pend_size : delay_spread / 2)
              - delay_spread / 8;
        spread_pend_valid = s == step_index + 1;
        spread_pend_size = t.delay + int'(t.tag.shift) * 256 - step_delay;
        if (spread_pend_size < 0) spread_pend_size = -spread_pend_size;
      end
      step_have = 1'b1;
      step_index = s;
      step_delay = t.delay;
      delay_mark = delay_jump && (!accept_have || skip_left > 0);
      skip = jump || skip_left > 0 || delay_mark;

      if (x.fit_valid && !skip) begin
        accept_have = 1'b1;
        accept_drift = b4 * real'(nfft);
      end
      if (delay_mark) begin
        skip_left = 3;
      end else if (skip_left > 0) begin
        skip_left--;
        if (skip_left == 0) accept_have = 1'b0;
      end else if (jump) begin
        skip_left = 3;
      end
      if (jump || delay_mark) delay_changes++;
      if (skip) symbols_skipped++;

      // CFO loop
      if (!skip) begin
        if (!gear_used || !x.fit_valid) begin
          if (gear_used) cfo_cpe_in_gear1++;
          e_turns = real'(t.cpe) / TWO_16;
          e_tol   = 0.5;
        end else begin
          e_turns = ((fault == 2) ? a4_raw : a4) / 4.0;
          e_tol   = FIT_A_TOL / 4.0 * TWO_16 / real'(period);
        end
        e_word = e_turns * TWO_32 / real'((fault == 6) ? nfft : period);
        kp = gain_q16(cfg.kp[t.tag.mode][LOOP_CFO][gear_used]);
        ki = gain_q16(cfg.ki[t.tag.mode][LOOP_CFO][gear_used]);
        du = kp * e_word + ki * ((fault == 4) ? e_word : e_cfo_prev);
        x.cfo_step = du;
        u_cfo = clip(u_cfo + du, TWO_31 / real'(nfft));
        tol_cfo += WORD_STEP_TOL + kp * e_tol + ki * e_tol_prev;
        e_cfo_prev = e_word;
        e_tol_prev = e_tol;
      end

      // SCO batches (see the interface, "SCO batches and gears"). A symbol
      // opens a batch at a break of the sequence, or at or after the start
      // that the last batch left.
      begin
        bit sym_new;
        bit open;
        int pos;
        sym_new = !sco_have_last || s != sco_last + 1;
        sco_have_last = 1'b1;
        sco_last = s;
        open = sym_new || (!sco_open && s >= sco_start);
        if (open) begin
          sco_open = 1'b1;
          sco_start = s;
          sco_len = (sco_gear == 0) ? 8 : f + 4 * m;
          sco_pull = sco_gear == 0;
          sco_bad = 1'b0;
          sco_sre.delete();
          sco_sim.delete();
          sco_fits.delete();
        end
        pos = s - sco_start;
        if (sco_open && pos < sco_len) begin
          if (skip) sco_bad = 1'b1;
          if (pos >= 4 && !x.fit_valid) sco_bad = 1'b1;
          if (pos >= 4 && x.fit_valid) begin
            trk_txn r = store[s-4];
            int ir = 0;
            int delta = net_shift(s - 4, s);
            real ws = $pow(2.0, real'(t.tag.exponent) + real'(r.tag.exponent));
            for (int is = 0; is < t.carriers.size(); is++) begin
              real pr;
              real pi;
              real turn;
              int k = t.carriers[is];
              while (ir < r.carriers.size() && r.carriers[ir] < k) ir++;
              if (ir >= r.carriers.size()) break;
              if (r.carriers[ir] != k) continue;
              pr = real'(t.re[is]) * real'(r.re[ir]) + real'(t.im[is]) * real'(r.im[ir]);
              pi = real'(t.im[is]) * real'(r.re[ir]) - real'(t.re[is]) * real'(r.im[ir]);
              turn = -TWO_PI * real'(k - centre_carrier(t.tag.mode)) * real'(delta) / real'(nfft);
              if (!sco_sre.exists(k)) begin
                sco_sre[k] = 0.0;
                sco_sim[k] = 0.0;
              end
              sco_sre[k] += ws * (pr * $cos(turn) - pi * $sin(turn));
              sco_sim[k] += ws * (pr * $sin(turn) + pi * $cos(turn));
            end
            if (!sco_pull) sco_fits.push_back(-b4 * real'(nfft) / (4.0 * real'(period)) * 1.0e6);
          end
          if (pos == sco_len - 1) begin
            sco_open = 1'b0;
            if (sco_bad) begin
              // Discarded: no update, e(n-1) cleared, the next batch at once
              sco_fresh = 1'b1;
              sco_start = s + 1;
              sco_batches_dropped++;
            end else begin
              real e_ppm;
              real m_ppm;
              bit accept;
              e_ppm = batch_slope(t.tag.mode, nfft, period);
              m_ppm = fit_median();
              accept = sco_pull || abs_r(e_ppm - m_ppm) <= 32.0;
              if (!sco_pull && abs_r(abs_r(e_ppm - m_ppm) - 32.0) < 0.5)
                flag("SCO batch within 0.5 ppm of the rejection limit");
              batches++;
              if (!accept) begin
                sco_fresh = 1'b1;
                sco_start = s + 1;
                sco_batches_dropped++;
              end else begin
                x.sco_valid = 1'b1;
                x.sco_est = clip(e_ppm * 1.0e-6 * TWO_30, SCO_EST_MAX);
                x.sco_tol = SCO_TOL + SCO_REL * abs_r(x.sco_est);
              end
              if (accept && sco_forgotten) begin
                sco_forgotten_batches++;
                sco_start = s + 2;
              end else if (accept) begin
                real kps;
                real kis;
                real du;
                real du_tol;
                if (sco_gear == 2) begin
                  kps = gain_q16(cfg.sco_steady_kp[t.tag.mode]);
                  kis = gain_q16(cfg.sco_steady_ki[t.tag.mode]);
                end else begin
                  kps = gain_q16(cfg.kp[t.tag.mode][LOOP_SCO][sco_gear]);
                  kis = gain_q16(cfg.ki[t.tag.mode][LOOP_SCO][sco_gear]);
                end
                if ((sco_fresh || sco_gear != sco_last_gear) && fault != 13) begin
                  e_sco_prev = 0.0;
                  s_tol_prev = 0.0;
                end
                du = kps * x.sco_est + kis * e_sco_prev;
                du_tol = kps * x.sco_tol + kis * s_tol_prev;
                if (sco_gear == 0 && fault != 10) begin
                  if (du > PULL_CLAMP) du = PULL_CLAMP;
                  if (du < -PULL_CLAMP) du = -PULL_CLAMP;
                end
                if (abs_r(abs_r(du) - PULL_CLAMP) < du_tol && sco_gear == 0) du_tol += du_tol;
                u_sco = clip(u_sco + ((fault == 1) ? 1.0 : -1.0) * du, RATIO_ADJ_MAX);
                tol_sco += WORD_STEP_TOL + du_tol;
                e_sco_prev = x.sco_est;
                s_tol_prev = x.sco_tol;
                sco_fresh = 1'b0;
                sco_last_gear = sco_gear;
                if (sco_gear == 0) sco_symbol_updates++;
                else sco_batch_updates++;
                sco_gear_count++;
                if (sco_gear == 0 && sco_gear_count == 6 || sco_gear == 1 && sco_gear_count == 2) begin
                  sco_gear++;
                  sco_gear_count = 0;
                end
                sco_start = s + ((fault == 11) ? 1 : 2);
              end
            end
          end
        end
      end
      x.residual_check = sco_gear != 0 && t.residual_limit_ppm > 0.0;
      x.sco_true_ppm = t.sco_true_ppm;
      x.residual_limit_ppm = t.residual_limit_ppm;

      // Gear entry after the configured run of locked symbols
      if (t.lock) begin
        lock_count++;
        if (cfg.gear_symbols != 0 && lock_count >= int'(cfg.gear_symbols) + (fault == 3))
          gear = 1'b1;
      end
      batch_n = (batch_n == f + 4 * m - 1) ? 0 : batch_n + 1;

      // Window drift
      begin
        real ds_new;
        real dref_new;
        real err;
        int  shift = int'(t.tag.shift);
        if (have_delay && shift != 0) slip_pending = 1'b0;
        if (have_delay && delay_margin(
                t.delay, shift, t.tag.guard, t.tag.mode
            ) < DELAY_MARGIN / 2.0)
          flag("smoothed delay within 1/32 sample of a threshold");
        delay_next(t.delay, shift, ds_new, dref_new);
        ds = ds_new;
        dref = dref_new;
        have_delay = 1'b1;
        err = (ds - dref) / 256.0;
        if (abs_r(err) >= 1.0 && !slip_pending) begin
          int count;
          count = round_away(err);
          if (fault != 9 && count > int'(SLIP_MAX)) count = SLIP_MAX;
          if (fault != 9 && count < -int'(SLIP_MAX)) count = -int'(SLIP_MAX);
          x.slip_valid = 1'b1;
          x.slip_count = count;
          slip_pending = 1'b1;
        end
        if (abs_r(err) > real'(guard_len(t.tag.mode, t.tag.guard)) / 2.0 && !drift_pending) begin
          x.drift = 1'b1;
          drift_pending = 1'b1;
        end
        x.check_delay = 1'b1;
        x.delay = clip(ds, DELAY_MAX);
      end
    endfunction
  endclass

  // Random scene of one episode: signal, channel and impairments
  class trk_scene;
    rand mode_e mode;
    rand guard_e guard;
    rand int cfo_e4;  // true CFO, 1e-4 carrier
    rand int sco_e2;  // true SCO, 0.01 ppm
    rand int taps;
    rand int tap_delay_e2[3];  // 0.01 sample
    rand int tap_gain_pct[3];
    rand int tap_phase_e3[3];  // 0.001 turn
    rand int doppler_e5[3];  // 1e-5 turn per symbol
    rand int snr_db;
    rand int jitter_e3;  // timing jitter sd, 0.001 sample
    rand int shift_pct;  // chance of a random window shift per symbol

    constraint c_mode {mode inside {MODE_2K, MODE_4K, MODE_8K};}
    constraint c_cfo {cfo_e4 inside {[-500 : 500]};}
    constraint c_sco {sco_e2 inside {[-10000 : 10000]};}
    constraint c_taps {
      taps inside {[1 : 3]};
      foreach (tap_delay_e2[i]) tap_delay_e2[i] inside {[50 : 1600]};
      foreach (tap_gain_pct[i]) tap_gain_pct[i] inside {[10 : 40]};
      foreach (tap_phase_e3[i]) tap_phase_e3[i] inside {[0 : 999]};
      foreach (doppler_e5[i]) doppler_e5[i] inside {[-100 : 100]};
    }
    constraint c_snr {snr_db inside {[30 : 45]};}
    constraint c_jitter {jitter_e3 inside {[0 : 20]};}
    constraint c_shift {shift_pct inside {[0 : 15]};}

    trk_rng rng;

    // The solver's values cluster, so the numeric fields are drawn again,
    // uniformly within the same ranges
    function void post_randomize();
      if (rng == null) return;
      cfo_e4 = rng.range(-500, 500);
      sco_e2 = rng.range(-10000, 10000);
      foreach (tap_delay_e2[i]) begin
        tap_delay_e2[i] = rng.range(50, 1600);
        tap_gain_pct[i] = rng.range(10, 40);
        tap_phase_e3[i] = rng.range(0, 999);
        doppler_e5[i]   = rng.range(-100, 100);
      end
      snr_db = rng.range(30, 45);
      jitter_e3 = rng.range(0, 20);
      shift_pct = rng.range(0, 15);
    endfunction

    function string describe();
      return $sformatf(
          "%0dK GI 1/%0d, CFO %0.4f carriers, SCO %0.2f ppm, %0d taps, %0d dB, jitter %0.3f",
          fft_n(
              mode
          ) / 1024,
          32 >> int'(guard),
          real'(cfo_e4) * 1e-4,
          real'(sco_e2) * 0.01,
          taps,
          snr_db,
          real'(jitter_e3) * 1e-3
      );
    endfunction
  endclass

  // Per-symbol knobs of the driver
  class trk_sym_knobs;
    rand int exponent;
    rand bit cpe_first;
    rand int gap_max;
    constraint c_exp {exponent inside {[-1 : 1]};}
    constraint c_gap {gap_max inside {0, 3, 11};}
  endclass

  typedef enum int {
    SHIFTS_NONE,
    SHIFTS_RANDOM,
    SHIFTS_HONOUR
  } shift_policy_e;

  // Pilot-transaction generator. It runs closed loop on the model's loop
  // words, so the design and the model always see the same stimulus.
  class trk_gen;
    trk_model model;
    trk_rng rng;
    trk_scene scene;
    trk_sym_knobs knobs;
    mailbox #(trk_txn) to_driver;
    mailbox #(trk_expect) to_board;
    int sent;

    shift_policy_e shift_policy = SHIFTS_RANDOM;
    bit closed_cfo = 1'b1;
    bit closed_sco = 1'b1;
    bit lock = 1'b1;
    bit track_en = 1'b1;
    int bank_toggle_pct = 0;
    bit bank_sel = 1'b0;
    sym_kind_e kind = KIND_DATA;
    int slip_latency_max = 2;
    real cpe_noise = 0.002;
    real abs_a_limit = 0.0;
    real residual_limit_ppm = 0.0;
    bit shift_tag_only;

    int index;
    real t_rel;
    real phi;
    real tap_delay[3];
    real tap_gain[3];
    real tap_phase[3];
    real tap_doppler[3];
    int taps;
    bit have_prev;
    real prev_t_sym;
    real prev_tap_phase[3];
    real prev_tap_delay[3];
    real prev_phi;
    real phi_of[int];
    real pending_delay_step;
    real pending_jitter;
    int forced_shift[$];
    int slip_at_index[int];

    function new(trk_model model, longint unsigned seed, mailbox#(trk_txn) to_driver,
                 mailbox#(trk_expect) to_board);
      this.model = model;
      this.to_driver = to_driver;
      this.to_board = to_board;
      rng = new(seed);
      scene = new;
      scene.rng = new(seed + 7);
      knobs = new;
      scene.srandom(int'(seed));
      knobs.srandom(int'(seed) + 17);
      index = rng.range(0, 4000);
    endfunction

    // Start an episode from the current scene
    function void start();
      taps = scene.taps;
      tap_delay[0] = 0.0;
      tap_gain[0] = 1.0;
      tap_phase[0] = 0.0;
      tap_doppler[0] = real'(scene.doppler_e5[0]) * 1e-5;
      for (int t = 1; t < 3; t++) begin
        tap_delay[t] = real'(scene.tap_delay_e2[t]) * 0.01;
        tap_gain[t] = real'(scene.tap_gain_pct[t]) * 0.01;
        tap_phase[t] = real'(scene.tap_phase_e3[t]) * 0.001;
        tap_doppler[t] = real'(scene.doppler_e5[t]) * 1e-5;
      end
      t_rel = rng.uniform() * 3.0 - 1.5;
      phi = rng.uniform();
      have_prev = 1'b0;
      phi_of.delete();
      pending_delay_step = 0.0;
      pending_jitter = 0.0;
      forced_shift.delete();
      slip_at_index.delete();
    endfunction

    function void channel(int k, real t_sym, int nfft, int kc, real phases[3], real delays[3],
                          output real hr, output real hi);
      hr = 0.0;
      hi = 0.0;
      for (int t = 0; t < taps; t++) begin
        real ang;
        ang = TWO_PI * (phases[t] - real'(k - kc) * (delays[t] + t_sym) / real'(nfft));
        hr += tap_gain[t] * $cos(ang);
        hi += tap_gain[t] * $sin(ang);
      end
    endfunction

    function int quantize(real v);
      int q;
      q = round_away(v);
      if (q > 32767) q = 32767;
      if (q < -32768) q = -32768;
      return q;
    endfunction

    function sym_tag_t make_tag(int shift, int exponent);
      sym_tag_t tag;
      tag = '0;
      tag.index = SYM_IDX_W'(index);
      tag.bank = bank_sel;
      tag.mode = scene.mode;
      tag.guard = scene.guard;
      tag.kind = kind;
      tag.shift = SHIFT_W'(shift);
      tag.exponent = EXP_W'(exponent);
      return tag;
    endfunction

    task send(trk_txn t);
      trk_expect x;
      x = model.step(t);
      to_board.put(x);
      to_driver.put(t);
      sent++;
    endtask

    task op(step_e step, string label = "");
      trk_txn t;
      t = new;
      t.step = step;
      t.label = label;
      t.lock = lock;
      t.track_en = track_en;
      t.tag = make_tag(0, 0);
      send(t);
    endtask

    // One data symbol with its pilots, CPE and channel delay
    task symbol(string label = "");
      trk_txn t;
      trk_expect x;
      int nfft = fft_n(scene.mode);
      int ng = guard_len(scene.mode, scene.guard);
      int k_count = carriers(scene.mode);
      int kc = centre_carrier(scene.mode);
      int shift = 0;
      real beta;
      real eps;
      real t_sym;
      real sigma;
      real scale;
      real phase_step;
      real cr;
      real ci;

      if (!knobs.randomize()) $fatal(1, "erd_trk_tb: knob randomization failed");
      if (bank_toggle_pct > 0 && rng.range(0, 99) < bank_toggle_pct) bank_sel = !bank_sel;

      // Window shift of this symbol
      if (forced_shift.size() > 0) begin
        shift = forced_shift.pop_front();
      end else if (shift_policy == SHIFTS_RANDOM) begin
        if (rng.range(0, 99) < scene.shift_pct)
          shift = rng.range(0, 1) ? rng.range(1, 2) : -rng.range(1, 2);
      end else if (shift_policy == SHIFTS_HONOUR && slip_at_index.exists(index)) begin
        shift = slip_at_index[index];
        slip_at_index.delete(index);
      end

      // Timing and phase of the symbol, closed on the model's loop words
      beta = real'(scene.sco_e2) * 1e-8 + (closed_sco ? model.u_sco / TWO_30 : 0.0);
      eps = real'(scene.cfo_e4) * 1e-4 - (closed_cfo ? model.u_cfo * real'(nfft) / TWO_32 : 0.0);
      phase_step = eps * real'(nfft + ng + shift) / real'(nfft);
      if (have_prev) begin
        t_rel += beta * real'(nfft + ng) - (shift_tag_only ? 0.0 : real'(shift));
        phi += phase_step;
      end
      for (int i = 0; i < 3; i++) begin
        tap_delay[i] += pending_delay_step;
        if (have_prev) tap_phase[i] += tap_doppler[i];
      end
      pending_delay_step = 0.0;
      t_sym = t_rel + real'(scene.jitter_e3) * 1e-3 * rng.normal() + pending_jitter;
      pending_jitter = 0.0;

      t = new;
      t.step = STEP_SYMBOL;
      t.label = label;
      t.lock = lock;
      t.track_en = track_en;
      t.tag = make_tag(shift, knobs.exponent);
      t.cpe_first = knobs.cpe_first;
      t.gap_max = knobs.gap_max;
      t.period = 16 * (nfft + ng);

      // Scattered pilots, Y times the sign of X, on the mantissa grid
      sigma = 1.0 / $sqrt(2.0 * $pow(10.0, real'(scene.snr_db) / 10.0));
      scale = 6000.0 * $pow(2.0, -real'(knobs.exponent));
      for (int k = 3 * (index % 4); k < k_count; k += 12) begin
        real hr;
        real hi;
        real yr;
        real yi;
        channel(k, t_sym, nfft, kc, tap_phase, tap_delay, hr, hi);
        yr = hr * $cos(TWO_PI * phi) - hi * $sin(TWO_PI * phi) + sigma * rng.normal();
        yi = hr * $sin(TWO_PI * phi) + hi * $cos(TWO_PI * phi) + sigma * rng.normal();
        t.carriers.push_back(k);
        t.re.push_back(quantize(yr * scale));
        t.im.push_back(quantize(yi * scale));
      end

      // CPE: common phase change of a spread of carriers, window ramp removed
      if (have_prev) begin
        cr = 0.0;
        ci = 0.0;
        for (int i = 0; i < 45; i++) begin
          int  k = i * (k_count - 1) / 44;
          real ar;
          real ai;
          real br;
          real bi;
          real rr;
          real ri;
          real ramp;
          channel(k, t_sym, nfft, kc, tap_phase, tap_delay, ar, ai);
          channel(k, prev_t_sym, nfft, kc, prev_tap_phase, prev_tap_delay, br, bi);
          rr   = ar * br + ai * bi;
          ri   = ai * br - ar * bi;
          ramp = -TWO_PI * real'(k - kc) * real'(shift) / real'(nfft);
          cr += rr * $cos(ramp) - ri * $sin(ramp);
          ci += rr * $sin(ramp) + ri * $cos(ramp);
        end
        t.cpe = angle16(
            round_away(
                wrap_turn(
                    $atan2(ci, cr) / TWO_PI + phi - prev_phi + cpe_noise * rng.normal()) * TWO_16)
        );
      end else begin
        t.cpe = rng.range(-300, 300);
      end

      // Channel delay as the channel estimator measures it on this symbol
      t.delay = own_delay(t, nfft, kc);
      if (track_en && kind == KIND_DATA) begin
        int tries = 0;
        int base = t.delay;
        while (model.have_delay && tries < 12 && model.delay_margin(
            t.delay, shift, scene.guard, scene.mode
        ) < DELAY_MARGIN) begin
          tries++;
          t.delay = base + ((tries % 2) ? 1 : -1) * ((tries + 1) / 2) * 20;
        end
      end

      // Absolute intercept check against the true phase change over four symbols
      phi_of[index] = phi;
      if (phi_of.exists(index - 8)) phi_of.delete(index - 8);
      if (abs_a_limit > 0.0 && phi_of.exists(index - 4)) begin
        t.abs_a_check = 1'b1;
        t.abs_a_true  = wrap_turn(phi - phi_of[index-4]);
        t.abs_a_limit = abs_a_limit;
      end
      if (closed_sco) begin
        t.sco_true_ppm = real'(scene.sco_e2) * 0.01;
        t.residual_limit_ppm = residual_limit_ppm;
      end

      prev_t_sym = t_sym;
      prev_phi = phi;
      prev_tap_phase = tap_phase;
      prev_tap_delay = tap_delay;
      have_prev = 1'b1;

      x = model.step(t);
      to_board.put(x);
      to_driver.put(t);
      sent++;

      // The synchronizer honours a slip request one or two windows later
      if (x.slip_valid && shift_policy == SHIFTS_HONOUR)
        slip_at_index[index+rng.range(1, slip_latency_max)] = x.slip_count;
      index++;
    endtask

    // LS slope of the unwrapped phase of adjacent pilots, in Q.8 samples
    function int own_delay(trk_txn t, int nfft, int kc);
      real p = 0.0;
      real prev = 0.0;
      real sx = 0.0;
      real sxx = 0.0;
      real sp = 0.0;
      real sxp = 0.0;
      real n;
      real slope;
      int  q;
      n = real'(t.carriers.size());
      for (int i = 0; i < t.carriers.size(); i++) begin
        real theta;
        real x;
        theta = $atan2(real'(t.im[i]), real'(t.re[i])) / TWO_PI;
        p = (i == 0) ? theta : p + wrap_turn(theta - prev);
        prev = theta;
        x = real'(t.carriers[i] - kc);
        sx += x;
        sxx += x * x;
        sp += p;
        sxp += x * p;
      end
      slope = (n * sxp - sx * sp) / (n * sxx - sx * sx);
      q = round_away(-slope * real'(nfft) * 256.0);
      if (q > 32767) q = 32767;
      if (q < -32768) q = -32768;
      return q;
    endfunction
  endclass

  // Drives each step on the interface at the pace of pass 1
  class trk_driver;
    virtual erd_trk_tb_if vif;
    mailbox #(trk_txn) inbox;
    trk_rng rng;
    int done;

    function new(virtual erd_trk_tb_if vif, mailbox#(trk_txn) inbox, longint unsigned seed);
      this.vif = vif;
      this.inbox = inbox;
      rng = new(seed);
    endfunction

    // Inputs idle with junk data; long waits skip the clock edges
    task idle_clocks(int n);
      if (n <= 0) return;
      @(posedge vif.clk);
      vif.sp_valid <= 1'b0;
      vif.cpe_valid <= 1'b0;
      vif.delay_valid <= 1'b0;
      vif.sp <= $bits(car_beat_t)'(rng.next());
      vif.cpe <= ANGLE_W'(rng.next());
      vif.delay <= DELAY_W'(rng.next());
      if (n > 8) begin
        #(3.125 * real'(n - 2));
        @(posedge vif.clk);
      end else begin
        repeat (n - 1) @(posedge vif.clk);
      end
    endtask

    task drive_cpe(trk_txn t);
      @(posedge vif.clk);
      vif.cpe_valid <= 1'b1;
      vif.cpe <= ANGLE_W'(t.cpe);
      vif.cpe_tag <= t.tag;
      idle_clocks(rng.range(1, 40));
    endtask

    task drive_delay(trk_txn t);
      @(posedge vif.clk);
      vif.delay_valid <= 1'b1;
      vif.delay <= DELAY_W'(t.delay);
      vif.delay_tag <= t.tag;
      idle_clocks(rng.range(1, 40));
    endtask

    task drive(trk_txn t);
      int clocks = 0;
      @(posedge vif.clk);
      vif.lock <= t.lock;
      vif.track_en <= t.track_en;
      case (t.step)
        STEP_SYMBOL: begin
          idle_clocks(4);
          for (int i = 0; i < t.carriers.size(); i++) begin
            int gap;
            car_beat_t beat;
            beat.value.re = MANT_W'(t.re[i]);
            beat.value.im = MANT_W'(t.im[i]);
            beat.exponent = t.tag.exponent;
            beat.carrier = BIN_W'(t.carriers[i]);
            beat.first = (i == 0);
            beat.last = (i == t.carriers.size() - 1);
            @(posedge vif.clk);
            vif.sp_valid <= 1'b1;
            vif.sp <= beat;
            vif.sp_tag <= t.tag;
            gap = rng.range(0, t.gap_max);
            idle_clocks(gap);
            clocks += gap + 1;
          end
          idle_clocks(rng.range(1, 200));
          if (t.cpe_first) begin
            drive_cpe(t);
            drive_delay(t);
          end else begin
            drive_delay(t);
            drive_cpe(t);
          end
          clocks += 300;
          idle_clocks(t.period > clocks ? t.period - clocks : 64);
        end
        STEP_FORGET: begin
          @(posedge vif.clk);
          vif.sco_forget <= 1'b1;
          @(posedge vif.clk);
          vif.sco_forget <= 1'b0;
          idle_clocks(64);
        end
        STEP_CLEAR, STEP_LOOP_RESET, STEP_COLD: begin
          @(posedge vif.clk);
          // Every loop reset of the bench stands for a start on a new
          // channel, so a batch-driven SCO word is dropped with it
          vif.clear <= (t.step != STEP_LOOP_RESET);
          vif.loop_reset <= (t.step != STEP_CLEAR);
          vif.sco_forget <= (t.step != STEP_CLEAR);
          @(posedge vif.clk);
          vif.clear <= 1'b0;
          vif.loop_reset <= 1'b0;
          vif.sco_forget <= 1'b0;
          idle_clocks(64);
        end
        default: idle_clocks(64);
      endcase
      @(posedge vif.clk);
      vif.step_end <= 1'b1;
      @(posedge vif.clk);
      vif.step_end <= 1'b0;
    endtask

    task run();
      trk_txn t;
      forever begin
        inbox.get(t);
        drive(t);
        done++;
      end
    endtask
  endclass

  // Packs the pulses and loop words of every step, as the interface collected them
  class trk_monitor;
    virtual erd_trk_tb_if vif;
    mailbox #(trk_obs) outbox;

    function new(virtual erd_trk_tb_if vif, mailbox#(trk_obs) outbox);
      this.vif = vif;
      this.outbox = outbox;
    endfunction

    task run();
      forever begin
        trk_obs o;
        @(vif.step_done);
        o = new;
        o.fit_a = vif.fit_a_q;
        o.fit_b = vif.fit_b_q;
        o.sco = vif.sco_q;
        o.slip = vif.slip_q;
        o.drifts = vif.drifts;
        o.freq_changes = vif.freq_changes;
        o.ratio_changes = vif.ratio_changes;
        o.freq_max_abs = vif.freq_max_abs;
        o.ratio_max_abs = vif.ratio_max_abs;
        o.freq = int'(vif.freq_trk);
        o.ratio = int'(vif.ratio_adj);
        o.status = vif.status;
        o.latency = vif.last_output - vif.last_input;
        vif.fit_a_q.delete();
        vif.fit_b_q.delete();
        vif.sco_q.delete();
        vif.slip_q.delete();
        vif.drifts = 0;
        vif.freq_changes = 0;
        vif.ratio_changes = 0;
        vif.freq_max_abs = 0;
        vif.ratio_max_abs = 0;
        outbox.put(o);
      end
    endtask
  endclass

  // Compares every step against the model
  class trk_scoreboard;
    mailbox #(trk_expect) expected;
    mailbox #(trk_obs) observed;
    int checks;
    int errors;
    int steps;
    int fits_checked;
    int sco_checked;
    int slips_checked;
    int drifts_checked;
    real worst_a;
    real worst_b;
    real worst_sco;
    real worst_freq;
    real worst_ratio;
    real worst_delay;
    int residual_checked;
    real worst_residual_ppm;
    longint worst_latency;
    int at_bound;
    real prev_freq;
    int printed;
    int max_print = 40;
    bit verbose;

    function new(mailbox#(trk_expect) expected, mailbox#(trk_obs) observed);
      this.expected = expected;
      this.observed = observed;
    endfunction

    function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        if (printed < max_print) $display("erd_trk_tb: FAIL %s", what);
        printed++;
      end
    endfunction

    function string where(trk_expect x);
      string s;
      s = (x.step == STEP_SYMBOL) ? $sformatf("symbol %0d", x.index) : "control step";
      if (x.label != "") s = {s, " (", x.label, ")"};
      return s;
    endfunction

    function void compare(trk_expect x, trk_obs o);
      string at;
      real   d;
      at = where(x);
      steps++;
      if (x.abs_a_check && x.fit_valid)
        check(abs_r(wrap_turn(x.fit_a - x.abs_a_true)) <= x.abs_a_limit, $sformatf(
              "testbench: model intercept %0.5f turn off the true phase change",
              wrap_turn(
                  x.fit_a - x.abs_a_true
              )
              ));
      if (verbose)
        $display(
            "erd_trk_tb: %s: model fit %0d a %0.1f b %0.0f true a %0.1f, sco %0d %0.3f ppm, slip %0d %0d, drift %0d, freq %0.1f ratio %0.1f gear %0d delay %0.1f",
            at,
            x.fit_valid,
            x.fit_a * TWO_16,
            x.fit_b * TWO_32,
            x.abs_a_true * TWO_16,
            x.sco_valid,
            x.sco_est / TWO_30 * 1e6,
            x.slip_valid,
            x.slip_count,
            x.drift,
            x.freq,
            x.ratio,
            x.gear,
            x.delay
        );

      // Per-symbol fit
      check(o.fit_a.size() == (x.fit_valid ? 1 : 0), $sformatf(
            "%s: %0d fit pulses, model expects %0d", at, o.fit_a.size(), x.fit_valid));
      if (x.fit_valid && o.fit_a.size() == 1) begin
        real tol_b;
        d = wrap_turn(real'(o.fit_a[0]) / TWO_16 - x.fit_a) * TWO_16;
        if (abs_r(d) > worst_a) worst_a = abs_r(d);
        check(abs_r(d) <= FIT_A_TOL, $sformatf(
              "%s: o_fit_a %0d, model %0.1f (tolerance %0.0f)",
              at,
              o.fit_a[0],
              x.fit_a * TWO_16,
              FIT_A_TOL
              ));
        tol_b = FIT_B_TOL + FIT_B_REL * abs_r(x.fit_b * TWO_32);
        d = real'(o.fit_b[0]) - x.fit_b * TWO_32;
        if (abs_r(d) > worst_b) worst_b = abs_r(d);
        check(abs_r(d) <= tol_b, $sformatf(
              "%s: o_fit_b %0d, model %0.1f (tolerance %0.0f)",
              at,
              o.fit_b[0],
              x.fit_b * TWO_32,
              tol_b
              ));
        fits_checked++;
        if (x.abs_a_check) begin
          d = wrap_turn(real'(o.fit_a[0]) / TWO_16 - x.abs_a_true);
          check(abs_r(d) <= x.abs_a_limit, $sformatf(
                "%s: intercept %0.5f turn off the true phase change, limit %0.5f",
                at,
                d,
                x.abs_a_limit
                ));
        end
      end

      // Per-batch SCO estimate
      check(o.sco.size() == (x.sco_valid ? 1 : 0), $sformatf(
            "%s: %0d SCO pulses, model expects %0d", at, o.sco.size(), x.sco_valid));
      if (x.sco_valid && o.sco.size() == 1) begin
        d = real'(o.sco[0]) - x.sco_est;
        if (abs_r(d) > worst_sco) worst_sco = abs_r(d);
        check(abs_r(d) <= x.sco_tol, $sformatf(
              "%s: o_sco_est %0d (%0.3f ppm), model %0.1f (%0.3f ppm), tolerance %0.0f",
              at,
              o.sco[0],
              real'(o.sco[0]) / TWO_30 * 1e6,
              x.sco_est,
              x.sco_est / TWO_30 * 1e6,
              x.sco_tol
              ));
        sco_checked++;
      end
      foreach (o.sco[i])
      check(abs_r(real'(o.sco[i])) <= SCO_EST_MAX, $sformatf(
            "%s: o_sco_est %0d past +-%0.0f", at, o.sco[i], SCO_EST_MAX));

      // SCO loop word against the truth once the fit has stopped
      if (x.residual_check) begin
        real residual = real'(o.ratio) / TWO_30 * 1e6 + x.sco_true_ppm;
        if (abs_r(residual) > worst_residual_ppm) worst_residual_ppm = abs_r(residual);
        check(abs_r(residual) <= x.residual_limit_ppm, $sformatf(
              "%s: SCO residual %0.3f ppm, limit %0.1f", at, residual, x.residual_limit_ppm));
        residual_checked++;
      end

      // Window drift
      check(o.slip.size() == (x.slip_valid ? 1 : 0), $sformatf(
            "%s: %0d slip requests, model expects %0d", at, o.slip.size(), x.slip_valid));
      if (x.slip_valid && o.slip.size() == 1) begin
        check(o.slip[0] == x.slip_count, $sformatf(
              "%s: slip count %0d, model %0d", at, o.slip[0], x.slip_count));
        slips_checked++;
      end
      check(o.drifts == (x.drift ? 1 : 0), $sformatf(
            "%s: %0d drift pulses, model expects %0d", at, o.drifts, x.drift));
      if (x.drift) drifts_checked++;

      // Loop words
      d = real'(o.freq) - x.freq;
      if (abs_r(d) > worst_freq) worst_freq = abs_r(d);
      check(abs_r(d) <= x.freq_tol, $sformatf(
            "%s: o_freq_trk %0d, model %0.1f (tolerance %0.1f)", at, o.freq, x.freq, x.freq_tol));
      d = real'(o.ratio) - x.ratio;
      if (abs_r(d) > worst_ratio) worst_ratio = abs_r(d);
      check(abs_r(d) <= x.ratio_tol, $sformatf(
            "%s: o_ratio_adj %0d, model %0.1f (tolerance %0.1f)", at, o.ratio, x.ratio, x.ratio_tol
            ));
      check(o.freq_changes <= 1, $sformatf(
            "%s: o_freq_trk changed %0d times in one step", at, o.freq_changes));
      check(o.ratio_changes <= 1, $sformatf(
            "%s: o_ratio_adj changed %0d times in one step", at, o.ratio_changes));
      check(real'(o.freq_max_abs) <= x.freq_bound, $sformatf(
            "%s: |o_freq_trk| reached %0d, bound %0.0f", at, o.freq_max_abs, x.freq_bound));
      check(real'(o.ratio_max_abs) <= RATIO_ADJ_MAX, $sformatf(
            "%s: |o_ratio_adj| reached %0d, bound %0.0f", at, o.ratio_max_abs, RATIO_ADJ_MAX));
      if (!x.moved && x.step == STEP_SYMBOL)
        check(real'(o.freq) == prev_freq, $sformatf("%s: o_freq_trk moved while frozen", at));
      prev_freq = real'(o.freq);

      // Saturated words sit exactly on their bound
      if (abs_r(x.freq) >= x.freq_bound) begin
        at_bound++;
        check(abs_r(real'(o.freq)) == x.freq_bound && (o.freq > 0) == (x.freq > 0), $sformatf(
              "%s: o_freq_trk %0d, model saturated at %0.0f", at, o.freq, x.freq));
      end
      if (abs_r(x.ratio) >= RATIO_ADJ_MAX) begin
        at_bound++;
        check(abs_r(real'(o.ratio)) == RATIO_ADJ_MAX && (o.ratio > 0) == (x.ratio > 0), $sformatf(
              "%s: o_ratio_adj %0d, model saturated at %0.0f", at, o.ratio, x.ratio));
      end
      if (x.sco_valid && abs_r(x.sco_est) >= SCO_EST_MAX && o.sco.size() == 1) begin
        at_bound++;
        check(abs_r(real'(o.sco[0])) == SCO_EST_MAX && (o.sco[0] > 0) == (x.sco_est > 0), $sformatf(
              "%s: o_sco_est %0d, model saturated at %0.0f", at, o.sco[0], x.sco_est));
      end
      if (x.check_delay && abs_r(x.delay) >= DELAY_MAX) begin
        at_bound++;
        check(abs_r(real'(o.status.delay)) == DELAY_MAX && (o.status.delay > 0) == (x.delay > 0),
              $sformatf(
              "%s: status delay %0d, model saturated at %0.0f", at, o.status.delay, x.delay));
      end
      if (x.step == STEP_SYMBOL && o.latency > worst_latency) worst_latency = o.latency;

      // Status
      check(o.status.gear == x.gear, $sformatf("%s: gear %0d, model %0d", at, o.status.gear, x.gear
            ));
      check(o.status.ratio_adj == o.ratio, $sformatf(
            "%s: status ratio_adj %0d differs from o_ratio_adj %0d", at, o.status.ratio_adj, o.ratio
            ));
      if (x.check_delay) begin
        d = real'(o.status.delay) - x.delay;
        if (abs_r(d) > worst_delay) worst_delay = abs_r(d);
        check(abs_r(d) <= DELAY_TOL, $sformatf(
              "%s: status delay %0d, model %0.1f (1/256 sample)", at, o.status.delay, x.delay));
      end
    endfunction

    task run();
      trk_expect x;
      trk_obs o;
      forever begin
        expected.get(x);
        observed.get(o);
        compare(x, o);
      end
    endtask

    function string summary();
      return $sformatf(
          "%0d steps, %0d fits, %0d SCO batches, %0d slips, %0d drifts, %0d saturated values; worst |diff|: fit_a %0.1f, fit_b %0.0f, sco %0.1f, freq %0.1f, ratio %0.1f, delay %0.1f; latency after the last input %0d clocks",
          steps,
          fits_checked,
          sco_checked,
          slips_checked,
          drifts_checked,
          at_bound,
          worst_a,
          worst_b,
          worst_sco,
          worst_freq,
          worst_ratio,
          worst_delay,
          worst_latency
      );
    endfunction
  endclass

  // Wires generator, driver, monitor, model and scoreboard together
  class trk_env;
    virtual erd_trk_tb_if vif;
    trk_model model;
    trk_gen gen;
    trk_driver driver;
    trk_monitor monitor;
    trk_scoreboard board;
    mailbox #(trk_txn) txn_box;
    mailbox #(trk_expect) exp_box;
    mailbox #(trk_obs) obs_box;

    function new(virtual erd_trk_tb_if vif, longint unsigned seed);
      this.vif = vif;
      txn_box = new(2);
      exp_box = new;
      obs_box = new;
      model = new;
      gen = new(model, seed, txn_box, exp_box);
      driver = new(vif, txn_box, seed + 101);
      monitor = new(vif, obs_box);
      board = new(exp_box, obs_box);
    endfunction

    // Register banks: the model reads the same banks as the design
    function void set_bank(int which, cfg_bank_t value);
      model.bank[which] = value;
      vif.bank[which]   = value;
    endfunction

    task start();
      fork
        driver.run();
        monitor.run();
        board.run();
      join_none
    endtask

    task drain();
      while (board.steps < gen.sent) #(1000.0);
    endtask
  endclass

endpackage
