// Integer-CFO correlation. For every candidate offset i the continual-pilot
// products Y_B(k+i) Y_A*(k+i) are summed, the shared vectoring CORDIC turns
// each sum into a magnitude W(i), and the best and second-best W are kept.
// The search is reliable when the best exceeds 16/9 of the second best,
// which we test as 9 best > 16 second to avoid a divide.
module erd_plt_int
  import erd_pkg::*;
#(
    parameter  int unsigned ACC_W = 44,
    localparam int unsigned MAG_W = ACC_W + 2
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_start,
    // Bin pairs of one offset, first and last marked
    input  logic                        i_valid,
    input  cplx_t                       i_b,
    input  cplx_t                       i_a,
    input  logic                        i_first,
    input  logic                        i_last,
    // Shared vectoring CORDIC
    output logic                        o_cordic_valid,
    output logic signed [    ACC_W-1:0] o_cordic_re,
    output logic signed [    ACC_W-1:0] o_cordic_im,
    input  logic                        i_cordic_valid,
    input  logic        [    MAG_W-1:0] i_cordic_mag,
    // Result
    output logic                        o_done,
    output logic                        o_ok,
    output logic signed [INT_OFS_W-1:0] o_offset
);

  localparam int unsigned PROD_W = 2 * MANT_W;
  localparam int unsigned TEST_W = MAG_W + 4;
  localparam logic signed [INT_OFS_W-1:0] OFS_FIRST = -INT_OFS_W'(signed'(INT_RANGE));
  localparam logic signed [INT_OFS_W-1:0] OFS_LAST = INT_OFS_W'(signed'(INT_RANGE));

  // Products
  logic i1_valid_r;
  logic i1_first_r;
  logic i1_last_r;
  logic signed [PROD_W-1:0] prod_rr_r;
  logic signed [PROD_W-1:0] prod_ii_r;
  logic signed [PROD_W-1:0] prod_ir_r;
  logic signed [PROD_W-1:0] prod_ri_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      i1_valid_r <= 1'b0;
    end else begin
      i1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      i1_first_r <= i_first;
      i1_last_r  <= i_last;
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
  logic signed [PROD_W:0] term_re_r;
  logic signed [PROD_W:0] term_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      i2_valid_r <= 1'b0;
    end else begin
      i2_valid_r <= i1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i1_valid_r) begin
      i2_first_r <= i1_first_r;
      i2_last_r  <= i1_last_r;
      term_re_r  <= (PROD_W + 1)'(prod_rr_r) + (PROD_W + 1)'(prod_ii_r);
      term_im_r  <= (PROD_W + 1)'(prod_ir_r) - (PROD_W + 1)'(prod_ri_r);
    end
  end

  // Sum per offset, handed to the CORDIC the clock after its last term
  logic signed [ACC_W-1:0] sum_re_r;
  logic signed [ACC_W-1:0] sum_im_r;

  always_ff @(posedge i_clk) begin
    if (i2_valid_r) begin
      sum_re_r <= (i2_first_r ? '0 : sum_re_r) + ACC_W'(term_re_r);
      sum_im_r <= (i2_first_r ? '0 : sum_im_r) + ACC_W'(term_im_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cordic_valid <= 1'b0;
    end else begin
      o_cordic_valid <= i2_valid_r && i2_last_r;
    end
  end

  assign o_cordic_re = sum_re_r;
  assign o_cordic_im = sum_im_r;

  // Best and second best over the candidates, lowest offset first
  logic busy_r;
  logic signed [INT_OFS_W-1:0] cand_r;
  logic [MAG_W-1:0] best_r;
  logic [MAG_W-1:0] second_r;
  logic signed [INT_OFS_W-1:0] best_ofs_r;
  logic last_cand;

  assign last_cand = cand_r == OFS_LAST;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= 1'b1;
    end else if (i_cordic_valid && last_cand) begin
      busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      cand_r <= OFS_FIRST;
      best_r <= '0;
      second_r <= '0;
      best_ofs_r <= '0;
    end else if (i_cordic_valid && busy_r) begin
      cand_r <= cand_r + 1'b1;
      if (i_cordic_mag > best_r) begin
        best_r <= i_cordic_mag;
        best_ofs_r <= cand_r;
        second_r <= best_r;
      end else if (i_cordic_mag > second_r) begin
        second_r <= i_cordic_mag;
      end
    end
  end

  // Reliability test
  logic f1_valid_r;
  logic f2_valid_r;
  logic [TEST_W-1:0] nine_best_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_valid_r <= 1'b0;
      f2_valid_r <= 1'b0;
    end else begin
      f1_valid_r <= i_cordic_valid && busy_r && last_cand;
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
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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

  a_second_below_best :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> second_r <= best_r)
  else $error("erd_plt_int: second best above best");

  a_candidates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> cand_r >= OFS_FIRST && cand_r <= OFS_LAST)
  else $error("erd_plt_int: candidate %0d out of range", cand_r);
`endif

endmodule
