// Peak trackers of the four guard hypotheses of one FFT size. The metric
// |gamma| - rho*Phi is formed with a shift-and-add magnitude (within -3 % and
// +1 % of |gamma|), and each guard keeps, per period of N + Ng metrics, the
// peak value, its position and Phi there. After L_DET periods the peak sums
// are normalized to 16 bits of Phi and the position is checked to stay
// within Ng/8 of its mean, and the guard reports its score and is done. A
// score counts only with a stable position and |gamma| above rho/2 of Phi.
// The score also carries the peak |gamma| sum on the same scale, which the
// decision needs to tell a true guard from a shorter window inside it.
module erd_cpc_track
  import erd_pkg::*;
#(
    parameter  int unsigned LOG_N   = 11,
    parameter  int unsigned GAMMA_W = 28,
    parameter  int unsigned PHI_W   = 27,
    parameter  int unsigned POS_W   = 14,
    parameter  int unsigned SCORE_W = 16,
    localparam int unsigned GUARDS  = 4
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Low clears every tracker
    input  logic                                   i_enable,
    input  logic                                   i_round_start,
    input  logic        [        7:0]              i_rho,
    input  logic        [        3:0]              i_l_det,
    // Sums, one guard per clock
    input  logic                                   i_valid,
    input  logic        [        1:0]              i_guard,
    input  logic signed [GAMMA_W-1:0]              i_gamma_re,
    input  logic signed [GAMMA_W-1:0]              i_gamma_im,
    input  logic        [  PHI_W-1:0]              i_phi,
    // Scores of the last finished round
    output logic        [ GUARDS-1:0]              o_done,
    output logic        [ GUARDS-1:0]              o_ok,
    output logic signed [ GUARDS-1:0][  SCORE_W:0] o_score_metric,
    output logic signed [ GUARDS-1:0][  SCORE_W:0] o_score_mag,
    output logic        [ GUARDS-1:0][SCORE_W-1:0] o_score_phi
);

  localparam int unsigned METRIC_W = PHI_W + 1;
  localparam int unsigned RHO_PROD_W = PHI_W + 8;
  localparam int unsigned RHO_FRAC = 9;
  localparam int unsigned SUM_M_W = METRIC_W + 4;
  localparam int unsigned SUM_PHI_W = PHI_W + 4;
  localparam int unsigned DIFF_W = POS_W + 1;
  localparam int unsigned SUM_D_W = DIFF_W + 4;
  localparam int unsigned SCALE_D_W = DIFF_W + 4;
  localparam int unsigned NORM_W = $clog2(SUM_PHI_W);
  localparam int unsigned FFT_N = 1 << LOG_N;
  localparam int unsigned FLOOR_SHIFT = 10;
  localparam int unsigned FLOOR_W = SCORE_W + FLOOR_SHIFT + 2;

  function automatic logic [POS_W-1:0] period(logic [1:0] guard);
    return POS_W'(FFT_N + (FFT_N >> (5 - int'(guard))));
  endfunction

  function automatic logic [POS_W-1:0] tolerance(logic [1:0] guard);
    return POS_W'(FFT_N >> (8 - int'(guard)));
  endfunction

  // Bits needed to hold an unsigned sum
  function automatic logic [NORM_W-1:0] bit_length(logic [SUM_PHI_W-1:0] value);
    logic [NORM_W-1:0] length;
    length = '0;
    for (int unsigned b = 0; b < SUM_PHI_W; b++) begin
      if (value[b]) begin
        length = NORM_W'(b + 1);
      end
    end
    return length;
  endfunction

  logic [3:0] periods;

  assign periods = (i_l_det == '0) ? 4'd1 : i_l_det;

  // Metric pipeline: magnitude as max(L, 7/8 L + 1/2 S)
  logic [5:1] m_valid_r;
  logic [5:1][1:0] m_guard_r;
  logic [5:1][PHI_W-1:0] m_phi_r;
  logic [GAMMA_W-1:0] a1_re_r;
  logic [GAMMA_W-1:0] a1_im_r;
  logic [RHO_PROD_W-1:0] rho_prod_r;
  logic [RHO_PROD_W-1:0] rho_hold_r;
  logic [GAMMA_W-1:0] a2_large_r;
  logic [GAMMA_W-1:0] a2_small_r;
  logic [GAMMA_W-1:0] a3_large_r;
  logic [GAMMA_W:0] a3_blend_r;
  logic [GAMMA_W-1:0] a4_mag_r;
  logic [METRIC_W-1:0] rho_shift_r;
  logic [METRIC_W-1:0] rho_term_r;
  logic signed [METRIC_W-1:0] metric_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      m_valid_r <= '0;
    end else begin
      m_valid_r <= {m_valid_r[4:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    m_guard_r <= {m_guard_r[4:1], i_guard};
    m_phi_r <= {m_phi_r[4:1], i_phi};

    a1_re_r <= GAMMA_W'(i_gamma_re < 0 ? -i_gamma_re : i_gamma_re);
    a1_im_r <= GAMMA_W'(i_gamma_im < 0 ? -i_gamma_im : i_gamma_im);
    rho_prod_r <= RHO_PROD_W'(i_rho) * RHO_PROD_W'(i_phi);

    a2_large_r <= (a1_re_r > a1_im_r) ? a1_re_r : a1_im_r;
    a2_small_r <= (a1_re_r > a1_im_r) ? a1_im_r : a1_re_r;
    rho_hold_r <= rho_prod_r;

    a3_large_r <= a2_large_r;
    a3_blend_r <= (GAMMA_W + 1)'(a2_large_r) - (GAMMA_W + 1)'(a2_large_r >> 3) + (GAMMA_W + 1)'(a2_small_r >> 1);
    rho_shift_r <= METRIC_W'(rho_hold_r >> RHO_FRAC);

    a4_mag_r <= (a3_blend_r > (GAMMA_W + 1)'(a3_large_r)) ? GAMMA_W'(a3_blend_r) : a3_large_r;
    rho_term_r <= rho_shift_r;

    metric_r <= METRIC_W'(a4_mag_r) - rho_term_r;
  end

  // Tracker state per guard
  logic [POS_W-1:0] pos_r[GUARDS];
  logic [3:0] count_r[GUARDS];
  logic signed [METRIC_W-1:0] peak_r[GUARDS];
  logic [POS_W-1:0] peak_pos_r[GUARDS];
  logic [PHI_W-1:0] peak_phi_r[GUARDS];
  logic [POS_W-1:0] first_pos_r[GUARDS];
  logic signed [SUM_M_W-1:0] sum_metric_r[GUARDS];
  logic [SUM_PHI_W-1:0] sum_phi_r[GUARDS];
  logic signed [SUM_D_W-1:0] sum_diff_r[GUARDS];
  logic signed [DIFF_W-1:0] low_diff_r[GUARDS];
  logic signed [DIFF_W-1:0] high_diff_r[GUARDS];
  logic [GUARDS-1:0] done_r;

  // T1: running peak of the period
  logic [1:0] t1_guard;
  logic t1_take;
  logic t1_end;
  logic t2_end_r;
  logic [1:0] t2_guard_r;

  assign t1_guard = m_guard_r[5];
  assign t1_take  = pos_r[t1_guard] == '0 || metric_r > peak_r[t1_guard];
  assign t1_end   = pos_r[t1_guard] == period(t1_guard) - 1'b1;

  // T2: peak sums and position against the first period
  logic signed [DIFF_W-1:0] t2_diff;
  logic t3_end_r;
  logic [1:0] t3_guard_r;
  logic signed [DIFF_W-1:0] t3_diff_r;

  assign t2_diff = DIFF_W'(peak_pos_r[t2_guard_r]) - DIFF_W'(first_pos_r[t2_guard_r]);

  // T3: difference wrapped into half a period either side
  logic signed [DIFF_W-1:0] t3_period;
  logic signed [DIFF_W-1:0] t3_wrapped;
  logic t4_end_r;
  logic [1:0] t4_guard_r;
  logic signed [DIFF_W-1:0] t4_diff_r;

  assign t3_period = $signed({1'b0, period(t3_guard_r)});
  always_comb begin
    t3_wrapped = t3_diff_r;
    if (t3_diff_r >= (t3_period >>> 1)) begin
      t3_wrapped = t3_diff_r - t3_period;
    end else if (t3_diff_r < -(t3_period >>> 1)) begin
      t3_wrapped = t3_diff_r + t3_period;
    end
  end

  // T4: position sums and extremes, period count
  logic t4_first;
  logic t4_last;
  logic signed [DIFF_W-1:0] t4_diff;
  logic t5_last_r;
  logic [1:0] t5_guard_r;

  assign t4_first = count_r[t4_guard_r] == '0;
  assign t4_last  = count_r[t4_guard_r] == periods - 1'b1;
  // The first period sets the reference, so its own difference is zero
  assign t4_diff  = t4_first ? '0 : t4_diff_r;

  // T5: scaled extremes against the sum, normalization shift
  logic signed [SCALE_D_W-1:0] t5_high;
  logic signed [SCALE_D_W-1:0] t5_low;
  logic signed [SCALE_D_W-1:0] t5_bound;
  logic [NORM_W-1:0] t5_length;
  logic t6_last_r;
  logic [1:0] t6_guard_r;
  logic signed [SCALE_D_W-1:0] t6_high_r;
  logic signed [SCALE_D_W-1:0] t6_low_r;
  logic signed [SCALE_D_W-1:0] t6_bound_r;
  logic [NORM_W-1:0] t6_shift_r;

  assign t5_high = $signed({1'b0, periods}) * SCALE_D_W'(high_diff_r[t5_guard_r]);
  assign t5_low = $signed({1'b0, periods}) * SCALE_D_W'(low_diff_r[t5_guard_r]);
  assign t5_bound = $signed({1'b0, periods}) * $signed({1'b0, tolerance(t5_guard_r)});
  assign t5_length = bit_length(sum_phi_r[t5_guard_r]);

  // T6: stability and normalized sums
  logic signed [SCALE_D_W-1:0] t6_sum;
  logic t6_stable;
  logic signed [SUM_M_W-1:0] t6_metric;
  logic [SUM_PHI_W-1:0] t6_phi;
  logic signed [SUM_PHI_W:0] t6_phi_signed;
  logic t7_last_r;
  logic [1:0] t7_guard_r;
  logic t7_stable_r;
  logic signed [SCORE_W:0] t7_metric_r;
  logic [SCORE_W-1:0] t7_phi_r;

  // T7: floor rho/2, that is 1024 * metric + rho * Phi above zero on the Phi = 2l scale
  logic signed [FLOOR_W-1:0] t7_floor;
  logic t8_last_r;
  logic [1:0] t8_guard_r;
  logic t8_stable_r;
  logic signed [FLOOR_W-1:0] t8_metric_r;
  logic signed [FLOOR_W-1:0] t8_floor_r;
  logic signed [SCORE_W:0] t8_score_metric_r;
  logic [SCORE_W-1:0] t8_score_phi_r;

  assign t7_floor = FLOOR_W'(i_rho) * FLOOR_W'(t7_phi_r);

  assign t6_sum = SCALE_D_W'(sum_diff_r[t6_guard_r]);
  assign t6_stable = t6_high_r - t6_sum <= t6_bound_r && t6_sum - t6_low_r <= t6_bound_r;
  assign t6_metric = sum_metric_r[t6_guard_r] >>> t6_shift_r;
  assign t6_phi = sum_phi_r[t6_guard_r] >> t6_shift_r;
  assign t6_phi_signed = (SUM_PHI_W + 1)'(t6_phi);

  // Tracker pipeline control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      t2_end_r  <= 1'b0;
      t3_end_r  <= 1'b0;
      t4_end_r  <= 1'b0;
      t5_last_r <= 1'b0;
      t6_last_r <= 1'b0;
      t7_last_r <= 1'b0;
      t8_last_r <= 1'b0;
    end else begin
      t2_end_r  <= m_valid_r[5] && !done_r[t1_guard] && !i_round_start && t1_end;
      t3_end_r  <= t2_end_r;
      t4_end_r  <= t3_end_r;
      t5_last_r <= t4_end_r && t4_last;
      t6_last_r <= t5_last_r;
      t7_last_r <= t6_last_r;
      t8_last_r <= t7_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    t2_guard_r <= t1_guard;
    t3_guard_r <= t2_guard_r;
    t3_diff_r <= t2_diff;
    t4_guard_r <= t3_guard_r;
    t4_diff_r <= t3_wrapped;
    t5_guard_r <= t4_guard_r;
    t6_guard_r <= t5_guard_r;
    t6_high_r <= t5_high;
    t6_low_r <= t5_low;
    t6_bound_r <= t5_bound;
    t6_shift_r <= (t5_length > NORM_W'(SCORE_W)) ? t5_length - NORM_W'(SCORE_W) : '0;
    t7_guard_r <= t6_guard_r;
    t7_stable_r <= t6_stable;
    t7_metric_r <= (SCORE_W + 1)'(t6_metric);
    t7_phi_r <= SCORE_W'(t6_phi);
    t8_guard_r <= t7_guard_r;
    t8_stable_r <= t7_stable_r;
    t8_metric_r <= FLOOR_W'(t7_metric_r) <<< FLOOR_SHIFT;
    t8_floor_r <= t7_floor;
    t8_score_metric_r <= t7_metric_r;
    t8_score_phi_r <= t7_phi_r;
  end

  // Tracker state, cleared at every round start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable || i_round_start) begin
      pos_r        <= '{default: '0};
      count_r      <= '{default: '0};
      sum_metric_r <= '{default: '0};
      sum_phi_r    <= '{default: '0};
      sum_diff_r   <= '{default: '0};
      low_diff_r   <= '{default: '0};
      high_diff_r  <= '{default: '0};
      done_r       <= '0;
    end else begin
      if (m_valid_r[5] && !done_r[t1_guard]) begin
        pos_r[t1_guard] <= t1_end ? '0 : pos_r[t1_guard] + 1'b1;
      end
      if (t2_end_r) begin
        sum_metric_r[t2_guard_r] <= sum_metric_r[t2_guard_r] + SUM_M_W'(peak_r[t2_guard_r]);
        sum_phi_r[t2_guard_r]    <= sum_phi_r[t2_guard_r] + SUM_PHI_W'(peak_phi_r[t2_guard_r]);
      end
      if (t4_end_r) begin
        count_r[t4_guard_r] <= count_r[t4_guard_r] + 1'b1;
        sum_diff_r[t4_guard_r] <= sum_diff_r[t4_guard_r] + SUM_D_W'(t4_diff);
        if (t4_diff < low_diff_r[t4_guard_r]) begin
          low_diff_r[t4_guard_r] <= t4_diff;
        end
        if (t4_diff > high_diff_r[t4_guard_r]) begin
          high_diff_r[t4_guard_r] <= t4_diff;
        end
      end
      if (t8_last_r) begin
        done_r[t8_guard_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (m_valid_r[5] && !done_r[t1_guard] && t1_take) begin
      peak_r[t1_guard]     <= metric_r;
      peak_pos_r[t1_guard] <= pos_r[t1_guard];
      peak_phi_r[t1_guard] <= m_phi_r[5];
    end
    if (t2_end_r && count_r[t2_guard_r] == '0) begin
      first_pos_r[t2_guard_r] <= peak_pos_r[t2_guard_r];
    end
  end

  // |gamma| sum back from the metric, adding rho * Phi / 512 on the same scale
  logic signed [FLOOR_W-1:0] t8_mag;

  assign t8_mag = FLOOR_W'(t8_score_metric_r) + (t8_floor_r >>> RHO_FRAC);

  // Scores of the finished round; they stay until the guard finishes the next
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      o_ok <= '0;
    end else if (t8_last_r) begin
      o_ok[t8_guard_r] <= t8_stable_r && t8_metric_r + t8_floor_r > 0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t8_last_r) begin
      o_score_metric[t8_guard_r] <= t8_score_metric_r;
      o_score_mag[t8_guard_r]    <= (SCORE_W + 1)'(t8_mag);
      o_score_phi[t8_guard_r]    <= t8_score_phi_r;
    end
  end

  assign o_done = done_r;

`ifndef SYNTHESIS
  // A guard must leave the tracker pipeline before its next metric arrives
  a_guard_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_enable)
      m_valid_r[5] |-> !(t2_end_r && t2_guard_r == t1_guard) && !(t3_end_r && t3_guard_r == t1_guard)
      && !(t4_end_r && t4_guard_r == t1_guard) && !(t5_last_r && t5_guard_r == t1_guard)
      && !(t6_last_r && t6_guard_r == t1_guard) && !(t7_last_r && t7_guard_r == t1_guard)
      && !(t8_last_r && t8_guard_r == t1_guard))
  else $error("erd_cpc_track: guard %0d metric while its period is closing", t1_guard);

  a_round_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_enable) i_round_start |-> &done_r)
  else $error("erd_cpc_track: round started before every guard finished");

  a_score_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_enable)
      t6_last_r |-> t6_metric <= t6_phi_signed && t6_metric >= -t6_phi_signed)
  else $error("erd_cpc_track: peak metric sum beyond its Phi sum");

  a_mag_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_enable)
      t8_last_r |-> t8_mag <= $signed(FLOOR_W'(t8_score_phi_r)) && t8_mag >= -4)
  else $error("erd_cpc_track: peak |gamma| sum %0d beyond its Phi sum", t8_mag);
`endif

endmodule
