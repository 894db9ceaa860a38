// Low-pass timing metric for the fine search. We keep recursive sums of the
// third-band products over the guard window of i_mode and i_guard and turn
// them into |gamma| - rho*Phi with a shift-and-add magnitude, scaled to the
// CORDIC gain of the full-band metric. Under a sampling clock offset the
// full-band correlation at the shifted copy nearly cancels in 8K, while this
// one stays coherent, and fine timing adds the two metrics.
module erd_cpc_lpsum
  import erd_pkg::*;
#(
    parameter  int unsigned NMAX    = 8192,
    localparam int unsigned POS_W   = $clog2(NMAX + NMAX / 4),
    localparam int unsigned PROD_W  = 16,
    localparam int unsigned GAMMA_W = 17 + $clog2(NMAX / 4),
    localparam int unsigned PHI_W   = 16 + $clog2(NMAX / 4),
    localparam int unsigned LP_W    = GAMMA_W + 1
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_run,
    input  mode_e                    i_mode,
    input  guard_e                   i_guard,
    input  logic        [       7:0] i_rho,
    // Low-pass product, labelled with the position of its new sample
    input  logic                     i_valid,
    input  logic        [ POS_W-1:0] i_pos,
    input  logic signed [PROD_W-1:0] i_prod_re,
    input  logic signed [PROD_W-1:0] i_prod_im,
    input  logic        [PROD_W-1:0] i_prod_energy,
    // Metric of the window that starts at o_pos
    output logic                     o_valid,
    output logic        [ POS_W-1:0] o_pos,
    output logic signed [  LP_W-1:0] o_metric
);

  localparam int unsigned DEPTH = NMAX / 4;
  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned MAG_W = GAMMA_W + 1;
  localparam int unsigned RHO_PROD_W = PHI_W + 8;
  localparam int unsigned RHO_FRAC = 9;
  localparam int unsigned GAIN_FRAC = 14;
  localparam int unsigned DIFF_W = GAMMA_W + 2;
  localparam int unsigned SCALED_W = DIFF_W + GAIN_FRAC + 1;

  // CORDIC gain 1.64676 in Q2.14, as in erd_cpc
  localparam logic [GAIN_FRAC:0] CORDIC_GAIN = 15'd26981;

  typedef struct packed {
    logic [PROD_W-1:0]        energy;
    logic signed [PROD_W-1:0] im;
    logic signed [PROD_W-1:0] re;
  } prod_t;

  logic [POS_W-1:0] period_last;
  logic [AW:0] guard_size;

  assign period_last = POS_W'(fft_n(i_mode) + guard_len(i_mode, i_guard) - 1);
  assign guard_size  = (AW + 1)'(guard_len(i_mode, i_guard));

  // Read of the leaving product
  logic update_r;
  prod_t new_r;
  logic [POS_W-1:0] pos_r;
  logic [AW-1:0] addr_r;
  logic [AW:0] count_r;
  logic [AW-1:0] read_addr;
  logic [$bits(prod_t)-1:0] rdata;
  prod_t old_prod;

  assign read_addr = addr_r - AW'(guard_size);
  assign old_prod  = prod_t'(rdata);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      update_r <= 1'b0;
    end else begin
      update_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      new_r.re     <= i_prod_re;
      new_r.im     <= i_prod_im;
      new_r.energy <= i_prod_energy;
      pos_r        <= (i_pos == period_last) ? '0 : i_pos + 1'b1;
    end
  end

  erd_ram_sp #(
      .WIDTH($bits(prod_t)),
      .DEPTH(DEPTH)
  ) u_prod_lag (
      .i_clk  (i_clk),
      .i_en   (i_valid || update_r),
      .i_we   (update_r),
      .i_addr (update_r ? addr_r : read_addr),
      .i_wdata(new_r),
      .o_rdata(rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      addr_r  <= '0;
      count_r <= '0;
    end else if (update_r) begin
      addr_r <= addr_r + 1'b1;
      if (count_r != (AW + 1)'(DEPTH)) begin
        count_r <= count_r + 1'b1;
      end
    end
  end

  // Sum update. The lag line is not cleared on a restart, so the leaving
  // product counts as zero until the window has filled.
  logic full;
  logic signed [PROD_W-1:0] old_re;
  logic signed [PROD_W-1:0] old_im;
  logic [PROD_W-1:0] old_energy;
  logic signed [GAMMA_W-1:0] gamma_re_r;
  logic signed [GAMMA_W-1:0] gamma_im_r;
  logic [PHI_W-1:0] phi_r;
  logic [POS_W-1:0] sum_pos_r;
  logic sum_valid_r;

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
        gamma_re_r <= gamma_re_r + GAMMA_W'(new_r.re) - GAMMA_W'(old_re);
        gamma_im_r <= gamma_im_r + GAMMA_W'(new_r.im) - GAMMA_W'(old_im);
        phi_r      <= phi_r + PHI_W'(new_r.energy) - PHI_W'(old_energy);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (update_r) begin
      sum_pos_r <= pos_r;
    end
  end

  // Magnitude and rho term, one step per clock
  logic [4:1] stage_r;
  logic [GAMMA_W-1:0] abs_re_r;
  logic [GAMMA_W-1:0] abs_im_r;
  logic [RHO_PROD_W-1:0] rho_prod;
  logic [RHO_PROD_W-RHO_FRAC-1:0] rho_term;
  logic [GAMMA_W-1:0] large_r;
  logic [GAMMA_W-1:0] small_r;
  logic [RHO_PROD_W-RHO_FRAC-1:0] term_r;
  logic [RHO_PROD_W-RHO_FRAC-1:0] term_1_r;
  logic [RHO_PROD_W-RHO_FRAC-1:0] term_2_r;
  logic [MAG_W-1:0] approx;
  logic [MAG_W-1:0] mag_r;
  logic signed [DIFF_W-1:0] diff_r;
  logic signed [SCALED_W-1:0] scaled;
  logic signed [LP_W-1:0] metric_r;
  logic [POS_W-1:0] stage_pos_r[4];

  assign rho_prod = RHO_PROD_W'(i_rho) * RHO_PROD_W'(phi_r);
  assign rho_term = (RHO_PROD_W - RHO_FRAC)'(rho_prod >> RHO_FRAC);
  assign approx   = MAG_W'(large_r) - MAG_W'(large_r >> 3) + MAG_W'(small_r >> 1);
  assign scaled   = SCALED_W'(diff_r) * $signed({1'b0, CORDIC_GAIN});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[3:1], sum_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_valid_r) begin
      abs_re_r       <= GAMMA_W'(gamma_re_r < 0 ? -gamma_re_r : gamma_re_r);
      abs_im_r       <= GAMMA_W'(gamma_im_r < 0 ? -gamma_im_r : gamma_im_r);
      term_r         <= rho_term;
      stage_pos_r[0] <= sum_pos_r;
    end
    if (stage_r[1]) begin
      large_r        <= (abs_re_r > abs_im_r) ? abs_re_r : abs_im_r;
      small_r        <= (abs_re_r > abs_im_r) ? abs_im_r : abs_re_r;
      term_1_r       <= term_r;
      stage_pos_r[1] <= stage_pos_r[0];
    end
    if (stage_r[2]) begin
      mag_r          <= (approx > MAG_W'(large_r)) ? approx : MAG_W'(large_r);
      term_2_r       <= term_1_r;
      stage_pos_r[2] <= stage_pos_r[1];
    end
    if (stage_r[3]) begin
      diff_r         <= DIFF_W'(mag_r) - DIFF_W'(term_2_r);
      stage_pos_r[3] <= stage_pos_r[2];
    end
    // Samples are cut to +-127, so even 1.38 |gamma| times the gain fits LP_W bits
    if (stage_r[4]) begin
      metric_r <= LP_W'(scaled >>> GAIN_FRAC);
      o_pos    <= stage_pos_r[3];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= stage_r[4];
    end
  end

  assign o_metric = metric_r;

`ifndef SYNTHESIS
  a_one_product_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_valid |-> !update_r)
  else $error("erd_cpc_lpsum: products in consecutive clocks");

  a_guard_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) guard_size <= (AW + 1)'(DEPTH))
  else $error("erd_cpc_lpsum: guard window past the lag line");
`endif

endmodule
