// Lag lines and recursive sums of the cyclic-prefix correlator for every
// (N, guard) hypothesis of the build. Each 1x sample is cut to 8 bits and
// written into one sample lag line of NMAX words, from which the sample N
// earlier is read for every FFT size in turn. One shared multiplier set
// forms t and l per size, and a product lag line per size keeps the sums of
// its four guard windows (erd_cpc_lag). The sums of i_mode and i_guard also
// leave on the fixed stream, labelled with the position of the window start,
// and the sample pairs of i_mode leave raw for the low-pass frequency path.
module erd_cpc_sum
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192,
    parameter int unsigned LAG_SHIFT = 6,
    localparam int unsigned POS_W = $clog2(NMAX + NMAX / 4),
    localparam int unsigned MODES = $clog2(NMAX) - 10,
    localparam int unsigned GAMMA_W = 17 + $clog2(NMAX / 4),
    localparam int unsigned PHI_W = 16 + $clog2(NMAX / 4)
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_run,
    input  mode_e                                  i_mode,
    input  guard_e                                 i_guard,
    // Samples and their position in the symbol period
    input  logic                                   i_valid,
    input  cplx_t                                  i_data,
    input  logic        [  POS_W-1:0]              i_pos,
    // Lag-N pair of i_mode, old = r(n) and new = r(n+N) at the position of new
    output logic                                   o_pair_valid,
    output logic signed [        7:0]              o_pair_old_re,
    output logic signed [        7:0]              o_pair_old_im,
    output logic signed [        7:0]              o_pair_new_re,
    output logic signed [        7:0]              o_pair_new_im,
    output logic        [  POS_W-1:0]              o_pair_pos,
    // Sums of i_mode and i_guard for the window that starts at o_pos
    output logic                                   o_valid,
    output logic        [  POS_W-1:0]              o_pos,
    output logic signed [GAMMA_W-1:0]              o_gamma_re,
    output logic signed [GAMMA_W-1:0]              o_gamma_im,
    output logic        [  PHI_W-1:0]              o_phi,
    // Sums of every hypothesis, one guard per clock for each FFT size
    output logic        [  MODES-1:0]              o_hyp_valid,
    output logic        [  MODES-1:0][        1:0] o_hyp_guard,
    output logic signed [  MODES-1:0][GAMMA_W-1:0] o_hyp_gamma_re,
    output logic signed [  MODES-1:0][GAMMA_W-1:0] o_hyp_gamma_im,
    output logic        [  MODES-1:0][  PHI_W-1:0] o_hyp_phi
);

  localparam int unsigned SMP_W = 8;
  localparam int unsigned PROD_W = 16;
  localparam int unsigned SMP_AW = $clog2(NMAX);
  localparam int unsigned IN_FULL = MANT_W + 1;
  localparam logic signed [SMP_W-1:0] SMP_MAX = 8'sd127;
  // Slot of the sample lag write, after the reads of the three sizes
  localparam int unsigned WRITE_SLOT = 3;
  localparam int unsigned SLOTS = 9;
  localparam int unsigned MODE_IW = (MODES > 1) ? $clog2(MODES) : 1;

  typedef struct packed {
    logic signed [SMP_W-1:0] im;
    logic signed [SMP_W-1:0] re;
  } smp_t;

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

  // Slots after a sample, slot 0 being the clock of i_valid
  logic [SLOTS-1:0] slot;
  logic [SLOTS-1:1] slot_r;

  assign slot = {slot_r, i_valid};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      slot_r <= '0;
    end else begin
      slot_r <= slot[SLOTS-2:0];
    end
  end

  // Fixed stream label
  logic [POS_W-1:0] period_last;
  logic [POS_W-1:0] pos_r;
  logic [POS_W-1:0] pair_pos_r;

  assign period_last = POS_W'(fft_n(i_mode) + guard_len(i_mode, i_guard) - 1);

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      pos_r      <= (i_pos == period_last) ? '0 : i_pos + 1'b1;
      pair_pos_r <= i_pos;
    end
  end

  // Sample lag line: size k reads in slot k, the new sample is written in slot 3
  logic [SMP_AW-1:0] smp_addr_r;
  logic [SMP_AW:0] smp_count_r;
  logic [MODES-1:0] smp_read;
  logic [MODES-1:0] full_r;
  logic [SMP_AW-1:0] smp_read_addr;
  logic smp_write;
  smp_t smp_new;
  smp_t new_r;
  smp_t smp_old;
  logic [2*SMP_W-1:0] smp_rdata;

  assign smp_new.re = cut(i_data.re);
  assign smp_new.im = cut(i_data.im);
  assign smp_old = smp_t'(smp_rdata);
  assign smp_write = slot[WRITE_SLOT];

  always_comb begin
    smp_read_addr = smp_addr_r;
    for (int unsigned k = 0; k < MODES; k++) begin
      smp_read[k] = slot[k];
      if (slot[k]) begin
        smp_read_addr = smp_addr_r - SMP_AW'(1 << (11 + k));
      end
    end
  end

  erd_ram_sp #(
      .WIDTH(2 * SMP_W),
      .DEPTH(NMAX)
  ) u_smp_lag (
      .i_clk  (i_clk),
      .i_en   ((|smp_read) || smp_write),
      .i_we   (smp_write),
      .i_addr (smp_write ? smp_addr_r : smp_read_addr),
      .i_wdata(new_r),
      .o_rdata(smp_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      smp_addr_r  <= '0;
      smp_count_r <= '0;
    end else if (smp_write) begin
      smp_addr_r <= smp_addr_r + 1'b1;
      if (smp_count_r != (SMP_AW + 1)'(NMAX)) begin
        smp_count_r <= smp_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      new_r <= smp_new;
      for (int unsigned k = 0; k < MODES; k++) begin
        full_r[k] <= smp_count_r >= (SMP_AW + 1)'(1 << (11 + k));
      end
    end
  end

  // Products t(n) = r(n) r*(n+N) and l(n) = |r(n)|^2 + |r(n+N)|^2, size k in slot k + 1
  logic signed [MODES-1:0][PROD_W-1:0] prod_re_r;
  logic signed [MODES-1:0][PROD_W-1:0] prod_im_r;
  logic [MODES-1:0][PROD_W-1:0] prod_energy_r;
  logic signed [PROD_W-1:0] prod_re;
  logic signed [PROD_W-1:0] prod_im;
  logic [PROD_W-1:0] prod_energy;

  assign prod_re = mul(smp_old.re, new_r.re) + mul(smp_old.im, new_r.im);
  assign prod_im = mul(smp_old.im, new_r.re) - mul(smp_old.re, new_r.im);
  assign prod_energy = mul(
      smp_old.re, smp_old.re
  ) + mul(
      smp_old.im, smp_old.im
  ) + mul(
      new_r.re, new_r.re
  ) + mul(
      new_r.im, new_r.im
  );

  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < MODES; k++) begin
      if (slot[k+1]) begin
        prod_re_r[k]     <= prod_re;
        prod_im_r[k]     <= prod_im;
        prod_energy_r[k] <= prod_energy;
      end
    end
  end

  // Product lag lines and sums per FFT size
  for (genvar k = 0; k < MODES; k++) begin : g_lag
    erd_cpc_lag #(
        .LOG_N  (11 + k),
        .PROD_W (PROD_W),
        .GAMMA_W(GAMMA_W),
        .PHI_W  (PHI_W)
    ) u_lag (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_run        (i_run),
        .i_start      (slot[k+1] && full_r[k]),
        .i_prod_re    (prod_re_r[k]),
        .i_prod_im    (prod_im_r[k]),
        .i_prod_energy(prod_energy_r[k]),
        .o_valid      (o_hyp_valid[k]),
        .o_guard      (o_hyp_guard[k]),
        .o_gamma_re   (o_hyp_gamma_re[k]),
        .o_gamma_im   (o_hyp_gamma_im[k]),
        .o_phi        (o_hyp_phi[k])
    );
  end

  // Fixed stream
  logic [MODE_IW-1:0] mode_index;
  logic tap;
  logic valid_r;

  assign mode_index = MODE_IW'(i_mode);
  assign tap = 32'(i_mode) < MODES && o_hyp_valid[mode_index] && o_hyp_guard[mode_index] == 2'(i_guard);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= tap;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tap) begin
      o_pos      <= pos_r;
      o_gamma_re <= o_hyp_gamma_re[mode_index];
      o_gamma_im <= o_hyp_gamma_im[mode_index];
      o_phi      <= o_hyp_phi[mode_index];
    end
  end

  assign o_valid = valid_r;

  // Raw pair of i_mode, read in the slot after its lag read
  logic [MODES-1:0] pair_slot;

  always_comb begin
    for (int unsigned k = 0; k < MODES; k++) begin
      pair_slot[k] = slot[k+1] && full_r[k];
    end
  end

  assign o_pair_valid = 32'(i_mode) < MODES && pair_slot[mode_index];
  assign o_pair_old_re = smp_old.re;
  assign o_pair_old_im = smp_old.im;
  assign o_pair_new_re = new_r.re;
  assign o_pair_new_im = new_r.im;
  assign o_pair_pos = pair_pos_r;

`ifndef SYNTHESIS
  // The 8K guard 1/4 sums leave in slot 8, still labelled from this sample
  a_sample_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_valid |-> slot_r[7:1] == '0)
  else $error("erd_cpc_sum: samples closer than eight clocks");

  a_mode_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) fft_n(i_mode) <= NMAX)
  else $error("erd_cpc_sum: mode larger than NMAX");

  a_pos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_valid |-> i_pos <= period_last)
  else $error("erd_cpc_sum: sample position %0d outside the period", i_pos);
`endif

endmodule
