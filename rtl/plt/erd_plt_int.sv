// Integer-CFO correlation. For every candidate offset i the continual-pilot
// products Y_B(k+i) Y_A*(k+i) are summed per sub-band of the carrier k, the
// shared vectoring CORDIC gives each sub-band magnitude, and W(i) is their
// sum, which a timing drift between the windows cannot cancel. The best and
// second-best W are kept, and the search is reliable when 9 best > 16 second.
// For the SCO seed we also keep the phase step across the sub-bands of the
// best offset and the pilot count and carrier sum of the first and last
// sub-band, which place the two ends of that step.
module erd_plt_int
  import erd_pkg::*;
#(
    parameter  int unsigned ACC_W      = 44,
    parameter  int unsigned SUBBANDS   = 8,
    parameter  int unsigned CORDIC_LAT = 17,
    parameter  int unsigned LIST_W     = 9,
    localparam int unsigned MAG_W      = ACC_W + 2,
    localparam int unsigned BAND_W     = $clog2(SUBBANDS),
    localparam int unsigned SLOPE_W    = ANGLE_W + BAND_W,
    localparam int unsigned MOMENT_W   = BIN_W + LIST_W
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_flush,
    input  logic                        i_start,
    // Bin pairs of one offset, first and last marked
    input  logic                        i_valid,
    input  cplx_t                       i_b,
    input  cplx_t                       i_a,
    input  logic                        i_first,
    input  logic                        i_last,
    input  logic        [   BAND_W-1:0] i_band,
    input  logic        [    BIN_W-1:0] i_carrier,
    // Shared vectoring CORDIC
    output logic                        o_cordic_valid,
    output logic signed [    ACC_W-1:0] o_cordic_re,
    output logic signed [    ACC_W-1:0] o_cordic_im,
    input  logic                        i_cordic_valid,
    input  logic signed [  ANGLE_W-1:0] i_cordic_angle,
    input  logic        [    MAG_W-1:0] i_cordic_mag,
    // Result
    output logic                        o_done,
    output logic                        o_ok,
    output logic signed [INT_OFS_W-1:0] o_offset,
    // Drift of the best offset
    output logic signed [  SLOPE_W-1:0] o_slope,
    output logic        [   LIST_W-1:0] o_first_count,
    output logic        [ MOMENT_W-1:0] o_first_sum,
    output logic        [   LIST_W-1:0] o_last_count,
    output logic        [ MOMENT_W-1:0] o_last_sum
);

  localparam int unsigned PROD_W = 2 * MANT_W;
  localparam int unsigned SUM_W = MAG_W + BAND_W;
  localparam int unsigned TEST_W = SUM_W + 4;
  localparam logic signed [INT_OFS_W-1:0] OFS_FIRST = -INT_OFS_W'(signed'(INT_RANGE));
  localparam logic signed [INT_OFS_W-1:0] OFS_LAST = INT_OFS_W'(signed'(INT_RANGE));

  // Products
  logic i1_valid_r;
  logic i1_first_r;
  logic i1_last_r;
  logic [BAND_W-1:0] i1_band_r;
  logic signed [PROD_W-1:0] prod_rr_r;
  logic signed [PROD_W-1:0] prod_ii_r;
  logic signed [PROD_W-1:0] prod_ir_r;
  logic signed [PROD_W-1:0] prod_ri_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      i1_valid_r <= 1'b0;
    end else begin
      i1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      i1_first_r <= i_first;
      i1_last_r  <= i_last;
      i1_band_r  <= i_band;
      prod_rr_r  <= PROD_W'(i_b.re) * PROD_W'(i_a.re);
      prod_ii_r  <= PROD_W'(i_b.im) * PROD_W'(i_a.im);
      prod_ir_r  <= PROD_W'(i_b.im) * PROD_W'(i_a.re);
      prod_ri_r  <= PROD_W'(i_b.re) * PROD_W'(i_a.im);
    end
  end

  // B times the conjugate of A
  logic i2_valid_r;
  logic i2_first_r;
  logic i2_last_r;
  logic [BAND_W-1:0] i2_band_r;
  logic signed [PROD_W:0] term_re_r;
  logic signed [PROD_W:0] term_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      i2_valid_r <= 1'b0;
    end else begin
      i2_valid_r <= i1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i1_valid_r) begin
      i2_first_r <= i1_first_r;
      i2_last_r  <= i1_last_r;
      i2_band_r  <= i1_band_r;
      term_re_r  <= (PROD_W + 1)'(prod_rr_r) + (PROD_W + 1)'(prod_ii_r);
      term_im_r  <= (PROD_W + 1)'(prod_ir_r) - (PROD_W + 1)'(prod_ri_r);
    end
  end

  // Sub-band sums. The list is in carrier order, so a sub-band is closed and
  // sent when the next one starts, and the last one the clock after the last term.
  logic signed [ACC_W-1:0] sum_re_r;
  logic signed [ACC_W-1:0] sum_im_r;
  logic [BAND_W-1:0] band_r;
  logic band_change;
  logic close_r;

  assign band_change = i2_valid_r && !i2_first_r && i2_band_r != band_r;

  always_ff @(posedge i_clk) begin
    if (i2_valid_r) begin
      band_r <= i2_band_r;
      if (i2_first_r || band_change) begin
        sum_re_r <= ACC_W'(term_re_r);
        sum_im_r <= ACC_W'(term_im_r);
      end else begin
        sum_re_r <= sum_re_r + ACC_W'(term_re_r);
        sum_im_r <= sum_im_r + ACC_W'(term_im_r);
      end
    end
  end

  logic ask_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      close_r <= 1'b0;
      o_cordic_valid <= 1'b0;
      ask_last_r <= 1'b0;
    end else begin
      close_r <= i2_valid_r && i2_last_r;
      o_cordic_valid <= band_change || close_r;
      ask_last_r <= close_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (band_change || close_r) begin
      o_cordic_re <= sum_re_r;
      o_cordic_im <= sum_im_r;
    end
  end

  // Which answer closes its candidate, matched to the CORDIC latency
  logic [CORDIC_LAT-1:0] ask_dly_r;
  logic [CORDIC_LAT-1:0] last_dly_r;
  logic answer_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ask_dly_r  <= '0;
      last_dly_r <= '0;
    end else begin
      ask_dly_r  <= {ask_dly_r[CORDIC_LAT-2:0], o_cordic_valid};
      last_dly_r <= {last_dly_r[CORDIC_LAT-2:0], o_cordic_valid && ask_last_r};
    end
  end

  assign answer_last = last_dly_r[CORDIC_LAT-1];

  // W(i) as the sum of the sub-band magnitudes
  logic busy_r;
  logic [SUM_W-1:0] partial_r;
  logic [SUM_W-1:0] candidate;
  logic cand_valid_r;
  logic [SUM_W-1:0] cand_w_r;

  assign candidate = partial_r + SUM_W'(i_cordic_mag);

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      partial_r <= '0;
    end else if (i_cordic_valid) begin
      partial_r <= answer_last ? '0 : candidate;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      cand_valid_r <= 1'b0;
    end else begin
      cand_valid_r <= i_cordic_valid && answer_last && busy_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cordic_valid && answer_last) begin
      cand_w_r <= candidate;
    end
  end

  // Phase step across the sub-bands of a candidate, summed link by link so
  // that a step of more than half a turn over the whole band still unwraps
  logic signed [ANGLE_W-1:0] prev_angle_r;
  logic have_prev_r;
  logic signed [SLOPE_W-1:0] slope_acc_r;
  logic signed [ANGLE_W-1:0] link_step;
  logic signed [SLOPE_W-1:0] slope_next;
  logic signed [SLOPE_W-1:0] cand_slope_r;

  assign link_step  = i_cordic_angle - prev_angle_r;
  assign slope_next = have_prev_r ? slope_acc_r + SLOPE_W'(link_step) : slope_acc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      have_prev_r <= 1'b0;
      slope_acc_r <= '0;
    end else if (i_cordic_valid) begin
      have_prev_r <= !answer_last;
      slope_acc_r <= answer_last ? '0 : slope_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cordic_valid) begin
      prev_angle_r <= i_cordic_angle;
    end
    if (i_cordic_valid && answer_last) begin
      cand_slope_r <= slope_next;
    end
  end

  // Pilot count and carrier sum of the first and the last sub-band. Every
  // candidate walks the same list, so the last one leaves the same values.
  logic [BAND_W-1:0] moment_band_r;
  logic first_closed_r;
  logic [LIST_W-1:0] cur_count_r;
  logic [MOMENT_W-1:0] cur_sum_r;
  logic moment_new;

  assign moment_new = i_first || i_band != moment_band_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      first_closed_r <= 1'b0;
      o_first_count  <= '0;
    end else if (i_valid) begin
      if (i_first) begin
        first_closed_r <= 1'b0;
        o_first_count  <= '0;
      end else if (moment_new && !first_closed_r) begin
        first_closed_r <= 1'b1;
        o_first_count <= cur_count_r;
        o_first_sum <= cur_sum_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      moment_band_r <= i_band;
      if (moment_new) begin
        cur_count_r <= LIST_W'(1);
        cur_sum_r   <= MOMENT_W'(i_carrier);
      end else begin
        cur_count_r <= cur_count_r + 1'b1;
        cur_sum_r   <= cur_sum_r + MOMENT_W'(i_carrier);
      end
    end
  end

  assign o_last_count = first_closed_r ? cur_count_r : '0;
  assign o_last_sum   = cur_sum_r;

  // Best and second best over the candidates, lowest offset first
  logic signed [INT_OFS_W-1:0] cand_r;
  logic [SUM_W-1:0] best_r;
  logic [SUM_W-1:0] second_r;
  logic signed [INT_OFS_W-1:0] best_ofs_r;
  logic signed [SLOPE_W-1:0] best_slope_r;
  logic last_cand;

  assign last_cand = cand_r == OFS_LAST;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= 1'b1;
    end else if (cand_valid_r && last_cand) begin
      busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      cand_r <= OFS_FIRST;
      best_r <= '0;
      second_r <= '0;
      best_ofs_r <= '0;
      best_slope_r <= '0;
    end else if (cand_valid_r) begin
      cand_r <= cand_r + 1'b1;
      if (cand_w_r > best_r) begin
        best_r <= cand_w_r;
        best_ofs_r <= cand_r;
        best_slope_r <= cand_slope_r;
        second_r <= best_r;
      end else if (cand_w_r > second_r) begin
        second_r <= cand_w_r;
      end
    end
  end

  // Reliability test
  logic f1_valid_r;
  logic f2_valid_r;
  logic [TEST_W-1:0] nine_best_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      f1_valid_r <= 1'b0;
      f2_valid_r <= 1'b0;
    end else begin
      f1_valid_r <= cand_valid_r && last_cand;
      f2_valid_r <= f1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (f1_valid_r) begin
      nine_best_r <= (TEST_W'(best_r) << 3) + TEST_W'(best_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (f2_valid_r) begin
      o_ok <= nine_best_r > (TEST_W'(second_r) << 4);
      o_offset <= best_ofs_r;
      o_slope <= best_slope_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_done <= 1'b0;
    end else begin
      o_done <= f2_valid_r;
    end
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("erd_plt_int: search started while another one runs");

  a_no_stray_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cordic_valid |-> busy_r)
  else $error("erd_plt_int: CORDIC answer outside a search");

  a_answer_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cordic_valid == ask_dly_r[CORDIC_LAT-1])
  else $error("erd_plt_int: CORDIC answer out of step with the request");

  a_one_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(band_change && close_r))
  else $error("erd_plt_int: two sub-band sums closed in one clock");

  a_band_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i2_valid_r && !i2_first_r |-> i2_band_r >= band_r)
  else $error("erd_plt_int: sub-bands out of carrier order");

  a_second_below_best :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> second_r <= best_r)
  else $error("erd_plt_int: second best above best");

  a_candidates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> cand_r >= OFS_FIRST && cand_r <= OFS_LAST)
  else $error("erd_plt_int: candidate %0d out of range", cand_r);
`endif

endmodule
