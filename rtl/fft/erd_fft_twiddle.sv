// Twiddle factor exp(-j*2*pi*e/NMAX) as magnitudes and signs, two clocks
module erd_fft_twiddle #(
    parameter  int unsigned NMAX     = 8192,
    localparam int unsigned LOG2NMAX = $clog2(NMAX)
) (
    input  logic                i_clk,
    input  logic [LOG2NMAX-1:0] i_angle,
    output logic [        15:0] o_mag_cos,
    output logic [        15:0] o_mag_sin,
    output logic                o_neg_cos,
    output logic                o_neg_sin
);

  localparam int unsigned RW = LOG2NMAX - 2;
  localparam int unsigned AW = LOG2NMAX - 1;
  localparam logic [AW-1:0] QUARTER = AW'(NMAX / 4);

  logic [   1:0] quadrant;
  logic [RW-1:0] offset;
  logic [AW-1:0] offset_up;
  logic [AW-1:0] offset_down;
  logic [AW-1:0] cos_addr_r;
  logic [AW-1:0] sin_addr_r;
  logic [   1:0] quadrant_r;

  // Quadrant and table addresses
  assign quadrant    = i_angle[LOG2NMAX-1-:2];
  assign offset      = i_angle[RW-1:0];
  assign offset_up   = AW'(offset);
  assign offset_down = QUARTER - offset_up;

  // In odd quadrants the cosine comes from the sine table and vice versa
  always_ff @(posedge i_clk) begin
    quadrant_r <= quadrant;
    if (quadrant[0]) begin
      cos_addr_r <= offset_up;
      sin_addr_r <= offset_down;
    end else begin
      cos_addr_r <= offset_down;
      sin_addr_r <= offset_up;
    end
  end

  erd_fft_twiddle_rom #(
      .NMAX(NMAX)
  ) u_cos_rom (
      .i_clk  (i_clk),
      .i_addr (cos_addr_r),
      .o_value(o_mag_cos)
  );

  erd_fft_twiddle_rom #(
      .NMAX(NMAX)
  ) u_sin_rom (
      .i_clk  (i_clk),
      .i_addr (sin_addr_r),
      .o_value(o_mag_sin)
  );

  // Signs of cos and sin per quadrant
  always_ff @(posedge i_clk) begin
    o_neg_cos <= quadrant_r[1] ^ quadrant_r[0];
    o_neg_sin <= quadrant_r[1];
  end

endmodule
