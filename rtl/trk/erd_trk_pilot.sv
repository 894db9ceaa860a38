// Reference store and per-pilot phase sums of the tracking loops. Scattered
// pilots of each data symbol are written to one of eight slot RAMs, and up to
// two pairs (s, r) per symbol read the same pilot of r from its slot, so the
// angle of Y(s,k) Y*(r,k) comes out of a CORDIC per lane at the pilot rate.
// The angles are unwrapped along k, the ramp of the net tagged shift is
// removed, and the sums of the fit leave as one job per symbol.
module erd_trk_pilot
  import erd_pkg::*;
  import erd_trk_pkg::*;
#(
    parameter int unsigned NMAX = 8192
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  cfg_bank_t   [      1:0] i_bank,
    input  logic                    i_clear,
    input  logic                    i_track_en,
    input  logic                    i_sp_valid,
    input  car_beat_t               i_sp,
    input  sym_tag_t                i_sp_tag,
    output logic                    o_busy,
    output logic                    o_job_valid,
    output trk_job_t                o_job
);

  localparam int unsigned DEPTH = 576 * NMAX / 8192;
  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned CORDIC_STAGES = 16;
  localparam int unsigned CORDIC_LAT = CORDIC_STAGES + 1;
  localparam int unsigned PROD_W = 2 * MANT_W;
  localparam int unsigned VEC_W = PROD_W + 1;
  localparam int unsigned RAMP_W = X_W + CUM_W;

  function automatic logic [BIN_W-1:0] centre(mode_e mode);
    case (mode)
      MODE_2K: return BIN_W'(852);
      MODE_4K: return BIN_W'(1704);
      default: return BIN_W'(3408);
    endcase
  endfunction

  // Input acceptance
  logic open_r;
  logic accept;
  logic drop_open;
  logic [COUNT_PILOT_W-1:0] ord_r;
  logic [COUNT_PILOT_W-1:0] ord;

  assign accept = i_sp_valid && i_track_en && !i_clear && i_sp_tag.kind == KIND_DATA && (i_sp.first || open_r)
      && (i_sp.first || 32'(ord_r) < DEPTH - 1);
  assign drop_open = i_sp_valid && !accept;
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


  // Stage 1: the input pilot
  logic s1_valid_r;
  car_beat_t s1_sp_r;
  sym_tag_t s1_tag_r;
  logic [COUNT_PILOT_W-1:0] s1_ord_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      s1_sp_r  <= i_sp;
      s1_tag_r <= i_sp_tag;
      s1_ord_r <= ord;
    end
  end

  // Batch position and the pairs of the symbol
  cfg_bank_t bank;
  logic s1_start;
  logic batch_active_r;
  logic batch_end_r;
  logic batch_broken_r;
  logic have_last_r;
  logic [SYM_IDX_W-1:0] last_index_r;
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
  assign new_batch = !batch_active_r || batch_end_r || batch_broken_r || !have_last_r
      || s1_tag_r.index != last_index_r + 1'b1;
  assign pos = new_batch ? '0 : pos_r + 1'b1;
  assign f_now = new_batch ? bank.trk_f : batch_f_r;
  assign m_now = new_batch ? bank.trk_m : batch_m_r;
  assign ring_mode = m_now == 6'd2;
  assign batch_len = BATCH_W'(f_now) + {m_now, 2'b00} - 1'b1;
  assign quarter = pos >> 2;
  assign phase = pos[1:0];

  // Ring mode pairs (n, n - 4) and (n, n - 8); reference mode pairs the two
  // references i and i + 4 of the symbol's pilot phase
  always_comb begin
    if (ring_mode) begin
      cand_ref[0] = REF_W'(pos - BATCH_W'(4));
      cand_lag[0] = LAG_W'(1);
      cand_valid[0] = pos >= BATCH_W'(4) && pos - BATCH_W'(4) < BATCH_W'(f_now);
      cand_ref[1] = REF_W'(pos - BATCH_W'(8));
      cand_lag[1] = LAG_W'(2);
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

  logic [LANES-1:0][SYM_IDX_W-1:0] target;
  logic [LANES-1:0] target_found;
  logic [LANES-1:0][SLOT_W-1:0] target_slot;
  logic [SYM_IDX_W-1:0] fit_target;
  logic fit_found;
  logic [SLOT_W-1:0] fit_slot;

  always_comb begin
    fit_target = sym_tag_r.index - SYM_IDX_W'(4);
    fit_found = 1'b0;
    fit_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_valid_r[s] && slot_index_r[s] == fit_target && slot_mode_r[s] == sym_tag_r.mode) begin
        fit_found = 1'b1;
        fit_slot = SLOT_W'(s);
      end
    end
    for (int l = 0; l < LANES; l++) begin
      target[l] = sym_tag_r.index - SYM_IDX_W'({sym_cand_lag_r[l], 2'b00});
      target_found[l] = 1'b0;
      target_slot[l] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_valid_r[s] && slot_index_r[s] == target[l] && slot_mode_r[s] == sym_tag_r.mode) begin
          target_found[l] = 1'b1;
          target_slot[l] = SLOT_W'(s);
        end
      end
    end
  end

  // Lane roles: the pairs of the batch first, and the D = 4 fit rides on a
  // pair of lag 1 or takes a free lane
  logic [LANES-1:0] lane_active;
  logic [LANES-1:0] lane_fit;
  logic [LANES-1:0] lane_sco;
  logic [LANES-1:0][SLOT_W-1:0] lane_slot;
  logic sco_missing;

  always_comb begin
    sco_missing = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      lane_sco[l] = sym_cand_valid_r[l] && target_found[l];
      lane_fit[l] = lane_sco[l] && sym_cand_lag_r[l] == LAG_W'(1);
      lane_slot[l] = target_slot[l];
      sco_missing = sco_missing || (sym_cand_valid_r[l] && !target_found[l]);
    end
    if (!lane_fit[0] && !lane_fit[1] && fit_found) begin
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
  logic signed [CUM_W-1:0] lane_shift_r[LANES];

  always_ff @(posedge i_clk) begin
    if (s2_start) begin
      lane_active_r <= lane_active;
      lane_fit_r <= lane_fit;
      lane_sco_r <= lane_sco;
      lane_slot_r <= lane_slot;
      for (int l = 0; l < LANES; l++) begin
        lane_ref_count_r[l] <= slot_count_r[lane_slot[l]];
        lane_shift_r[l] <= sym_cum_r - slot_cum_r[lane_slot[l]];
      end
    end
  end

  // Store contents: a slot becomes valid once its last pilot is written
  logic s4_valid_r;
  car_beat_t s4_sp_r;
  logic [COUNT_PILOT_W-1:0] s4_ord_r;
  logic s4_write;

  assign s4_write = s4_valid_r && sym_store_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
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

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_sp_r  <= s2_sp_r;
      s3_ord_r <= s2_ord_r;
    end
    if (s3_valid_r) begin
      s4_sp_r  <= s3_sp_r;
      s4_ord_r <= s3_ord_r;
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

  // Stage 5: the four products of Y(s) Y*(r) per lane
  logic s5_valid_r;
  car_beat_t s5_sp_r;
  logic signed [PROD_W-1:0] prod_rr_r[LANES];
  logic signed [PROD_W-1:0] prod_ii_r[LANES];
  logic signed [PROD_W-1:0] prod_ir_r[LANES];
  logic signed [PROD_W-1:0] prod_ri_r[LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_sp_r <= s4_sp_r;
      for (int l = 0; l < LANES; l++) begin
        cplx_t stored;
        stored = ram_rdata[lane_slot_r[l]];
        prod_rr_r[l] <= s4_sp_r.value.re * stored.re;
        prod_ii_r[l] <= s4_sp_r.value.im * stored.im;
        prod_ir_r[l] <= s4_sp_r.value.im * stored.re;
        prod_ri_r[l] <= s4_sp_r.value.re * stored.im;
      end
    end
  end

  // Stage 6: CORDIC input, x = k - kc alongside
  logic s6_valid_r;
  logic s6_first_r;
  logic s6_last_r;
  logic signed [X_W-1:0] s6_x_r;
  logic signed [VEC_W-1:0] vec_re_r[LANES];
  logic signed [VEC_W-1:0] vec_im_r[LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      s6_valid_r <= 1'b0;
    end else begin
      s6_valid_r <= s5_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s5_valid_r) begin
      s6_first_r <= s5_sp_r.first;
      s6_last_r  <= s5_sp_r.last;
      s6_x_r     <= $signed({1'b0, s5_sp_r.carrier}) - $signed({1'b0, centre(sym_tag_r.mode)});
      for (int l = 0; l < LANES; l++) begin
        vec_re_r[l] <= VEC_W'(prod_rr_r[l]) + VEC_W'(prod_ii_r[l]);
        vec_im_r[l] <= VEC_W'(prod_ir_r[l]) - VEC_W'(prod_ri_r[l]);
      end
    end
  end

  // Angle per lane, side data delayed to match
  logic [LANES-1:0] cordic_valid;
  logic signed [ANGLE_W-1:0] cordic_angle[LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_lane_cordic
    /* verilator lint_off UNUSEDSIGNAL */
    logic [VEC_W+1:0] magnitude;
    /* verilator lint_on UNUSEDSIGNAL */

    erd_cordic_vec #(
        .IN_W   (VEC_W),
        .ANGLE_W(ANGLE_W),
        .STAGES (CORDIC_STAGES)
    ) u_cordic (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(s6_valid_r),
        .i_re   (vec_re_r[l]),
        .i_im   (vec_im_r[l]),
        .o_valid(cordic_valid[l]),
        .o_angle(cordic_angle[l]),
        .o_mag  (magnitude)
    );
  end

  logic [CORDIC_LAT-1:0] side_valid_r;
  logic [CORDIC_LAT-1:0] side_first_r;
  logic [CORDIC_LAT-1:0] side_last_r;
  logic [CORDIC_LAT-1:0][X_W-1:0] side_x_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      side_valid_r <= '0;
    end else begin
      side_valid_r <= {side_valid_r[CORDIC_LAT-2:0], s6_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    side_first_r <= {side_first_r[CORDIC_LAT-2:0], s6_first_r};
    side_last_r  <= {side_last_r[CORDIC_LAT-2:0], s6_last_r};
    side_x_r     <= {side_x_r[CORDIC_LAT-2:0], s6_x_r};
  end

  // Unwrap: each step between neighbouring pilots is taken into +/- pi
  logic u1_valid_r;
  logic u1_first_r;
  logic u1_last_r;
  logic signed [X_W-1:0] u1_x_r;
  logic signed [ANGLE_W-1:0] angle_prev_r[LANES];
  logic signed [P_W-1:0] unwrapped_r[LANES];
  logic signed [RAMP_W-1:0] ramp_r[LANES];
  logic side_out_valid;
  logic side_out_first;

  assign side_out_valid = side_valid_r[CORDIC_LAT-1];
  assign side_out_first = side_first_r[CORDIC_LAT-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      u1_valid_r <= 1'b0;
    end else begin
      u1_valid_r <= side_out_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (side_out_valid) begin
      u1_first_r <= side_out_first;
      u1_last_r  <= side_last_r[CORDIC_LAT-1];
      u1_x_r     <= side_x_r[CORDIC_LAT-1];
      for (int l = 0; l < LANES; l++) begin
        logic signed [ANGLE_W-1:0] step;
        step = cordic_angle[l] - angle_prev_r[l];
        angle_prev_r[l] <= cordic_angle[l];
        if (side_out_first) begin
          unwrapped_r[l] <= P_W'(cordic_angle[l]);
        end else begin
          unwrapped_r[l] <= unwrapped_r[l] + P_W'(step);
        end
        ramp_r[l] <= $signed(side_x_r[CORDIC_LAT-1]) * lane_shift_r[l];
      end
    end
  end

  // Remove the ramp 2 pi (k - kc) shift / N, full turn = 2**16
  logic u2_valid_r;
  logic u2_first_r;
  logic u2_last_r;
  logic signed [X_W-1:0] u2_x_r;
  logic signed [P_W-1:0] phase_r[LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      u2_valid_r <= 1'b0;
    end else begin
      u2_valid_r <= u1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (u1_valid_r) begin
      u2_first_r <= u1_first_r;
      u2_last_r  <= u1_last_r;
      u2_x_r     <= u1_x_r;
      for (int l = 0; l < LANES; l++) begin
        phase_r[l] <= unwrapped_r[l] - (P_W'(ramp_r[l]) <<< (5 - int'(sym_tag_r.mode)));
      end
    end
  end

  // Products x p in two halves, and x squared
  logic u3_valid_r;
  logic u3_first_r;
  logic u3_last_r;
  logic signed [X_W-1:0] u3_x_r;
  logic [2*X_W-1:0] u3_xx_r;
  logic signed [P_W-1:0] u3_phase_r[LANES];
  logic signed [X_W+16:0] xp_low_r[LANES];
  logic signed [X_W+15:0] xp_high_r[LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      u3_valid_r <= 1'b0;
    end else begin
      u3_valid_r <= u2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (u2_valid_r) begin
      u3_first_r <= u2_first_r;
      u3_last_r  <= u2_last_r;
      u3_x_r     <= u2_x_r;
      u3_xx_r    <= (2 * X_W)'(u2_x_r * u2_x_r);
      u3_phase_r <= phase_r;
      for (int l = 0; l < LANES; l++) begin
        xp_low_r[l]  <= u2_x_r * $signed({1'b0, phase_r[l][15:0]});
        xp_high_r[l] <= u2_x_r * $signed(phase_r[l][P_W-1:16]);
      end
    end
  end

  // Sums of the symbol
  logic u4_valid_r;
  logic u4_last_r;
  logic [COUNT_PILOT_W-1:0] sum_count_r;
  logic signed [S1_W-1:0] sum_x_r;
  logic [S2_W-1:0] sum_xx_r;
  logic signed [SP_W-1:0] sum_p_r[LANES];
  logic signed [SXP_W-17:0] sum_xp_low_r[LANES];
  logic signed [SXP_W-17:0] sum_xp_high_r[LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      u4_valid_r <= 1'b0;
    end else begin
      u4_valid_r <= u3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (u3_valid_r) begin
      u4_last_r <= u3_last_r;
      if (u3_first_r) begin
        sum_count_r <= COUNT_PILOT_W'(1);
        sum_x_r <= S1_W'(u3_x_r);
        sum_xx_r <= S2_W'(u3_xx_r);
        for (int l = 0; l < LANES; l++) begin
          sum_p_r[l] <= SP_W'(u3_phase_r[l]);
          sum_xp_low_r[l] <= (SXP_W - 16)'(xp_low_r[l]);
          sum_xp_high_r[l] <= (SXP_W - 16)'(xp_high_r[l]);
        end
      end else begin
        sum_count_r <= sum_count_r + 1'b1;
        sum_x_r <= sum_x_r + S1_W'(u3_x_r);
        sum_xx_r <= sum_xx_r + S2_W'(u3_xx_r);
        for (int l = 0; l < LANES; l++) begin
          sum_p_r[l] <= sum_p_r[l] + SP_W'(u3_phase_r[l]);
          sum_xp_low_r[l] <= sum_xp_low_r[l] + (SXP_W - 16)'(xp_low_r[l]);
          sum_xp_high_r[l] <= sum_xp_high_r[l] + (SXP_W - 16)'(xp_high_r[l]);
        end
      end
    end
  end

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
      o_job_valid <= u4_valid_r && u4_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (u4_valid_r && u4_last_r) begin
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
        o_job.lanes[l].sum_p <= sum_p_r[l];
        o_job.lanes[l].sum_xp <= (SXP_W'(sum_xp_high_r[l]) <<< 16) + SXP_W'(sum_xp_low_r[l]);
      end
    end
  end

  // Only the fields of the pilot and the bank that the store uses
  logic unused_bits;
  assign unused_bits = ^{bank, s5_sp_r, cordic_valid};

  assign o_busy = open_r || s1_valid_r || s2_valid_r || s3_valid_r || s4_valid_r || s5_valid_r || s6_valid_r
      || side_valid_r != '0 || u1_valid_r || u2_valid_r || u3_valid_r || u4_valid_r || o_job_valid;

`ifndef SYNTHESIS
  a_pilots_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r && !s1_sp_r.first |->
      s1_sp_r.carrier > s2_sp_r.carrier)
  else $error("erd_trk_pilot: pilots not in ascending carrier order");

  a_store_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> 32'(ord) < DEPTH)
  else $error("erd_trk_pilot: more pilots than the store holds");

  for (genvar l = 0; l < LANES; l++) begin : g_shift_range
    a_shift_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) u1_valid_r && lane_active_r[l] |->
        lane_shift_r[l] >= -CUM_W'(1024) && lane_shift_r[l] <= CUM_W'(1024))
    else $error("erd_trk_pilot: net shift of lane %0d out of range", l);
  end

  // The unwrapped phase stays within 256 turns
  for (genvar l = 0; l < LANES; l++) begin : g_phase_range
    a_phase_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) u3_valid_r && lane_active_r[l] |->
        u3_phase_r[l] >= -(P_W'(1) <<< 24) && u3_phase_r[l] <= (P_W'(1) <<< 24))
    else $error("erd_trk_pilot: unwrapped phase of lane %0d out of range", l);
  end

  a_one_symbol_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept && i_sp.first |-> !s1_valid_r && !s2_valid_r
      && !s3_valid_r && !s4_valid_r && !s5_valid_r && !s6_valid_r && side_valid_r == '0 && !u1_valid_r && !u2_valid_r
      && !u3_valid_r && !u4_valid_r)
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
