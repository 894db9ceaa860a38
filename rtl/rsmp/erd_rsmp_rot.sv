// Carrier derotator. A 32-bit phase accumulator advances by the frequency word
// on every sample, and a pipelined rotation CORDIC multiplies the sample by
// exp(-j*phase), with its gain taken out by one constant multiply at the end.
module erd_rsmp_rot
  import erd_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_clear,
    input  logic                      i_valid,
    input  cplx_t                     i_data,
    input  logic signed [PHASE_W-1:0] i_freq,
    output logic                      o_valid,
    output cplx_t                     o_data
);

  localparam int unsigned STAGES = 16;
  localparam int unsigned GUARD = 3;
  localparam int unsigned DATA_W = MANT_W + 3 + GUARD;
  // Residual angle in units of 2**-24 of a turn, within +-1/8 turn
  localparam int unsigned Z_W = 24;
  localparam int unsigned LATENCY = STAGES + 4;
  // 1/1.64676 in Q0.16
  localparam logic [MANT_W-1:0] INV_GAIN = 16'd39797;

  localparam logic [STAGES-1:0][Z_W-1:0] ATAN = {
    24'd81,
    24'd163,
    24'd326,
    24'd652,
    24'd1304,
    24'd2608,
    24'd5215,
    24'd10430,
    24'd20860,
    24'd41718,
    24'd83416,
    24'd166669,
    24'd332050,
    24'd654136,
    24'd1238021,
    24'd2097152
  };

  logic [LATENCY-1:0] valid_r;
  logic [PHASE_W-1:0] phase_r;
  logic [PHASE_W-1:0] angle_r;
  logic signed [MANT_W-1:0] re0_r;
  logic signed [MANT_W-1:0] im0_r;

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      valid_r <= '0;
      phase_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
      if (i_valid) begin
        phase_r <= phase_r + i_freq;
      end
    end
  end

  // The sample is turned back by the accumulated phase including its own step
  always_ff @(posedge i_clk) begin
    angle_r <= -(phase_r + i_freq);
    re0_r   <= i_data.re;
    im0_r   <= i_data.im;
  end

  // Quarter turns, leaving a residual within +-45 degrees
  logic [PHASE_W-1:0] shifted;
  logic [1:0] quadrant;
  logic signed [PHASE_W-1:0] residual;
  logic signed [DATA_W-1:0] x_r[STAGES+1];
  logic signed [DATA_W-1:0] y_r[STAGES+1];
  logic signed [Z_W-1:0] z_r[STAGES+1];
  logic signed [DATA_W-1:0] re_ext;
  logic signed [DATA_W-1:0] im_ext;

  assign shifted  = angle_r + PHASE_W'(1 << (PHASE_W - 3));
  assign quadrant = shifted[PHASE_W-1-:2];
  assign residual = $signed({2'b00, shifted[PHASE_W-3:0]}) - PHASE_W'(1 << (PHASE_W - 3));
  assign re_ext   = DATA_W'(re0_r) <<< GUARD;
  assign im_ext   = DATA_W'(im0_r) <<< GUARD;

  always_ff @(posedge i_clk) begin
    case (quadrant)
      2'd0: begin
        x_r[0] <= re_ext;
        y_r[0] <= im_ext;
      end
      2'd1: begin
        x_r[0] <= -im_ext;
        y_r[0] <= re_ext;
      end
      2'd2: begin
        x_r[0] <= -re_ext;
        y_r[0] <= -im_ext;
      end
      default: begin
        x_r[0] <= im_ext;
        y_r[0] <= -re_ext;
      end
    endcase
    z_r[0] <= Z_W'(residual >>> (PHASE_W - Z_W));
  end

  // Rotation iterations
  for (genvar i = 0; i < STAGES; i++) begin : g_stage
    always_ff @(posedge i_clk) begin
      if (z_r[i] >= 0) begin
        x_r[i+1] <= x_r[i] - (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] + (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] - $signed(ATAN[i]);
      end else begin
        x_r[i+1] <= x_r[i] + (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] - (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] + $signed(ATAN[i]);
      end
    end
  end

  // Gain correction, rounding and saturation
  logic signed [DATA_W+MANT_W:0] re_scaled_r;
  logic signed [DATA_W+MANT_W:0] im_scaled_r;
  logic signed [DATA_W+MANT_W:0] re_rounded;
  logic signed [DATA_W+MANT_W:0] im_rounded;

  always_ff @(posedge i_clk) begin
    re_scaled_r <= x_r[STAGES] * $signed({1'b0, INV_GAIN});
    im_scaled_r <= y_r[STAGES] * $signed({1'b0, INV_GAIN});
  end

  assign re_rounded = (re_scaled_r + (DATA_W + MANT_W + 1)'(1 << (MANT_W + GUARD - 1))) >>> (MANT_W + GUARD);
  assign im_rounded = (im_scaled_r + (DATA_W + MANT_W + 1)'(1 << (MANT_W + GUARD - 1))) >>> (MANT_W + GUARD);

  function automatic logic signed [MANT_W-1:0] saturate(logic signed [DATA_W+MANT_W:0] value);
    if (value > (DATA_W + MANT_W + 1)'(32767)) return 16'sh7FFF;
    if (value < -(DATA_W + MANT_W + 1)'(32768)) return 16'sh8000;
    return MANT_W'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    if (valid_r[LATENCY-2]) begin
      o_data.re <= saturate(re_rounded);
      o_data.im <= saturate(im_rounded);
    end
  end

  assign o_valid = valid_r[LATENCY-1];

endmodule
