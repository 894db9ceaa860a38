// Both samples of every lag-N pair pass the same 17-tap third-band FIR before
// the product r(n) r*(n+N) is formed, so the correlation stays positive when a
// sampling clock offset moves the copy of the prefix by a sample or two. The
// products feed the fractional frequency estimate, and their recursive sums
// over the guard window give a second timing metric |gamma| - rho*Phi, which
// timing falls back on when the full-band correlation has faded. One
// multiplier per real lane works through the seven coefficients of the folded
// filter in the eight clocks between samples.
module erd_cpc_lowpass
  import erd_pkg::*;
#(
    parameter  int unsigned NMAX     = 8192,
    localparam int unsigned POS_W    = $clog2(NMAX + NMAX / 4),
    localparam int unsigned SMP_W    = 8,
    localparam int unsigned PROD_W   = 16,
    localparam int unsigned METRIC_W = 17 + $clog2(NMAX / 4)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_run,
    input  mode_e                      i_mode,
    input  guard_e                     i_guard,
    input  logic        [         7:0] i_rho,
    // Lag-N pair, old = r(n), new = r(n+N), labelled with the position of new
    input  logic                       i_valid,
    input  logic signed [   SMP_W-1:0] i_old_re,
    input  logic signed [   SMP_W-1:0] i_old_im,
    input  logic signed [   SMP_W-1:0] i_new_re,
    input  logic signed [   SMP_W-1:0] i_new_im,
    input  logic        [   POS_W-1:0] i_pos,
    // Filtered product, labelled with the position of its centre tap
    output logic                       o_valid,
    output logic        [   POS_W-1:0] o_pos,
    output logic signed [  PROD_W-1:0] o_prod_re,
    output logic signed [  PROD_W-1:0] o_prod_im,
    // Metric and its rho term for the window that starts at o_metric_pos
    output logic                       o_metric_valid,
    output logic        [   POS_W-1:0] o_metric_pos,
    output logic signed [METRIC_W-1:0] o_metric,
    output logic        [METRIC_W-1:0] o_term
);

  localparam int unsigned TAPS = 17;
  localparam int unsigned DELAY = (TAPS - 1) / 2;
  localparam int unsigned TERMS = 7;
  localparam int unsigned TERM_IW = $clog2(TERMS);
  localparam int unsigned TAP_W = 11;
  localparam int unsigned COEF_FRAC = 10;
  localparam int unsigned LANES = 4;
  localparam int unsigned PRE_W = SMP_W + 1;
  localparam int unsigned MUL_W = PRE_W + TAP_W;
  localparam int unsigned ACC_W = MUL_W + 3;
  localparam int unsigned FILL_W = $clog2(TAPS + 1);
  localparam logic signed [SMP_W-1:0] SMP_MAX = 8'sd127;

  // Third-band taps in Q10 from gen_lowpass_taps.py, centre first. The zero
  // taps at offsets 3 and 6 are skipped.
  localparam int unsigned TERM_OFFSET[TERMS] = '{0, 1, 2, 4, 5, 7, 8};
  localparam logic signed [TAP_W-1:0] TERM_COEF[TERMS] = '{
      11'sd342,
      11'sd273,
      11'sd123,
      -11'sd39,
      -11'sd22,
      11'sd5,
      11'sd1
  };

  // Lanes: old re, old im, new re, new im
  logic signed [SMP_W-1:0] lane_in[LANES];
  logic signed [SMP_W-1:0] taps_r [LANES] [TAPS];

  assign lane_in = '{i_old_re, i_old_im, i_new_re, i_new_im};

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        taps_r[lane][0] <= lane_in[lane];
        for (int unsigned t = 1; t < TAPS; t++) begin
          taps_r[lane][t] <= taps_r[lane][t-1];
        end
      end
    end
  end

  // Fill count after a restart, so that stale taps never reach the output
  logic [FILL_W-1:0] fill_r;
  logic filled;

  assign filled = fill_r == FILL_W'(TAPS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      fill_r <= '0;
    end else if (i_valid && !filled) begin
      fill_r <= fill_r + 1'b1;
    end
  end

  // Centre label, period wrap included
  logic [POS_W-1:0] period_last;
  logic [POS_W-1:0] centre_pos;
  logic [POS_W-1:0] pos_r;

  assign period_last = POS_W'(fft_n(i_mode) + guard_len(i_mode, i_guard) - 1);
  assign centre_pos = (i_pos >= POS_W'(DELAY)) ? i_pos - POS_W'(DELAY) : i_pos + period_last + 1'b1 - POS_W'(DELAY);

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      pos_r <= centre_pos;
    end
  end

  // Term sequencer, one term per clock after the shift
  logic busy_r;
  logic [TERM_IW-1:0] term_r;
  logic term_last;

  assign term_last = term_r == TERM_IW'(TERMS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      busy_r <= 1'b0;
      term_r <= '0;
    end else if (i_valid) begin
      busy_r <= filled || fill_r == FILL_W'(TAPS - 1);
      term_r <= '0;
    end else if (busy_r) begin
      busy_r <= !term_last;
      term_r <= term_r + 1'b1;
    end
  end

  // Fold: centre tap alone, otherwise the two taps at the same offset
  logic signed [PRE_W-1:0] pre_r[LANES];
  logic signed [TAP_W-1:0] coef_r;
  logic pre_valid_r;
  logic pre_first_r;
  logic pre_last_r;

  always_ff @(posedge i_clk) begin
    if (busy_r) begin
      coef_r <= TERM_COEF[term_r];
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (term_r == '0) begin
          pre_r[lane] <= PRE_W'(taps_r[lane][DELAY]);
        end else begin
          pre_r[lane] <= PRE_W'(taps_r[lane][DELAY-TERM_OFFSET[term_r]]) +
              PRE_W'(taps_r[lane][DELAY+TERM_OFFSET[term_r]]);
        end
      end
    end
  end

  // Multiply and accumulate
  logic signed [MUL_W-1:0] mul_r[LANES];
  logic signed [ACC_W-1:0] acc_r[LANES];
  logic mul_valid_r;
  logic mul_first_r;
  logic mul_last_r;
  logic acc_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      pre_valid_r <= 1'b0;
      mul_valid_r <= 1'b0;
      acc_done_r  <= 1'b0;
    end else begin
      pre_valid_r <= busy_r;
      mul_valid_r <= pre_valid_r;
      acc_done_r  <= mul_valid_r && mul_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pre_first_r <= term_r == '0;
    pre_last_r  <= term_last;
    mul_first_r <= pre_first_r;
    mul_last_r  <= pre_last_r;
    if (pre_valid_r) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        mul_r[lane] <= MUL_W'(pre_r[lane]) * MUL_W'(coef_r);
      end
    end
    if (mul_valid_r) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        acc_r[lane] <= (mul_first_r ? '0 : acc_r[lane]) + ACC_W'(mul_r[lane]);
      end
    end
  end

  // Round and saturate back to the 8-bit sample scale
  function automatic logic signed [SMP_W-1:0] rescale(logic signed [ACC_W-1:0] value);
    logic signed [ACC_W-1:0] scaled;
    scaled = (value + ACC_W'(1 << (COEF_FRAC - 1))) >>> COEF_FRAC;
    if (scaled > ACC_W'(SMP_MAX)) begin
      return SMP_MAX;
    end else if (scaled < -ACC_W'(SMP_MAX)) begin
      return -SMP_MAX;
    end
    return SMP_W'(scaled);
  endfunction

  logic signed [SMP_W-1:0] filtered_r[LANES];
  logic filtered_valid_r;
  logic [POS_W-1:0] filtered_pos_r;
  logic [POS_W-1:0] term_pos_r;

  // The label moves on with the last term, since the next pair may arrive
  // before the sum is done
  always_ff @(posedge i_clk) begin
    if (busy_r && term_last) begin
      term_pos_r <= pos_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      filtered_valid_r <= 1'b0;
    end else begin
      filtered_valid_r <= acc_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_done_r) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        filtered_r[lane] <= rescale(acc_r[lane]);
      end
      filtered_pos_r <= term_pos_r;
    end
  end

  // Product old * conj(new), as in the unfiltered sums
  function automatic logic signed [PROD_W-1:0] mul(logic signed [SMP_W-1:0] a,
                                                   logic signed [SMP_W-1:0] b);
    return PROD_W'(a) * PROD_W'(b);
  endfunction

  logic prod_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= filtered_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (filtered_valid_r) begin
      o_prod_re <= mul(filtered_r[0], filtered_r[2]) + mul(filtered_r[1], filtered_r[3]);
      o_prod_im <= mul(filtered_r[1], filtered_r[2]) - mul(filtered_r[0], filtered_r[3]);
      o_pos     <= filtered_pos_r;
    end
  end

  assign o_valid = prod_valid_r;

  // Energy of the filtered pair
  logic [PROD_W-1:0] energy_r;

  always_ff @(posedge i_clk) begin
    if (filtered_valid_r) begin
      energy_r <= $unsigned(mul(filtered_r[0], filtered_r[0])) + $unsigned(
          mul(filtered_r[1], filtered_r[1])) + $unsigned(mul(filtered_r[2], filtered_r[2])) +
          $unsigned(mul(filtered_r[3], filtered_r[3]));
    end
  end

  // Product lag line of the guard window, read at o_valid and written a clock later
  localparam int unsigned DEPTH = NMAX / 4;
  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned GAMMA_W = 17 + $clog2(NMAX / 4);
  localparam int unsigned PHI_W = 16 + $clog2(NMAX / 4);
  localparam int unsigned RHO_PROD_W = PHI_W + 8;
  localparam int unsigned RHO_FRAC = 9;

  typedef struct packed {
    logic [PROD_W-1:0]        energy;
    logic signed [PROD_W-1:0] im;
    logic signed [PROD_W-1:0] re;
  } lag_t;

  logic [AW:0] guard_size;
  logic update_r;
  logic [AW-1:0] addr_r;
  logic [AW:0] count_r;
  lag_t new_prod;
  logic [$bits(lag_t)-1:0] rdata;
  lag_t old_prod;
  logic [POS_W-1:0] start_pos;

  assign guard_size = (AW + 1)'(guard_len(i_mode, i_guard));
  assign new_prod.re = o_prod_re;
  assign new_prod.im = o_prod_im;
  assign new_prod.energy = energy_r;
  assign old_prod = lag_t'(rdata);
  assign start_pos = (o_pos == period_last) ? '0 : o_pos + 1'b1;

  erd_ram_sp #(
      .WIDTH($bits(lag_t)),
      .DEPTH(DEPTH)
  ) u_prod_lag (
      .i_clk  (i_clk),
      .i_en   (prod_valid_r || update_r),
      .i_we   (update_r),
      .i_addr (update_r ? addr_r : addr_r - AW'(guard_size)),
      .i_wdata(new_prod),
      .o_rdata(rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      update_r <= 1'b0;
      addr_r   <= '0;
      count_r  <= '0;
    end else begin
      update_r <= prod_valid_r;
      if (update_r) begin
        addr_r <= addr_r + 1'b1;
        if (count_r != (AW + 1)'(DEPTH)) begin
          count_r <= count_r + 1'b1;
        end
      end
    end
  end

  // Recursive sums. The lag line is not cleared on a restart, so the leaving
  // product counts as zero until the window has filled.
  logic full;
  logic signed [PROD_W-1:0] old_re;
  logic signed [PROD_W-1:0] old_im;
  logic [PROD_W-1:0] old_energy;
  logic signed [GAMMA_W-1:0] gamma_re_r;
  logic signed [GAMMA_W-1:0] gamma_im_r;
  logic [PHI_W-1:0] phi_r;
  logic sum_valid_r;
  logic [POS_W-1:0] sum_pos_r;

  assign full = count_r >= guard_size;
  assign old_re = full ? old_prod.re : '0;
  assign old_im = full ? old_prod.im : '0;
  assign old_energy = full ? old_prod.energy : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      gamma_re_r  <= '0;
      gamma_im_r  <= '0;
      phi_r       <= '0;
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= update_r && count_r + 1'b1 >= guard_size;
      if (update_r) begin
        gamma_re_r <= gamma_re_r + GAMMA_W'(new_prod.re) - GAMMA_W'(old_re);
        gamma_im_r <= gamma_im_r + GAMMA_W'(new_prod.im) - GAMMA_W'(old_im);
        phi_r      <= phi_r + PHI_W'(new_prod.energy) - PHI_W'(old_energy);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (update_r) begin
      sum_pos_r <= start_pos;
    end
  end

  // Magnitude by shift and add, max(L, 7/8 L + S/2), within -2.8 % and +0.8 %
  logic [2:1] mag_stage_r;
  logic [GAMMA_W-1:0] abs_re_r;
  logic [GAMMA_W-1:0] abs_im_r;
  logic [GAMMA_W-1:0] large_r;
  logic [GAMMA_W-1:0] small_r;
  logic [GAMMA_W:0] approx;
  logic [RHO_PROD_W-1:0] rho_prod;
  logic [METRIC_W-1:0] rho_term_r[3];
  logic [POS_W-1:0] mag_pos_r[3];
  logic signed [METRIC_W-1:0] metric_r;
  logic [GAMMA_W:0] mag;

  assign rho_prod = RHO_PROD_W'(i_rho) * RHO_PROD_W'(phi_r);
  assign approx = (GAMMA_W + 1)'(large_r) - (GAMMA_W + 1)'(large_r >> 3) + (GAMMA_W + 1)'(small_r >> 1);
  assign mag = (approx > (GAMMA_W + 1)'(large_r)) ? approx : (GAMMA_W + 1)'(large_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      mag_stage_r    <= '0;
      o_metric_valid <= 1'b0;
    end else begin
      mag_stage_r    <= {mag_stage_r[1], sum_valid_r};
      o_metric_valid <= mag_stage_r[2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_valid_r) begin
      abs_re_r      <= GAMMA_W'(gamma_re_r < 0 ? -gamma_re_r : gamma_re_r);
      abs_im_r      <= GAMMA_W'(gamma_im_r < 0 ? -gamma_im_r : gamma_im_r);
      rho_term_r[0] <= METRIC_W'(rho_prod >> RHO_FRAC);
      mag_pos_r[0]  <= sum_pos_r;
    end
    if (mag_stage_r[1]) begin
      large_r       <= (abs_re_r > abs_im_r) ? abs_re_r : abs_im_r;
      small_r       <= (abs_re_r > abs_im_r) ? abs_im_r : abs_re_r;
      rho_term_r[1] <= rho_term_r[0];
      mag_pos_r[1]  <= mag_pos_r[0];
    end
    if (mag_stage_r[2]) begin
      metric_r      <= METRIC_W'(mag) - rho_term_r[1];
      rho_term_r[2] <= rho_term_r[1];
      mag_pos_r[2]  <= mag_pos_r[1];
    end
  end

  assign o_metric_pos = mag_pos_r[2];
  assign o_metric = metric_r;
  assign o_term = rho_term_r[2];

`ifndef SYNTHESIS
  // The sequencer must finish before the next shift moves the taps
  a_terms_before_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_valid |-> !busy_r)
  else $error("erd_cpc_lowpass: pairs closer than eight clocks");

  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) fill_r <= FILL_W'(TAPS))
  else $error("erd_cpc_lowpass: fill count past the taps");

  a_pos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) o_valid |-> o_pos <= period_last)
  else $error("erd_cpc_lowpass: centre label outside the period");

  a_guard_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) guard_size <= (AW + 1)'(DEPTH))
  else $error("erd_cpc_lowpass: guard window past the lag line");

  a_magnitude_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) mag_stage_r[2] |-> mag < (GAMMA_W + 1)'(1 << (METRIC_W - 1)))
  else $error("erd_cpc_lowpass: magnitude past the metric width");
`endif

endmodule
