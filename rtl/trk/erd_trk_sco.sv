// Sampling-clock offset of a batch. The product of every scattered pilot of
// s with the same pilot of s - 4, with the shift ramp turned out, is summed
// per pilot position over the batch. At the batch end three passes over the
// sums give a coarse slope from the lag-G products, an intercept, and the
// least-squares refinement of the wrapped residual phases. A full batch whose
// estimate lies more than 32 ppm from the median of its own fits is rejected.
module erd_trk_sco
  import erd_pkg::*;
  import erd_trk_pkg::*;
#(
    parameter int unsigned NMAX = 8192
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_clear,
    // Products of the D = 4 pair of each pilot
    input  logic                            i_prod_valid,
    input  logic                            i_prod_last,
    input  logic signed [         PN_W-1:0] i_prod_re,
    input  logic signed [         PN_W-1:0] i_prod_im,
    input  logic signed [          X_W-1:0] i_prod_x,
    input  logic        [COUNT_PILOT_W-1:0] i_prod_ord,
    input  logic signed [        CUM_W-1:0] i_prod_shift,
    input  logic signed [        EXP_W-1:0] i_prod_exp,
    input  sym_tag_t                        i_prod_tag,
    // Every data symbol, once its fit is done
    input  logic                            i_sym_valid,
    input  sym_tag_t                        i_sym_tag,
    input  logic                            i_sym_fit,
    input  logic signed [      ALPHA_W-1:0] i_sym_alpha,
    input  logic                            i_sym_marked,
    input  logic        [              6:0] i_sym_f,
    input  logic        [              5:0] i_sym_m,
    input  logic                            i_pull,
    // Batch result
    output logic                            o_sco_valid,
    output logic                            o_sco_reject,
    output logic signed [      RATIO_W-1:0] o_sco_est,
    output logic        [    SYM_IDX_W-1:0] o_sco_index,
    output logic                            o_busy
);

  localparam int unsigned POSITIONS = 4 * (576 * NMAX / 8192);
  localparam int unsigned PAW = $clog2(POSITIONS);
  localparam int unsigned NS_W = 18;
  localparam int unsigned ROT_W = NS_W + 2;
  localparam int unsigned ROT_LAT = 18;
  localparam int unsigned VEC_W = 34;
  localparam int unsigned VEC_LAT = 17;
  localparam int unsigned C_W = 52;
  localparam int unsigned R_W = 36;
  localparam int unsigned SX_W = 28;
  localparam int unsigned SXX_W = 42;
  localparam int unsigned SR_W = 32;
  localparam int unsigned SXR_W = 48;
  localparam int unsigned LIMBS = 5;
  localparam int unsigned OP_W = 16 * LIMBS;
  localparam int unsigned RES_W = 2 * OP_W;
  localparam int unsigned NORM_W = 64;
  localparam int unsigned NORM_SHIFT_W = 7;
  localparam int unsigned PULL_LEN = 8;
  // 400 ppm, 32 ppm and 4 ppm in Q2.30
  localparam logic signed [RATIO_W-1:0] EST_LIMIT = 32'sd429497;
  localparam logic signed [RATIO_W+1:0] REJECT_LIMIT = 34'sd34360;
  localparam logic signed [15:0] HALF_BIN = 16'sd4295;

  // round(2**24 / dx) for the carrier distances of the coarse lag
  function automatic logic [19:0] lag_recip(logic signed [X_W:0] dx);
    case (dx)
      15'sd48:  return 20'd349525;
      15'sd64:  return 20'd262144;
      15'sd96:  return 20'd174763;
      15'sd128: return 20'd131072;
      15'sd192: return 20'd87381;
      15'sd256: return 20'd65536;
      default:  return 20'd0;
    endcase
  endfunction

  function automatic logic [SYM_IDX_W-1:0] lag_positions(mode_e mode);
    case (mode)
      MODE_2K: return SYM_IDX_W'(16);
      MODE_4K: return SYM_IDX_W'(32);
      default: return SYM_IDX_W'(64);
    endcase
  endfunction

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_MEDIAN,
    ST_P1,
    ST_P1_END,
    ST_CNORM,
    ST_CVEC,
    ST_B0,
    ST_P2,
    ST_P2_END,
    ST_RNORM,
    ST_RVEC,
    ST_P3,
    ST_P3_END,
    ST_DEN,
    ST_NORM,
    ST_RECIP,
    ST_NUM,
    ST_MUL,
    ST_SHIFT,
    ST_EST,
    ST_DECIDE
  } state_e;

  state_e state_r;
  logic launched_r;

  // Batch of the symbols as they finish
  logic batch_open_r;
  logic have_last_r;
  logic [SYM_IDX_W-1:0] last_index_r;
  logic [SYM_IDX_W-1:0] start_r;
  logic [SYM_IDX_W-1:0] end_index_r;
  logic [BATCH_W-1:0] len_r;
  logic pull_r;
  logic bad_r;
  mode_e mode_r;
  guard_e guard_r;

  logic [SYM_IDX_W-1:0] sym_pos;
  logic sym_new;
  logic sym_open;
  logic sym_in;
  logic sym_end;

  assign sym_new  = !have_last_r || i_sym_tag.index != last_index_r + 1'b1;
  assign sym_pos  = sym_new ? '0 : i_sym_tag.index - start_r;
  // A batch opens at a break of the sequence, and otherwise at the first
  // symbol at or after the start the last batch left
  assign sym_open = state_r == ST_IDLE && (sym_new || (!batch_open_r && !sym_pos[SYM_IDX_W-1]));
  assign sym_in   = sym_open || (batch_open_r && sym_pos < SYM_IDX_W'(len_r));

  logic [BATCH_W-1:0] open_len;
  logic [SYM_IDX_W-1:0] cur_pos;
  logic sym_bad;

  assign open_len = i_pull ? BATCH_W'(PULL_LEN) : BATCH_W'(i_sym_f) + {i_sym_m, 2'b00};
  assign cur_pos = sym_open ? '0 : sym_pos;
  assign sym_bad = i_sym_marked || (cur_pos >= SYM_IDX_W'(4) && !i_sym_fit);
  assign sym_end = i_sym_valid && sym_in && cur_pos + 1'b1 == SYM_IDX_W'(sym_open ? open_len : len_r);

  // Pass results
  logic accept;
  logic finish;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      batch_open_r <= 1'b0;
      have_last_r <= 1'b0;
      bad_r <= 1'b0;
      o_sco_reject <= 1'b0;
    end else begin
      o_sco_reject <= 1'b0;
      if (i_sym_valid) begin
        have_last_r  <= 1'b1;
        last_index_r <= i_sym_tag.index;
        if (sym_open) begin
          batch_open_r <= 1'b1;
          start_r <= i_sym_tag.index;
          len_r <= open_len;
          pull_r <= i_pull;
          mode_r <= i_sym_tag.mode;
          guard_r <= i_sym_tag.guard;
          bad_r <= sym_bad;
        end else if (sym_in) begin
          bad_r <= bad_r || sym_bad;
        end
        if (sym_end) begin
          end_index_r  <= i_sym_tag.index;
          batch_open_r <= 1'b0;
          // A marked or incomplete batch goes at once
          if (bad_r || sym_bad) begin
            o_sco_reject <= 1'b1;
            start_r <= i_sym_tag.index + 1'b1;
          end
        end
      end
      if (finish) begin
        o_sco_reject <= !accept;
        start_r <= end_index_r + (accept ? SYM_IDX_W'(2) : SYM_IDX_W'(1));
      end
    end
  end

  logic pass_go;

  logic batch_restart;

  assign pass_go = sym_end && !(bad_r || sym_bad);
  assign batch_restart = i_sym_valid && sym_open;

  // Per-position sums
  logic [PAW-1:0] addr_r;
  logic phase_r;
  logic [PAW-1:0] lag;
  logic pass_read;
  logic pass_state;
  logic [PAW-1:0] pass_addr;
  logic sum_rot_valid;
  logic signed [NS_W-1:0] sum_rot_re;
  logic signed [NS_W-1:0] sum_rot_im;
  logic [15:0] sum_rot_angle;
  logic rot_out_valid;
  logic signed [ROT_W-1:0] rot_out_re;
  logic signed [ROT_W-1:0] rot_out_im;
  logic signed [X_W-1:0] read_x;
  logic signed [NS_W-1:0] read_re;
  logic signed [NS_W-1:0] read_im;
  logic [3:0][COUNT_PILOT_W-1:0] count;
  logic sum_busy;

  assign pass_state = state_r == ST_P1 || state_r == ST_P2 || state_r == ST_P3;
  assign pass_addr  = (state_r == ST_P1 && phase_r) ? addr_r - lag : addr_r;

  erd_trk_sco_sum #(
      .NMAX   (NMAX),
      .NS_W   (NS_W),
      .ROT_W  (ROT_W),
      .ROT_LAT(ROT_LAT)
  ) u_sum (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_clear),
      .i_restart   (batch_restart),
      .i_open      (batch_open_r),
      .i_idle      (state_r == ST_IDLE),
      .i_start     (start_r),
      .i_len       (len_r),
      .i_prod_valid(i_prod_valid),
      .i_prod_last (i_prod_last),
      .i_prod_re   (i_prod_re),
      .i_prod_im   (i_prod_im),
      .i_prod_x    (i_prod_x),
      .i_prod_ord  (i_prod_ord),
      .i_prod_shift(i_prod_shift),
      .i_prod_exp  (i_prod_exp),
      .i_prod_tag  (i_prod_tag),
      .o_rot_valid (sum_rot_valid),
      .o_rot_re    (sum_rot_re),
      .o_rot_im    (sum_rot_im),
      .o_rot_angle (sum_rot_angle),
      .i_rot_valid (rot_out_valid),
      .i_rot_re    (rot_out_re),
      .i_rot_im    (rot_out_im),
      .i_scan      (state_r == ST_MEDIAN),
      .i_pass      (pass_state),
      .i_pass_read (pass_read),
      .i_pass_addr (pass_addr),
      .o_word_x    (read_x),
      .o_word_re   (read_re),
      .o_word_im   (read_im),
      .o_count     (count),
      .o_busy      (sum_busy)
  );

  // Rotation, shared by the products and pass 2
  logic rot_valid;
  logic signed [NS_W-1:0] rot_re;
  logic signed [NS_W-1:0] rot_im;
  logic [15:0] rot_angle;

  logic p2_rot_valid_r;
  logic signed [NS_W-1:0] p2_re_r;
  logic signed [NS_W-1:0] p2_im_r;
  logic [15:0] p2_angle_r;

  assign rot_valid = sum_rot_valid || p2_rot_valid_r;
  assign rot_re = sum_rot_valid ? sum_rot_re : p2_re_r;
  assign rot_im = sum_rot_valid ? sum_rot_im : p2_im_r;
  assign rot_angle = sum_rot_valid ? sum_rot_angle : p2_angle_r;

  erd_cordic_rot #(
      .IN_W      (NS_W),
      .OUT_W     (ROT_W),
      .ANGLE_W   (16),
      .ITERATIONS(16),
      .PER_STAGE (1)
  ) u_rot (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rot_valid),
      .i_re   (rot_re),
      .i_im   (rot_im),
      .i_angle(rot_angle),
      .o_valid(rot_out_valid),
      .o_re   (rot_out_re),
      .o_im   (rot_out_im)
  );

  // Positions of the passes
  logic addr_valid;
  logic addr_last;
  logic has_lag;

  assign lag = PAW'(lag_positions(mode_r));
  assign addr_valid = COUNT_PILOT_W'(addr_r[PAW-1:2]) < count[addr_r[1:0]];
  assign addr_last = addr_r == PAW'(POSITIONS - 1);
  assign has_lag = addr_r >= lag;

  assign pass_read = pass_state && addr_valid;

  // Fit histogram of the batch
  logic hist_take;
  logic pull_next;
  logic scan_last;
  logic [5:0] median_bin;

  assign pull_next = sym_open ? i_pull : pull_r;
  assign hist_take = i_sym_valid && sym_in && !pull_next && cur_pos >= SYM_IDX_W'(4) && i_sym_fit;

  erd_trk_sco_hist u_hist (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_restart  (batch_restart),
      .i_take     (hist_take),
      .i_alpha    (i_sym_alpha),
      .i_mode     (i_sym_tag.mode),
      .i_scale    (guard_scale(i_sym_tag.guard)),
      .i_idle     (state_r == ST_IDLE),
      .i_scan     (state_r == ST_MEDIAN),
      .o_scan_last(scan_last),
      .o_median   (median_bin)
  );

  // Pass 1: lag products, and the sums of x over the positions
  logic p1_cur_r;
  logic p1_pair_r;
  logic pv_valid_r;
  logic signed [NS_W-1:0] prev_re_r;
  logic signed [NS_W-1:0] prev_im_r;
  logic signed [NS_W-1:0] cur_re_r;
  logic signed [NS_W-1:0] cur_im_r;
  logic signed [X_W-1:0] cur_x_r;
  logic m1_valid_r;
  logic m2_valid_r;
  logic signed [2*NS_W-1:0] rr_r;
  logic signed [2*NS_W-1:0] ii_r;
  logic signed [2*NS_W-1:0] ir_r;
  logic signed [2*NS_W-1:0] ri_r;
  logic signed [2*NS_W:0] pr_re_r;
  logic signed [2*NS_W:0] pr_im_r;
  logic signed [C_W-1:0] c_re_r;
  logic signed [C_W-1:0] c_im_r;
  logic dx_have_r;
  logic signed [X_W:0] dx_r;
  logic [PAW:0] count_r;
  logic signed [SX_W-1:0] sx_r;
  logic signed [SXX_W-1:0] sxx_r;
  logic x2_valid_r;
  logic [2*X_W-1:0] x2_r;

  // Pass 2 and 3
  logic signed [31:0] b0_r;
  logic signed [15:0] a0_r;
  logic q0_valid_r;
  logic q0_p3_r;
  logic q1_valid_r;
  logic q1_p3_r;
  logic signed [NS_W-1:0] q1_re_r;
  logic signed [NS_W-1:0] q1_im_r;
  logic signed [X_W-1:0] q1_x_r;
  logic signed [X_W+31:0] phi_prod;
  logic signed [15:0] phi;
  logic [ROT_LAT-1:0] side_p2_r;
  logic signed [R_W-1:0] sum_re_r;
  logic signed [R_W-1:0] sum_im_r;
  logic [VEC_LAT-1:0] side_p3_r;
  logic [VEC_LAT-1:0][15:0] side_phi_r;
  logic [VEC_LAT-1:0][X_W-1:0] side_px_r;
  logic signed [SR_W-1:0] sr_r;
  logic signed [SXR_W-1:0] sxr_r;
  logic t1_valid_r;
  logic t2_valid_r;
  logic signed [X_W+15:0] xr_r;
  logic signed [15:0] t1_r_r;
  logic signed [X_W-1:0] t1_x_r;

  assign phi_prod = (X_W + 32)'(b0_r) * (X_W + 32)'(q1_x_r);
  assign phi = phi_prod[31:16];

  // Vectoring, shared by the lag sum, the rotated sum and every position
  logic vec_valid;
  logic signed [VEC_W-1:0] vec_re;
  logic signed [VEC_W-1:0] vec_im;
  logic vec_out_valid;
  logic signed [15:0] vec_angle;
  logic [VEC_W+1:0] vec_mag;
  logic signed [C_W-1:0] norm_re_r;
  logic signed [C_W-1:0] norm_im_r;
  logic norm_fits;

  assign norm_fits = norm_re_r[C_W-1:VEC_W-2] == '0 || norm_re_r[C_W-1:VEC_W-2] == '1;

  logic im_fits;

  assign im_fits = norm_im_r[C_W-1:VEC_W-2] == '0 || norm_im_r[C_W-1:VEC_W-2] == '1;

  always_comb begin
    vec_valid = 1'b0;
    vec_re = VEC_W'(q1_re_r) <<< (VEC_W - NS_W - 2);
    vec_im = VEC_W'(q1_im_r) <<< (VEC_W - NS_W - 2);
    if ((state_r == ST_CVEC || state_r == ST_RVEC) && !launched_r) begin
      vec_valid = 1'b1;
      vec_re = norm_re_r[VEC_W-1:0];
      vec_im = norm_im_r[VEC_W-1:0];
    end else if (q1_valid_r && q1_p3_r) begin
      vec_valid = 1'b1;
    end
  end

  erd_cordic_vec #(
      .IN_W   (VEC_W),
      .ANGLE_W(16),
      .STAGES (16)
  ) u_vec (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(vec_valid),
      .i_re   (vec_re),
      .i_im   (vec_im),
      .o_valid(vec_out_valid),
      .o_angle(vec_angle),
      .o_mag  (vec_mag)
  );

  // Wide multiplier and reciprocal of the refinement
  logic mac_start;
  logic signed [OP_W-1:0] mac_a;
  logic signed [OP_W-1:0] mac_b;
  logic signed [OP_W-1:0] mac_c;
  logic signed [OP_W-1:0] mac_d;
  logic mac_busy;
  logic mac_done;
  logic signed [RES_W-1:0] mac_result;
  logic signed [OP_W-1:0] numer_r;

  logic recip_start;
  logic recip_busy;
  logic recip_done;
  logic [31:0] recip;
  logic [31:0] recip_r;
  logic [NORM_W-1:0] den_norm_r;
  logic [NORM_SHIFT_W-1:0] norm_count_r;

  always_comb begin
    mac_a = OP_W'(count_r);
    mac_b = OP_W'(sxx_r);
    mac_c = OP_W'(sx_r);
    mac_d = OP_W'(sx_r);
    case (state_r)
      ST_NUM: begin
        mac_b = OP_W'(sxr_r);
        mac_d = OP_W'(sr_r);
      end
      ST_MUL: begin
        mac_a = numer_r;
        mac_b = OP_W'(recip_r);
        mac_c = '0;
        mac_d = '0;
      end
      default: ;
    endcase
  end

  assign mac_start   = !launched_r && (state_r == ST_DEN || state_r == ST_NUM || state_r == ST_MUL);
  assign recip_start = !launched_r && state_r == ST_RECIP;

  erd_trk_mac #(
      .LIMBS(LIMBS)
  ) u_mac (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (mac_start),
      .i_a     (mac_a),
      .i_b     (mac_b),
      .i_c     (mac_c),
      .i_d     (mac_d),
      .i_sub   (1'b1),
      .o_busy  (mac_busy),
      .o_done  (mac_done),
      .o_result(mac_result)
  );

  erd_recip u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(recip_start),
      .i_d    (den_norm_r[NORM_W-1-:32]),
      .o_busy (recip_busy),
      .o_done (recip_done),
      .o_r    (recip)
  );

  logic den_ok;

  assign den_ok = !mac_result[RES_W-1] && mac_result != '0 && mac_result[RES_W-1:NORM_W-1] == '0;

  // Rounding shift of the refinement, in 2**-32 turn per carrier
  logic signed [RES_W-1:0] shift_val_r;
  logic [NORM_SHIFT_W-1:0] shift_left_r;
  logic signed [NORM_W-1:0] rounded;
  logic big;
  logic signed [31:0] fine_sat;

  assign rounded = $signed(shift_val_r[NORM_W-1:0] + 1'b1) >>> 1;
  assign big = shift_val_r[RES_W-1:NORM_W-1] != '0 && shift_val_r[RES_W-1:NORM_W-1] != '1;

  always_comb begin
    if (big || (rounded[NORM_W-1:31] != '0 && rounded[NORM_W-1:31] != '1)) begin
      fine_sat = shift_val_r[RES_W-1] ? 32'sh8000_0001 : 32'sh7FFF_FFFF;
    end else begin
      fine_sat = rounded[31:0];
    end
  end

  // Estimate and decision
  logic est_step_r;
  logic signed [32:0] slope_r;
  logic signed [49:0] e_prod_r;
  logic signed [RATIO_W+1:0] e_r;
  logic signed [RATIO_W+1:0] median_value;
  logic signed [RATIO_W+1:0] distance;
  logic accept_r;
  logic signed [RATIO_W+1:0] median_value_r;
  logic signed [RATIO_W-1:0] e_sat;

  assign median_value = (RATIO_W + 2)'($signed(
      {1'b0, median_bin, 1'b0}
  ) - 8'sd63) * (RATIO_W + 2)'(HALF_BIN);
  assign distance = e_r - median_value_r;

  always_comb begin
    if (e_r > (RATIO_W + 2)'(EST_LIMIT)) begin
      e_sat = EST_LIMIT;
    end else if (e_r < -(RATIO_W + 2)'(EST_LIMIT)) begin
      e_sat = -EST_LIMIT;
    end else begin
      e_sat = e_r[RATIO_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_EST && !launched_r) begin
      median_value_r <= median_value;
    end
    if (state_r == ST_EST && est_step_r) begin
      accept_r <= pull_r || (distance <= REJECT_LIMIT && distance >= -REJECT_LIMIT);
    end
  end

  assign accept = accept_r;
  assign finish = state_r == ST_DECIDE;

  // Sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r <= ST_IDLE;
      launched_r <= 1'b0;
      phase_r <= 1'b0;
      o_sco_valid <= 1'b0;
    end else begin
      o_sco_valid <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          launched_r <= 1'b0;
          addr_r <= '0;
          phase_r <= 1'b0;
          if (pass_go) begin
            state_r <= ST_MEDIAN;
          end
        end
        ST_MEDIAN: begin
          // The accumulation drains meanwhile, 22 clocks at most
          if (scan_last && !sum_busy) begin
            state_r <= ST_P1;
          end
        end
        ST_P1: begin
          if (addr_valid && !phase_r && has_lag) begin
            phase_r <= 1'b1;
          end else begin
            phase_r <= 1'b0;
            addr_r  <= addr_r + 1'b1;
            if (addr_last) begin
              state_r <= ST_P1_END;
            end
          end
        end
        ST_P1_END: begin
          if (!p1_cur_r && !p1_pair_r && !pv_valid_r && !m1_valid_r && !m2_valid_r && !x2_valid_r) begin
            state_r <= ST_CNORM;
          end
        end
        ST_CNORM, ST_RNORM: begin
          if (norm_fits && im_fits) begin
            state_r <= state_r == ST_CNORM ? ST_CVEC : ST_RVEC;
          end
        end
        ST_CVEC, ST_RVEC: begin
          launched_r <= 1'b1;
          if (vec_out_valid) begin
            launched_r <= 1'b0;
            addr_r <= '0;
            state_r <= state_r == ST_CVEC ? ST_B0 : ST_P3;
          end
        end
        ST_B0: begin
          state_r <= ST_P2;
        end
        ST_P2, ST_P3: begin
          addr_r <= addr_r + 1'b1;
          if (addr_last) begin
            state_r <= state_r == ST_P2 ? ST_P2_END : ST_P3_END;
          end
        end
        ST_P2_END: begin
          if (!q0_valid_r && !q1_valid_r && side_p2_r == '0 && !p2_rot_valid_r) begin
            state_r <= ST_RNORM;
          end
        end
        ST_P3_END: begin
          if (!q0_valid_r && !q1_valid_r && side_p3_r == '0 && !t1_valid_r && !t2_valid_r) begin
            state_r <= ST_DEN;
          end
        end
        ST_DEN, ST_NUM, ST_MUL: begin
          launched_r <= 1'b1;
          if (mac_done) begin
            launched_r <= 1'b0;
            case (state_r)
              ST_DEN:  state_r <= den_ok ? ST_NORM : ST_EST;
              ST_NUM:  state_r <= ST_MUL;
              default: state_r <= ST_SHIFT;
            endcase
          end
        end
        ST_NORM: begin
          if (den_norm_r[NORM_W-1]) begin
            state_r <= ST_RECIP;
          end
        end
        ST_RECIP: begin
          launched_r <= 1'b1;
          if (recip_done) begin
            launched_r <= 1'b0;
            state_r <= ST_NUM;
          end
        end
        ST_SHIFT: begin
          if (shift_left_r == NORM_SHIFT_W'(1)) begin
            state_r <= ST_EST;
          end
        end
        ST_EST: begin
          launched_r <= 1'b1;
          if (est_step_r) begin
            launched_r <= 1'b0;
            state_r <= ST_DECIDE;
          end
        end
        default: begin
          o_sco_valid <= accept;
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  // Pass 1 pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      p1_cur_r   <= 1'b0;
      p1_pair_r  <= 1'b0;
      pv_valid_r <= 1'b0;
      m1_valid_r <= 1'b0;
      m2_valid_r <= 1'b0;
      x2_valid_r <= 1'b0;
    end else begin
      p1_cur_r   <= state_r == ST_P1 && pass_read && !phase_r;
      p1_pair_r  <= state_r == ST_P1 && pass_read && phase_r;
      pv_valid_r <= p1_pair_r;
      m1_valid_r <= pv_valid_r;
      m2_valid_r <= m1_valid_r;
      x2_valid_r <= p1_cur_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_MEDIAN) begin
      c_re_r <= '0;
      c_im_r <= '0;
      count_r <= '0;
      sx_r <= '0;
      sxx_r <= '0;
      dx_have_r <= 1'b0;
      dx_r <= '0;
    end else begin
      if (p1_cur_r) begin
        cur_re_r <= read_re;
        cur_im_r <= read_im;
        cur_x_r <= read_x;
        count_r <= count_r + 1'b1;
        sx_r <= sx_r + SX_W'(read_x);
        x2_r <= (2 * X_W)'((2 * X_W)'(read_x) * (2 * X_W)'(read_x));
      end
      if (x2_valid_r) begin
        sxx_r <= sxx_r + SXX_W'(x2_r);
      end
      if (p1_pair_r) begin
        prev_re_r <= read_re;
        prev_im_r <= read_im;
        if (!dx_have_r) begin
          dx_have_r <= 1'b1;
          dx_r <= (X_W + 1)'(cur_x_r) - (X_W + 1)'(read_x);
        end
      end
      if (pv_valid_r) begin
        rr_r <= cur_re_r * prev_re_r;
        ii_r <= cur_im_r * prev_im_r;
        ir_r <= cur_im_r * prev_re_r;
        ri_r <= cur_re_r * prev_im_r;
      end
      if (m1_valid_r) begin
        pr_re_r <= (2 * NS_W + 1)'(rr_r) + (2 * NS_W + 1)'(ii_r);
        pr_im_r <= (2 * NS_W + 1)'(ir_r) - (2 * NS_W + 1)'(ri_r);
      end
      if (m2_valid_r) begin
        c_re_r <= c_re_r + C_W'(pr_re_r);
        c_im_r <= c_im_r + C_W'(pr_im_r);
      end
    end
  end

  // Normalization of the lag sum and the rotated sum for the vectoring
  always_ff @(posedge i_clk) begin
    if (state_r == ST_P1_END) begin
      norm_re_r <= c_re_r;
      norm_im_r <= c_im_r;
    end else if (state_r == ST_P2_END) begin
      norm_re_r <= C_W'(sum_re_r);
      norm_im_r <= C_W'(sum_im_r);
    end else if ((state_r == ST_CNORM || state_r == ST_RNORM) && !(norm_fits && im_fits)) begin
      norm_re_r <= norm_re_r >>> 1;
      norm_im_r <= norm_im_r >>> 1;
    end
  end

  // Coarse slope in 2**-32 turn per carrier, and the intercept
  always_ff @(posedge i_clk) begin
    if (state_r == ST_CVEC && vec_out_valid) begin
      b0_r <= 32'((36'(vec_angle) * $signed({1'b0, lag_recip(dx_r)})) >>> 8);
    end
    if (state_r == ST_RVEC && vec_out_valid) begin
      a0_r <= vec_angle;
    end
  end

  // Pass 2 and 3 pipeline: the position, then its line phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      q0_valid_r <= 1'b0;
      q1_valid_r <= 1'b0;
      p2_rot_valid_r <= 1'b0;
      side_p2_r <= '0;
      side_p3_r <= '0;
      t1_valid_r <= 1'b0;
      t2_valid_r <= 1'b0;
    end else begin
      q0_valid_r <= (state_r == ST_P2 || state_r == ST_P3) && pass_read;
      q1_valid_r <= q0_valid_r;
      p2_rot_valid_r <= q1_valid_r && !q1_p3_r;
      side_p2_r <= {side_p2_r[ROT_LAT-2:0], p2_rot_valid_r};
      side_p3_r <= {side_p3_r[VEC_LAT-2:0], q1_valid_r && q1_p3_r};
      t1_valid_r <= side_p3_r[VEC_LAT-1] && vec_out_valid;
      t2_valid_r <= t1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == ST_P2 || state_r == ST_P3) && pass_read) begin
      q0_p3_r <= state_r == ST_P3;
    end
    if (q0_valid_r) begin
      q1_p3_r <= q0_p3_r;
      q1_re_r <= read_re;
      q1_im_r <= read_im;
      q1_x_r  <= read_x;
    end
    if (q1_valid_r) begin
      p2_re_r <= q1_re_r;
      p2_im_r <= q1_im_r;
      p2_angle_r <= -phi;
    end
    side_phi_r <= {side_phi_r[VEC_LAT-2:0], phi};
    side_px_r  <= {side_px_r[VEC_LAT-2:0], q1_x_r};
    if (side_p3_r[VEC_LAT-1] && vec_out_valid) begin
      t1_r_r <= vec_angle - a0_r - side_phi_r[VEC_LAT-1];
      t1_x_r <= side_px_r[VEC_LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_B0) begin
      sum_re_r <= '0;
      sum_im_r <= '0;
    end else if (rot_out_valid && side_p2_r[ROT_LAT-1]) begin
      sum_re_r <= sum_re_r + R_W'(rot_out_re);
      sum_im_r <= sum_im_r + R_W'(rot_out_im);
    end
    if (state_r == ST_RVEC) begin
      sr_r  <= '0;
      sxr_r <= '0;
    end else begin
      if (t1_valid_r) begin
        sr_r <= sr_r + SR_W'(t1_r_r);
        xr_r <= (X_W + 16)'(t1_x_r) * (X_W + 16)'(t1_r_r);
      end
      if (t2_valid_r) begin
        sxr_r <= sxr_r + SXR_W'(xr_r);
      end
    end
  end

  // Refinement: (P Sxr - Sx Sr) / (P Sxx - Sx^2), as the fit does it
  always_ff @(posedge i_clk) begin
    if (state_r == ST_DEN && mac_done) begin
      den_norm_r   <= mac_result[NORM_W-1:0];
      norm_count_r <= '0;
    end else if (state_r == ST_NORM && !den_norm_r[NORM_W-1]) begin
      den_norm_r   <= den_norm_r << 1;
      norm_count_r <= norm_count_r + 1'b1;
    end
    if (recip_done) begin
      recip_r <= recip;
    end
    if (state_r == ST_NUM && mac_done) begin
      numer_r <= mac_result[OP_W-1:0];
    end
    if (state_r == ST_MUL && mac_done) begin
      shift_val_r  <= mac_result;
      shift_left_r <= NORM_SHIFT_W'(78) - norm_count_r;
    end else if (state_r == ST_SHIFT) begin
      if (shift_left_r > NORM_SHIFT_W'(16)) begin
        shift_val_r  <= shift_val_r >>> 16;
        shift_left_r <= shift_left_r - NORM_SHIFT_W'(16);
      end else if (shift_left_r > NORM_SHIFT_W'(1)) begin
        shift_val_r  <= shift_val_r >>> 1;
        shift_left_r <= shift_left_r - 1'b1;
      end
    end
  end

  // e = -b N / (4 (N + Ng)) in Q2.30, over two clocks. Without a usable
  // denominator the coarse slope stands alone.
  always_ff @(posedge i_clk) begin
    if (state_r != ST_EST) begin
      est_step_r <= 1'b0;
    end else begin
      est_step_r <= launched_r;
    end
    if (state_r == ST_SHIFT || state_r == ST_DEN) begin
      slope_r <= 33'(b0_r) + ((state_r == ST_SHIFT) ? 33'(fine_sat) : 33'sd0);
    end
    if (state_r == ST_EST && !launched_r) begin
      e_prod_r <= -(50'(slope_r) * $signed({1'b0, guard_scale(guard_r)}));
    end
    if (state_r == ST_EST && launched_r) begin
      e_r <= (RATIO_W + 2)'((e_prod_r + 50'sd524288) >>> 20);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_sco_est <= '0;
    end else if (finish && accept) begin
      o_sco_est <= e_sat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (finish) begin
      o_sco_index <= end_index_r;
    end
  end

  assign o_busy = state_r != ST_IDLE;

  logic unused_bits;
  assign unused_bits = ^{mac_busy, recip_busy, vec_mag, rot_out_valid, phi_prod[X_W+31:32], phi_prod[15:0], i_sym_tag,
      mac_result[RES_W-1:OP_W], count};

`ifndef SYNTHESIS
  a_est_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sco_valid |-> o_sco_est <= EST_LIMIT
      && o_sco_est >= -EST_LIMIT)
  else $error("erd_trk_sco: estimate out of bounds");

  a_no_symbol_in_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sym_valid && state_r != ST_IDLE && state_r != ST_MEDIAN
      |-> i_sym_tag.index == end_index_r + 1'b1)
  else $error("erd_trk_sco: passes still running two symbols after the batch end");

  a_sums_known_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_B0 |-> lag_recip(
      dx_r
  ) != '0)
  else $error("erd_trk_sco: coarse lag spans %0d carriers", dx_r);
`endif

endmodule
