// Pipelined rotation CORDIC with gain correction. The input is turned
// counter-clockwise by a binary angle (a full turn is 2**ANGLE_W): a first
// stage folds the angle into the right half-plane, STAGES micro-rotations
// follow, and a last stage multiplies by the inverse CORDIC gain. The result
// appears STAGES + 2 clocks after the input, two bits wider than it.
module erd_plt_rot #(
    parameter int unsigned IN_W = 16,
    parameter int unsigned ANGLE_W = 16,
    parameter int unsigned STAGES = 16,
    localparam int unsigned OUT_W = IN_W + 2
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [   IN_W-1:0] i_re,
    input  logic signed [   IN_W-1:0] i_im,
    input  logic        [ANGLE_W-1:0] i_angle,
    output logic                      o_valid,
    output logic signed [  OUT_W-1:0] o_re,
    output logic signed [  OUT_W-1:0] o_im
);

  // Two fraction bits and two growth bits on top of the input
  localparam int unsigned FRAC = 2;
  localparam int unsigned W = IN_W + FRAC + 3;
  localparam int unsigned Z_W = 20;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned PROD_W = W + GAIN_W + 1;

  // round(2**16 / 1.64676)
  localparam logic [GAIN_W-1:0] INV_GAIN = 16'd39797;

  // atan(2**-s) in units of 2**-20 turn
  function automatic logic [Z_W-1:0] atan_step(int unsigned step);
    case (step)
      0: return 20'd131072;
      1: return 20'd77376;
      2: return 20'd40884;
      3: return 20'd20753;
      4: return 20'd10417;
      5: return 20'd5213;
      6: return 20'd2607;
      7: return 20'd1304;
      8: return 20'd652;
      9: return 20'd326;
      10: return 20'd163;
      11: return 20'd81;
      12: return 20'd41;
      13: return 20'd20;
      14: return 20'd10;
      15: return 20'd5;
      16: return 20'd3;
      17: return 20'd1;
      default: return 20'd0;
    endcase
  endfunction

  logic signed [W-1:0] x_r[STAGES+1];
  logic signed [W-1:0] y_r[STAGES+1];
  logic signed [Z_W-1:0] z_r[STAGES+1];
  logic [STAGES+1:0] valid_r;
  logic signed [W-1:0] x_in;
  logic signed [W-1:0] y_in;
  logic signed [Z_W-1:0] z_in;

  assign x_in = W'(i_re) <<< FRAC;
  assign y_in = W'(i_im) <<< FRAC;
  assign z_in = Z_W'(i_angle) << (Z_W - ANGLE_W);

  // Half-plane fold
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r[0] <= 1'b0;
    end else begin
      valid_r[0] <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      if (z_in[Z_W-1] != z_in[Z_W-2]) begin
        x_r[0] <= -x_in;
        y_r[0] <= -y_in;
        z_r[0] <= {~z_in[Z_W-1], z_in[Z_W-2:0]};
      end else begin
        x_r[0] <= x_in;
        y_r[0] <= y_in;
        z_r[0] <= z_in;
      end
    end
  end

  // Micro-rotations
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[s+1] <= 1'b0;
      end else begin
        valid_r[s+1] <= valid_r[s];
      end
    end

    always_ff @(posedge i_clk) begin
      if (valid_r[s]) begin
        if (z_r[s] >= 0) begin
          x_r[s+1] <= x_r[s] - (y_r[s] >>> s);
          y_r[s+1] <= y_r[s] + (x_r[s] >>> s);
          z_r[s+1] <= z_r[s] - atan_step(s);
        end else begin
          x_r[s+1] <= x_r[s] + (y_r[s] >>> s);
          y_r[s+1] <= y_r[s] - (x_r[s] >>> s);
          z_r[s+1] <= z_r[s] + atan_step(s);
        end
      end
    end
  end

  // Gain correction
  logic signed [PROD_W-1:0] x_prod;
  logic signed [PROD_W-1:0] y_prod;
  logic signed [PROD_W-1:0] round_bias;

  assign round_bias = PROD_W'(1) <<< (GAIN_W + FRAC - 1);
  assign x_prod = PROD_W'(x_r[STAGES]) * $signed({1'b0, INV_GAIN}) + round_bias;
  assign y_prod = PROD_W'(y_r[STAGES]) * $signed({1'b0, INV_GAIN}) + round_bias;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r[STAGES+1] <= 1'b0;
    end else begin
      valid_r[STAGES+1] <= valid_r[STAGES];
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[STAGES]) begin
      o_re <= OUT_W'(x_prod >>> (GAIN_W + FRAC));
      o_im <= OUT_W'(y_prod >>> (GAIN_W + FRAC));
    end
  end

  assign o_valid = valid_r[STAGES+1];

  // The low product bits and the final angle residue are dropped on purpose
  logic unused_bits;
  assign unused_bits = ^{x_prod[GAIN_W+FRAC-1:0], y_prod[GAIN_W+FRAC-1:0], z_r[STAGES]};

`ifndef SYNTHESIS
  a_fold_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[0] |-> z_r[0][Z_W-1] == z_r[0][Z_W-2])
  else $error("erd_plt_rot: folded angle outside the right half-plane");
`endif

endmodule
