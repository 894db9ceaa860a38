// Cyclic-prefix correlator. It forms the maximum-likelihood metric
// |gamma(m)| - rho*Phi(m) of the synchronization thesis (section 2.1) for
// every 1x sample, finds coarse and then fine timing in the metric, and on
// request sums the low-pass correlation over the guard window at the fine
// position for L_FINE periods and turns it into the fractional frequency
// offset. One CORDIC serves both the metric magnitude and the final angle,
// since samples leave at least seven idle clocks between them. With i_auto
// the sums of every (N, guard) hypothesis also feed per-size peak trackers,
// which detect mode and guard blind and then keep reporting each round's
// winner.
module erd_cpc
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192,
    parameter int unsigned LAG_SHIFT = 6,
    localparam int unsigned POS_W = $clog2(NMAX + NMAX / 4),
    localparam int unsigned METRIC_W = 17 + $clog2(NMAX / 4)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_run,
    // Configuration, held while running
    input  mode_e                      i_mode,
    input  guard_e                     i_guard,
    input  logic        [         7:0] i_rho,
    input  logic        [         3:0] i_l_fine,
    input  logic        [         3:0] i_l_det,
    input  logic                       i_auto,
    // Samples
    input  logic                       i_valid,
    input  cplx_t                      i_data,
    input  logic        [   POS_W-1:0] i_pos,
    // Timing
    output logic                       o_coarse_valid,
    output logic        [   POS_W-1:0] o_coarse_pos,
    output logic                       o_fine_valid,
    output logic        [   POS_W-1:0] o_fine_pos,
    // Fractional frequency offset, dropped unanswered by i_cfo_abort
    input  logic                       i_cfo_start,
    input  logic                       i_cfo_abort,
    // Fine position kept by the synchronizer across a restart of the sums
    input  logic                       i_theta_load,
    input  logic        [   POS_W-1:0] i_theta,
    output logic                       o_cfo_valid,
    output logic signed [ ANGLE_W-1:0] o_cfo_angle,
    // Blind detection of mode and guard
    output logic                       o_detect_valid,
    output mode_e                      o_detect_mode,
    output guard_e                     o_detect_guard,
    // Tracking monitor, once per detection period
    output logic                       o_mon_valid,
    output mode_e                      o_mon_mode,
    output guard_e                     o_mon_guard,
    // Metric stream
    output logic                       o_metric_valid,
    output logic        [   POS_W-1:0] o_metric_pos,
    output logic signed [METRIC_W-1:0] o_metric
);

  localparam int unsigned GAMMA_W = 17 + $clog2(NMAX / 4);
  localparam int unsigned PHI_W = 16 + $clog2(NMAX / 4);
  localparam int unsigned SUM_W = GAMMA_W + 4;
  localparam int unsigned CORDIC_W = 32;
  localparam int unsigned CORDIC_STAGES = 16;
  localparam int unsigned MAG_W = CORDIC_W + 2;
  localparam int unsigned RHO_PROD_W = PHI_W + 8;
  localparam int unsigned GAIN_FRAC = 14;
  localparam int unsigned RHO_FRAC = 9;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_AW = $clog2(FIFO_DEPTH);
  localparam int unsigned MODES = $clog2(NMAX) - 10;
  localparam int unsigned HYPS = 4 * MODES;
  localparam int unsigned SCORE_W = 16;
  // Half the span of the low-pass filter of the frequency path
  localparam int unsigned EDGE = 8;

  // CORDIC gain 1.64676 in Q2.14. The rho term is scaled by it instead of
  // dividing the magnitude, which keeps the metric at the CORDIC scale.
  localparam logic [GAIN_FRAC:0] CORDIC_GAIN = 15'd26981;

  typedef enum logic [2:0] {
    CFO_IDLE,
    CFO_ARMED,
    CFO_RUN,
    CFO_ACC,
    CFO_ANGLE,
    CFO_WAIT
  } cfo_state_e;

  logic [POS_W-1:0] period_last;
  logic [3:0] passes;

  assign period_last = POS_W'(fft_n(i_mode) + guard_len(i_mode, i_guard) - 1);
  assign passes = (i_l_fine == '0) ? 4'd1 : i_l_fine;

  // The timing and frequency path restarts when mode or guard change while
  // running, so the controller can switch to a detected pair without
  // stopping the lag lines and the detection.
  mode_e  mode_r;
  guard_e guard_r;
  logic   fixed_run;

  assign fixed_run = i_run && mode_r == i_mode && guard_r == i_guard;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r  <= MODE_2K;
      guard_r <= GUARD_1_32;
    end else begin
      mode_r  <= i_mode;
      guard_r <= i_guard;
    end
  end

  // Correlator sums
  logic sum_valid;
  logic [POS_W-1:0] sum_pos;
  logic pair_valid;
  logic signed [7:0] pair_old_re;
  logic signed [7:0] pair_old_im;
  logic signed [7:0] pair_new_re;
  logic signed [7:0] pair_new_im;
  logic [POS_W-1:0] pair_pos;
  logic signed [GAMMA_W-1:0] gamma_re;
  logic signed [GAMMA_W-1:0] gamma_im;
  logic [PHI_W-1:0] phi;
  logic fixed_valid;
  logic [MODES-1:0] hyp_valid;
  logic [MODES-1:0][1:0] hyp_guard;
  logic [MODES-1:0][GAMMA_W-1:0] hyp_gamma_re;
  logic [MODES-1:0][GAMMA_W-1:0] hyp_gamma_im;
  logic [MODES-1:0][PHI_W-1:0] hyp_phi;

  erd_cpc_sum #(
      .NMAX     (NMAX),
      .LAG_SHIFT(LAG_SHIFT)
  ) u_sum (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_run         (i_run),
      .i_mode        (i_mode),
      .i_guard       (i_guard),
      .i_valid       (i_valid),
      .i_data        (i_data),
      .i_pos         (i_pos),
      .o_pair_valid  (pair_valid),
      .o_pair_old_re (pair_old_re),
      .o_pair_old_im (pair_old_im),
      .o_pair_new_re (pair_new_re),
      .o_pair_new_im (pair_new_im),
      .o_pair_pos    (pair_pos),
      .o_valid       (fixed_valid),
      .o_pos         (sum_pos),
      .o_gamma_re    (gamma_re),
      .o_gamma_im    (gamma_im),
      .o_phi         (phi),
      .o_hyp_valid   (hyp_valid),
      .o_hyp_guard   (hyp_guard),
      .o_hyp_gamma_re(hyp_gamma_re),
      .o_hyp_gamma_im(hyp_gamma_im),
      .o_hyp_phi     (hyp_phi)
  );

  assign sum_valid = fixed_valid && fixed_run;

  // Low-pass products for the frequency estimate, and the low-pass metric
  // that fine timing falls back on
  logic lp_valid;
  logic [POS_W-1:0] lp_pos;
  logic signed [15:0] lp_prod_re;
  logic signed [15:0] lp_prod_im;
  logic lp_metric_valid;
  logic [POS_W-1:0] lp_metric_pos;
  logic signed [METRIC_W-1:0] lp_metric;
  logic [METRIC_W-1:0] lp_term;

  erd_cpc_lowpass #(
      .NMAX(NMAX)
  ) u_lowpass (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_run         (fixed_run),
      .i_mode        (i_mode),
      .i_guard       (i_guard),
      .i_rho         (i_rho),
      .i_valid       (pair_valid && fixed_run),
      .i_old_re      (pair_old_re),
      .i_old_im      (pair_old_im),
      .i_new_re      (pair_new_re),
      .i_new_im      (pair_new_im),
      .i_pos         (pair_pos),
      .o_valid       (lp_valid),
      .o_pos         (lp_pos),
      .o_prod_re     (lp_prod_re),
      .o_prod_im     (lp_prod_im),
      .o_metric_valid(lp_metric_valid),
      .o_metric_pos  (lp_metric_pos),
      .o_metric      (lp_metric),
      .o_term        (lp_term)
  );

  // Window of the guard at the fine position, by centre label. The copies of
  // theta lie at theta - G to theta - 1, and the pass starts at the first
  // theta seen at the input after the request. The window leaves out EDGE
  // products at each end. Their filter taps reach past the guard, where the
  // pair is no copy, and a fine position a sample or two off (as a restored
  // one can be) adds more of them. In a GI 1/32 window of 64 products a single
  // such product can turn the angle by 0.03 rad.
  cfo_state_e cfo_state_r;
  logic [3:0] passes_r;
  logic [3:0] take_count_r;
  logic [POS_W-1:0] theta_r;
  logic theta_valid_r;
  logic [POS_W-1:0] guard_size;
  logic [POS_W-1:0] open_back;
  logic [POS_W-1:0] open_pos;
  logic [POS_W-1:0] take_pos;
  logic lp_take;
  logic lp_close;
  logic signed [SUM_W-1:0] gsum_re_r;
  logic signed [SUM_W-1:0] gsum_im_r;
  logic take_first_r;

  assign guard_size = POS_W'(guard_len(i_mode, i_guard));
  assign open_back = guard_size - POS_W'(EDGE);
  assign open_pos = (theta_r >= open_back) ? theta_r - open_back : theta_r + period_last + 1'b1 - open_back;
  assign take_pos = (theta_r > POS_W'(EDGE)) ? theta_r - POS_W'(EDGE + 1) :
      theta_r + period_last - POS_W'(EDGE);
  assign lp_take = lp_valid && (cfo_state_r == CFO_ACC || (cfo_state_r == CFO_RUN && lp_pos == open_pos));
  assign lp_close = lp_take && lp_pos == take_pos;

  // The pass count is taken with the request, because the verify's single
  // pass is selected by the acquisition state, which may change under it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !fixed_run || i_cfo_abort) begin
      cfo_state_r  <= CFO_IDLE;
      passes_r     <= 4'd1;
      take_count_r <= '0;
      take_first_r <= 1'b0;
    end else begin
      case (cfo_state_r)
        CFO_IDLE: begin
          if (i_cfo_start && theta_valid_r) begin
            cfo_state_r <= CFO_ARMED;
            passes_r    <= passes;
          end
        end
        CFO_ARMED: begin
          if (i_valid && i_pos == theta_r) begin
            cfo_state_r  <= CFO_RUN;
            take_count_r <= '0;
            take_first_r <= 1'b1;
          end
        end
        CFO_RUN: begin
          if (lp_take) begin
            cfo_state_r <= CFO_ACC;
          end
        end
        CFO_ACC: begin
          if (lp_close) begin
            take_count_r <= take_count_r + 1'b1;
            cfo_state_r  <= (take_count_r == passes_r - 1'b1) ? CFO_ANGLE : CFO_RUN;
          end
        end
        CFO_ANGLE: begin
          if (!sum_valid) begin
            cfo_state_r <= CFO_WAIT;
          end
        end
        CFO_WAIT: begin
          if (o_cfo_valid) begin
            cfo_state_r <= CFO_IDLE;
          end
        end
        default: cfo_state_r <= CFO_IDLE;
      endcase
      if (lp_take) begin
        take_first_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (lp_take) begin
      gsum_re_r <= (take_first_r ? '0 : gsum_re_r) + SUM_W'(lp_prod_re);
      gsum_im_r <= (take_first_r ? '0 : gsum_im_r) + SUM_W'(lp_prod_im);
    end
  end

  // Shared CORDIC: metric magnitudes first, the angle in a free clock
  logic angle_issue;
  logic cordic_valid;
  logic signed [CORDIC_W-1:0] cordic_re;
  logic signed [CORDIC_W-1:0] cordic_im;
  logic cordic_out_valid;
  logic signed [ANGLE_W-1:0] cordic_angle;
  // Samples are cut to +-127, so the magnitude never reaches the top bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MAG_W-1:0] cordic_mag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CORDIC_STAGES:0] angle_tag_r;
  logic [CORDIC_STAGES:0] metric_tag_r;

  assign angle_issue = cfo_state_r == CFO_ANGLE && !sum_valid;
  assign cordic_valid = sum_valid || angle_issue;
  assign cordic_re = sum_valid ? CORDIC_W'(gamma_re) : CORDIC_W'(gsum_re_r);
  assign cordic_im = sum_valid ? CORDIC_W'(gamma_im) : CORDIC_W'(gsum_im_r);

  erd_cordic_vec #(
      .IN_W   (CORDIC_W),
      .ANGLE_W(ANGLE_W),
      .STAGES (CORDIC_STAGES)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cordic_valid),
      .i_re   (cordic_re),
      .i_im   (cordic_im),
      .o_valid(cordic_out_valid),
      .o_angle(cordic_angle),
      .o_mag  (cordic_mag)
  );

  // Results are claimed through these tags, which a restart clears, so that
  // whatever is still inside the CORDIC from before is dropped. An abort
  // drops an angle in flight the same way.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !fixed_run) begin
      angle_tag_r  <= '0;
      metric_tag_r <= '0;
    end else begin
      angle_tag_r  <= i_cfo_abort ? '0 : {angle_tag_r[CORDIC_STAGES-1:0], angle_issue};
      metric_tag_r <= {metric_tag_r[CORDIC_STAGES-1:0], sum_valid};
    end
  end

  // Rho term: rho * Phi' / 512 at the CORDIC scale, over two stages
  logic r1_valid_r;
  logic [RHO_PROD_W-1:0] r1_prod_r;
  logic [POS_W-1:0] r1_pos_r;
  logic r2_valid_r;
  logic [RHO_PROD_W+GAIN_FRAC:0] r2_full;
  logic [METRIC_W-1:0] r2_term;

  assign r2_full = (RHO_PROD_W + GAIN_FRAC + 1)'(r1_prod_r) * (RHO_PROD_W + GAIN_FRAC + 1)'(CORDIC_GAIN);
  assign r2_term = METRIC_W'(r2_full >> (RHO_FRAC + GAIN_FRAC));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !fixed_run) begin
      r1_valid_r <= 1'b0;
      r2_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= sum_valid;
      r2_valid_r <= r1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_valid) begin
      r1_prod_r <= RHO_PROD_W'(i_rho) * RHO_PROD_W'(phi);
      r1_pos_r  <= sum_pos;
    end
  end

  // Rho terms wait here for their magnitude
  logic [FIFO_DEPTH-1:0][METRIC_W-1:0] fifo_term_r;
  logic [FIFO_DEPTH-1:0][POS_W-1:0] fifo_pos_r;
  logic [FIFO_AW-1:0] fifo_wr_r;
  logic [FIFO_AW-1:0] fifo_rd_r;
  logic [FIFO_AW:0] fifo_count_r;
  logic fifo_pop;
  logic [POS_W-1:0] r2_pos_r;

  assign fifo_pop = metric_tag_r[CORDIC_STAGES];

  always_ff @(posedge i_clk) begin
    if (r1_valid_r) begin
      r2_pos_r <= r1_pos_r;
    end
    if (r2_valid_r) begin
      fifo_term_r[fifo_wr_r] <= r2_term;
      fifo_pos_r[fifo_wr_r]  <= r2_pos_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !fixed_run) begin
      fifo_wr_r    <= '0;
      fifo_rd_r    <= '0;
      fifo_count_r <= '0;
    end else begin
      if (r2_valid_r) begin
        fifo_wr_r <= fifo_wr_r + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_r <= fifo_rd_r + 1'b1;
      end
      fifo_count_r <= fifo_count_r + (FIFO_AW + 1)'(r2_valid_r) - (FIFO_AW + 1)'(fifo_pop);
    end
  end

  // Metric
  logic metric_valid_r;
  logic [POS_W-1:0] metric_pos_r;
  logic signed [METRIC_W-1:0] metric_r;
  logic [METRIC_W-1:0] term_r;
  logic cfo_valid_r;
  logic signed [ANGLE_W-1:0] cfo_angle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !fixed_run) begin
      metric_valid_r <= 1'b0;
      cfo_valid_r    <= 1'b0;
    end else begin
      metric_valid_r <= fifo_pop;
      cfo_valid_r    <= angle_tag_r[CORDIC_STAGES] && cfo_state_r == CFO_WAIT && !i_cfo_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_pop) begin
      metric_r     <= METRIC_W'(cordic_mag) - fifo_term_r[fifo_rd_r];
      term_r       <= fifo_term_r[fifo_rd_r];
      metric_pos_r <= fifo_pos_r[fifo_rd_r];
    end
    if (angle_tag_r[CORDIC_STAGES]) begin
      cfo_angle_r <= cordic_angle;
    end
  end

  // Coarse and fine timing
  logic fine_valid;
  logic [POS_W-1:0] fine_pos;

  erd_cpc_peak #(
      .NMAX    (NMAX),
      .METRIC_W(METRIC_W)
  ) u_peak (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_run         (fixed_run),
      .i_mode        (i_mode),
      .i_guard       (i_guard),
      .i_l_fine      (i_l_fine),
      .i_valid       (metric_valid_r),
      .i_pos         (metric_pos_r),
      .i_metric      (metric_r),
      .i_term        (term_r),
      .i_lp_valid    (lp_metric_valid),
      .i_lp_pos      (lp_metric_pos),
      .i_lp_metric   (lp_metric),
      .i_lp_term     (lp_term),
      .o_coarse_valid(o_coarse_valid),
      .o_coarse_pos  (o_coarse_pos),
      .o_fine_valid  (fine_valid),
      .o_fine_pos    (fine_pos)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !fixed_run) begin
      theta_valid_r <= 1'b0;
    end else if (fine_valid || i_theta_load) begin
      theta_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fine_valid) begin
      theta_r <= fine_pos;
    end else if (i_theta_load) begin
      theta_r <= i_theta;
    end
  end

  assign o_fine_valid = fine_valid;
  assign o_fine_pos = fine_pos;
  assign o_cfo_valid = cfo_valid_r;
  assign o_cfo_angle = cfo_angle_r;
  assign o_metric_valid = metric_valid_r;
  assign o_metric_pos = metric_pos_r;
  assign o_metric = metric_r;

  // Blind detection
  logic blind_run;
  logic round_start;
  logic [HYPS-1:0] hyp_done;
  logic [HYPS-1:0] hyp_ok;
  logic [HYPS-1:0][SCORE_W:0] hyp_score_metric;
  logic [HYPS-1:0][SCORE_W:0] hyp_score_mag;
  logic [HYPS-1:0][SCORE_W-1:0] hyp_score_phi;

  assign blind_run = i_run && i_auto;

  for (genvar k = 0; k < MODES; k++) begin : g_track
    erd_cpc_track #(
        .LOG_N  (11 + k),
        .GAMMA_W(GAMMA_W),
        .PHI_W  (PHI_W),
        .POS_W  (POS_W),
        .SCORE_W(SCORE_W)
    ) u_track (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_enable      (blind_run),
        .i_round_start (round_start),
        .i_rho         (i_rho),
        .i_l_det       (i_l_det),
        .i_valid       (hyp_valid[k]),
        .i_guard       (hyp_guard[k]),
        .i_gamma_re    (hyp_gamma_re[k]),
        .i_gamma_im    (hyp_gamma_im[k]),
        .i_phi         (hyp_phi[k]),
        .o_done        (hyp_done[4*k+:4]),
        .o_ok          (hyp_ok[4*k+:4]),
        .o_score_metric(hyp_score_metric[4*k+:4]),
        .o_score_mag   (hyp_score_mag[4*k+:4]),
        .o_score_phi   (hyp_score_phi[4*k+:4])
    );
  end

  erd_cpc_detect #(
      .HYPS   (HYPS),
      .SCORE_W(SCORE_W)
  ) u_detect (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (blind_run),
      .i_done        (hyp_done),
      .i_ok          (hyp_ok),
      .i_score_metric(hyp_score_metric),
      .i_score_mag   (hyp_score_mag),
      .i_score_phi   (hyp_score_phi),
      .o_round_start (round_start),
      .o_detect_valid(o_detect_valid),
      .o_detect_mode (o_detect_mode),
      .o_detect_guard(o_detect_guard),
      .o_mon_valid   (o_mon_valid),
      .o_mon_mode    (o_mon_mode),
      .o_mon_guard   (o_mon_guard)
  );

