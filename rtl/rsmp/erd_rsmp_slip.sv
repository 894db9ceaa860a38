// Slip and stuff at the elementary rate. A slip drops the next samples, and
// a stuff repeats the last output once per output period, in the gap half a
// period after a real output. At most one real sample waits behind a repeat.
module erd_rsmp_slip
  import erd_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_clear,
    input  logic              i_valid,
    input  cplx_t             i_data,
    input  logic              i_slip_valid,
    input  logic signed [3:0] i_slip_count,
    output logic              o_slip_busy,
    output logic              o_valid,
    output cplx_t             o_data
);

  localparam int unsigned SPACING = 8;
  localparam int unsigned GAP_W = $clog2(SPACING + 1);

  logic [2:0] drop_r;
  logic [2:0] repeat_r;
  logic [GAP_W-1:0] since_r;
  logic last_real_r;
  logic held_r;
  cplx_t held_data_r;
  logic keep;
  logic room;
  logic emit_real;
  logic emit_held;
  logic emit_repeat;

  assign keep = i_valid && drop_r == '0;
  assign room = 32'(since_r) >= SPACING;
  assign emit_held = held_r && room;
  assign emit_real = keep && room && !held_r;
  assign emit_repeat = repeat_r != '0 && room && last_real_r && !held_r && !keep;

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      drop_r <= '0;
      repeat_r <= '0;
      since_r <= GAP_W'(SPACING);
      last_real_r <= 1'b0;
      held_r <= 1'b0;
      o_valid <= 1'b0;
    end else begin
      o_valid <= emit_real || emit_held || emit_repeat;

      // Commands
      if (i_slip_valid && i_slip_count > 0) begin
        drop_r <= 3'(i_slip_count);
      end else if (i_valid && drop_r != '0) begin
        drop_r <= drop_r - 1'b1;
      end
      if (i_slip_valid && i_slip_count < 0) begin
        repeat_r <= 3'(-i_slip_count);
      end else if (emit_repeat) begin
        repeat_r <= repeat_r - 1'b1;
      end

      // Output spacing
      if (emit_real || emit_held || emit_repeat) begin
        since_r <= GAP_W'(1);
        last_real_r <= !emit_repeat;
      end else if (32'(since_r) < SPACING) begin
        since_r <= since_r + 1'b1;
      end

      // A real sample that meets a repeat waits for the next slot
      if (keep && !emit_real) begin
        held_r <= 1'b1;
      end else if (emit_held) begin
        held_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (keep && !emit_real) begin
      held_data_r <= i_data;
    end
    if (emit_real) begin
      o_data <= i_data;
    end else if (emit_held) begin
      o_data <= held_data_r;
    end
  end

  assign o_slip_busy = drop_r != '0 || repeat_r != '0;

`ifndef SYNTHESIS
  a_no_command_while_busy :
  assert property (@(posedge i_clk) disable iff (i_clear) i_slip_valid |-> !o_slip_busy)
  else $error("erd_rsmp_slip: slip command while busy");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (i_clear) i_slip_valid |->
      i_slip_count >= -4 && i_slip_count <= 4)
  else $error("erd_rsmp_slip: slip count %0d", i_slip_count);

  a_one_held :
  assert property (@(posedge i_clk) disable iff (i_clear) (keep && !emit_real) |-> !held_r)
  else $error("erd_rsmp_slip: second sample waiting");

  a_spacing :
  assert property (@(posedge i_clk) disable iff (i_clear) o_valid |=> !o_valid [* SPACING - 1])
  else $error("erd_rsmp_slip: outputs closer than %0d clocks", SPACING);
`endif

endmodule
