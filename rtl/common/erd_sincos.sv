// Sine and cosine of a 32-bit phase (a full turn is 2**32) as 16-bit words.
// A 256-entry quarter-wave table read at the middle of each step gives a
// coarse value, and a first-order correction by the residual angle times the
// other table value brings the error below half an LSB. The quadrant is
// applied last, and both words appear LATENCY clocks after the phase.
module erd_sincos #(
    localparam int unsigned PHASE_W = 32,
    localparam int unsigned VALUE_W = 16,
    localparam int unsigned LATENCY = 4
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic        [PHASE_W-1:0] i_phase,
    output logic                      o_valid,
    output logic signed [VALUE_W-1:0] o_sin,
    output logic signed [VALUE_W-1:0] o_cos
);

  localparam int unsigned ADDR_W = 8;
  localparam int unsigned FINE_W = PHASE_W - 2 - ADDR_W;
  localparam int unsigned OFFSET_W = 16;
  localparam int unsigned PROD_W = OFFSET_W + VALUE_W + 1;
  // The correction is dq * value / 2**23 with dq = 2**23 * (residual angle)
  localparam int unsigned CORR_SHIFT = 23;
  // round(2 * pi * 2**13)
  localparam logic [15:0] TWO_PI = 16'd51472;
  localparam logic [VALUE_W-1:0] VALUE_MAX = VALUE_W'((1 << (VALUE_W - 1)) - 1);

  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[LATENCY-1];

  // Stage 1: table reads and residual angle
  logic        [          1:0] quadrant;
  logic        [   ADDR_W-1:0] address;
  logic        [   FINE_W-1:0] fine;
  logic signed [ OFFSET_W-1:0] offset;
  logic        [  VALUE_W-1:0] sin_table;
  logic        [  VALUE_W-1:0] cos_table;
  logic signed [OFFSET_W+16:0] offset_scaled;

  assign quadrant      = i_phase[PHASE_W-1-:2];
  assign address       = i_phase[FINE_W+:ADDR_W];
  assign fine          = i_phase[FINE_W-1:0];
  // Residual against the middle of the step, top bits only
  assign offset        = $signed({~fine[FINE_W-1], fine[FINE_W-2-:OFFSET_W-1]});
  assign offset_scaled = offset * $signed({1'b0, TWO_PI});

  erd_sincos_rom u_sin_rom (
      .i_addr (address),
      .o_value(sin_table)
  );

  erd_sincos_rom u_cos_rom (
      .i_addr (~address),
      .o_value(cos_table)
  );

  logic        [         1:0] quadrant1_r;
  logic        [ VALUE_W-1:0] sin1_r;
  logic        [ VALUE_W-1:0] cos1_r;
  logic signed [OFFSET_W-1:0] delta1_r;

  always_ff @(posedge i_clk) begin
    quadrant1_r <= quadrant;
    sin1_r      <= sin_table;
    cos1_r      <= cos_table;
    delta1_r    <= OFFSET_W'(offset_scaled >>> 16);
  end

  // Stage 2: correction products
  logic        [        1:0] quadrant2_r;
  logic        [VALUE_W-1:0] sin2_r;
  logic        [VALUE_W-1:0] cos2_r;
  logic signed [ PROD_W-1:0] sin_corr2_r;
  logic signed [ PROD_W-1:0] cos_corr2_r;

  always_ff @(posedge i_clk) begin
    quadrant2_r <= quadrant1_r;
    sin2_r      <= sin1_r;
    cos2_r      <= cos1_r;
    sin_corr2_r <= delta1_r * $signed({1'b0, cos1_r});
    cos_corr2_r <= delta1_r * $signed({1'b0, sin1_r});
  end

  // Stage 3: corrected first-quadrant values, clipped to the word range
  localparam int unsigned SUM_W = VALUE_W + 2;

  function automatic logic [VALUE_W-1:0] clip(logic signed [SUM_W-1:0] value);
    if (value < 0) return '0;
    if (value > SUM_W'(VALUE_MAX)) return VALUE_MAX;
    return VALUE_W'(value);
  endfunction

  logic signed [PROD_W-1:0] round_bias;
  logic signed [ SUM_W-1:0] sin_step;
  logic signed [ SUM_W-1:0] cos_step;
  logic signed [ SUM_W-1:0] sin_sum;
  logic signed [ SUM_W-1:0] cos_sum;

  assign round_bias = PROD_W'(1) <<< (CORR_SHIFT - 1);
  assign sin_step   = SUM_W'((sin_corr2_r + round_bias) >>> CORR_SHIFT);
  assign cos_step   = SUM_W'((cos_corr2_r + round_bias) >>> CORR_SHIFT);
  assign sin_sum    = $signed({2'b00, sin2_r}) + sin_step;
  assign cos_sum    = $signed({2'b00, cos2_r}) - cos_step;

  logic [        1:0] quadrant3_r;
  logic [VALUE_W-1:0] sin3_r;
  logic [VALUE_W-1:0] cos3_r;

  always_ff @(posedge i_clk) begin
    quadrant3_r <= quadrant2_r;
    sin3_r      <= clip(sin_sum);
    cos3_r      <= clip(cos_sum);
  end

  // Stage 4: quadrant
  logic signed [VALUE_W-1:0] sin_pos;
  logic signed [VALUE_W-1:0] cos_pos;

  assign sin_pos = $signed(sin3_r);
  assign cos_pos = $signed(cos3_r);

  always_ff @(posedge i_clk) begin
    case (quadrant3_r)
      2'd0: begin
        o_sin <= sin_pos;
        o_cos <= cos_pos;
      end
      2'd1: begin
        o_sin <= cos_pos;
        o_cos <= -sin_pos;
      end
      2'd2: begin
        o_sin <= -sin_pos;
        o_cos <= -cos_pos;
      end
      default: begin
        o_sin <= -cos_pos;
        o_cos <= sin_pos;
      end
    endcase
  end

  // Only the top bits of the scaled residual are kept
  logic unused_bits;
  assign unused_bits = ^{offset_scaled[15:0], offset_scaled[OFFSET_W+16], fine[FINE_W-OFFSET_W-1:0]};

`ifndef SYNTHESIS
  a_residual_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[0] |-> delta1_r >= -16'sd25736 && delta1_r <= 16'sd25736)
  else $error("erd_sincos: residual angle beyond half a table step");

  a_correction_small :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> sin_step >= -SUM_W'(101) && sin_step <= SUM_W'(101)
      && cos_step >= -SUM_W'(101) && cos_step <= SUM_W'(101))
  else $error("erd_sincos: fine correction beyond one table step");
`endif

endmodule
