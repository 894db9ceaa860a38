// Ramp rotation of the interpolated estimate. Each carrier is turned back by
// the early-window ramp angle, with cosine and sine from a quarter-wave
// table, and saturated to the estimate word. It stops with the FIR pipeline
// on the same advance.
module erd_che_ramp
  import erd_pkg::*;
#(
    parameter int unsigned EXTRA = 2,
    parameter int unsigned TURN_W = 8,
    localparam int unsigned VALUE_W = MANT_W + EXTRA
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic                      i_advance,
    input  logic                      i_valid,
    input  car_beat_t                 i_beat,
    input  logic signed [VALUE_W-1:0] i_value_re,
    input  logic signed [VALUE_W-1:0] i_value_im,
    input  logic        [ TURN_W-1:0] i_turn,
    output logic                      o_valid,
    output car_beat_t                 o_beat,
    output logic                      o_busy
);

  // Q1.16 phasors
  localparam int unsigned TRIG_W = 18;
  localparam int unsigned TRIG_FRAC = 16;
  localparam int unsigned ROT_W = VALUE_W + TRIG_W;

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
  logic        [ TURN_W-3:0] step;
  logic        [ TURN_W-3:0] rest;
  logic                      rest_full;
  logic signed [ TRIG_W-1:0] near;
  logic signed [ TRIG_W-1:0] far;

  // sin of the step into the quadrant, and sin of the rest up to a quarter
  assign step      = i_turn[TURN_W-3:0];
  assign rest      = -step;
  assign rest_full = step == '0;
  assign near      = quarter_sine(step, 1'b0);
  assign far       = quarter_sine(rest, rest_full);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      valid5_r <= 1'b0;
    end else if (i_advance) begin
      valid5_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      beat5_r     <= i_beat;
      value_re5_r <= i_value_re;
      value_im5_r <= i_value_im;
      case (i_turn[TURN_W-1-:2])
        2'd0: begin
          cos5_r <= far;
          sin5_r <= near;
        end
        2'd1: begin
          cos5_r <= -near;
          sin5_r <= far;
        end
        2'd2: begin
          cos5_r <= -far;
          sin5_r <= -near;
        end
        default: begin
          cos5_r <= near;
          sin5_r <= -far;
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
    end else if (i_advance) begin
      valid6_r <= valid5_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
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
    end else if (i_advance) begin
      valid7_r <= valid6_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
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
    end else if (i_advance) begin
      valid8_r <= valid7_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      beat8_r          <= beat7_r;
      beat8_r.value.re <= saturate(rot_re7_r);
      beat8_r.value.im <= saturate(rot_im7_r);
    end
  end

  assign o_valid = valid8_r;
  assign o_beat  = beat8_r;
  assign o_busy  = valid5_r || valid6_r || valid7_r || valid8_r;

  logic unused_beat;
  assign unused_beat = ^i_beat.value;

endmodule
