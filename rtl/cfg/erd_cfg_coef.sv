// Frequency-interpolator coefficient store, four sets of four phases by eight taps
module erd_cfg_coef
  import erd_pkg::*;
#(
    localparam int unsigned WORDS = FIR_SETS * FIR_PHASES * FIR_TAPS,
    localparam int unsigned WORD_W = $clog2(WORDS),
    localparam int unsigned SET_WORDS = FIR_PHASES * FIR_TAPS
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // APB side
    input  logic                     i_wr_en,
    input  logic        [WORD_W-1:0] i_word,
    input  logic        [COEF_W-1:0] i_wdata,
    output logic        [COEF_W-1:0] o_rdata,
    // Unit read port
    input  logic        [       2:0] i_shift,
    input  logic        [       1:0] i_set,
    input  logic        [       1:0] i_phase,
    input  logic        [       2:0] i_tap,
    output logic signed [COEF_W-1:0] o_coef
);

  // Reset set 0: linear interpolation between the two nearest grid points.
  // FAR holds the tap 4 weight per shift and phase, rows from shift 4 down
  // and phase 3 down, and tap 3 takes the rest.
  localparam logic [3:0][3:0][COEF_W-1:0] FAR = '{
      '{16'h3000, 16'h2000, 16'h1000, 16'h0000},
      '{16'h0000, 16'h2AAB, 16'h1555, 16'h0000},
      '{16'h0000, 16'h0000, 16'h2000, 16'h0000},
      '{16'h0000, 16'h0000, 16'h0000, 16'h0000}
  };

  function automatic logic [COEF_W-1:0] linear_value(logic [2:0] shift, logic [1:0] phase,
                                                     logic [2:0] tap);
    logic [COEF_W-1:0] far;
    far = FAR[2'(shift-1'b1)][phase];
    if (3'(phase) >= shift) begin
      return '0;
    end else if (tap == 3'd3) begin
      return 16'h4000 - far;
    end else if (tap == 3'd4) begin
      return far;
    end
    return '0;
  endfunction

  logic [WORDS-1:0][COEF_W-1:0] coef_r;
  logic [SET_WORDS-1:0] written_r;
  logic [WORD_W-1:0] read_word;

  // Set 0 follows the shift until firmware writes a word of it, so the
  // reset set stays linear for every pilot pattern
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coef_r    <= '0;
      written_r <= '0;
    end else if (i_wr_en) begin
      coef_r[i_word] <= i_wdata;
      if (32'(i_word) < SET_WORDS) begin
        written_r[i_word[$clog2(SET_WORDS)-1:0]] <= 1'b1;
      end
    end
  end

  function automatic logic [COEF_W-1:0] word_value(logic [WORD_W-1:0] word, logic [2:0] shift);
    if (32'(word) < SET_WORDS && !written_r[word[$clog2(SET_WORDS)-1:0]]) begin
      return linear_value(shift, word[4:3], word[2:0]);
    end
    return coef_r[word];
  endfunction

  assign o_rdata   = word_value(i_word, i_shift);
  assign read_word = {i_set, i_phase, i_tap};

  always_ff @(posedge i_clk) begin
    o_coef <= word_value(read_word, i_shift);
  end

`ifndef SYNTHESIS
  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> 32'(i_word) < WORDS)
  else $error("erd_cfg_coef: write to word %0d", i_word);

  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_shift >= 3'd1 && i_shift <= 3'd4)
  else $error("erd_cfg_coef: shift %0d", i_shift);
`endif

endmodule
