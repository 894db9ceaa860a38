// Pipelined reciprocal of a normalized mantissa: seed table and two Newton-Raphson steps
module erd_eqz_recip #(
    parameter int unsigned SEED_BITS = 6
) (
    input  logic        i_clk,
    // Mantissa in [1, 2), unsigned Q1.15
    input  logic [15:0] i_mant,
    // Reciprocal in (0.5, 1], unsigned Q1.15, five clocks later
    output logic [15:0] o_recip
);

  localparam int unsigned SEEDS = 1 << SEED_BITS;

  // Seed i is 1/x at the midpoint of [1 + i/SEEDS, 1 + (i+1)/SEEDS)
  typedef logic [15:0] seed_table_t[SEEDS];

  function automatic seed_table_t make_seeds();
    seed_table_t table_out;
    longint denominator;
    for (int i = 0; i < SEEDS; i++) begin
      denominator  = longint'(2 * SEEDS + 2 * i + 1);
      table_out[i] = 16'(((longint'(1) << (16 + SEED_BITS)) + denominator / 2) / denominator);
    end
    return table_out;
  endfunction

  localparam seed_table_t SEED = make_seeds();

  logic [15:0] mant1_r;
  logic [15:0] mant2_r;
  logic [15:0] mant3_r;
  logic [15:0] seed1_r;
  logic [15:0] seed2_r;
  // Products are below 2**31 and keep only their Q1.15 bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] check1_r;
  logic [15:0] recip3_r;
  logic [15:0] recip4_r;
  logic [31:0] check2_r;
  logic [15:0] recip5_r;
  logic [15:0] error1;
  logic [15:0] error2;
  logic [31:0] step1;
  logic [31:0] step2;
  /* verilator lint_on UNUSEDSIGNAL */

  // The product m*r stays just below 2**31, so 2 - m*r is taken as its
  // bitwise complement. That costs one LSB of Q2.30 and saves an adder stage.
  assign error1 = ~check1_r[30:15];
  assign error2 = ~check2_r[30:15];
  assign step1  = seed2_r * error1;
  assign step2  = recip4_r * error2;

  always_ff @(posedge i_clk) begin
    // Seed lookup
    mant1_r  <= i_mant;
    seed1_r  <= SEED[i_mant[14-:SEED_BITS]];

    // First iteration
    mant2_r  <= mant1_r;
    seed2_r  <= seed1_r;
    check1_r <= mant1_r * seed1_r;
    mant3_r  <= mant2_r;
    recip3_r <= step1[30:15];

    // Second iteration
    recip4_r <= recip3_r;
    check2_r <= mant3_r * recip3_r;
    recip5_r <= step2[30:15];
  end

  assign o_recip = recip5_r;

endmodule
