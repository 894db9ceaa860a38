// Sequential wide multiply for the tracking arithmetic: result = a b +/- c d
// on signed operands of LIMBS 16-bit limbs. One 17 x 17 limb product is
// formed per clock, column by column, and each finished column leaves its
// low 16 bits as a result limb, so the adder never grows past one column.
module erd_trk_mac #(
    parameter  int unsigned LIMBS = 5,
    localparam int unsigned OP_W  = 16 * LIMBS,
    localparam int unsigned RES_W = 2 * OP_W
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    input  logic signed [ OP_W-1:0] i_a,
    input  logic signed [ OP_W-1:0] i_b,
    input  logic signed [ OP_W-1:0] i_c,
    input  logic signed [ OP_W-1:0] i_d,
    input  logic                    i_sub,
    output logic                    o_busy,
    output logic                    o_done,
    output logic signed [RES_W-1:0] o_result
);

  localparam int unsigned COLS = 2 * LIMBS - 1;
  localparam int unsigned IDX_W = $clog2(2 * LIMBS);
  localparam int unsigned PROD_W = 34;
  localparam int unsigned ACC_W = 40;

  logic [OP_W-1:0] a_r;
  logic [OP_W-1:0] b_r;
  logic [OP_W-1:0] c_r;
  logic [OP_W-1:0] d_r;
  logic sub_r;
  logic run_r;
  logic [IDX_W-1:0] col_r;
  logic [IDX_W-1:0] i_r;
  logic term_r;

  // Limb range of the column
  logic [IDX_W-1:0] low;
  logic [IDX_W-1:0] high;
  logic [IDX_W-1:0] j;
  logic term_end;
  logic col_end;

  assign low = (col_r >= IDX_W'(LIMBS)) ? col_r - IDX_W'(LIMBS - 1) : '0;
  assign high = (col_r < IDX_W'(LIMBS)) ? col_r : IDX_W'(LIMBS - 1);
  assign j = col_r - i_r;
  assign term_end = i_r == high;
  assign col_end = term_end && term_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r  <= 1'b0;
      col_r  <= '0;
      i_r    <= '0;
      term_r <= 1'b0;
    end else if (i_start) begin
      run_r  <= 1'b1;
      col_r  <= '0;
      i_r    <= '0;
      term_r <= 1'b0;
    end else if (run_r) begin
      if (!term_end) begin
        i_r <= i_r + 1'b1;
      end else if (!term_r) begin
        term_r <= 1'b1;
        i_r <= low;
      end else if (col_r == IDX_W'(COLS - 1)) begin
        run_r <= 1'b0;
      end else begin
        term_r <= 1'b0;
        col_r <= col_r + 1'b1;
        i_r <= (col_r + 1'b1 >= IDX_W'(LIMBS)) ? col_r + 1'b1 - IDX_W'(LIMBS - 1) : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      a_r   <= i_a;
      b_r   <= i_b;
      c_r   <= i_c;
      d_r   <= i_d;
      sub_r <= i_sub;
    end
  end

  // Limb product: the top limb is signed, the others unsigned
  logic [OP_W-1:0] x_op;
  logic [OP_W-1:0] y_op;
  logic signed [16:0] x_limb;
  logic signed [16:0] y_limb;

  assign x_op   = term_r ? c_r : a_r;
  assign y_op   = term_r ? d_r : b_r;
  assign x_limb = $signed({(i_r == IDX_W'(LIMBS - 1)) && x_op[16*i_r+15], x_op[16*i_r+:16]});
  assign y_limb = $signed({(j == IDX_W'(LIMBS - 1)) && y_op[16*j+15], y_op[16*j+:16]});

  logic prod_valid_r;
  logic signed [PROD_W-1:0] prod_r;
  logic prod_neg_r;
  logic prod_col_end_r;
  logic prod_final_r;
  logic [IDX_W-1:0] prod_col_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= run_r && !i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (run_r) begin
      prod_r <= x_limb * y_limb;
      prod_neg_r <= term_r && sub_r;
      prod_col_end_r <= col_end;
      prod_final_r <= col_end && col_r == IDX_W'(COLS - 1);
      prod_col_r <= col_r;
    end
  end

  // Column sum
  logic signed [ACC_W-1:0] acc_r;
  logic signed [ACC_W-1:0] sum;
  logic signed [ACC_W-1:0] carry;

  assign sum   = acc_r + (prod_neg_r ? -ACC_W'(prod_r) : ACC_W'(prod_r));
  assign carry = sum >>> 16;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done <= 1'b0;
    end else begin
      o_done <= prod_valid_r && prod_final_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      acc_r <= '0;
    end else if (prod_valid_r) begin
      acc_r <= prod_col_end_r ? carry : sum;
      if (prod_col_end_r) begin
        o_result[16*prod_col_r+:16] <= sum[15:0];
      end
      if (prod_final_r) begin
        o_result[RES_W-1-:16] <= carry[15:0];
      end
    end
  end

  assign o_busy = run_r || prod_valid_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("erd_trk_mac: start while busy");

  // The top carry must be the sign extension of the top limb
  a_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prod_valid_r && prod_final_r |->
      carry >= -ACC_W'(32768) && carry <= ACC_W'(32767))
  else $error("erd_trk_mac: result overflow");
`endif

endmodule
