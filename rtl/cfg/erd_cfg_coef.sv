// Frequency-interpolator coefficient store, four sets of three phases by eight taps
module erd_cfg_coef
  import erd_pkg::*;
#(
    localparam int unsigned WORDS  = FIR_SETS * FIR_PHASES * FIR_TAPS,
    localparam int unsigned WORD_W = $clog2(WORDS)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // APB side
    input  logic                     i_wr_en,
    input  logic        [WORD_W-1:0] i_word,
    input  logic        [COEF_W-1:0] i_wdata,
    output logic        [COEF_W-1:0] o_rdata,
    // Unit read port
    input  logic        [       1:0] i_set,
    input  logic        [       1:0] i_phase,
    input  logic        [       2:0] i_tap,
    output logic signed [COEF_W-1:0] o_coef
);

  // Set 0 resets to linear interpolation between the two nearest grid points
  function automatic logic [COEF_W-1:0] reset_value(int unsigned word);
    case (word)
      3:       return 16'h4000;
      11:      return 16'h2AAB;
      12:      return 16'h1555;
      19:      return 16'h1555;
      20:      return 16'h2AAB;
      default: return '0;
    endcase
  endfunction

  logic [WORDS-1:0][COEF_W-1:0] coef_r;
  logic [WORD_W-1:0] read_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned w = 0; w < WORDS; w++) begin
        coef_r[w] <= reset_value(w);
      end
    end else if (i_wr_en) begin
      coef_r[i_word] <= i_wdata;
    end
  end

  assign o_rdata = coef_r[i_word];

  // 24*set + 8*phase + tap, by shifts
  assign read_word = WORD_W'({i_set, 4'b0000}) + WORD_W'({i_set, 3'b000}) + WORD_W'({i_phase, 3'b000}) +
      WORD_W'(i_tap);

  // Phase 3 does not exist, so an idle unit port may address past the store
  always_ff @(posedge i_clk) begin
    o_coef <= (32'(read_word) < WORDS) ? coef_r[read_word] : '0;
  end

`ifndef SYNTHESIS
  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> 32'(i_word) < WORDS)
  else $error("erd_cfg_coef: write to word %0d", i_word);

`endif

endmodule