`ifndef SYNTHESIS
  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !fixed_run) r2_valid_r |-> fifo_count_r < (FIFO_AW + 1)'(FIFO_DEPTH))
  else $error("erd_cpc: rho-term FIFO overflow");

  a_fifo_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !fixed_run) fifo_pop |-> fifo_count_r != 0)
  else $error("erd_cpc: magnitude without a rho term");

  a_result_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !fixed_run)
      (angle_tag_r[CORDIC_STAGES] || metric_tag_r[CORDIC_STAGES]) |-> cordic_out_valid)
  else $error("erd_cpc: CORDIC result missing");

  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !fixed_run) !(angle_issue && sum_valid))
  else $error("erd_cpc: angle and magnitude issued together");

  a_cfo_start_with_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !fixed_run)
      i_cfo_start && !i_cfo_abort |-> theta_valid_r && cfo_state_r == CFO_IDLE)
  else $error("erd_cpc: frequency estimate requested without fine timing or while busy");

  // Every pass of the frequency estimate takes exactly one trimmed guard window
  logic [POS_W-1:0] window_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !fixed_run || i_cfo_abort) begin
      window_count_r <= '0;
    end else if (lp_take) begin
      window_count_r <= lp_close ? '0 : window_count_r + 1'b1;
    end
  end

  a_window_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !fixed_run)
      lp_close |-> window_count_r == guard_size - POS_W'(2 * EDGE + 1))
  else $error("erd_cpc: frequency window of %0d products", window_count_r + 1'b1);

  a_detect_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !blind_run) o_detect_valid |-> 32'(o_detect_mode) < MODES)
  else $error("erd_cpc: detected mode outside the build");

  a_monitor_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !blind_run) o_mon_valid |-> 32'(o_mon_mode) < MODES)
  else $error("erd_cpc: monitored mode outside the build");
`endif

endmodule
