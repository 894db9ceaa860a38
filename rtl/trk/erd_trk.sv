// Tracking loops. The CFO loop takes one error per data symbol, the common
// phase error in gear 0 and a quarter of the intercept of the D = 4 pilot
// fit in gear 1. The SCO loop takes one estimate per accepted batch, through
// a clamped pull-in gear of 8-symbol batches, gear 1 and the steady gear.
// Both are (KP + KI z^-1) / (1 - z^-1) filters with gains of the symbol's
// bank, and the smoothed channel delay asks for window slips.
module erd_trk
  import erd_pkg::*;
  import erd_trk_pkg::*;
#(
    parameter int unsigned NMAX = 8192
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  cfg_bank_t   [          1:0] i_bank,
    input  logic                        i_clear,
    input  logic                        i_loop_reset,
    input  logic                        i_track_en,
    input  logic                        i_lock,
    // The lock test of a data symbol failed, before that symbol's delay
    input  logic                        i_lock_miss,
    // Loop state of a restored scan context
    input  logic                        i_ctx_load,
    input  logic signed [  PHASE_W-1:0] i_ctx_freq,
    input  logic signed [  RATIO_W-1:0] i_ctx_ratio,
    input  logic                        i_ctx_gear,
    input  logic                        i_ctx_sco_batch,
    // Retune, restart commit or disable: a kept SCO word no longer applies
    input  logic                        i_sco_forget,
    // SCO seed of a cold acquisition
    input  logic                        i_seed_valid,
    input  logic signed [  RATIO_W-1:0] i_seed,
    // Scattered pilots of each data symbol
    input  logic                        i_sp_valid,
    input  car_beat_t                   i_sp,
    input  sym_tag_t                    i_sp_tag,
    // Common phase error of each data symbol
    input  logic                        i_cpe_valid,
    input  logic signed [  ANGLE_W-1:0] i_cpe,
    input  sym_tag_t                    i_cpe_tag,
    // Channel delay of each data symbol
    input  logic                        i_delay_valid,
    input  logic signed [  DELAY_W-1:0] i_delay,
    input  sym_tag_t                    i_delay_tag,
    // Loop outputs
    output logic signed [  PHASE_W-1:0] o_freq_trk,
    output logic signed [  RATIO_W-1:0] o_ratio_adj,
    // Window drift
    output logic                        o_slip_req_valid,
    output logic signed [   SLIP_W-1:0] o_slip_req_count,
    output logic                        o_drift,
    // Per-symbol fit and per-batch SCO estimate
    output logic                        o_fit_valid,
    output logic signed [  ANGLE_W-1:0] o_fit_a,
    output logic signed [         31:0] o_fit_b,
    output logic                        o_sco_valid,
    output logic signed [  RATIO_W-1:0] o_sco_est,
    // Output release of a cold start, from the symbol of this index on
    output logic                        o_release,
    output logic        [SYM_IDX_W-1:0] o_release_index,
    output trk_status_t                 o_status
);

  // A restored context clears every history as a clear does, but keeps its
  // loop words and gear
  logic clear;

  assign clear = i_clear || i_ctx_load;

  // e = angle * 2**16 / (N + Ng) = angle * m(guard) / 2**(11 + mode)
  localparam int unsigned SCALE_W = GUARD_SCALE_W;
  localparam int unsigned SCALE_FRAC = 11;
  localparam int unsigned PROD_W = ANGLE_W + SCALE_W + 1;
  localparam int unsigned ERR_W = 24;
  // 300 ppm in Q2.30
  localparam logic [31:0] RATIO_LIMIT = 32'd322123;

  // Pilot phases and the reference store
  logic pilot_busy;
  logic job_valid;
  trk_job_t job;
  logic prod_valid;
  logic prod_last;
  logic signed [PN_W-1:0] prod_re;
  logic signed [PN_W-1:0] prod_im;
  logic signed [X_W-1:0] prod_x;
  logic [COUNT_PILOT_W-1:0] prod_ord;
  logic signed [CUM_W-1:0] prod_shift;
  logic signed [EXP_W-1:0] prod_exp;
  sym_tag_t prod_tag;

  erd_trk_pilot #(
      .NMAX(NMAX)
  ) u_pilot (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bank      (i_bank),
      .i_clear     (clear),
      .i_track_en  (i_track_en),
      .i_sp_valid  (i_sp_valid),
      .i_sp        (i_sp),
      .i_sp_tag    (i_sp_tag),
      .o_busy      (pilot_busy),
      .o_job_valid (job_valid),
      .o_job       (job),
      .o_prod_valid(prod_valid),
      .o_prod_last (prod_last),
      .o_prod_re   (prod_re),
      .o_prod_im   (prod_im),
      .o_prod_x    (prod_x),
      .o_prod_ord  (prod_ord),
      .o_prod_shift(prod_shift),
      .o_prod_exp  (prod_exp),
      .o_prod_tag  (prod_tag)
  );

  // Fit of each pair
  logic pair_valid;
  pair_result_t pair;
  logic pair_ready;
  logic done_valid;
  trk_job_t done_job;
  logic done_fit;
  logic signed [ANGLE_W-1:0] done_a;
  logic done_ready;
  logic done_take;
  logic fit_busy;

  erd_trk_fit u_fit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clear),
      .i_job_valid (job_valid),
      .i_job       (job),
      .o_pair_valid(pair_valid),
      .o_pair      (pair),
      .i_pair_ready(pair_ready),
      .o_done_valid(done_valid),
      .o_done_job  (done_job),
      .o_done_fit  (done_fit),
      .o_done_a    (done_a),
      .i_done_ready(done_ready),
      .o_busy      (fit_busy)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fit_valid <= 1'b0;
    end else begin
      o_fit_valid <= pair_valid && pair_ready && pair.fit && !clear;
    end
  end

  logic signed [ALPHA_W-1:0] fit_alpha_r;
  logic fit_new_r;

  always_ff @(posedge i_clk) begin
    if (pair_valid && pair_ready && pair.fit) begin
      o_fit_a <= pair.a;
      o_fit_b <= pair.b;
      fit_alpha_r <= pair.alpha;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      fit_new_r <= 1'b0;
    end else begin
      fit_new_r <= pair_valid && pair_ready && pair.fit;
    end
  end

  // Delay step: a four-symbol drift beyond 800 ppm of the period cannot be
  // sampling offset, because the front end stays within 200 ppm and the loop
  // word within 300 ppm. Such a fit is a channel delay step and must not
  // reach either loop.
  localparam int unsigned JUMP_W = BIN_W + 15;
  // 4 * 800e-6 * 2**21, alpha has 21 fraction bits
  localparam logic [12:0] JUMP_SCALE = 13'd6711;
  // 4 * 250e-6 * 2**21
  localparam logic [12:0] STEP_SCALE = 13'd2097;

  logic [BIN_W:0] jump_period_r;
  logic signed [JUMP_W-1:0] jump_high_r;
  logic signed [JUMP_W-1:0] jump_low_r;
  logic signed [JUMP_W-1:0] step_size_r;
  logic jump_seen_r;

  always_ff @(posedge i_clk) begin
    if (job_valid) begin
      jump_period_r <= (BIN_W + 1)'(fft_n(job.tag.mode) + guard_len(job.tag.mode, job.tag.guard));
    end
    jump_high_r <= $signed(JUMP_W'(jump_period_r) * JUMP_W'(JUMP_SCALE));
    jump_low_r  <= -jump_high_r;
    step_size_r <= $signed(JUMP_W'(jump_period_r) * JUMP_W'(STEP_SCALE));
  end

  // Smaller steps. A step moves the four fits that straddle it at once, where
  // an SCO update reaches them a quarter at a time, so a fit more than 250 ppm
  // from the last accepted one is marked too. Its window is registered long
  // before the next fit, which keeps the test to one compare.
  logic signed [ALPHA_W-1:0] accept_alpha_r;
  logic accept_have_r;
  logic signed [ALPHA_W-1:0] step_high_r;
  logic signed [ALPHA_W-1:0] step_low_r;
  logic fit_step;
  logic fit_jump;
  logic hold_end;

  always_ff @(posedge i_clk) begin
    step_high_r <= accept_alpha_r + ALPHA_W'(step_size_r);
    step_low_r  <= accept_alpha_r - ALPHA_W'(step_size_r);
  end

  assign fit_jump = fit_alpha_r > ALPHA_W'(jump_high_r) || fit_alpha_r < ALPHA_W'(jump_low_r);
  assign fit_step = accept_have_r && (fit_alpha_r > step_high_r || fit_alpha_r < step_low_r);

  // Set by the fit pair, ahead of the symbol's done
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear || done_take) begin
      jump_seen_r <= 1'b0;
    end else if (fit_new_r) begin
      jump_seen_r <= fit_jump || fit_step;
    end
  end

  // Delay step test on the channel delay that erd_che measures for every data
  // symbol. It needs no reference, so it is in force wherever the fit test has
  // none (from a start or the end of a hold up to the next accepted fit) and
  // during a hold, where a second step starts the hold again.
  localparam int unsigned ALPHA_FRAC = 21;
  localparam int unsigned DIFF_W = DELAY_W + 3;
  localparam int unsigned SIZE_W = DIFF_W + ALPHA_FRAC - DELAY_FRAC;

  logic start;
  logic delay_accept;
  logic delay_have_r;
  logic [SYM_IDX_W-1:0] delay_index_r;
  logic signed [DELAY_W-1:0] delay_last_r;

  assign start = clear || i_loop_reset || i_seed_valid;
  assign delay_accept = i_delay_valid && i_track_en && !clear && i_delay_tag.kind == KIND_DATA;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      delay_have_r <= 1'b0;
    end else if (delay_accept) begin
      delay_have_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (delay_accept) begin
      delay_index_r <= i_delay_tag.index;
      delay_last_r  <= i_delay;
    end
  end

  // Failed lock tests between delays. The lock verdict of a symbol comes
  // with its CPE, which can arrive just before or just after its delay, so a
  // pair of symbols counts as trusted only when no test failed from the delay
  // before its first symbol to the delay after its second. The spread takes
  // each pair one delay late, when that is known.
  logic miss_seen_r;
  logic [1:0] miss_hist_r;
  logic miss_now;

  assign miss_now = miss_seen_r || i_lock_miss;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      miss_seen_r <= 1'b0;
      miss_hist_r <= '0;
    end else if (delay_accept) begin
      miss_seen_r <= 1'b0;
      miss_hist_r <= {miss_hist_r[0], miss_now};
    end else if (i_lock_miss) begin
      miss_seen_r <= 1'b1;
    end
  end

  // Change from the previous data symbol with the window shift taken off,
  // then its size and the window, then the compare
  logic d1_valid_r;
  logic d1_linked_r;
  logic d1_trusted_r;
  logic [SYM_IDX_W-1:0] d1_index_r;
  logic signed [DIFF_W-1:0] d1_change_r;
  logic [BIN_W:0] d1_period_r;
  logic d2_valid_r;
  logic d2_linked_r;
  logic d2_trusted_r;
  logic [SYM_IDX_W-1:0] d2_index_r;
  logic [DIFF_W-1:0] d2_size_r;
  logic [JUMP_W-1:0] d2_window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      d1_valid_r <= 1'b0;
      d2_valid_r <= 1'b0;
    end else begin
      d1_valid_r <= delay_accept;
      d2_valid_r <= d1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (delay_accept) begin
      d1_linked_r <= delay_have_r && i_delay_tag.index == delay_index_r + 1'b1;
      d1_trusted_r <= !miss_now && miss_hist_r == '0;
      d1_index_r  <= i_delay_tag.index;
      d1_change_r <= DIFF_W'(i_delay) + (DIFF_W'(i_delay_tag.shift) <<< DELAY_FRAC) - DIFF_W'(delay_last_r);
      d1_period_r <= (BIN_W + 1)'(fft_n(i_delay_tag.mode) + guard_len(i_delay_tag.mode, i_delay_tag.guard));
    end
    if (d1_valid_r) begin
      d2_linked_r <= d1_linked_r;
      d2_trusted_r <= d1_trusted_r;
      d2_index_r  <= d1_index_r;
      d2_size_r   <= d1_change_r < 0 ? DIFF_W'(-d1_change_r) : DIFF_W'(d1_change_r);
      d2_window_r <= JUMP_W'(d1_period_r) * JUMP_W'(STEP_SCALE);
    end
  end

  // Verdict of the last delay, in the units of the fit window
  logic verdict_have_r;
  logic verdict_new_r;
  logic [SYM_IDX_W-1:0] verdict_index_r;
  logic verdict_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      verdict_have_r <= 1'b0;
      verdict_new_r  <= 1'b0;
    end else begin
      verdict_new_r <= d2_valid_r;
      if (d2_valid_r) begin
        verdict_have_r <= 1'b1;
      end
    end
  end

  // Spread of the delay from symbol to symbol, eight times the mean absolute
  // change, with a factor of 1/8 per symbol. In a fading channel the measured
  // delay moves by several samples between symbols with no step, so a change
  // must also exceed four times the mean change to mark. Only trusted pairs
  // teach the spread, and a change beyond four times the mean counts as four
  // times the mean, so that neither noise before a loss of lock nor a step
  // itself can raise it by more than 3/8 per symbol. The spread survives
  // every start, because a warm start or a restore needs it at once, and it
  // starts from a 4-sample mean after reset, which takes about 15 tracked
  // symbols to fall below the step window in a clean channel.
  localparam int unsigned SPREAD_W = DIFF_W + 4;
  localparam logic [SPREAD_W-1:0] SPREAD_RESET = SPREAD_W'(8 * 4 * 256);

  logic [SPREAD_W-1:0] spread_r;
  logic spread_over;
  logic pend_valid_r;
  logic [DIFF_W-1:0] pend_size_r;
  logic [SPREAD_W-1:0] spread_add;

  assign spread_over = SPREAD_W'({d2_size_r, 1'b0}) > spread_r;
  assign spread_add  = SPREAD_W'({pend_size_r, 1'b0}) > spread_r ? spread_r >> 1 : SPREAD_W'(pend_size_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      pend_valid_r <= 1'b0;
    end else if (d2_valid_r) begin
      pend_valid_r <= d2_linked_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d2_valid_r) begin
      pend_size_r <= d2_size_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spread_r <= SPREAD_RESET;
    end else if (d2_valid_r && pend_valid_r && d2_trusted_r) begin
      spread_r <= spread_r + spread_add - (spread_r >> 3);
    end
  end

  always_ff @(posedge i_clk) begin
    if (d2_valid_r) begin
      verdict_index_r <= d2_index_r;
      verdict_step_r  <= d2_linked_r && (SIZE_W'(d2_size_r) << (ALPHA_FRAC - DELAY_FRAC)) > SIZE_W'(d2_window_r)
          && spread_over;
    end
  end

  // While the delay test is in force, the fit's done waits for the verdict on
  // the same symbol, because a symbol without pairs is done about 20 clocks
  // before its delay arrives. The wait also ends at the verdict of a later
  // symbol or at the first pilot of the next one, so the fit is idle again
  // before that symbol's job and a missing delay leaves its symbol untested.
  logic [1:0] skip_left_r;
  logic delay_force;
  logic verdict_match;
  logic verdict_ahead;
  logic [SYM_IDX_W-1:0] verdict_gap;
  logic next_pilot;
  logic wait_over_r;
  logic delay_step;
  logic symbol_marked;
  logic fit_accept;

  assign delay_force = !accept_have_r || skip_left_r != '0;
  assign verdict_match = verdict_have_r && verdict_index_r == done_job.tag.index;
  assign verdict_gap = verdict_index_r - done_job.tag.index;
  assign verdict_ahead = !verdict_gap[SYM_IDX_W-1] && verdict_gap != '0;
  assign next_pilot = i_sp_valid && i_sp.first && i_track_en && i_sp_tag.kind == KIND_DATA;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear || done_take) begin
      wait_over_r <= 1'b0;
    end else if (done_valid && (verdict_new_r && verdict_ahead || next_pilot)) begin
      wait_over_r <= 1'b1;
    end
  end

  assign done_ready = !delay_force || verdict_match || wait_over_r;
  assign done_take = done_valid && done_ready;
  assign delay_step = delay_force && verdict_match && verdict_step_r;
  assign symbol_marked = jump_seen_r || skip_left_r != '0 || delay_step;
  assign fit_accept = done_take && done_fit && !symbol_marked;

  // Symbol results for the CFO loop: the fit of the last symbol done
  logic fit_have_r;
  logic [SYM_IDX_W-1:0] fit_index_r;
  logic signed [ANGLE_W-1:0] fit_a_r;
  sym_tag_t last_tag_r;
  logic symbol_pending;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      fit_have_r <= 1'b0;
    end else if (done_take) begin
      fit_have_r <= done_fit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_take) begin
      fit_index_r <= done_job.tag.index;
      fit_a_r <= done_a;
      last_tag_r <= done_job.tag;
    end
  end

  // Delay step hold: the marked symbol and the three after it, whose pairs
  // all straddle the step. A step found by the delay test during a hold
  // starts it again.
  logic fit_skip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      skip_left_r <= '0;
      fit_skip_r  <= 1'b0;
    end else if (done_take) begin
      fit_skip_r <= symbol_marked;
      if (delay_step) begin
        skip_left_r <= 2'd3;
      end else if (skip_left_r != '0) begin
        skip_left_r <= skip_left_r - 1'b1;
      end else if (jump_seen_r) begin
        skip_left_r <= 2'd3;
      end
    end
  end

  // Accepted fit. The first fit after a hold is taken as the new reference
  // without the step test. Otherwise a reference that was itself an outlier
  // (a fade) would mark every later fit and hold the loops for good.
  assign hold_end = done_take && skip_left_r == 2'd1 && !delay_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start || hold_end) begin
      accept_have_r <= 1'b0;
    end else if (fit_accept) begin
      accept_have_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fit_accept) begin
      accept_alpha_r <= fit_alpha_r;
    end
  end

  assign symbol_pending = pilot_busy || fit_busy;

  // CPE of the symbol, held until its pilots are through the fit
  logic cpe_have_r;
  logic signed [ANGLE_W-1:0] cpe_r;
  sym_tag_t cpe_tag_r;
  logic cpe_accept;
  logic cfo_fire;

  assign cpe_accept = i_cpe_valid && i_track_en && !clear && i_cpe_tag.kind == KIND_DATA;
  assign cfo_fire   = cpe_have_r && !symbol_pending && i_track_en && !clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      cpe_have_r <= 1'b0;
    end else if (cpe_accept) begin
      cpe_have_r <= 1'b1;
    end else if (cfo_fire) begin
      cpe_have_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cpe_accept) begin
      cpe_r <= i_cpe;
      cpe_tag_r <= i_cpe_tag;
    end
  end

  // Gear: gear 1 after gear_symbols consecutive locked data symbols
  logic gear_r;
  logic [7:0] locked_r;
  cfg_bank_t cpe_bank;
  logic use_fit;

  logic fit_match;
  logic symbol_skip;

  assign cpe_bank    = i_bank[cpe_tag_r.bank];
  assign fit_match   = fit_have_r && fit_index_r == cpe_tag_r.index;
  assign use_fit     = gear_r && fit_match;
  assign symbol_skip = fit_skip_r && fit_index_r == cpe_tag_r.index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_loop_reset || !i_lock) begin
      gear_r   <= 1'b0;
      locked_r <= '0;
    end else if (i_ctx_load) begin
      gear_r   <= i_ctx_gear;
      locked_r <= '0;
    end else if (cfo_fire) begin
      if (locked_r != '1) begin
        locked_r <= locked_r + 1'b1;
      end
      if (cpe_bank.gear_symbols != '0 && locked_r + 1'b1 >= cpe_bank.gear_symbols) begin
        gear_r <= 1'b1;
      end
    end
  end

  // CFO error: angle times scale
  logic c1_valid_r;
  logic signed [ANGLE_W-1:0] angle_r;
  logic [SCALE_W-1:0] scale_r;
  logic [4:0] scale_shift_r;
  logic [GAIN_W-1:0] cfo_kp_r;
  logic [GAIN_W-1:0] cfo_ki_r;
  logic [31:0] cfo_limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      c1_valid_r <= 1'b0;
    end else begin
      c1_valid_r <= cfo_fire && !symbol_skip;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cfo_fire) begin
      angle_r <= use_fit ? fit_a_r : cpe_r;
      scale_r <= guard_scale(cpe_tag_r.guard);
      // The intercept spans four symbols, so two more bits of shift
      scale_shift_r <= 5'(SCALE_FRAC + int'(cpe_tag_r.mode)) + (use_fit ? 5'd2 : 5'd0);
      cfo_kp_r <= cpe_bank.kp[cpe_tag_r.mode][LOOP_CFO][gear_r];
      cfo_ki_r <= cpe_bank.ki[cpe_tag_r.mode][LOOP_CFO][gear_r];
      cfo_limit_r <= 32'd1 << (20 - int'(cpe_tag_r.mode));
    end
  end

  logic c2_valid_r;
  logic signed [PROD_W-1:0] prod_r;
  logic signed [PROD_W-1:0] prod_round;
  logic cfo_valid_r;
  logic signed [ERR_W-1:0] cfo_err_r;

  assign prod_round = prod_r + (PROD_W'(1) <<< (scale_shift_r - 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      c2_valid_r  <= 1'b0;
      cfo_valid_r <= 1'b0;
    end else begin
      c2_valid_r  <= c1_valid_r;
      cfo_valid_r <= c2_valid_r && i_track_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c1_valid_r) begin
      prod_r <= PROD_W'(angle_r) * $signed({1'b0, scale_r});
    end
    if (c2_valid_r) begin
      cfo_err_r <= ERR_W'(prod_round >>> scale_shift_r);
    end
  end

  logic cfo_busy;

  erd_trk_loop #(
      .ERR_W(ERR_W)
  ) u_cfo_loop (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clear),
      .i_reset     (i_loop_reset),
      .i_load      (i_ctx_load),
      .i_load_u    (i_ctx_freq),
      .i_valid     (cfo_valid_r && !clear),
      .i_fresh     (1'b0),
      .i_err       (cfo_err_r),
      .i_kp        (cfo_kp_r),
      .i_ki        (cfo_ki_r),
      .i_negate    (1'b0),
      .i_limit     (cfo_limit_r),
      .i_step_limit(32'd0),
      .o_u         (o_freq_trk),
      .o_busy      (cfo_busy)
  );

  // SCO loop gears, counted in accepted batch updates: six 8-symbol pull-in
  // batches, two full batches in gear 1, then the steady gear
  typedef enum logic [1:0] {
    SCO_PULL,
    SCO_ONE,
    SCO_STEADY
  } sco_gear_e;

  localparam logic [2:0] PULL_UPDATES = 3'd6;
  localparam logic [2:0] ONE_UPDATES = 3'd2;
  localparam logic [2:0] RELEASE_UPDATES = 3'd4;
  localparam int unsigned LIMIT_W = 14;
  // 100 ppm in Q2.30
  localparam logic [31:0] PULL_CLAMP = 32'd107374;

  sco_gear_e sco_gear_r;
  logic sco_pull_gear;
  logic [2:0] sco_count_r;
  logic sco_batch_r;
  logic sco_keep;
  logic sco_loop_busy;
  logic sco_update;
  logic sco_take;
  logic sco_req_r;
  logic signed [ERR_W-1:0] sco_req_err_r;
  logic [GAIN_W-1:0] sco_req_kp_r;
  logic [GAIN_W-1:0] sco_req_ki_r;
  logic [31:0] sco_req_clamp_r;
  logic [SYM_IDX_W-1:0] sco_req_index_r;
  sco_gear_e sco_req_gear_r;
  logic sco_req_small_r;
  logic sco_small;
  logic sco_negative;
  logic [RATIO_W-1:0] sco_magnitude;
  logic [LIMIT_W-1:0] sco_limit;
  cfg_bank_t sco_bank;

  // Release limit of 1/8 sample of drift over four symbols, 2**25 / (N + Ng)
  // rounded down. The 2K value is shifted by the mode, which rounds the same.
  function automatic logic [LIMIT_W-1:0] release_limit(mode_e mode, guard_e guard);
    logic [LIMIT_W-1:0] limit_2k;
    case (guard)
      GUARD_1_32: limit_2k = 14'd15887;
      GUARD_1_16: limit_2k = 14'd15420;
      GUARD_1_8: limit_2k = 14'd14563;
      default: limit_2k = 14'd13107;
    endcase
    return limit_2k >> mode;
  endfunction

  // SCO estimator. A symbol is marked when its fit reads a delay step and
  // for the three held after it, whose pairs straddle the same step.
  logic sco_busy;
  logic sco_reject;
  logic [SYM_IDX_W-1:0] sco_index;
  cfg_bank_t done_bank;

  assign pair_ready = 1'b1;
  assign done_bank  = i_bank[done_job.tag.bank];

  erd_trk_sco #(
      .NMAX(NMAX)
  ) u_sco (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clear),
      .i_prod_valid(prod_valid),
      .i_prod_last (prod_last),
      .i_prod_re   (prod_re),
      .i_prod_im   (prod_im),
      .i_prod_x    (prod_x),
      .i_prod_ord  (prod_ord),
      .i_prod_shift(prod_shift),
      .i_prod_exp  (prod_exp),
      .i_prod_tag  (prod_tag),
      .i_sym_valid (done_take && i_track_en),
      .i_sym_tag   (done_job.tag),
      .i_sym_fit   (done_fit),
      .i_sym_alpha (fit_alpha_r),
      .i_sym_marked(symbol_marked),
      .i_sym_f     (done_bank.trk_f),
      .i_sym_m     (done_bank.trk_m),
      .i_pull      (sco_pull_gear),
      .o_sco_valid (o_sco_valid),
      .o_sco_reject(sco_reject),
      .o_sco_est   (o_sco_est),
      .o_sco_index (sco_index),
      .o_busy      (sco_busy)
  );

  // A forget drops the batch in flight, and every batch that ends before
  // the next loop reset or context load, because the word it would move is
  // already given up. A pull-in batch would otherwise release the output a
  // second time during the drain of a restart commit.
  logic sco_forgotten_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_loop_reset || i_ctx_load) begin
      sco_forgotten_r <= 1'b0;
    end else if (i_sco_forget) begin
      sco_forgotten_r <= 1'b1;
    end
  end

  assign sco_pull_gear = sco_gear_r == SCO_PULL;
  assign sco_keep = sco_batch_r && !i_sco_forget;
  assign sco_bank = i_bank[last_tag_r.bank];
  assign sco_take = o_sco_valid && i_track_en && !clear && !sco_forgotten_r && !i_sco_forget;
  assign sco_update = sco_req_r && !sco_loop_busy && i_track_en && !clear && !i_sco_forget;

  // |e| <= limit without a negation. For e < 0 the complement ~e is |e| - 1.
  assign sco_limit = release_limit(last_tag_r.mode, last_tag_r.guard);
  assign sco_negative = o_sco_est[RATIO_W-1];
  assign sco_magnitude = sco_negative ? ~o_sco_est : o_sco_est;
  assign sco_small = sco_magnitude < RATIO_W'(sco_limit) || !sco_negative && sco_magnitude == RATIO_W'(sco_limit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear || i_sco_forget) begin
      sco_req_r <= 1'b0;
    end else if (sco_take) begin
      sco_req_r <= 1'b1;
    end else if (sco_update) begin
      sco_req_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sco_take) begin
      sco_req_err_r   <= ERR_W'(o_sco_est);
      sco_req_index_r <= sco_index;
      sco_req_gear_r  <= sco_gear_r;
      sco_req_small_r <= sco_small;
      sco_req_clamp_r <= sco_gear_r == SCO_PULL ? PULL_CLAMP : 32'd0;
      case (sco_gear_r)
        SCO_PULL: begin
          sco_req_kp_r <= sco_bank.kp[last_tag_r.mode][LOOP_SCO][1'b0];
          sco_req_ki_r <= sco_bank.ki[last_tag_r.mode][LOOP_SCO][1'b0];
        end
        SCO_ONE: begin
          sco_req_kp_r <= sco_bank.kp[last_tag_r.mode][LOOP_SCO][1'b1];
          sco_req_ki_r <= sco_bank.ki[last_tag_r.mode][LOOP_SCO][1'b1];
        end
        default: begin
          sco_req_kp_r <= sco_bank.sco_steady_kp[last_tag_r.mode];
          sco_req_ki_r <= sco_bank.sco_steady_ki[last_tag_r.mode];
        end
      endcase
    end
  end

  // Gear and batch-driven status. A batch-driven word is kept through a loss
  // of lock and a cold start, and the loop then goes on in the steady gear.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_sco_forget) begin
      sco_gear_r  <= SCO_PULL;
      sco_count_r <= '0;
      sco_batch_r <= 1'b0;
    end else if (i_ctx_load) begin
      sco_gear_r  <= i_ctx_sco_batch ? SCO_STEADY : SCO_PULL;
      sco_count_r <= '0;
      sco_batch_r <= i_ctx_sco_batch;
    end else if (i_loop_reset) begin
      sco_gear_r  <= sco_keep ? SCO_STEADY : SCO_PULL;
      sco_count_r <= '0;
    end else if (sco_update) begin
      if (sco_req_gear_r == SCO_PULL && sco_count_r + 1'b1 == PULL_UPDATES) begin
        sco_gear_r  <= SCO_ONE;
        sco_count_r <= '0;
      end else if (sco_req_gear_r == SCO_ONE && sco_count_r + 1'b1 == ONE_UPDATES) begin
        sco_gear_r  <= SCO_STEADY;
        sco_count_r <= '0;
      end else if (sco_req_gear_r != SCO_STEADY) begin
        sco_count_r <= sco_count_r + 1'b1;
      end
      if (sco_req_gear_r != SCO_PULL) begin
        sco_batch_r <= 1'b1;
      end
    end
  end

  // Output release at the first pull-in update whose estimate is within the
  // release limit, or at the fourth, from the first symbol resampled under it,
  // two after the batch end. Only the first release of a start is sent,
  // because erd_plt takes a later one as a new release index.
  logic sco_release;
  logic sco_released_r;

  assign sco_release = sco_update && sco_req_gear_r == SCO_PULL && !sco_released_r
      && (sco_req_small_r || sco_count_r + 1'b1 == RELEASE_UPDATES) && !i_loop_reset && !i_sco_forget;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_loop_reset || i_sco_forget || i_ctx_load) begin
      sco_released_r <= 1'b0;
    end else if (sco_release) begin
      sco_released_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_release <= 1'b0;
    end else begin
      o_release <= sco_release;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sco_update) begin
      o_release_index <= sco_req_index_r + SYM_IDX_W'(2);
    end
  end

  // A discarded or rejected full batch
  logic sco_discard;

  assign sco_discard = sco_reject && i_track_en && !clear && !sco_forgotten_r && !i_sco_forget;

  // e(n-1) starts from zero after every gear change, discarded batch and
  // restart
  logic sco_restart_r;
  sco_gear_e sco_last_gear_r;
  logic sco_fresh;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear || i_loop_reset || i_sco_forget || sco_reject) begin
      sco_restart_r <= 1'b1;
    end else if (sco_update) begin
      sco_restart_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sco_update) begin
      sco_last_gear_r <= sco_req_gear_r;
    end
  end

  assign sco_fresh = sco_restart_r || sco_req_gear_r != sco_last_gear_r;

  // A clear lets an update in flight finish, because the output release was
  // sent with it when it started. Its e(n-1) restarts through the fresh flag.
  erd_trk_loop #(
      .ERR_W(ERR_W)
  ) u_sco_loop (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_ctx_load),
      .i_reset     (i_loop_reset && !sco_keep),
      .i_load      (i_ctx_load || (i_seed_valid && !sco_keep)),
      .i_load_u    (i_ctx_load ? i_ctx_ratio : i_seed),
      .i_valid     (sco_update),
      .i_fresh     (sco_fresh),
      .i_err       (sco_req_err_r),
      .i_kp        (sco_req_kp_r),
      .i_ki        (sco_req_ki_r),
      .i_negate    (1'b1),
      .i_limit     (RATIO_LIMIT),
      .i_step_limit(sco_req_clamp_r),
      .o_u         (o_ratio_adj),
      .o_busy      (sco_loop_busy)
  );

  // Window drift
  logic signed [DELAY_W-1:0] delay_smooth;

  erd_trk_drift u_drift (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (clear),
      .i_track_en      (i_track_en),
      .i_delay_valid   (i_delay_valid),
      .i_delay         (i_delay),
      .i_delay_tag     (i_delay_tag),
      .o_slip_req_valid(o_slip_req_valid),
      .o_slip_req_count(o_slip_req_count),
      .o_drift         (o_drift),
      .o_delay         (delay_smooth)
  );

  assign o_status.sco_batch = sco_batch_r;
  assign o_status.sco_steady = sco_gear_r == SCO_STEADY;
  assign o_status.sco_update = sco_update && sco_req_gear_r != SCO_PULL;
  assign o_status.sco_reject = sco_discard;
  assign o_status.gear = gear_r;
  assign o_status.ratio_adj = o_ratio_adj;
  assign o_status.delay = delay_smooth;

  logic unused_bits;
  assign unused_bits = ^{sco_busy, last_tag_r, cpe_tag_r, cpe_bank, sco_bank, done_bank, pair, pair_ready,
      done_job};

`ifndef SYNTHESIS
  a_one_symbol_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpe_accept |-> !cpe_have_r && !c1_valid_r && !c2_valid_r
      && !cfo_valid_r && !cfo_busy)
  else $error("erd_trk: CPE arrived while the previous update is in flight");

  a_cpe_of_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpe_valid |-> i_cpe_tag.kind == KIND_DATA)
  else $error("erd_trk: CPE of a symbol that is not data");

  a_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_track_en && !cfo_busy && !sco_loop_busy |=> $stable(
      o_freq_trk
  ) && $stable(
      o_ratio_adj
  ) || $past(
      i_loop_reset || i_ctx_load || i_seed_valid
  ))
  else $error("erd_trk: loop moved while frozen");

  a_freq_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_freq_trk <= 32'sd1048576 && o_freq_trk >= -32'sd1048576)
  else $error("erd_trk: frequency word beyond half a carrier");

  a_ratio_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ratio_adj <= $signed(
      RATIO_LIMIT
  ) && o_ratio_adj >= -$signed(
      RATIO_LIMIT
  ))
  else $error("erd_trk: ratio adjustment beyond 300 ppm");

  a_gear_zero_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear || i_loop_reset |=> !gear_r)
  else $error("erd_trk: gear 1 after a start");

  a_pull_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sco_update && sco_req_gear_r == SCO_PULL |->
      sco_req_clamp_r == PULL_CLAMP)
  else $error("erd_trk: pull-in update without its clamp");

  a_kept_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_loop_reset && sco_keep |=> sco_gear_r == SCO_STEADY)
  else $error("erd_trk: kept SCO word left the steady gear at a cold start");

  // A restored context without a batch-driven word pulls in and releases
  // again, so it ends the count as a loop reset does. A forget does not,
  // because no batch updates the loop between a forget and the next start.
  logic a_release_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_loop_reset || i_ctx_load) begin
      a_release_seen_r <= 1'b0;
    end else if (o_release) begin
      a_release_seen_r <= 1'b1;
    end
  end

  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release |-> !a_release_seen_r)
  else $error("erd_trk: second output release since the last loop reset");

  // The four symbols from one that the delay test marks, tracked apart from
  // the hold counter
  logic a_step_have_r;
  logic [SYM_IDX_W-1:0] a_step_index_r;
  logic [SYM_IDX_W-1:0] a_cpe_since;
  logic [SYM_IDX_W-1:0] a_done_since;
  logic a_cpe_in_step;
  logic a_done_in_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      a_step_have_r <= 1'b0;
    end else if (done_take && delay_step) begin
      a_step_have_r  <= 1'b1;
      a_step_index_r <= done_job.tag.index;
    end
  end

  assign a_cpe_since = cpe_tag_r.index - a_step_index_r;
  assign a_done_since = done_job.tag.index - a_step_index_r;
  assign a_cpe_in_step = a_step_have_r && a_cpe_since < SYM_IDX_W'(4);
  assign a_done_in_step = delay_step || a_step_have_r && a_done_since < SYM_IDX_W'(4);

  a_step_no_cfo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cfo_fire && a_cpe_in_step && fit_index_r == cpe_tag_r.index
      |=> !c1_valid_r)
  else $error("erd_trk: CFO update on a symbol held by a delay step");

  a_step_no_reference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_take && a_done_in_step |-> !fit_accept)
  else $error("erd_trk: fit of a symbol held by a delay step taken as the reference");

  a_step_batch_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_take && a_done_in_step |-> symbol_marked)
  else $error("erd_trk: symbol held by a delay step reached the SCO batch unmarked");

  a_delay_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) delay_accept |-> !d1_valid_r && !d2_valid_r)
  else $error("erd_trk: delay arrived while the previous one is judged");

  a_verdict_before_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_valid |-> !done_valid)
  else $error("erd_trk: job of the next symbol while the fit waits for a delay verdict");

  a_forgotten_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sco_forgotten_r |-> !sco_update && !o_status.sco_reject)
  else $error("erd_trk: SCO batch taken between a forget and the next start");
`endif

endmodule
