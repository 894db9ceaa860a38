// Polyphase interpolation in frequency. A window of eight positions slides
// along the grid, and carrier SP_SHIFT j + phase is the dot product of the
// window around position j with that phase's taps, so one carrier leaves per
// clock while the positions keep up. The positions come without the phase
// ramp of the early window start, and each carrier gets its ramp back from a
// sine table after the FIR.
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
  // Two bits below the estimate LSB into the rotation, and Q1.16 phasors
  localparam int unsigned EXTRA = 2;
  localparam int unsigned VALUE_W = MANT_W + EXTRA;
  localparam int unsigned TRIG_W = 18;
  localparam int unsigned TRIG_FRAC = 16;
  localparam int unsigned TURN_W = 8;
  localparam int unsigned ROT_W = VALUE_W + TRIG_W;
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

  // Stage 5: cosine and sine of the ramp from a quarter-wave table
  function automatic logic signed [TRIG_W-1:0] quarter_sine(logic [TURN_W-3:0] step, logic full);
    if (full) begin
      return TRIG_W'(1 << TRIG_FRAC);
    end
    case (step)
      6'd0: return TRIG_W'(0);
      6'd1: return TRIG_W'(1608);
      6'd2: return TRIG_W'(3216);
      6'd3: return TRIG_W'(4821);
      6'd4: return TRIG_W'(6424);
      6'd5: return TRIG_W'(8022);
      6'd6: return TRIG_W'(9616);
      6'd7: return TRIG_W'(11204);
      6'd8: return TRIG_W'(12785);
      6'd9: return TRIG_W'(14359);
      6'd10: return TRIG_W'(15924);
      6'd11: return TRIG_W'(17479);
      6'd12: return TRIG_W'(19024);
      6'd13: return TRIG_W'(20557);
      6'd14: return TRIG_W'(22078);
      6'd15: return TRIG_W'(23586);
      6'd16: return TRIG_W'(25080);
      6'd17: return TRIG_W'(26558);
      6'd18: return TRIG_W'(28020);
      6'd19: return TRIG_W'(29466);
      6'd20: return TRIG_W'(30893);
      6'd21: return TRIG_W'(32303);
      6'd22: return TRIG_W'(33692);
      6'd23: return TRIG_W'(35062);
      6'd24: return TRIG_W'(36410);
      6'd25: return TRIG_W'(37736);
      6'd26: return TRIG_W'(39040);
      6'd27: return TRIG_W'(40320);
      6'd28: return TRIG_W'(41576);
      6'd29: return TRIG_W'(42806);
      6'd30: return TRIG_W'(44011);
      6'd31: return TRIG_W'(45190);
      6'd32: return TRIG_W'(46341);
      6'd33: return TRIG_W'(47464);
      6'd34: return TRIG_W'(48559);
      6'd35: return TRIG_W'(49624);
      6'd36: return TRIG_W'(50660);
      6'd37: return TRIG_W'(51665);
      6'd38: return TRIG_W'(52639);
      6'd39: return TRIG_W'(53581);
      6'd40: return TRIG_W'(54491);
      6'd41: return TRIG_W'(55368);
      6'd42: return TRIG_W'(56212);
      6'd43: return TRIG_W'(57022);
      6'd44: return TRIG_W'(57798);
      6'd45: return TRIG_W'(58538);
      6'd46: return TRIG_W'(59244);
      6'd47: return TRIG_W'(59914);
      6'd48: return TRIG_W'(60547);
      6'd49: return TRIG_W'(61145);
      6'd50: return TRIG_W'(61705);
      6'd51: return TRIG_W'(62228);
      6'd52: return TRIG_W'(62714);
      6'd53: return TRIG_W'(63162);
      6'd54: return TRIG_W'(63572);
      6'd55: return TRIG_W'(63944);
      6'd56: return TRIG_W'(64277);
      6'd57: return TRIG_W'(64571);
      6'd58: return TRIG_W'(64827);
      6'd59: return TRIG_W'(65043);
      6'd60: return TRIG_W'(65220);
      6'd61: return TRIG_W'(65358);
      6'd62: return TRIG_W'(65457);
      6'd63: return TRIG_W'(65516);
      default: return '0;
    endcase
  endfunction

  logic                      valid5_r;
  car_beat_t                 beat5_r;
  logic signed [VALUE_W-1:0] value_re5_r;
  logic signed [VALUE_W-1:0] value_im5_r;
  logic signed [ TRIG_W-1:0] cos5_r;
  logic signed [ TRIG_W-1:0] sin5_r;
  logic        [ TURN_W-3:0] step4;
  logic        [ TURN_W-3:0] rest4;
  logic                      rest_full4;
  logic signed [ TRIG_W-1:0] near4;
  logic signed [ TRIG_W-1:0] far4;

  // sin of the step into the quadrant, and sin of the rest up to a quarter
  assign step4      = turn4_r[TURN_W-3:0];
  assign rest4      = -step4;
  assign rest_full4 = step4 == '0;
  assign near4      = quarter_sine(step4, 1'b0);
  assign far4       = quarter_sine(rest4, rest_full4);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      valid5_r <= 1'b0;
    end else if (advance) begin
      valid5_r <= valid4_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      beat5_r     <= beat4_r;
      value_re5_r <= value_re4_r;
      value_im5_r <= value_im4_r;
      case (turn4_r[TURN_W-1-:2])
        2'd0: begin
          cos5_r <= far4;
          sin5_r <= near4;
        end
        2'd1: begin
          cos5_r <= -near4;
          sin5_r <= far4;
        end
        2'd2: begin
          cos5_r <= -far4;
          sin5_r <= -near4;
        end
        default: begin
          cos5_r <= near4;
          sin5_r <= -far4;
        end
      endcase
    end
  end

  // Stage 6: products
  logic                    valid6_r;
  car_beat_t               beat6_r;
  logic signed [ROT_W-1:0] re_cos6_r;
  logic signed [ROT_W-1:0] im_sin6_r;
  logic signed [ROT_W-1:0] re_sin6_r;
  logic signed [ROT_W-1:0] im_cos6_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      valid6_r <= 1'b0;
    end else if (advance) begin
      valid6_r <= valid5_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      beat6_r   <= beat5_r;
      re_cos6_r <= value_re5_r * cos5_r;
      im_sin6_r <= value_im5_r * sin5_r;
      re_sin6_r <= value_re5_r * sin5_r;
      im_cos6_r <= value_im5_r * cos5_r;
    end
  end

  // Stage 7: rotated value with its rounding bias
  localparam int unsigned ROT_SHIFT = TRIG_FRAC + EXTRA;

  logic                  valid7_r;
  car_beat_t             beat7_r;
  logic signed [ROT_W:0] rot_re7_r;
  logic signed [ROT_W:0] rot_im7_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      valid7_r <= 1'b0;
    end else if (advance) begin
      valid7_r <= valid6_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      beat7_r <= beat6_r;
      rot_re7_r <= (ROT_W + 1)'(re_cos6_r) - (ROT_W + 1)'(im_sin6_r) + (ROT_W + 1)'(1 << (ROT_SHIFT - 1));
      rot_im7_r <= (ROT_W + 1)'(re_sin6_r) + (ROT_W + 1)'(im_cos6_r) + (ROT_W + 1)'(1 << (ROT_SHIFT - 1));
    end
  end

  // Stage 8: estimate word
  function automatic mant_t saturate(logic signed [ROT_W:0] value);
    logic signed [ROT_W:0] shifted;
    shifted = value >>> ROT_SHIFT;
    if (shifted > (ROT_W + 1)'(32767)) begin
      return 16'sh7FFF;
    end else if (shifted < -(ROT_W + 1)'(32768)) begin
      return 16'sh8000;
    end
    return MANT_W'(shifted);
  endfunction

  logic      valid8_r;
  car_beat_t beat8_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      valid8_r <= 1'b0;
    end else if (advance) begin
      valid8_r <= valid7_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      beat8_r          <= beat7_r;
      beat8_r.value.re <= saturate(rot_re7_r);
      beat8_r.value.im <= saturate(rot_im7_r);
    end
  end

  // Output queue
  car_beat_t               outq_r       [OUTQ];
  logic      [OUTQ_AW-1:0] outq_wr_r;
  logic      [OUTQ_AW-1:0] outq_rd_r;
  logic      [  OUTQ_AW:0] outq_count_r;
  logic                    outq_push;
  logic                    outq_pop;

  assign advance   = outq_count_r <= (OUTQ_AW + 1)'(OUTQ - 2);
  assign outq_push = advance && valid8_r;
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
      outq_r[outq_wr_r] <= beat8_r;
    end
  end

  assign o_h_valid = outq_count_r != '0;
  assign o_h = outq_r[outq_rd_r];
  assign o_busy    = active_r || valid1_r || valid2_r || valid3_r || valid4_r || valid5_r || valid6_r || valid7_r
      || valid8_r || o_h_valid;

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
