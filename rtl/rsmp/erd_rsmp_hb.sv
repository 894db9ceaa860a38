// Half-band 2:1 decimator, 43 taps. Only the odd-offset taps are nonzero
// apart from the centre (1/2), so each output is the centre sample plus 11
// symmetric pairs, taken two pairs per clock by two multipliers per rail.
module erd_rsmp_hb
  import erd_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_clear,
    input  logic  i_valid,
    input  cplx_t i_data,
    output logic  o_valid,
    output cplx_t o_data
);

  localparam int unsigned PAIRS = 11;
  localparam int unsigned STEPS = (PAIRS + 1) / 2;
  localparam int unsigned ODD_LEN = 2 * PAIRS;
  localparam int unsigned EVEN_LEN = PAIRS;
  localparam int unsigned PAIR_W = MANT_W + 1;
  localparam int unsigned PRODUCT_W = PAIR_W + MANT_W;
  localparam int unsigned ACC_W = PRODUCT_W + 5;

  // Minimax design, Q0.16, for the taps at +-1, +-3, .. +-21 from the centre.
  // The folded band of a signal within +-0.42 of the output rate is at least
  // 56 dB down, and the taps sum to 1/2 so that the DC gain is exactly 1.
  localparam logic signed [MANT_W-1:0] H1 = 16'sd20734;
  localparam logic signed [MANT_W-1:0] H3 = -16'sd6653;
  localparam logic signed [MANT_W-1:0] H5 = 16'sd3688;
  localparam logic signed [MANT_W-1:0] H7 = -16'sd2334;
  localparam logic signed [MANT_W-1:0] H9 = 16'sd1538;
  localparam logic signed [MANT_W-1:0] H11 = -16'sd1016;
  localparam logic signed [MANT_W-1:0] H13 = 16'sd656;
  localparam logic signed [MANT_W-1:0] H15 = -16'sd407;
  localparam logic signed [MANT_W-1:0] H17 = 16'sd237;
  localparam logic signed [MANT_W-1:0] H19 = -16'sd125;
  localparam logic signed [MANT_W-1:0] H21 = 16'sd66;

  localparam logic signed [2*STEPS-1:0][MANT_W-1:0] COEF = {
    16'sd0, H21, H19, H17, H15, H13, H11, H9, H7, H5, H3, H1
  };

  // Phase of the input stream: odd samples feed the pairs and trigger an output
  logic odd_r;
  logic latch_r;
  logic run_r;
  logic [2:0] step_r;
  logic product_valid_r;
  logic first_r;
  logic done_r;
  logic trigger;

  assign trigger = i_valid && odd_r;

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      odd_r <= 1'b0;
      latch_r <= 1'b0;
      run_r <= 1'b0;
      step_r <= '0;
      product_valid_r <= 1'b0;
      first_r <= 1'b0;
      done_r <= 1'b0;
      o_valid <= 1'b0;
    end else begin
      if (i_valid) begin
        odd_r <= !odd_r;
      end
      latch_r <= trigger;
      if (latch_r) begin
        run_r  <= 1'b1;
        step_r <= '0;
      end else if (run_r) begin
        step_r <= step_r + 1'b1;
        if (32'(step_r) == STEPS - 1) begin
          run_r <= 1'b0;
        end
      end
      product_valid_r <= run_r;
      first_r <= latch_r || (first_r && !product_valid_r);
      done_r <= product_valid_r && !run_r;
      o_valid <= done_r;
    end
  end

  logic signed [1:0][MANT_W-1:0] sample;

  assign sample = {i_data.im, i_data.re};

  for (genvar rail = 0; rail < 2; rail++) begin : g_rail
    logic signed [MANT_W-1:0] odd_line_r[ODD_LEN];
    logic signed [MANT_W-1:0] even_line_r[EVEN_LEN];
    logic signed [PAIR_W-1:0] pair_r[2*STEPS];
    logic signed [MANT_W-1:0] centre_r;
    logic signed [PRODUCT_W-1:0] product_a_r;
    logic signed [PRODUCT_W-1:0] product_b_r;
    logic signed [ACC_W-1:0] acc_r;
    logic signed [ACC_W-1:0] rounded;
    logic signed [MANT_W-1:0] result_r;

    // Delay lines, newest first
    always_ff @(posedge i_clk) begin
      if (i_clear) begin
        for (int i = 0; i < ODD_LEN; i++) begin
          odd_line_r[i] <= '0;
        end
        for (int i = 0; i < EVEN_LEN; i++) begin
          even_line_r[i] <= '0;
        end
      end else if (i_valid) begin
        if (odd_r) begin
          odd_line_r[0] <= sample[rail];
          for (int i = 1; i < ODD_LEN; i++) begin
            odd_line_r[i] <= odd_line_r[i-1];
          end
        end else begin
          even_line_r[0] <= sample[rail];
          for (int i = 1; i < EVEN_LEN; i++) begin
            even_line_r[i] <= even_line_r[i-1];
          end
        end
      end
    end

    // Symmetric pairs, latched so that later inputs can shift the lines
    always_ff @(posedge i_clk) begin
      if (latch_r) begin
        for (int k = 0; k < PAIRS; k++) begin
          pair_r[k] <= PAIR_W'(odd_line_r[PAIRS-1-k]) + PAIR_W'(odd_line_r[PAIRS+k]);
        end
        pair_r[2*STEPS-1] <= '0;
        centre_r <= even_line_r[EVEN_LEN-1];
      end
    end

    // Two products per clock, then one three-input accumulation
    always_ff @(posedge i_clk) begin
      product_a_r <= pair_r[2*step_r] * $signed(COEF[2*step_r]);
      product_b_r <= pair_r[2*step_r+1] * $signed(COEF[2*step_r+1]);
      if (product_valid_r) begin
        if (first_r) begin
          acc_r <= (ACC_W'(centre_r) <<< 15) + ACC_W'(product_a_r) + ACC_W'(product_b_r);
        end else begin
          acc_r <= acc_r + ACC_W'(product_a_r) + ACC_W'(product_b_r);
        end
      end
    end

    assign rounded = (acc_r + ACC_W'(1 << 15)) >>> 16;

    always_ff @(posedge i_clk) begin
      if (done_r) begin
        if (rounded > ACC_W'(32767)) begin
          result_r <= 16'sh7FFF;
        end else if (rounded < -ACC_W'(32768)) begin
          result_r <= 16'sh8000;
        end else begin
          result_r <= MANT_W'(rounded);
        end
      end
    end
  end

  assign o_data.re = g_rail[0].result_r;
  assign o_data.im = g_rail[1].result_r;

`ifndef SYNTHESIS
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (i_clear) trigger |-> !run_r && !latch_r)
  else $error("erd_rsmp_hb: output requested while the previous one runs");
`endif

endmodule
