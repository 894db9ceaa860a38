// Lag lines and recursive sums of the cyclic-prefix correlator. Each 1x
// sample is cut to 8 bits, paired with the sample N earlier from the sample
// lag line, and the product t and energy l are kept for Ng samples in the
// product lag line, so that gamma and Phi follow equations (2.13) and (2.14)
// of the synchronization thesis with one add and one subtract per sample.
module erd_cpc_sum
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192,
    parameter int unsigned MARK_W = 2,
    parameter int unsigned LAG_SHIFT = 6,
    localparam int unsigned POS_W = $clog2(NMAX + NMAX / 4),
    localparam int unsigned PROD_DEPTH = NMAX / 4,
    localparam int unsigned GAMMA_W = 17 + $clog2(PROD_DEPTH),
    localparam int unsigned PHI_W = 16 + $clog2(PROD_DEPTH)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_run,
    input  mode_e                     i_mode,
    input  guard_e                    i_guard,
    // Samples and their position in the symbol period
    input  logic                      i_valid,
    input  cplx_t                     i_data,
    input  logic        [  POS_W-1:0] i_pos,
    input  logic        [ MARK_W-1:0] i_mark,
    // Sums for the window that starts at o_pos
    output logic                      o_valid,
    output logic        [  POS_W-1:0] o_pos,
    output logic        [ MARK_W-1:0] o_mark,
    output logic signed [GAMMA_W-1:0] o_gamma_re,
    output logic signed [GAMMA_W-1:0] o_gamma_im,
    output logic        [  PHI_W-1:0] o_phi
);

  localparam int unsigned SMP_W = 8;
  localparam int unsigned PROD_W = 16;
  localparam int unsigned SMP_AW = $clog2(NMAX);
  localparam int unsigned PROD_AW = $clog2(PROD_DEPTH);
  localparam int unsigned IN_FULL = MANT_W + 1;
  localparam logic signed [SMP_W-1:0] SMP_MAX = 8'sd127;

  typedef struct packed {
    logic signed [SMP_W-1:0] im;
    logic signed [SMP_W-1:0] re;
  } smp_t;

  typedef struct packed {
    logic [PROD_W-1:0]        energy;
    logic signed [PROD_W-1:0] im;
    logic signed [PROD_W-1:0] re;
  } prod_t;

  // Round and saturate to +-127, so that no product overflows 16 bits
  function automatic logic signed [SMP_W-1:0] cut(logic signed [MANT_W-1:0] value);
    logic signed [IN_FULL-1:0] rounded;
    logic signed [IN_FULL-1:0] scaled;
    rounded = IN_FULL'(value) + IN_FULL'(1 << (LAG_SHIFT - 1));
    scaled  = rounded >>> LAG_SHIFT;
    if (scaled > IN_FULL'(SMP_MAX)) begin
      return SMP_MAX;
    end else if (scaled < -IN_FULL'(SMP_MAX)) begin
      return -SMP_MAX;
    end
    return SMP_W'(scaled);
  endfunction

  function automatic logic signed [PROD_W-1:0] mul(logic signed [SMP_W-1:0] a,
                                                   logic signed [SMP_W-1:0] b);
    return PROD_W'(a) * PROD_W'(b);
  endfunction

  // Sizes of the current mode
  logic [SMP_AW:0] fft_size;
  logic [PROD_AW:0] guard_size;
  logic [SMP_AW-1:0] smp_mask;
  logic [PROD_AW-1:0] prod_mask;
  logic [POS_W-1:0] period_last;

  assign fft_size = (SMP_AW + 1)'(fft_n(i_mode));
  assign guard_size = (PROD_AW + 1)'(guard_len(i_mode, i_guard));
  assign smp_mask = SMP_AW'(fft_size - 1'b1);
  assign prod_mask = PROD_AW'((fft_size >> 2) - 1'b1);
  assign period_last = POS_W'(fft_size) + POS_W'(guard_size) - 1'b1;

  // Stage 0: sample lag line read, the new sample written a clock later
  logic [SMP_AW-1:0] smp_addr_r;
  logic [SMP_AW:0] smp_count_r;
  logic smp_full;
  smp_t smp_new;
  smp_t smp_old;
  logic [2*SMP_W-1:0] smp_rdata;
  logic s1_valid_r;
  logic s1_full_r;
  smp_t s1_new_r;
  logic [POS_W-1:0] s1_pos_r;
  logic [MARK_W-1:0] s1_mark_r;

  assign smp_full = smp_count_r == fft_size;
  assign smp_new.re = cut(i_data.re);
  assign smp_new.im = cut(i_data.im);
  assign smp_old = smp_t'(smp_rdata);

  erd_ram_sp #(
      .WIDTH(2 * SMP_W),
      .DEPTH(NMAX)
  ) u_smp_lag (
      .i_clk  (i_clk),
      .i_en   (i_valid || s1_valid_r),
      .i_we   (s1_valid_r),
      .i_addr (smp_addr_r),
      .i_wdata(s1_new_r),
      .o_rdata(smp_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      s1_valid_r  <= 1'b0;
      smp_addr_r  <= '0;
      smp_count_r <= '0;
    end else begin
      s1_valid_r <= i_valid;
      if (s1_valid_r) begin
        smp_addr_r <= (smp_addr_r + 1'b1) & smp_mask;
        if (!smp_full) begin
          smp_count_r <= smp_count_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_new_r  <= smp_new;
      s1_full_r <= smp_full;
      s1_pos_r  <= (i_pos == period_last) ? '0 : i_pos + 1'b1;
      s1_mark_r <= i_mark;
    end
  end

  // Stage 1: t(n) = r(n) r*(n+N) and l(n) = |r(n)|^2 + |r(n+N)|^2
  logic s2_valid_r;
  prod_t s2_prod_r;
  logic [POS_W-1:0] s2_pos_r;
  logic [MARK_W-1:0] s2_mark_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r && s1_full_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_prod_r.re <= mul(smp_old.re, s1_new_r.re) + mul(smp_old.im, s1_new_r.im);
      s2_prod_r.im <= mul(smp_old.im, s1_new_r.re) - mul(smp_old.re, s1_new_r.im);
      s2_prod_r.energy <= mul(
          smp_old.re, smp_old.re
      ) + mul(
          smp_old.im, smp_old.im
      ) + mul(
          s1_new_r.re, s1_new_r.re
      ) + mul(
          s1_new_r.im, s1_new_r.im
      );
      s2_pos_r <= s1_pos_r;
      s2_mark_r <= s1_mark_r;
    end
  end

  // Stage 2: product lag line read Ng behind, the new product written a clock later
  logic [PROD_AW-1:0] prod_addr_r;
  logic [PROD_AW:0] prod_count_r;
  logic prod_full;
  logic prod_ready;
  logic [$bits(prod_t)-1:0] prod_rdata;
  prod_t prod_old;
  logic s3_valid_r;
  logic s3_full_r;
  logic s3_ready_r;
  prod_t s3_prod_r;
  logic [POS_W-1:0] s3_pos_r;
  logic [MARK_W-1:0] s3_mark_r;

  assign prod_full  = prod_count_r == guard_size;
  assign prod_ready = prod_count_r >= guard_size - 1'b1;

  erd_ram_sp #(
      .WIDTH($bits(prod_t)),
      .DEPTH(PROD_DEPTH)
  ) u_prod_lag (
      .i_clk  (i_clk),
      .i_en   (s2_valid_r || s3_valid_r),
      .i_we   (s3_valid_r),
      .i_addr (s3_valid_r ? prod_addr_r : (prod_addr_r - PROD_AW'(guard_size)) & prod_mask),
      .i_wdata(s3_prod_r),
      .o_rdata(prod_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      s3_valid_r   <= 1'b0;
      prod_addr_r  <= '0;
      prod_count_r <= '0;
    end else begin
      s3_valid_r <= s2_valid_r;
      if (s3_valid_r) begin
        prod_addr_r <= (prod_addr_r + 1'b1) & prod_mask;
        if (!prod_full) begin
          prod_count_r <= prod_count_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_prod_r  <= s2_prod_r;
      s3_full_r  <= prod_full;
      s3_ready_r <= prod_ready;
      s3_pos_r   <= s2_pos_r;
      s3_mark_r  <= s2_mark_r;
    end
  end

  // Stage 3: recursive sums
  // The lag lines are not cleared on a restart, so the product that leaves
  // the window counts as zero until Ng products have entered.
  logic signed [GAMMA_W-1:0] gamma_re_r;
  logic signed [GAMMA_W-1:0] gamma_im_r;
  logic [PHI_W-1:0] phi_r;
  logic signed [PROD_W-1:0] old_re;
  logic signed [PROD_W-1:0] old_im;
  logic [PROD_W-1:0] old_energy;
  logic valid_r;
  logic [POS_W-1:0] pos_r;
  logic [MARK_W-1:0] mark_r;

  assign prod_old = prod_t'(prod_rdata);
  assign old_re = s3_full_r ? prod_old.re : '0;
  assign old_im = s3_full_r ? prod_old.im : '0;
  assign old_energy = s3_full_r ? prod_old.energy : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      valid_r    <= 1'b0;
      gamma_re_r <= '0;
      gamma_im_r <= '0;
      phi_r      <= '0;
    end else begin
      valid_r <= s3_valid_r && s3_ready_r;
      if (s3_valid_r) begin
        gamma_re_r <= gamma_re_r + GAMMA_W'(s3_prod_r.re) - GAMMA_W'(old_re);
        gamma_im_r <= gamma_im_r + GAMMA_W'(s3_prod_r.im) - GAMMA_W'(old_im);
        phi_r      <= phi_r + PHI_W'(s3_prod_r.energy) - PHI_W'(old_energy);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      pos_r  <= s3_pos_r;
      mark_r <= s3_mark_r;
    end
  end

  assign o_valid = valid_r;
  assign o_pos = pos_r;
  assign o_mark = mark_r;
  assign o_gamma_re = gamma_re_r;
  assign o_gamma_im = gamma_im_r;
  assign o_phi = phi_r;

`ifndef SYNTHESIS
  // Every stage is one clock, so two samples must never be adjacent
  a_sample_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_valid |-> !s1_valid_r && !s2_valid_r && !s3_valid_r)
  else $error("erd_cpc_sum: samples closer than four clocks");

  a_mode_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) fft_n(i_mode) <= NMAX)
  else $error("erd_cpc_sum: mode larger than NMAX");

  a_pos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_valid |-> i_pos <= period_last)
  else $error("erd_cpc_sum: sample position %0d outside the period", i_pos);
`endif

endmodule
