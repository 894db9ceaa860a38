// Pipelined vectoring CORDIC. It folds the input into the right half-plane
// and then rotates it onto the x axis, one micro-rotation per stage, so the
// angle comes out as a binary angle (a full turn is 2**ANGLE_W) and the
// magnitude carries the usual CORDIC gain of about 1.6468. Both appear
// STAGES + 1 clocks after the input.
module erd_cordic_vec #(
    parameter int unsigned IN_W = 32,
    parameter int unsigned ANGLE_W = 16,
    parameter int unsigned STAGES = 16,
    localparam int unsigned MAG_W = IN_W + 2
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [   IN_W-1:0] i_re,
    input  logic signed [   IN_W-1:0] i_im,
    output logic                      o_valid,
    output logic signed [ANGLE_W-1:0] o_angle,
    output logic        [  MAG_W-1:0] o_mag
);

  localparam int unsigned Z_W = 24;
  localparam int unsigned W = IN_W + 2;

  function automatic logic [Z_W-1:0] atan_step(int unsigned step);
    case (step)
      0: return 24'd2097152;
      1: return 24'd1238021;
      2: return 24'd654136;
      3: return 24'd332050;
      4: return 24'd166669;
      5: return 24'd83416;
      6: return 24'd41718;
      7: return 24'd20860;
      8: return 24'd10430;
      9: return 24'd5215;
      10: return 24'd2608;
      11: return 24'd1304;
      12: return 24'd652;
      13: return 24'd326;
      14: return 24'd163;
      15: return 24'd81;
      16: return 24'd41;
      17: return 24'd20;
      18: return 24'd10;
      19: return 24'd5;
      20: return 24'd3;
      21: return 24'd1;
      22: return 24'd1;
      default: return 24'd0;
    endcase
  endfunction

  logic signed [W-1:0] x_r[STAGES+1];
  logic signed [W-1:0] y_r[STAGES+1];
  logic [Z_W-1:0] z_r[STAGES+1];
  logic [STAGES:0] valid_r;

  // Quadrant fold
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r[0] <= 1'b0;
    end else begin
      valid_r[0] <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      if (i_re < 0) begin
        x_r[0] <= -W'(i_re);
        y_r[0] <= -W'(i_im);
        z_r[0] <= Z_W'(1) << (Z_W - 1);
      end else begin
        x_r[0] <= W'(i_re);
        y_r[0] <= W'(i_im);
        z_r[0] <= '0;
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
        if (y_r[s] >= 0) begin
          x_r[s+1] <= x_r[s] + (y_r[s] >>> s);
          y_r[s+1] <= y_r[s] - (x_r[s] >>> s);
          z_r[s+1] <= z_r[s] + atan_step(s);
        end else begin
          x_r[s+1] <= x_r[s] - (y_r[s] >>> s);
          y_r[s+1] <= y_r[s] + (x_r[s] >>> s);
          z_r[s+1] <= z_r[s] - atan_step(s);
        end
      end
    end
  end

  // Only the rounded top bits of the angle leave
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Z_W-1:0] z_round;
  /* verilator lint_on UNUSEDSIGNAL */
  assign z_round = z_r[STAGES] + (Z_W'(1) << (Z_W - ANGLE_W - 1));

  assign o_valid = valid_r[STAGES];
  assign o_angle = z_round[Z_W-1-:ANGLE_W];
  assign o_mag   = MAG_W'(x_r[STAGES]);

`ifndef SYNTHESIS
  a_mag_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !x_r[STAGES][W-1])
  else $error("erd_cordic_vec: negative magnitude");
`endif

endmodule
