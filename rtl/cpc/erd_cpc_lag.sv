// Product lag line and recursive sums of one FFT size. The lag line keeps the
// last N/4 products t and l, and the four guard windows read their leaving
// product at N/32, N/16, N/8 and N/4 words back, so one line serves the four
// guard hypotheses of this size with equations (2.13) and (2.14) of the
// synchronization thesis. Reads, sum updates and the write take five clocks
// per product, one guard per clock.
module erd_cpc_lag
  import erd_pkg::*;
#(
    parameter int unsigned LOG_N = 11,
    parameter int unsigned PROD_W = 16,
    parameter int unsigned GAMMA_W = 28,
    parameter int unsigned PHI_W = 27,
    localparam int unsigned GUARDS = 4,
    localparam int unsigned GUARD_IW = $clog2(GUARDS)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_run,
    // New product, held from the clock after i_start for four clocks
    input  logic                       i_start,
    input  logic signed [  PROD_W-1:0] i_prod_re,
    input  logic signed [  PROD_W-1:0] i_prod_im,
    input  logic        [  PROD_W-1:0] i_prod_energy,
    // Updated sums, one guard per clock
    output logic                       o_valid,
    output logic        [GUARD_IW-1:0] o_guard,
    output logic signed [ GAMMA_W-1:0] o_gamma_re,
    output logic signed [ GAMMA_W-1:0] o_gamma_im,
    output logic        [   PHI_W-1:0] o_phi
);

  localparam int unsigned DEPTH = 1 << (LOG_N - 2);
  localparam int unsigned AW = LOG_N - 2;
  localparam int unsigned STEPS = GUARDS + 1;

  typedef struct packed {
    logic [PROD_W-1:0]        energy;
    logic signed [PROD_W-1:0] im;
    logic signed [PROD_W-1:0] re;
  } prod_t;

  function automatic logic [AW:0] window(logic [GUARD_IW-1:0] guard);
    return (AW + 1)'(DEPTH >> (3 - int'(guard)));
  endfunction

  // Steps: read guard g in step g, update guard g in step g + 1, write in step 4
  logic [STEPS-1:0] step;
  logic [STEPS-1:1] step_r;
  logic [GUARD_IW-1:0] read_guard;
  logic [GUARD_IW-1:0] update_guard;
  logic update;

  assign step   = {step_r, i_start};
  assign update = |step_r;

  always_comb begin
    read_guard   = '0;
    update_guard = '0;
    for (int unsigned s = 0; s < GUARDS; s++) begin
      if (step[s]) begin
        read_guard = GUARD_IW'(s);
      end
      if (step[s+1]) begin
        update_guard = GUARD_IW'(s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      step_r <= '0;
    end else begin
      step_r <= step[STEPS-2:0];
    end
  end

  // Lag line, its write pointer and fill count
  logic [AW-1:0] addr_r;
  logic [AW:0] count_r;
  logic write;
  logic [AW-1:0] read_addr;
  prod_t new_prod;
  logic [$bits(prod_t)-1:0] rdata;
  prod_t old_prod;

  assign write = step[STEPS-1];
  assign read_addr = addr_r - AW'(window(read_guard));
  assign new_prod.re = i_prod_re;
  assign new_prod.im = i_prod_im;
  assign new_prod.energy = i_prod_energy;
  assign old_prod = prod_t'(rdata);

  erd_ram_sp #(
      .WIDTH($bits(prod_t)),
      .DEPTH(DEPTH)
  ) u_prod_lag (
      .i_clk  (i_clk),
      .i_en   (|step),
      .i_we   (write),
      .i_addr (write ? addr_r : read_addr),
      .i_wdata(new_prod),
      .o_rdata(rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      addr_r  <= '0;
      count_r <= '0;
    end else if (write) begin
      addr_r <= addr_r + 1'b1;
      if (count_r != (AW + 1)'(DEPTH)) begin
        count_r <= count_r + 1'b1;
      end
    end
  end

  // Recursive sums
  // The lag line is not cleared on a restart, so the leaving product counts
  // as zero until the window has filled.
  logic signed [GAMMA_W-1:0] gamma_re_r[GUARDS];
  logic signed [GAMMA_W-1:0] gamma_im_r[GUARDS];
  logic [PHI_W-1:0] phi_r[GUARDS];
  logic full;
  logic ready;
  logic signed [PROD_W-1:0] old_re;
  logic signed [PROD_W-1:0] old_im;
  logic [PROD_W-1:0] old_energy;
  logic signed [GAMMA_W-1:0] gamma_re_nxt;
  logic signed [GAMMA_W-1:0] gamma_im_nxt;
  logic [PHI_W-1:0] phi_nxt;

  // Fill flags of every guard against constants, so only a bit is selected
  // in front of the two adds
  logic [GUARDS-1:0] full_by_guard;
  logic [GUARDS-1:0] ready_by_guard;

  always_comb begin
    for (int unsigned g = 0; g < GUARDS; g++) begin
      full_by_guard[g]  = count_r >= window(GUARD_IW'(g));
      ready_by_guard[g] = count_r + 1'b1 >= window(GUARD_IW'(g));
    end
  end

  assign full = full_by_guard[update_guard];
  assign ready = ready_by_guard[update_guard];
  assign old_re = full ? old_prod.re : '0;
  assign old_im = full ? old_prod.im : '0;
  assign old_energy = full ? old_prod.energy : '0;
  assign gamma_re_nxt = gamma_re_r[update_guard] + GAMMA_W'(i_prod_re) - GAMMA_W'(old_re);
  assign gamma_im_nxt = gamma_im_r[update_guard] + GAMMA_W'(i_prod_im) - GAMMA_W'(old_im);
  assign phi_nxt = phi_r[update_guard] + PHI_W'(i_prod_energy) - PHI_W'(old_energy);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      gamma_re_r <= '{default: '0};
      gamma_im_r <= '{default: '0};
      phi_r      <= '{default: '0};
      o_valid    <= 1'b0;
    end else begin
      o_valid <= update && ready;
      if (update) begin
        gamma_re_r[update_guard] <= gamma_re_nxt;
        gamma_im_r[update_guard] <= gamma_im_nxt;
        phi_r[update_guard]      <= phi_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (update) begin
      o_guard    <= update_guard;
      o_gamma_re <= gamma_re_nxt;
      o_gamma_im <= gamma_im_nxt;
      o_phi      <= phi_nxt;
    end
  end

`ifndef SYNTHESIS
  a_one_product_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_start |-> step_r == '0)
  else $error("erd_cpc_lag: products closer than five clocks");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) count_r <= (AW + 1)'(DEPTH))
  else $error("erd_cpc_lag: fill count past the lag line");
`endif

endmodule
