// Reference store of the tracking loops. Scattered pilots of each data symbol
// are written to one of eight slot RAMs, and up to two pairs (s, r) per
// symbol read the pilot of r at the same position, so both pair lanes run at
// the pilot rate. The batch position of the symbol decides its pairs, and the
// sums of the fit leave as one job per symbol.
module erd_trk_pilot
  import erd_pkg::*;
  import erd_trk_pkg::*;
#(
    parameter int unsigned NMAX = 8192
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  cfg_bank_t   [              1:0] i_bank,
    input  logic                            i_clear,
    input  logic                            i_track_en,
    input  logic                            i_sp_valid,
    input  car_beat_t                       i_sp,
    input  sym_tag_t                        i_sp_tag,
    output logic                            o_busy,
    output logic                            o_job_valid,
    output trk_job_t                        o_job,
    // Pilot products of the D = 4 pair
    output logic                            o_prod_valid,
    output logic                            o_prod_last,
    output logic signed [         PN_W-1:0] o_prod_re,
    output logic signed [         PN_W-1:0] o_prod_im,
    output logic signed [          X_W-1:0] o_prod_x,
    output logic        [COUNT_PILOT_W-1:0] o_prod_ord,
    output logic signed [        CUM_W-1:0] o_prod_shift,
    output logic signed [        EXP_W-1:0] o_prod_exp,
    output sym_tag_t                        o_prod_tag
);

  localparam int unsigned DEPTH = 576 * NMAX / 8192;
  localparam int unsigned AW = $clog2(DEPTH);

  function automatic logic [BIN_W-1:0] centre(mode_e mode);
    case (mode)
      MODE_2K: return BIN_W'(852);
      MODE_4K: return BIN_W'(1704);
      default: return BIN_W'(3408);
    endcase
  endfunction

  // Thinning of dense patterns. The store is sized for spacing 12, so with
  // shift 1 we keep every third pilot and with shift 2 every second one, plus
  // the last. Symbols four apart carry the same carriers, so both sides of
  // every pair keep the same subset.
  logic [1:0] thin_step_r;
  logic [1:0] thin_step;
  logic [1:0] thin_last_r;
  logic [1:0] thin_last;
  logic thin;

  assign thin_step = i_sp.first ? 2'd0 : thin_step_r;

  always_comb begin
    if (!i_sp.first) begin
      thin_last = thin_last_r;
    end else begin
      case (i_bank[i_sp_tag.bank].sp_shift)
        5'd1: thin_last = 2'd2;
        5'd2: thin_last = 2'd1;
        default: thin_last = 2'd0;
      endcase
    end
  end

  assign thin = !i_sp.first && !i_sp.last && thin_step != 2'd0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      thin_step_r <= '0;
      thin_last_r <= '0;
    end else if (i_sp_valid) begin
      thin_step_r <= (thin_step == thin_last) ? 2'd0 : thin_step + 1'b1;
      thin_last_r <= thin_last;
    end
  end

  // Input acceptance
  logic open_r;
  logic accept;
  logic drop_open;
  logic [COUNT_PILOT_W-1:0] ord_r;
  logic [COUNT_PILOT_W-1:0] ord;

  assign accept = i_sp_valid && !thin && i_track_en && !i_clear && i_sp_tag.kind == KIND_DATA
      && (i_sp.first || open_r) && (i_sp.first || 32'(ord_r) < DEPTH - 1);
  assign drop_open = i_sp_valid && !thin && !accept;
  assign ord = i_sp.first ? '0 : ord_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (accept) begin
      open_r <= !i_sp.last;
    end else if (drop_open || i_clear) begin
      open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      ord_r <= ord;
    end
  end

  // Stage 1: the input pilot, and whether its symbol follows the last one
  logic s1_valid_r;
  car_beat_t s1_sp_r;
  sym_tag_t s1_tag_r;
  logic [COUNT_PILOT_W-1:0] s1_ord_r;
  logic s1_consecutive_r;
  logic have_last_r;
  logic [SYM_IDX_W-1:0] last_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      s1_sp_r <= i_sp;
      s1_tag_r <= i_sp_tag;
      s1_ord_r <= ord;
      s1_consecutive_r <= have_last_r && i_sp_tag.index == last_index_r + 1'b1;
    end
  end

  // Batch position and the pairs of the symbol
  cfg_bank_t bank;
  logic s1_start;
  logic batch_active_r;
  logic batch_end_r;
  logic batch_broken_r;
  logic [BATCH_W-1:0] pos_r;
  logic [6:0] batch_f_r;
  logic [5:0] batch_m_r;
  logic signed [CUM_W-1:0] cum_r;
  logic [SLOTS-1:0] pinned_r;
  logic [SLOT_W-1:0] wptr_r;

  logic new_batch;
  logic [BATCH_W-1:0] pos;
  logic [6:0] f_now;
  logic [5:0] m_now;
  logic ring_mode;
  logic [BATCH_W-1:0] batch_len;
  logic [LANES-1:0] cand_valid;
  logic [LANES-1:0][REF_W-1:0] cand_ref;
  logic [LANES-1:0][LAG_W-1:0] cand_lag;
  logic [BATCH_W-1:0] quarter;
  logic [1:0] phase;

  assign bank = i_bank[s1_tag_r.bank];
  assign s1_start = s1_valid_r && s1_sp_r.first;
  assign new_batch = !batch_active_r || batch_end_r || batch_broken_r || !s1_consecutive_r;
  assign pos = new_batch ? '0 : pos_r + 1'b1;
  assign f_now = new_batch ? bank.trk_f : batch_f_r;
  assign m_now = new_batch ? bank.trk_m : batch_m_r;
  // The SCO batch sums need the D = 4 pair of every symbol, so the store is
  // always a ring of the last eight symbols and no reference is pinned
  assign ring_mode = 1'b1;
  assign batch_len = BATCH_W'(f_now) + {m_now, 2'b00} - 1'b1;
  assign quarter = pos >> 2;
  assign phase = pos[1:0];

  // Ring mode pairs (n, n - 4) and (n, n - 8); reference mode pairs the two
  // references i and i + 4 of the symbol's pilot phase
  always_comb begin
    if (ring_mode) begin
      cand_ref[0]   = REF_W'(pos - BATCH_W'(4));
      cand_lag[0]   = LAG_W'(1);
      cand_valid[0] = pos >= BATCH_W'(4) && pos - BATCH_W'(4) < BATCH_W'(f_now);
      cand_ref[1]   = REF_W'(pos - BATCH_W'(8));
      cand_lag[1]   = LAG_W'(2);
      cand_valid[1] = pos >= BATCH_W'(8) && pos - BATCH_W'(8) < BATCH_W'(f_now);
    end else begin
      cand_ref[0] = REF_W'(phase) + REF_W'(4);
      cand_lag[0] = LAG_W'(quarter - 1'b1);
      cand_valid[0] = quarter >= BATCH_W'(2) && 7'(phase) + 7'd4 < f_now && quarter - 1'b1 <= BATCH_W'(m_now);
      cand_ref[1] = REF_W'(phase);
      cand_lag[1] = LAG_W'(quarter);
      cand_valid[1] = quarter >= BATCH_W'(1) && 7'(phase) < f_now && quarter <= BATCH_W'(m_now);
    end
  end

  // Write slot: the next slot after the last one written that is not a
  // reference of the batch
  logic [SLOTS-1:0] avail;
  logic [SLOT_W-1:0] wslot;
  logic wslot_found;

  assign avail = new_batch ? '1 : ~pinned_r;

  always_comb begin
    wslot = wptr_r;
    wslot_found = 1'b0;
    for (int step = SLOTS - 1; step >= 0; step--) begin
      if (avail[SLOT_W'(wptr_r+SLOT_W'(step))]) begin
        wslot = SLOT_W'(wptr_r + SLOT_W'(step));
        wslot_found = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      batch_active_r <= 1'b0;
      batch_end_r <= 1'b0;
      have_last_r <= 1'b0;
      pinned_r <= '0;
      wptr_r <= '0;
      cum_r <= '0;
      pos_r <= '0;
    end else if (s1_start) begin
      batch_active_r <= 1'b1;
      batch_end_r <= pos == batch_len;
      have_last_r <= 1'b1;
      pos_r <= pos;
      cum_r <= cum_r + CUM_W'(s1_tag_r.shift);
      if (wslot_found) begin
        wptr_r <= wslot + 1'b1;
      end
      pinned_r <= new_batch ? '0 : pinned_r;
      if (wslot_found && !ring_mode && pos < BATCH_W'(f_now)) begin
        pinned_r[wslot] <= 1'b1;
      end
    end else if (drop_open && open_r) begin
      have_last_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_start) begin
      last_index_r <= s1_tag_r.index;
      batch_f_r <= f_now;
      batch_m_r <= m_now;
    end
  end

  // Symbol registers, from stage 2 on
  logic [SLOT_W-1:0] sym_wslot_r;
  logic sym_store_r;
  sym_tag_t sym_tag_r;
  logic signed [CUM_W-1:0] sym_cum_r;
  logic sym_first_r;
  logic sym_last_r;
  logic [6:0] sym_f_r;
  logic [5:0] sym_m_r;
  logic [LANES-1:0] sym_cand_valid_r;
  logic [LANES-1:0][REF_W-1:0] sym_cand_ref_r;
  logic [LANES-1:0][LAG_W-1:0] sym_cand_lag_r;
  logic sym_any_fit_r;

  always_ff @(posedge i_clk) begin
    if (s1_start) begin
      sym_wslot_r <= wslot;
      sym_store_r <= wslot_found;
      sym_tag_r <= s1_tag_r;
      sym_cum_r <= cum_r + CUM_W'(s1_tag_r.shift);
      sym_first_r <= pos == '0;
      sym_last_r <= pos == batch_len;
      sym_f_r <= f_now;
      sym_m_r <= m_now;
      sym_cand_valid_r <= cand_valid;
      sym_cand_ref_r <= cand_ref;
      sym_cand_lag_r <= cand_lag;
      sym_any_fit_r <= ring_mode || f_now <= 7'd4;
    end
  end

  // Stage 2: slot lookup against the store contents before this symbol
  logic s2_valid_r;
  car_beat_t s2_sp_r;
  logic [COUNT_PILOT_W-1:0] s2_ord_r;
  logic s2_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_sp_r  <= s1_sp_r;
      s2_ord_r <= s1_ord_r;
    end
  end

  assign s2_start = s2_valid_r && s2_sp_r.first;

  logic [SLOTS-1:0] slot_valid_r;
  logic [SLOTS-1:0][SYM_IDX_W-1:0] slot_index_r;
  logic [SLOTS-1:0][CUM_W-1:0] slot_cum_r;
  logic [SLOTS-1:0][1:0] slot_mode_r;
  logic [SLOTS-1:0][COUNT_PILOT_W-1:0] slot_count_r;
  logic [SLOTS-1:0][EXP_W-1:0] slot_exp_r;

  logic [LANES-1:0][SYM_IDX_W-1:0] target;
  logic [LANES-1:0] target_found;
  logic [LANES-1:0][SLOT_W-1:0] target_slot;
  logic [SYM_IDX_W-1:0] fit_target;
  logic fit_found;
  logic [SLOT_W-1:0] fit_slot;

  always_comb begin
    fit_target = sym_tag_r.index - SYM_IDX_W'(4);
    fit_found  = 1'b0;
    fit_slot   = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_valid_r[s] && slot_index_r[s] == fit_target && slot_mode_r[s] == sym_tag_r.mode) begin
        fit_found = 1'b1;
        fit_slot  = SLOT_W'(s);
      end
    end
    for (int l = 0; l < LANES; l++) begin
      target[l] = sym_tag_r.index - SYM_IDX_W'({sym_cand_lag_r[l], 2'b00});
      target_found[l] = 1'b0;
      target_slot[l] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_valid_r[s] && slot_index_r[s] == target[l] && slot_mode_r[s] == sym_tag_r.mode) begin
          target_found[l] = 1'b1;
          target_slot[l]  = SLOT_W'(s);
        end
      end
    end
  end

  // Lane roles: the pairs of the batch first, and the D = 4 fit rides on a
  // pair of lag 1 or takes a free lane. With F = 5 to 8 and M > 2 the fit
  // must ride on a batch pair, because a free lane would pair the first
  // symbols of a batch with the last ones of the previous batch.
  logic [LANES-1:0] lane_active;
  logic [LANES-1:0] lane_fit;
  logic [LANES-1:0] lane_sco;
  logic [LANES-1:0][SLOT_W-1:0] lane_slot;
  logic sco_missing;

  always_comb begin
    sco_missing = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      lane_sco[l]  = sym_cand_valid_r[l] && target_found[l];
      lane_fit[l]  = lane_sco[l] && sym_cand_lag_r[l] == LAG_W'(1);
      lane_slot[l] = target_slot[l];
      sco_missing  = sco_missing || (sym_cand_valid_r[l] && !target_found[l]);
    end
    if (!lane_fit[0] && !lane_fit[1] && fit_found && sym_any_fit_r) begin
      if (!lane_sco[0]) begin
        lane_fit[0]  = 1'b1;
        lane_slot[0] = fit_slot;
      end else if (!lane_sco[1]) begin
        lane_fit[1]  = 1'b1;
        lane_slot[1] = fit_slot;
      end
    end
    for (int l = 0; l < LANES; l++) begin
      lane_active[l] = lane_sco[l] || lane_fit[l];
    end
  end

  logic [LANES-1:0] lane_complete;
  logic job_complete;
  logic [LANES-1:0] lane_active_r;
  logic [LANES-1:0] lane_fit_r;
  logic [LANES-1:0] lane_sco_r;
  logic [LANES-1:0][SLOT_W-1:0] lane_slot_r;
  logic [LANES-1:0][COUNT_PILOT_W-1:0] lane_ref_count_r;
  logic [LANES-1:0][CUM_W-1:0] lane_ref_cum_r;
  logic [LANES-1:0][EXP_W-1:0] lane_ref_exp_r;
  logic signed [CUM_W-1:0] lane_shift_r[LANES];

  always_ff @(posedge i_clk) begin
    if (s2_start) begin
      lane_active_r <= lane_active;
      lane_fit_r <= lane_fit;
      lane_sco_r <= lane_sco;
      lane_slot_r <= lane_slot;
      for (int l = 0; l < LANES; l++) begin
        lane_ref_count_r[l] <= slot_count_r[lane_slot[l]];
        lane_ref_cum_r[l]   <= slot_cum_r[lane_slot[l]];
        lane_ref_exp_r[l]   <= slot_exp_r[lane_slot[l]];
      end
    end
  end

  // Store contents: a slot becomes valid once its last pilot is written. A
  // symbol that does not follow the last one empties the store, because the
  // shifts of the symbols missed in between are unknown.
  logic s4_valid_r;
  car_beat_t s4_sp_r;
  logic [COUNT_PILOT_W-1:0] s4_ord_r;
  logic signed [X_W-1:0] s4_x_r;
  logic s4_write;

  assign s4_write = s4_valid_r && sym_store_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      slot_valid_r <= '0;
    end else if (s1_start && !s1_consecutive_r) begin
      slot_valid_r <= '0;
    end else begin
      if (s2_start && sym_store_r) begin
        slot_valid_r[sym_wslot_r] <= 1'b0;
      end
      if (s4_write && s4_sp_r.last) begin
        slot_valid_r[sym_wslot_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_start && sym_store_r) begin
      slot_index_r[sym_wslot_r] <= sym_tag_r.index;
      slot_cum_r[sym_wslot_r]   <= sym_cum_r;
      slot_mode_r[sym_wslot_r]  <= sym_tag_r.mode;
      slot_exp_r[sym_wslot_r]   <= sym_tag_r.exponent;
    end
    if (s4_write && s4_sp_r.last) begin
      slot_count_r[sym_wslot_r] <= s4_ord_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || (s1_start && new_batch)) begin
      batch_broken_r <= 1'b0;
    end else if (s2_start && sco_missing) begin
      batch_broken_r <= 1'b1;
    end else if (drop_open && open_r) begin
      batch_broken_r <= 1'b1;
    end else if (o_job_valid && !job_complete) begin
      batch_broken_r <= 1'b1;
    end
  end

  // Stage 3: read the reference pilots
  logic s3_valid_r;
  car_beat_t s3_sp_r;
  logic [COUNT_PILOT_W-1:0] s3_ord_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
    end
  end

  // Net tagged shift between r and s
  always_ff @(posedge i_clk) begin
    if (s3_valid_r && s3_sp_r.first) begin
      for (int l = 0; l < LANES; l++) begin
        lane_shift_r[l] <= sym_cum_r - lane_ref_cum_r[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_sp_r  <= s2_sp_r;
      s3_ord_r <= s2_ord_r;
    end
    if (s3_valid_r) begin
      s4_sp_r  <= s3_sp_r;
      s4_ord_r <= s3_ord_r;
      s4_x_r   <= $signed({1'b0, s3_sp_r.carrier}) - $signed({1'b0, centre(sym_tag_r.mode)});
    end
  end

  // Slot RAMs: the pilot of s is written one clock after the pilot of the
  // same position was read, so a slot can be read and overwritten in one pass
  logic [SLOTS-1:0][2*MANT_W-1:0] ram_rdata;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic read;

    assign read = s3_valid_r && i_rst_n && ((lane_active_r[0] && lane_slot_r[0] == SLOT_W'(s))
        || (lane_active_r[1] && lane_slot_r[1] == SLOT_W'(s)));

    erd_ram_1r1w #(
        .WIDTH(2 * MANT_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (s4_write && sym_wslot_r == SLOT_W'(s)),
        .i_waddr(AW'(s4_ord_r)),
        .i_wdata(s4_sp_r.value),
        .i_re   (read),
        .i_raddr(AW'(s3_ord_r)),
        .o_rdata(ram_rdata[s])
    );
  end

  // Pairs
  logic [LANES-1:0] lane_done;
  logic [LANES-1:0] lane_busy;
  logic signed [SP_W-1:0] lane_sum_p[LANES];
  logic signed [SXP_W-1:0] lane_sum_xp[LANES];
  logic [LANES-1:0] prod_valid;
  logic [LANES-1:0] prod_last;
  logic signed [PN_W-1:0] prod_re[LANES];
  logic signed [PN_W-1:0] prod_im[LANES];
  logic signed [X_W-1:0] prod_x[LANES];
  logic [COUNT_PILOT_W-1:0] prod_ord[LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_pair
    erd_trk_pair #(
        .NMAX(NMAX)
    ) u_pair (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_clear     (i_clear),
        .i_valid     (s4_valid_r && lane_active_r[l]),
        .i_first     (s4_sp_r.first),
        .i_last      (s4_sp_r.last),
        .i_x         (s4_x_r),
        .i_ord       (s4_ord_r),
        .i_mode      (sym_tag_r.mode),
        .i_shift     (lane_shift_r[l]),
        .i_new       (s4_sp_r.value),
        .i_ref       (ram_rdata[lane_slot_r[l]]),
        .o_prod_valid(prod_valid[l]),
        .o_prod_last (prod_last[l]),
        .o_prod_re   (prod_re[l]),
        .o_prod_im   (prod_im[l]),
        .o_prod_x    (prod_x[l]),
        .o_prod_ord  (prod_ord[l]),
        .o_done      (lane_done[l]),
        .o_sum_p     (lane_sum_p[l]),
        .o_sum_xp    (lane_sum_xp[l]),
        .o_busy      (lane_busy[l])
    );
  end

  // Products of the lane that carries the D = 4 fit
  logic prod_lane;

  assign prod_lane = !lane_fit_r[0];
  assign o_prod_valid = prod_valid[prod_lane] && lane_fit_r[prod_lane] && lane_active_r[prod_lane];
  assign o_prod_last = prod_last[prod_lane];
  assign o_prod_re = prod_re[prod_lane];
  assign o_prod_im = prod_im[prod_lane];
  assign o_prod_x = prod_x[prod_lane];
  assign o_prod_ord = prod_ord[prod_lane];
  assign o_prod_shift = lane_shift_r[prod_lane];
  assign o_prod_exp = EXP_W'(sym_tag_r.exponent) + EXP_W'(lane_ref_exp_r[prod_lane]);
  assign o_prod_tag = sym_tag_r;

  // Sums over the pilots of the symbol
  logic s5_valid_r;
  logic s5_first_r;
  logic s5_last_r;
  logic signed [X_W-1:0] s5_x_r;
  logic [2*X_W-1:0] s5_xx_r;
  logic sums_end_r;
  logic [COUNT_PILOT_W-1:0] sum_count_r;
  logic signed [S1_W-1:0] sum_x_r;
  logic [S2_W-1:0] sum_xx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      s5_valid_r <= 1'b0;
      sums_end_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
      sums_end_r <= s5_valid_r && s5_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_first_r <= s4_sp_r.first;
      s5_last_r <= s4_sp_r.last;
      s5_x_r <= s4_x_r;
      s5_xx_r <= (2 * X_W)'(s4_x_r * s4_x_r);
    end
    if (s5_valid_r) begin
      sum_count_r <= s5_first_r ? COUNT_PILOT_W'(1) : sum_count_r + 1'b1;
      sum_x_r <= s5_first_r ? S1_W'(s5_x_r) : sum_x_r + S1_W'(s5_x_r);
      sum_xx_r <= s5_first_r ? S2_W'(s5_xx_r) : sum_xx_r + S2_W'(s5_xx_r);
    end
  end

  // The job leaves when the pairs are done, or at once without a pair
  logic job_ready;

  assign job_ready = (sums_end_r && lane_active_r == '0) || lane_done != '0;

  // Job of the symbol

  always_comb begin
    job_complete = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      lane_complete[l] = lane_active_r[l] && lane_ref_count_r[l] == sum_count_r;
      if (lane_sco_r[l] && !lane_complete[l]) begin
        job_complete = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_job_valid <= 1'b0;
    end else begin
      o_job_valid <= job_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_ready) begin
      o_job.tag <= sym_tag_r;
      o_job.count <= sum_count_r;
      o_job.sum_x <= sum_x_r;
      o_job.sum_xx <= sum_xx_r;
      o_job.batch_first <= sym_first_r;
      o_job.batch_last <= sym_last_r;
      o_job.batch_f <= sym_f_r;
      o_job.batch_m <= sym_m_r;
      for (int l = 0; l < LANES; l++) begin
        o_job.lanes[l].active <= lane_complete[l];
        o_job.lanes[l].fit <= lane_fit_r[l];
        o_job.lanes[l].sco <= lane_sco_r[l];
        o_job.lanes[l].ref_index <= sym_cand_ref_r[l];
        o_job.lanes[l].lag <= sym_cand_lag_r[l];
        o_job.lanes[l].sum_p <= lane_sum_p[l];
        o_job.lanes[l].sum_xp <= lane_sum_xp[l];
      end
    end
  end

  // Only the fields of the pilot and the bank that the store uses
  logic unused_bits;
  assign unused_bits = ^{bank, s4_sp_r.carrier, s4_sp_r.exponent};

  assign o_busy = open_r || s1_valid_r || s2_valid_r || s3_valid_r || s4_valid_r || s5_valid_r || sums_end_r
      || lane_busy != '0 || o_job_valid;

`ifndef SYNTHESIS
  a_fit_in_batch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_start && !sym_any_fit_r |->
      (lane_fit & ~lane_sco) == '0)
  else $error("erd_trk_pilot: D = 4 fit outside the batch pairs");

  a_pilots_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r && !s1_sp_r.first |->
      s1_sp_r.carrier > s2_sp_r.carrier)
  else $error("erd_trk_pilot: pilots not in ascending carrier order");

  a_store_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sp_valid && !thin && open_r && i_track_en
      && !i_clear && !i_sp.first |-> 32'(ord_r) < DEPTH - 1)
  else $error("erd_trk_pilot: more pilots than the store holds");

  a_one_symbol_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && i_sp.first |-> !o_busy)
  else $error("erd_trk_pilot: a symbol started while the previous one is in the pipeline");

  a_lanes_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r && lane_active_r[0] && lane_active_r[1] |->
      lane_slot_r[0] != lane_slot_r[1])
  else $error("erd_trk_pilot: both lanes read one slot");

  a_config :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_start && new_batch |->
      f_now >= 7'd1 && f_now <= 7'd64 && m_now >= 6'd2 && (f_now <= 7'd8 || m_now == 6'd2))
  else $error("erd_trk_pilot: F %0d, M %0d not allowed", f_now, m_now);
`endif

endmodule
