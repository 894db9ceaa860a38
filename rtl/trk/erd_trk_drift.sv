// Window drift of the tracking loops. The channel delay of each data symbol
// is smoothed as d_s += (d - d_s) / 8, after the tagged shift of the symbol is
// taken off d_s, and its distance E from the delay at the first symbol asks
// for a slip of round(E) samples once it reaches one sample. A distance past
// half the guard interval is reported as drift instead.
module erd_trk_drift
  import erd_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_track_en,
    input  logic                      i_delay_valid,
    input  logic signed [DELAY_W-1:0] i_delay,
    input  sym_tag_t                  i_delay_tag,
    output logic                      o_slip_req_valid,
    output logic signed [ SLIP_W-1:0] o_slip_req_count,
    output logic                      o_drift,
    output logic signed [DELAY_W-1:0] o_delay
);

  // Smoothed delay in 1x samples with 16 fraction bits
  localparam int unsigned FRAC = 16;
  localparam int unsigned DS_W = 32;
  localparam logic signed [DS_W-1:0] SLIP_MAX = 32'sd4;
  localparam logic signed [SLIP_W-1:0] COUNT_MAX = 4'sd4;
  localparam logic signed [DS_W-1:0] ONE = DS_W'(1) <<< FRAC;
  localparam logic signed [DS_W-1:0] DELAY_LIMIT = DS_W'(127) <<< FRAC;

  logic accept;
  logic have_r;
  logic slip_pending_r;
  logic drift_pending_r;

  assign accept = i_delay_valid && i_track_en && !i_clear && i_delay_tag.kind == KIND_DATA;

  // Shift taken off, then the smoothing step, then the distance
  logic t1_valid_r;
  logic t1_first_r;
  logic signed [DS_W-1:0] t1_delay_r;
  logic signed [DS_W-1:0] t1_smooth_r;
  logic [DS_W-1:0] half_guard_r;
  logic t2_valid_r;
  logic t3_valid_r;
  logic signed [DS_W-1:0] smooth_r;
  logic signed [DS_W-1:0] ref_r;
  logic signed [DS_W-1:0] error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      t1_valid_r <= 1'b0;
      t2_valid_r <= 1'b0;
      t3_valid_r <= 1'b0;
    end else begin
      t1_valid_r <= accept;
      t2_valid_r <= t1_valid_r;
      t3_valid_r <= t2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      t1_first_r   <= !have_r;
      t1_delay_r   <= DS_W'(i_delay) <<< (FRAC - DELAY_FRAC);
      t1_smooth_r  <= smooth_r - (DS_W'(i_delay_tag.shift) <<< FRAC);
      half_guard_r <= DS_W'(guard_len(i_delay_tag.mode, i_delay_tag.guard)) << (FRAC - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      have_r <= 1'b0;
      smooth_r <= '0;
      ref_r <= '0;
    end else if (t1_valid_r) begin
      have_r <= 1'b1;
      if (t1_first_r) begin
        smooth_r <= t1_delay_r;
        ref_r <= t1_delay_r;
      end else begin
        smooth_r <= t1_smooth_r + ((t1_delay_r - t1_smooth_r) >>> 3);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (t2_valid_r) begin
      error_r <= smooth_r - ref_r;
    end
  end

  // Requests
  logic signed [  DS_W-1:0] error_abs;
  logic signed [  DS_W-1:0] error_round;
  logic signed [SLIP_W-1:0] slip_count;

  assign error_abs   = error_r < 0 ? -error_r : error_r;
  assign error_round = (error_r + (ONE >>> 1)) >>> FRAC;

  always_comb begin
    if (error_round > SLIP_MAX) begin
      slip_count = COUNT_MAX;
    end else if (error_round < -SLIP_MAX) begin
      slip_count = -COUNT_MAX;
    end else begin
      slip_count = SLIP_W'(error_round);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      slip_pending_r <= 1'b0;
      drift_pending_r <= 1'b0;
      o_slip_req_valid <= 1'b0;
      o_drift <= 1'b0;
    end else begin
      o_slip_req_valid <= 1'b0;
      o_drift <= 1'b0;
      if (accept && i_delay_tag.shift != '0) begin
        slip_pending_r <= 1'b0;
      end
      if (t3_valid_r && error_abs >= ONE && !slip_pending_r) begin
        slip_pending_r   <= 1'b1;
        o_slip_req_valid <= 1'b1;
      end
      if (t3_valid_r && error_abs > $signed(half_guard_r) && !drift_pending_r) begin
        drift_pending_r <= 1'b1;
        o_drift <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (t3_valid_r) begin
      o_slip_req_count <= slip_count;
    end
  end

  logic unused_bits;
  assign unused_bits = ^i_delay_tag;

  // Status: Q.8, held within 127 samples
  logic signed [DS_W-1:0] delay_round;

  assign delay_round = smooth_r > DELAY_LIMIT ? DELAY_LIMIT : smooth_r < -DELAY_LIMIT ? -DELAY_LIMIT : smooth_r;
  assign o_delay = DELAY_W'((delay_round + (DS_W'(1) <<< (FRAC - DELAY_FRAC - 1))) >>> (FRAC - DELAY_FRAC));

`ifndef SYNTHESIS
  a_one_symbol_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !t1_valid_r && !t2_valid_r && !t3_valid_r)
  else $error("erd_trk_drift: delay arrived while the previous one is in flight");

  a_slip_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slip_req_valid |-> o_slip_req_count != '0
      && o_slip_req_count <= COUNT_MAX && o_slip_req_count >= -COUNT_MAX)
  else $error("erd_trk_drift: slip count %0d out of range", o_slip_req_count);

  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_slip_req_valid |-> !$past(
      slip_pending_r
  ))
  else $error("erd_trk_drift: slip requested while one is pending");

  a_delay_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_delay >= -16'sd32512 && o_delay <= 16'sd32512)
  else $error("erd_trk_drift: delay status out of range");

  a_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_track_en && !t1_valid_r |=> $stable(
      smooth_r
  ) || $past(
      i_clear
  ))
  else $error("erd_trk_drift: smoothed delay moved while frozen");
`endif

endmodule
