// Scattered-pilot phase test. Window A accumulates the bin energy of the
// four candidate pilot sets separately and keeps it. Window B does the same,
// then its sets are moved on by one symbol (E(p) = E_A(p) + E_B(p+1)) after
// both are brought to a common exponent, and the largest E gives the phase
// of window A.
module erd_plt_phase
  import erd_pkg::*;
#(
    parameter int unsigned ACC_W = 48
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic                    i_clear,
    // Window start
    input  logic                    i_start,
    input  logic                    i_second,
    input  logic signed [EXP_W-1:0] i_exponent,
    // Bins of the candidate sets, then the end marker
    input  logic                    i_valid,
    input  cplx_t                   i_value,
    input  logic        [      3:0] i_hit,
    input  logic                    i_end,
    // Results
    output logic                    o_done,
    output logic                    o_phase_done,
    output logic        [      1:0] o_phase
);

  localparam int unsigned SQ_W = 2 * MANT_W;
  localparam int unsigned SH_W = $clog2(ACC_W + 1);

  logic second_r;
  logic signed [EXP_W-1:0] exp_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      second_r <= i_second;
      exp_r <= i_exponent;
    end
  end

  // Bin energy
  logic q1_valid_r;
  logic q2_valid_r;
  logic q1_end_r;
  logic q2_end_r;
  logic q3_end_r;
  logic [3:0] q1_hit_r;
  logic [3:0] q2_hit_r;
  logic [SQ_W-1:0] sq_re_r;
  logic [SQ_W-1:0] sq_im_r;
  logic [SQ_W:0] power_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      q1_valid_r <= 1'b0;
      q2_valid_r <= 1'b0;
      q1_end_r   <= 1'b0;
      q2_end_r   <= 1'b0;
      q3_end_r   <= 1'b0;
    end else begin
      q1_valid_r <= i_valid;
      q2_valid_r <= q1_valid_r;
      q1_end_r   <= i_end;
      q2_end_r   <= q1_end_r;
      q3_end_r   <= q2_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      q1_hit_r <= i_hit;
      sq_re_r  <= SQ_W'(i_value.re * i_value.re);
      sq_im_r  <= SQ_W'(i_value.im * i_value.im);
    end
    if (q1_valid_r) begin
      q2_hit_r <= q1_hit_r;
      power_r  <= (SQ_W + 1)'(sq_re_r) + (SQ_W + 1)'(sq_im_r);
    end
  end

  // One accumulator per candidate set
  logic [ACC_W-1:0] acc_r[4];

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 4; p++) begin
      if (i_start) begin
        acc_r[p] <= '0;
      end else if (q2_valid_r && q2_hit_r[p]) begin
        acc_r[p] <= acc_r[p] + ACC_W'(power_r);
      end
    end
  end

  // Window A is kept for the pair
  logic a_valid_r;
  logic signed [EXP_W-1:0] a_exp_r;
  logic [ACC_W-1:0] a_energy_r[4];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else if (i_clear || i_flush) begin
      a_valid_r <= 1'b0;
    end else if (q3_end_r) begin
      a_valid_r <= !second_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (q3_end_r && !second_r) begin
      a_exp_r <= exp_r;
      for (int p = 0; p < 4; p++) begin
        a_energy_r[p] <= acc_r[p];
      end
    end
  end

  // Common exponent: the energy scales with twice the exponent
  logic signed [EXP_W:0] exp_diff;
  logic [SH_W-1:0] shift_a;
  logic [SH_W-1:0] shift_b;

  assign exp_diff = (EXP_W + 1)'(exp_r) - (EXP_W + 1)'(a_exp_r);

  function automatic logic [SH_W-1:0] energy_shift(logic signed [EXP_W:0] diff);
    if (diff <= 0) begin
      return '0;
    end else if (diff >= (EXP_W + 1)'(ACC_W / 2)) begin
      return SH_W'(ACC_W);
    end else begin
      return SH_W'(diff) << 1;
    end
  endfunction

  assign shift_a = energy_shift(exp_diff);
  assign shift_b = energy_shift(-exp_diff);

  logic f1_valid_r;
  logic [ACC_W-1:0] ea_r[4];
  logic [ACC_W-1:0] eb_r[4];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      f1_valid_r <= 1'b0;
    end else begin
      f1_valid_r <= q3_end_r && second_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (q3_end_r && second_r) begin
      for (int p = 0; p < 4; p++) begin
        ea_r[p] <= a_valid_r ? a_energy_r[p] >> shift_a : '0;
        eb_r[p] <= acc_r[p] >> shift_b;
      end
    end
  end

  // Pair sums, then the argmax in two rounds
  logic f2_valid_r;
  logic f3_valid_r;
  logic [ACC_W:0] total_r[4];
  logic [ACC_W:0] max_lo_r;
  logic [ACC_W:0] max_hi_r;
  logic [1:0] arg_lo_r;
  logic [1:0] arg_hi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      f2_valid_r <= 1'b0;
      f3_valid_r <= 1'b0;
    end else begin
      f2_valid_r <= f1_valid_r;
      f3_valid_r <= f2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (f1_valid_r) begin
      for (int p = 0; p < 4; p++) begin
        total_r[p] <= (ACC_W + 1)'(ea_r[p]) + (ACC_W + 1)'(eb_r[(p+1)%4]);
      end
    end
    if (f2_valid_r) begin
      max_lo_r <= (total_r[1] > total_r[0]) ? total_r[1] : total_r[0];
      arg_lo_r <= (total_r[1] > total_r[0]) ? 2'd1 : 2'd0;
      max_hi_r <= (total_r[3] > total_r[2]) ? total_r[3] : total_r[2];
      arg_hi_r <= (total_r[3] > total_r[2]) ? 2'd3 : 2'd2;
    end
    if (f3_valid_r) begin
      o_phase <= (max_hi_r > max_lo_r) ? arg_hi_r : arg_lo_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_phase_done <= 1'b0;
    end else begin
      o_phase_done <= f3_valid_r;
    end
  end

  assign o_done = (q3_end_r && !second_r) || o_phase_done;

`ifndef SYNTHESIS
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_phase_done |-> second_r)
  else $error("erd_plt_phase: phase reported after window A");

  a_bins_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_hit != 4'd0)
  else $error("erd_plt_phase: bin outside every candidate set");
`endif

endmodule
