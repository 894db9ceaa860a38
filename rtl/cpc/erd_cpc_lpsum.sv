// Recursive sums of the low-pass products over the guard window of i_mode and
// i_guard, which the timing metric uses. A sampling clock offset moves the
// copy of the prefix by up to 1.6 samples in 8K, where the full-band
// correlation nearly cancels. The third-band products stay coherent there, so
// coarse and fine timing take these sums instead of the full-band ones.
module erd_cpc_lpsum
  import erd_pkg::*;
#(
    parameter  int unsigned NMAX    = 8192,
    localparam int unsigned POS_W   = $clog2(NMAX + NMAX / 4),
    localparam int unsigned PROD_W  = 16,
    localparam int unsigned GAMMA_W = 17 + $clog2(NMAX / 4),
    localparam int unsigned PHI_W   = 16 + $clog2(NMAX / 4)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_run,
    input  mode_e                     i_mode,
    input  guard_e                    i_guard,
    // Low-pass product, labelled with the position of its new sample
    input  logic                      i_valid,
    input  logic        [  POS_W-1:0] i_pos,
    input  logic signed [ PROD_W-1:0] i_prod_re,
    input  logic signed [ PROD_W-1:0] i_prod_im,
    input  logic        [ PROD_W-1:0] i_prod_energy,
    // Sums for the window that starts at o_pos
    output logic                      o_valid,
    output logic        [  POS_W-1:0] o_pos,
    output logic signed [GAMMA_W-1:0] o_gamma_re,
    output logic signed [GAMMA_W-1:0] o_gamma_im,
    output logic        [  PHI_W-1:0] o_phi
);

  localparam int unsigned DEPTH = NMAX / 4;
  localparam int unsigned AW = $clog2(DEPTH);

  typedef struct packed {
    logic [PROD_W-1:0]        energy;
    logic signed [PROD_W-1:0] im;
    logic signed [PROD_W-1:0] re;
  } prod_t;

  logic [POS_W-1:0] period_last;
  logic [   AW:0] guard_size;

  assign period_last = POS_W'(fft_n(i_mode) + guard_len(i_mode, i_guard) - 1);
  assign guard_size  = (AW + 1)'(guard_len(i_mode, i_guard));

  // Read of the leaving product
  logic                      update_r;
  prod_t                     new_r;
  logic  [        POS_W-1:0] pos_r;
  logic  [           AW-1:0] addr_r;
  logic  [             AW:0] count_r;
  logic  [           AW-1:0] read_addr;
  logic  [$bits(prod_t)-1:0] rdata;
  prod_t                     old_prod;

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

  // Sum update
  // The lag line is not cleared on a restart, so the leaving product counts
  // as zero until the window has filled.
  logic                      full;
  logic signed [ PROD_W-1:0] old_re;
  logic signed [ PROD_W-1:0] old_im;
  logic        [ PROD_W-1:0] old_energy;
  logic signed [GAMMA_W-1:0] gamma_re_r;
  logic signed [GAMMA_W-1:0] gamma_im_r;
  logic        [  PHI_W-1:0] phi_r;
  logic signed [GAMMA_W-1:0] gamma_re_nxt;
  logic signed [GAMMA_W-1:0] gamma_im_nxt;
  logic        [  PHI_W-1:0] phi_nxt;
  logic                      valid_r;

  assign full = count_r >= guard_size;
  assign old_re = full ? old_prod.re : '0;
  assign old_im = full ? old_prod.im : '0;
  assign old_energy = full ? old_prod.energy : '0;
  assign gamma_re_nxt = gamma_re_r + GAMMA_W'(new_r.re) - GAMMA_W'(old_re);
  assign gamma_im_nxt = gamma_im_r + GAMMA_W'(new_r.im) - GAMMA_W'(old_im);
  assign phi_nxt = phi_r + PHI_W'(new_r.energy) - PHI_W'(old_energy);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      gamma_re_r <= '0;
      gamma_im_r <= '0;
      phi_r      <= '0;
      valid_r    <= 1'b0;
    end else begin
      valid_r <= update_r && count_r + 1'b1 >= guard_size;
      if (update_r) begin
        gamma_re_r <= gamma_re_nxt;
        gamma_im_r <= gamma_im_nxt;
        phi_r      <= phi_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (update_r) begin
      o_pos <= pos_r;
    end
  end

  assign o_valid    = valid_r;
  assign o_gamma_re = gamma_re_r;
  assign o_gamma_im = gamma_im_r;
  assign o_phi      = phi_r;

`ifndef SYNTHESIS
  a_one_product_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_valid |-> !update_r)
  else $error("erd_cpc_lpsum: products in consecutive clocks");

  a_guard_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) guard_size <= (AW + 1)'(DEPTH))
  else $error("erd_cpc_lpsum: guard window past the lag line");
`endif

endmodule
