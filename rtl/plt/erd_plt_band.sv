// End of the continual-pilot correlation of a data symbol, done on the SUB
// sub-band sums S(b) of its mode (2, 4 or 8). The CORDIC first gives every
// |S(b)|, whose sum is the lock correlation. The phase slope across the band
// is the angle of the sum of S(b+1) S*(b), band b is turned back by
// (b - (SUB - 1) / 2) slopes to take out an untagged timing drift, and the
// angle of the turned sum is the CPE.
module erd_plt_band
  import erd_pkg::*;
#(
    parameter  int unsigned ACC_W     = 44,
    parameter  int unsigned SUBBANDS  = 8,
    localparam int unsigned MAG_W     = ACC_W + 2,
    localparam int unsigned BAND_W    = $clog2(SUBBANDS),
    localparam int unsigned SUM_W     = MAG_W + $clog2(SUBBANDS),
    localparam int unsigned ROT_OUT_W = MANT_W + 2
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_flush,
    // Sub-band sums, steady from the start until done
    input  logic                        i_start,
    input  logic        [   BAND_W-1:0] i_band_last,
    input  logic signed [    ACC_W-1:0] i_sum_re      [SUBBANDS],
    input  logic signed [    ACC_W-1:0] i_sum_im      [SUBBANDS],
    // Shared vectoring CORDIC
    output logic                        o_cordic_valid,
    output logic signed [    ACC_W-1:0] o_cordic_re,
    output logic signed [    ACC_W-1:0] o_cordic_im,
    input  logic                        i_cordic_valid,
    input  logic signed [  ANGLE_W-1:0] i_cordic_angle,
    input  logic        [    MAG_W-1:0] i_cordic_mag,
    // Rotator, lent by the pilot pipeline
    output logic                        o_rot_valid,
    output logic signed [   MANT_W-1:0] o_rot_re,
    output logic signed [   MANT_W-1:0] o_rot_im,
    output logic        [  ANGLE_W-1:0] o_rot_angle,
    input  logic                        i_rot_valid,
    input  logic signed [ROT_OUT_W-1:0] i_rot_re,
    input  logic signed [ROT_OUT_W-1:0] i_rot_im,
    // Results
    output logic                        o_busy,
    output logic                        o_valid,
    output logic signed [  ANGLE_W-1:0] o_cpe,
    output logic signed [  ANGLE_W-1:0] o_slope,
    output logic        [    SUM_W-1:0] o_mag
);

  localparam int unsigned SH_W = $clog2(ACC_W);
  localparam int unsigned PROD_W = 2 * MANT_W;
  localparam int unsigned LINK_W = PROD_W + 1 + BAND_W;
  localparam int unsigned TURN_W = ANGLE_W + BAND_W + 1;
  localparam int unsigned TOTAL_W = ROT_OUT_W + BAND_W;
  localparam int unsigned RET_W = $clog2(SUBBANDS + 2);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_MAG,
    ST_LINK,
    ST_SLOPE,
    ST_TURN,
    ST_TOTAL,
    ST_CPE
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic [BAND_W-1:0] band_r;
  logic band_end;
  logic slope_ret;
  logic cpe_ret;
  logic total_send;

  assign band_end = band_r == i_band_last;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          state_nxt = ST_MAG;
        end
      end
      ST_MAG: begin
        if (band_end) begin
          state_nxt = ST_LINK;
        end
      end
      ST_LINK: begin
        if (band_end) begin
          state_nxt = ST_SLOPE;
        end
      end
      ST_SLOPE: begin
        if (slope_ret) begin
          state_nxt = ST_TURN;
        end
      end
      ST_TURN: begin
        if (band_end) begin
          state_nxt = ST_TOTAL;
        end
      end
      ST_TOTAL: begin
        if (total_send) begin
          state_nxt = ST_CPE;
        end
      end
      ST_CPE: begin
        if (cpe_ret) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= ST_IDLE;
      band_r  <= '0;
    end else begin
      state_r <= state_nxt;
      if (state_nxt != state_r) begin
        band_r <= '0;
      end else if (state_r == ST_MAG || state_r == ST_LINK || state_r == ST_TURN) begin
        band_r <= band_r + 1'b1;
      end
    end
  end

  assign o_busy = state_r != ST_IDLE;

  // Common block shift that brings the largest sum under 2**15
  logic [ACC_W-1:0] magnitude_or;
  logic [ACC_W-1:0] magnitude_or_r;
  logic [ SH_W-1:0] norm_shift;
  logic [ SH_W-1:0] norm_shift_r;

  always_comb begin
    magnitude_or = '0;
    for (int b = 0; b < int'(SUBBANDS); b++) begin
      magnitude_or |= i_sum_re[b] ^ {ACC_W{i_sum_re[b][ACC_W-1]}};
      magnitude_or |= i_sum_im[b] ^ {ACC_W{i_sum_im[b][ACC_W-1]}};
    end
  end

  always_comb begin
    norm_shift = '0;
    for (int bit_index = MANT_W - 1; bit_index < int'(ACC_W); bit_index++) begin
      if (magnitude_or_r[bit_index]) begin
        norm_shift = SH_W'(bit_index - int'(MANT_W) + 2);
      end
    end
  end

  // Both registers settle during the magnitude requests, two at the least.
  // Sums past the last sub-band of the mode stay at zero.
  always_ff @(posedge i_clk) begin
    magnitude_or_r <= magnitude_or;
    norm_shift_r   <= norm_shift;
  end

  // Normalized read of one sum, for the slope products or the rotator
  logic n1_valid_r;
  logic n1_turn_r;
  logic n1_first_r;
  logic n1_last_r;
  logic signed [MANT_W-1:0] n1_re_r;
  logic signed [MANT_W-1:0] n1_im_r;
  logic [ANGLE_W-1:0] n1_angle_r;
  logic signed [TURN_W-1:0] turn_r;
  logic signed [ANGLE_W-1:0] slope_r;
  logic signed [ANGLE_W-1:0] slope;
  logic read_en;

  assign read_en = state_r == ST_LINK || state_r == ST_TURN;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      n1_valid_r <= 1'b0;
    end else begin
      n1_valid_r <= read_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_en) begin
      n1_turn_r  <= state_r == ST_TURN;
      n1_first_r <= band_r == '0;
      n1_last_r  <= band_end;
      n1_re_r    <= MANT_W'(i_sum_re[band_r] >>> norm_shift_r);
      n1_im_r    <= MANT_W'(i_sum_im[band_r] >>> norm_shift_r);
      n1_angle_r <= ANGLE_W'(turn_r >>> 1);
    end
  end

  // Turn of band b is ((SUB - 1) / 2 - b) slopes, kept doubled so that it stays exact
  always_ff @(posedge i_clk) begin
    if (slope_ret) begin
      turn_r <= TURN_W'(slope) * TURN_W'(signed'({1'b0, i_band_last}));
    end else if (state_r == ST_TURN) begin
      turn_r <= turn_r - (TURN_W'(slope_r) <<< 1);
    end
  end

  assign o_rot_valid = n1_valid_r && n1_turn_r;
  assign o_rot_re    = n1_re_r;
  assign o_rot_im    = n1_im_r;
  assign o_rot_angle = n1_angle_r;

  // Neighbour products S(b+1) S*(b)
  logic signed [MANT_W-1:0] prev_re_r;
  logic signed [MANT_W-1:0] prev_im_r;
  logic l1_valid_r;
  logic l1_last_r;
  logic signed [PROD_W-1:0] prod_rr_r;
  logic signed [PROD_W-1:0] prod_ii_r;
  logic signed [PROD_W-1:0] prod_ir_r;
  logic signed [PROD_W-1:0] prod_ri_r;
  logic link_valid;

  assign link_valid = n1_valid_r && !n1_turn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      l1_valid_r <= 1'b0;
    end else begin
      l1_valid_r <= link_valid && !n1_first_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (link_valid) begin
      prev_re_r <= n1_re_r;
      prev_im_r <= n1_im_r;
      l1_last_r <= n1_last_r;
      prod_rr_r <= PROD_W'(n1_re_r) * PROD_W'(prev_re_r);
      prod_ii_r <= PROD_W'(n1_im_r) * PROD_W'(prev_im_r);
      prod_ir_r <= PROD_W'(n1_im_r) * PROD_W'(prev_re_r);
      prod_ri_r <= PROD_W'(n1_re_r) * PROD_W'(prev_im_r);
    end
  end

  logic l2_valid_r;
  logic l2_last_r;
  logic signed [PROD_W:0] term_re_r;
  logic signed [PROD_W:0] term_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      l2_valid_r <= 1'b0;
    end else begin
      l2_valid_r <= l1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (l1_valid_r) begin
      l2_last_r <= l1_last_r;
      term_re_r <= (PROD_W + 1)'(prod_rr_r) + (PROD_W + 1)'(prod_ii_r);
      term_im_r <= (PROD_W + 1)'(prod_ir_r) - (PROD_W + 1)'(prod_ri_r);
    end
  end

  logic signed [LINK_W-1:0] link_re_r;
  logic signed [LINK_W-1:0] link_im_r;
  logic link_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      link_done_r <= 1'b0;
    end else begin
      link_done_r <= l2_valid_r && l2_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_MAG) begin
      link_re_r <= '0;
      link_im_r <= '0;
    end else if (l2_valid_r) begin
      link_re_r <= link_re_r + LINK_W'(term_re_r);
      link_im_r <= link_im_r + LINK_W'(term_im_r);
    end
  end

  // Turned sub-band sums
  logic [BAND_W-1:0] rot_count_r;
  logic turned_r;
  logic signed [TOTAL_W-1:0] total_re_r;
  logic signed [TOTAL_W-1:0] total_im_r;

  assign total_send = state_r == ST_TOTAL && turned_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rot_count_r <= '0;
      turned_r <= 1'b0;
    end else if (i_start) begin
      rot_count_r <= '0;
      turned_r <= 1'b0;
    end else if (i_rot_valid) begin
      rot_count_r <= rot_count_r + 1'b1;
      if (rot_count_r == i_band_last) begin
        turned_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_MAG) begin
      total_re_r <= '0;
      total_im_r <= '0;
    end else if (i_rot_valid) begin
      total_re_r <= total_re_r + TOTAL_W'(i_rot_re);
      total_im_r <= total_im_r + TOTAL_W'(i_rot_im);
    end
  end

  // CORDIC requests: the sums, then the slope link, then the turned total
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_cordic_valid <= 1'b0;
    end else begin
      o_cordic_valid <= state_r == ST_MAG || link_done_r || total_send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_MAG) begin
      o_cordic_re <= i_sum_re[band_r];
      o_cordic_im <= i_sum_im[band_r];
    end else if (link_done_r) begin
      o_cordic_re <= ACC_W'(link_re_r);
      o_cordic_im <= ACC_W'(link_im_r);
    end else if (total_send) begin
      o_cordic_re <= ACC_W'(total_re_r);
      o_cordic_im <= ACC_W'(total_im_r);
    end
  end

  // CORDIC answers come back in request order
  logic [RET_W-1:0] ret_count_r;
  logic [RET_W-1:0] ret_slope;
  logic link_zero;

  assign ret_slope = RET_W'(i_band_last) + 1'b1;
  assign slope_ret = i_cordic_valid && ret_count_r == ret_slope;
  assign cpe_ret   = i_cordic_valid && ret_count_r == ret_slope + 1'b1;
  assign link_zero = link_re_r == '0 && link_im_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ret_count_r <= '0;
    end else if (i_start) begin
      ret_count_r <= '0;
    end else if (i_cordic_valid) begin
      ret_count_r <= ret_count_r + 1'b1;
    end
  end

  // A zero link (one band with pilots, or none) would give the CORDIC's
  // angle of the origin, so the slope is taken as zero instead
  assign slope = link_zero ? '0 : i_cordic_angle;

  always_ff @(posedge i_clk) begin
    if (slope_ret) begin
      slope_r <= slope;
    end
  end

  assign o_slope = slope_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      o_mag <= '0;
    end else if (i_cordic_valid && ret_count_r < ret_slope) begin
      o_mag <= o_mag + SUM_W'(i_cordic_mag);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= cpe_ret;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cpe_ret) begin
      o_cpe <= i_cordic_angle;
    end
  end

`ifndef SYNTHESIS
  a_bands_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_busy |-> $stable(
      i_band_last
  ))
  else $error("erd_plt_band: sub-band count changed during the finish");

  a_two_bands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_band_last != '0)
  else $error("erd_plt_band: fewer than two sub-bands");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE)
  else $error("erd_plt_band: start while the previous symbol is still finishing");

  a_answers_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cordic_valid |-> o_busy)
  else $error("erd_plt_band: CORDIC answer while idle");

  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {state_r == ST_MAG, link_done_r, total_send}
  ))
  else $error("erd_plt_band: two CORDIC requests in one clock");

  a_rotations_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rot_valid |-> state_r == ST_TURN || state_r == ST_TOTAL)
  else $error("erd_plt_band: rotator answer outside the turn");

  a_normalized_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_en |->
      (i_sum_re[band_r] >>> norm_shift_r) == ACC_W'(MANT_W'(i_sum_re[band_r] >>> norm_shift_r))
      && (i_sum_im[band_r] >>> norm_shift_r) == ACC_W'(MANT_W'(i_sum_im[band_r] >>> norm_shift_r)))
  else $error("erd_plt_band: normalized sum does not fit a mantissa");
`endif

endmodule
