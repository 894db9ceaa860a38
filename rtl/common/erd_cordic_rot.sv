// Pipelined rotation CORDIC. The input is turned counter-clockwise by a binary
// angle (a full turn is 2**ANGLE_W): a first stage folds the angle into the
// right half-plane, ITERATIONS micro-rotations follow in groups of PER_STAGE
// per clock, and with GAIN_CORRECT a last stage takes out the CORDIC gain of
// about 1.6468. The result appears LATENCY clocks after the input.
module erd_cordic_rot #(
    parameter  int unsigned IN_W         = 16,
    parameter  int unsigned OUT_W        = IN_W + 2,
    parameter  int unsigned ANGLE_W      = 16,
    parameter  int unsigned ITERATIONS   = 16,
    parameter  int unsigned PER_STAGE    = 1,
    // Fraction bits below and growth bits above the input inside the pipeline
    parameter  int unsigned FRAC         = 2,
    parameter  int unsigned GROWTH       = 3,
    parameter  bit          GAIN_CORRECT = 1'b1,
    localparam int unsigned LATENCY      = 1 + ITERATIONS / PER_STAGE + 32'(GAIN_CORRECT)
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

  localparam int unsigned STAGES = ITERATIONS / PER_STAGE;
  localparam int unsigned W = IN_W + FRAC + GROWTH;
  localparam int unsigned Z_W = 20;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned PROD_W = W + GAIN_W + 1;

  // round(2**16 / 1.64676)
  localparam logic [GAIN_W-1:0] INV_GAIN = 16'd39797;

  if (ITERATIONS % PER_STAGE != 0) begin : g_bad_grouping
    $error("erd_cordic_rot: ITERATIONS must be a multiple of PER_STAGE");
  end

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

  logic signed [   W-1:0] x_r     [STAGES+1];
  logic signed [   W-1:0] y_r     [STAGES+1];
  logic signed [ Z_W-1:0] z_r     [STAGES+1];
  logic        [STAGES:0] valid_r;
  logic signed [   W-1:0] x_in;
  logic signed [   W-1:0] y_in;
  logic signed [ Z_W-1:0] z_in;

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
    logic signed [  W-1:0] x_step[PER_STAGE+1];
    logic signed [  W-1:0] y_step[PER_STAGE+1];
    logic signed [Z_W-1:0] z_step[PER_STAGE+1];

    always_comb begin
      x_step[0] = x_r[s];
      y_step[0] = y_r[s];
      z_step[0] = z_r[s];
      for (int i = 0; i < PER_STAGE; i++) begin
        if (!z_step[i][Z_W-1]) begin
          x_step[i+1] = x_step[i] - (y_step[i] >>> (s * PER_STAGE + i));
          y_step[i+1] = y_step[i] + (x_step[i] >>> (s * PER_STAGE + i));
          z_step[i+1] = z_step[i] - $signed(atan_step(s * PER_STAGE + i));
        end else begin
          x_step[i+1] = x_step[i] + (y_step[i] >>> (s * PER_STAGE + i));
          y_step[i+1] = y_step[i] - (x_step[i] >>> (s * PER_STAGE + i));
          z_step[i+1] = z_step[i] + $signed(atan_step(s * PER_STAGE + i));
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[s+1] <= 1'b0;
      end else begin
        valid_r[s+1] <= valid_r[s];
      end
    end

    always_ff @(posedge i_clk) begin
      if (valid_r[s]) begin
        x_r[s+1] <= x_step[PER_STAGE];
        y_r[s+1] <= y_step[PER_STAGE];
        z_r[s+1] <= z_step[PER_STAGE];
      end
    end
  end

  // The final angle residue is dropped on purpose
  logic unused_residue;
  assign unused_residue = ^z_r[STAGES];

  if (GAIN_CORRECT) begin : g_gain
    logic signed [PROD_W-1:0] x_prod;
    logic signed [PROD_W-1:0] y_prod;
    logic signed [PROD_W-1:0] round_bias;
    logic                     valid_out_r;

    assign round_bias = PROD_W'(1) <<< (GAIN_W + FRAC - 1);
    assign x_prod = PROD_W'(x_r[STAGES]) * $signed({1'b0, INV_GAIN}) + round_bias;
    assign y_prod = PROD_W'(y_r[STAGES]) * $signed({1'b0, INV_GAIN}) + round_bias;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_out_r <= 1'b0;
      end else begin
        valid_out_r <= valid_r[STAGES];
      end
    end

    always_ff @(posedge i_clk) begin
      if (valid_r[STAGES]) begin
        o_re <= OUT_W'(x_prod >>> (GAIN_W + FRAC));
        o_im <= OUT_W'(y_prod >>> (GAIN_W + FRAC));
      end
    end

    assign o_valid = valid_out_r;

    // The low product bits are rounded away
    logic unused_low;
    assign unused_low = ^{x_prod[GAIN_W+FRAC-1:0], y_prod[GAIN_W+FRAC-1:0]};
  end else begin : g_raw
    assign o_valid = valid_r[STAGES];
    assign o_re    = OUT_W'(x_r[STAGES] >>> FRAC);
    assign o_im    = OUT_W'(y_r[STAGES] >>> FRAC);
  end

`ifndef SYNTHESIS
  a_fold_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[0] |-> z_r[0][Z_W-1] == z_r[0][Z_W-2])
  else $error("erd_cordic_rot: folded angle outside the right half-plane");

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid)
  else $error("erd_cordic_rot: result late");
`endif

endmodule
