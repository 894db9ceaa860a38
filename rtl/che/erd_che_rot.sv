// Rotation-mode CORDIC: turns a vector by a binary angle, gain 1.6468
module erd_che_rot #(
    parameter int unsigned WIDTH = 20,
    parameter int unsigned ANGLE_BITS = 16
) (
    input  logic                         i_clk,
    input  logic signed [     WIDTH-1:0] i_re,
    input  logic signed [     WIDTH-1:0] i_im,
    input  logic        [ANGLE_BITS-1:0] i_angle,
    output logic signed [     WIDTH-1:0] o_re,
    output logic signed [     WIDTH-1:0] o_im
);

  localparam int unsigned ITERATIONS = 16;
  localparam int unsigned PER_STAGE = 2;
  localparam int unsigned STAGES = ITERATIONS / PER_STAGE;
  localparam int unsigned Z_W = 20;

  // atan(2**-i) in 2**-20 turns
  localparam logic [Z_W-1:0] ATAN[ITERATIONS] = '{
      20'd131072,
      20'd77376,
      20'd40884,
      20'd20753,
      20'd10417,
      20'd5213,
      20'd2607,
      20'd1304,
      20'd652,
      20'd326,
      20'd163,
      20'd81,
      20'd41,
      20'd20,
      20'd10,
      20'd5
  };

  logic signed [WIDTH-1:0] re_r       [STAGES+1];
  logic signed [WIDTH-1:0] im_r       [STAGES+1];
  logic signed [  Z_W-1:0] z_r        [STAGES+1];

  // Quadrant fold: angles in the left half plane turn by half a turn first
  logic        [  Z_W-1:0] angle_wide;
  logic                    fold;

  assign angle_wide = {i_angle, (Z_W - ANGLE_BITS)'(0)};
  assign fold       = i_angle[ANGLE_BITS-1] ^ i_angle[ANGLE_BITS-2];

  always_ff @(posedge i_clk) begin
    re_r[0] <= fold ? -i_re : i_re;
    im_r[0] <= fold ? -i_im : i_im;
    z_r[0]  <= fold ? $signed(angle_wide - (Z_W'(1) << (Z_W - 1))) : $signed(angle_wide);
  end

  // Iterations
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic signed [WIDTH-1:0] re_step[PER_STAGE+1];
    logic signed [WIDTH-1:0] im_step[PER_STAGE+1];
    logic signed [  Z_W-1:0] z_step [PER_STAGE+1];

    always_comb begin
      re_step[0] = re_r[stage];
      im_step[0] = im_r[stage];
      z_step[0]  = z_r[stage];
      for (int i = 0; i < PER_STAGE; i++) begin
        if (!z_step[i][Z_W-1]) begin
          re_step[i+1] = re_step[i] - (im_step[i] >>> (stage * PER_STAGE + i));
          im_step[i+1] = im_step[i] + (re_step[i] >>> (stage * PER_STAGE + i));
          z_step[i+1]  = z_step[i] - $signed(ATAN[stage*PER_STAGE+i]);
        end else begin
          re_step[i+1] = re_step[i] + (im_step[i] >>> (stage * PER_STAGE + i));
          im_step[i+1] = im_step[i] - (re_step[i] >>> (stage * PER_STAGE + i));
          z_step[i+1]  = z_step[i] + $signed(ATAN[stage*PER_STAGE+i]);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      re_r[stage+1] <= re_step[PER_STAGE];
      im_r[stage+1] <= im_step[PER_STAGE];
      z_r[stage+1]  <= z_step[PER_STAGE];
    end
  end

  assign o_re = re_r[STAGES];
  assign o_im = im_r[STAGES];

endmodule
