// Polyphase interpolation in frequency. A window of eight positions slides
// along the grid, and carrier SP_SHIFT j + phase is the dot product of the
// window around position j with that phase's taps, so one carrier leaves per
// clock while the positions keep up. The positions come without the phase
// ramp of the early window start, and each carrier gets its ramp back in
// erd_che_ramp after the FIR.
// The pipeline stops as a whole on a full output queue, which is decided
// from registered state only.
module erd_che_fir
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192,
    localparam int unsigned GRID_DEPTH = NMAX / 2 + NMAX / 4 + NMAX / 16 + NMAX / 32,
    localparam int unsigned GRID_AW = $clog2(GRID_DEPTH)
) (
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    // Request
    input  logic                                                   i_start,
    input  logic        [           2:0]                           i_shift,
    input  logic        [   GRID_AW-1:0]                           i_last_position,
    input  logic signed [     EXP_W-1:0]                           i_exponent,
    input  logic        [     BIN_W-1:0]                           i_centre,
    input  guard_e                                                 i_guard,
    input  logic signed [FIR_PHASES-1:0][FIR_TAPS-1:0][COEF_W-1:0] i_coef,
    // Interpolated positions
    input  logic                                                   i_pos_valid,
    input  cplx_t                                                  i_pos,
    output logic                                                   o_pos_pop,
    // Estimate
    output logic                                                   o_h_valid,
    input  logic                                                   i_h_ready,
    output car_beat_t                                              o_h,
    output logic                                                   o_busy
);

  localparam int unsigned PROD_W = MANT_W + COEF_W;
  localparam int unsigned ACC_W = PROD_W + 3;
  localparam int unsigned OUTQ = 4;
  // Two bits below the estimate LSB into the rotation
  localparam int unsigned EXTRA = 2;
  localparam int unsigned VALUE_W = MANT_W + EXTRA;
  localparam int unsigned TURN_W = 8;
  localparam int unsigned OUTQ_AW = $clog2(OUTQ);

  // Window control
  cplx_t                          window_r      [FIR_TAPS];
  logic  [$clog2(FIR_TAPS+1)-1:0] fill_r;
  logic                           active_r;
  logic  [           GRID_AW-1:0] group_r;
  logic  [                   1:0] phase_r;
  logic                           advance;
  logic                           produce;
  logic                           group_end;
  logic                           final_carrier;
  logic                           fill;

  assign final_carrier = (group_r == i_last_position);
  assign produce = active_r && advance && (fill_r == ($clog2(FIR_TAPS + 1))'(FIR_TAPS));
  assign group_end = (3'(phase_r) == i_shift - 1'b1) || final_carrier;
  assign fill = active_r && i_pos_valid && ((fill_r < ($clog2(
      FIR_TAPS + 1
  ))'(FIR_TAPS)) || (produce && group_end && !final_carrier));
  assign o_pos_pop = fill;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      fill_r   <= '0;
      group_r  <= '0;
      phase_r  <= '0;
    end else if (i_start) begin
      active_r <= 1'b1;
      fill_r   <= '0;
      group_r  <= '0;
      phase_r  <= '0;
    end else begin
      fill_r <= fill_r + ($clog2(
          FIR_TAPS + 1
      ))'(fill) - ($clog2(
          FIR_TAPS + 1
      ))'(produce && group_end);
      if (produce) begin
        if (group_end) begin
          phase_r <= '0;
          group_r <= group_r + 1'b1;
          if (final_carrier) begin
            active_r <= 1'b0;
          end
        end else begin
          phase_r <= phase_r + 1'b1;
        end
      end
    end
  end

  // A fill shifts the window by one position. In the initial fill the
  // first four positions are all the band-edge value.
  always_ff @(posedge i_clk) begin
    if (fill) begin
      for (int t = 0; t < FIR_TAPS - 1; t++) begin
        window_r[t] <= window_r[t+1];
      end
      window_r[FIR_TAPS-1] <= i_pos;
    end
  end

  // Stage 1: products
  logic                     valid1_r;
  logic signed [PROD_W-1:0] product_re1_r[FIR_TAPS];
  logic signed [PROD_W-1:0] product_im1_r[FIR_TAPS];
  logic        [ BIN_W-1:0] carrier1_r;
  logic                     first1_r;
  logic                     last1_r;
  logic        [ BIN_W-1:0] carrier;

  always_comb begin
    case (i_shift)
      3'd1: carrier = BIN_W'(group_r);
      3'd2: carrier = BIN_W'({group_r, 1'b0}) + BIN_W'(phase_r);
      3'd4: carrier = BIN_W'({group_r, 2'b00}) + BIN_W'(phase_r);
      default: carrier = BIN_W'(group_r) + BIN_W'({group_r, 1'b0}) + BIN_W'(phase_r);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      valid1_r <= 1'b0;
    end else if (advance) begin
      valid1_r <= produce;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      for (int t = 0; t < FIR_TAPS; t++) begin
        product_re1_r[t] <= window_r[t].re * $signed(i_coef[phase_r][t]);
        product_im1_r[t] <= window_r[t].im * $signed(i_coef[phase_r][t]);
      end
      carrier1_r <= carrier;
      first1_r   <= (group_r == '0) && (phase_r == '0);
      last1_r    <= final_carrier;
    end
  end

  // Stage 2: pairs
  logic                    valid2_r;
  logic signed [ACC_W-1:0] pair_re2_r [FIR_TAPS/2];
  logic signed [ACC_W-1:0] pair_im2_r [FIR_TAPS/2];
  logic        [BIN_W-1:0] carrier2_r;
  logic                    first2_r;
  logic                    last2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      valid2_r <= 1'b0;
    end else if (advance) begin
      valid2_r <= valid1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      for (int t = 0; t < FIR_TAPS / 2; t++) begin
        pair_re2_r[t] <= ACC_W'(product_re1_r[2*t]) + ACC_W'(product_re1_r[2*t+1]);
        pair_im2_r[t] <= ACC_W'(product_im1_r[2*t]) + ACC_W'(product_im1_r[2*t+1]);
      end
      carrier2_r <= carrier1_r;
      first2_r   <= first1_r;
      last2_r    <= last1_r;
    end
  end

  // Stage 3: total
  logic                    valid3_r;
  logic signed [ACC_W-1:0] sum_re3_r;
  logic signed [ACC_W-1:0] sum_im3_r;
  logic        [BIN_W-1:0] carrier3_r;
  logic                    first3_r;
  logic                    last3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      valid3_r <= 1'b0;
    end else if (advance) begin
      valid3_r <= valid2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      sum_re3_r  <= (pair_re2_r[0] + pair_re2_r[1]) + (pair_re2_r[2] + pair_re2_r[3]);
      sum_im3_r  <= (pair_im2_r[0] + pair_im2_r[1]) + (pair_im2_r[2] + pair_im2_r[3]);
      carrier3_r <= carrier2_r;
      first3_r   <= first2_r;
      last3_r    <= last2_r;
    end
  end

  // Stage 4: round the Q2.14 coefficients away to two extra bits and
  // saturate, and the ramp angle of the carrier in 1/256 turn
  function automatic logic signed [VALUE_W-1:0] round_value(logic signed [ACC_W-1:0] value);
    logic signed [ACC_W-1:0] rounded;
    rounded = (value + ACC_W'(1 << (13 - EXTRA))) >>> (14 - EXTRA);
    if (rounded > ACC_W'((1 << (VALUE_W - 1)) - 1)) begin
      return VALUE_W'((1 << (VALUE_W - 1)) - 1);
    end else if (rounded < -ACC_W'(1 << (VALUE_W - 1))) begin
      return VALUE_W'(-(1 << (VALUE_W - 1)));
    end
    return VALUE_W'(rounded);
  endfunction

  logic                      valid4_r;
  car_beat_t                 beat4_r;
  logic signed [VALUE_W-1:0] value_re4_r;
  logic signed [VALUE_W-1:0] value_im4_r;
  logic        [ TURN_W-1:0] turn4_r;
  logic        [  BIN_W-1:0] below_centre;

  // The early window turns carrier k by -2 pi (k - centre) Ng / (8 N), which
  // is (centre - k) 2**guard in 1/256 turn for every mode
  assign below_centre = i_centre - carrier3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      valid4_r <= 1'b0;
    end else if (advance) begin
      valid4_r <= valid3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      value_re4_r      <= round_value(sum_re3_r);
      value_im4_r      <= round_value(sum_im3_r);
      turn4_r          <= TURN_W'(below_centre << i_guard);
      beat4_r.value    <= '0;
      beat4_r.exponent <= i_exponent;
      beat4_r.carrier  <= carrier3_r;
      beat4_r.first    <= first3_r;
      beat4_r.last     <= last3_r;
    end
  end

  // Stages 5 to 8: ramp rotation
  logic      valid8;
  car_beat_t beat8;
  logic      ramp_busy;

  erd_che_ramp #(
      .EXTRA (EXTRA),
      .TURN_W(TURN_W)
  ) u_ramp (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (i_start),
      .i_advance (advance),
      .i_valid   (valid4_r),
      .i_beat    (beat4_r),
      .i_value_re(value_re4_r),
      .i_value_im(value_im4_r),
      .i_turn    (turn4_r),
      .o_valid   (valid8),
      .o_beat    (beat8),
      .o_busy    (ramp_busy)
  );

  // Output queue
  car_beat_t               outq_r       [OUTQ];
  logic      [OUTQ_AW-1:0] outq_wr_r;
  logic      [OUTQ_AW-1:0] outq_rd_r;
  logic      [  OUTQ_AW:0] outq_count_r;
  logic                    outq_push;
  logic                    outq_pop;

  assign advance   = outq_count_r <= (OUTQ_AW + 1)'(OUTQ - 2);
  assign outq_push = advance && valid8;
  assign outq_pop  = o_h_valid && i_h_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outq_wr_r    <= '0;
      outq_rd_r    <= '0;
      outq_count_r <= '0;
    end else begin
      if (outq_push) begin
        outq_wr_r <= outq_wr_r + 1'b1;
      end
      if (outq_pop) begin
        outq_rd_r <= outq_rd_r + 1'b1;
      end
      outq_count_r <= outq_count_r + (OUTQ_AW + 1)'(outq_push) - (OUTQ_AW + 1)'(outq_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (outq_push) begin
      outq_r[outq_wr_r] <= beat8;
    end
  end

  assign o_h_valid = outq_count_r != '0;
  assign o_h = outq_r[outq_rd_r];
  assign o_busy    = active_r || valid1_r || valid2_r || valid3_r || valid4_r || ramp_busy || o_h_valid;

`ifndef SYNTHESIS
  a_outq_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outq_count_r <= (OUTQ_AW + 1)'(OUTQ))
  else $error("erd_che: output queue overflow");

  a_h_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_h_valid && !i_h_ready |=> o_h_valid && $stable(
      o_h
  ))
  else $error("erd_che: estimate beat changed while waiting");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("erd_che: interpolator restarted while busy");
`endif

endmodule
