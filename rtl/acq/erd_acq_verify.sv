// Warm verify. Once the correlator's lag lines hold a period of new samples,
// it takes the argmax of the metric over one period and passes if the peak
// lies within Ng/2 of the predicted boundary. In parallel it arms the
// fractional frequency estimate of the correlator for a single period, which
// the sequencer applies together with the new timing. The result carries the
// position the sample counter takes at the next boundary, so that the
// boundary moves onto the peak.
module erd_acq_verify
  import erd_pkg::*;
#(
    parameter  int unsigned NMAX     = 8192,
    localparam int unsigned POS_W    = $clog2(NMAX + NMAX / 4),
    localparam int unsigned METRIC_W = 17 + $clog2(NMAX / 4)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_run,
    input  logic                       i_start,
    input  logic                       i_abort,
    // Timing
    input  logic                       i_sample,
    input  logic                       i_boundary,
    input  logic        [   POS_W-1:0] i_period,
    input  logic        [   POS_W-1:0] i_theta,
    input  logic        [   POS_W-1:0] i_guard_size,
    // Correlator
    input  logic                       i_metric_valid,
    input  logic        [   POS_W-1:0] i_metric_pos,
    input  logic signed [METRIC_W-1:0] i_metric,
    output logic                       o_cfo_start,
    input  logic                       i_cfo_ready,
    input  logic                       i_cfo_valid,
    // Verdict, held until the next start
    output logic                       o_done,
    output logic                       o_pass,
    output logic        [   POS_W-1:0] o_jump_pos,
    output logic                       o_jump_back
);

  // The resampler's filters still hold samples from before the gap, so the
  // first MARGIN samples after the start are kept out of every sum.
  localparam int unsigned MARGIN = 64;
  // Periods after which a verify without an answer fails
  localparam int unsigned TIMEOUT_SYMBOLS = 6;

  typedef enum logic [2:0] {
    VER_IDLE,
    VER_FILL,
    VER_SEARCH,
    VER_OFFSET,
    VER_CHECK,
    VER_WRAP,
    VER_DONE
  } ver_state_e;

  ver_state_e state_r;
  logic [POS_W:0] count_r;
  logic [2:0] periods_r;
  logic cfo_expect_r;
  logic cfo_busy_r;
  logic cfo_done_r;
  logic cfo_start_r;
  logic pass_r;
  logic timeout;

  assign timeout = i_boundary && periods_r == 3'(TIMEOUT_SYMBOLS - 1);

  // Argmax over one period of metrics
  logic signed [METRIC_W-1:0] peak_r;
  logic [POS_W-1:0] peak_pos_r;
  logic peak_take;

  assign peak_take = count_r == '0 || i_metric > peak_r;

  always_ff @(posedge i_clk) begin
    if (state_r == VER_SEARCH && i_metric_valid && peak_take) begin
      peak_r     <= i_metric;
      peak_pos_r <= i_metric_pos;
    end
  end

  // Offset of the peak from the prediction, into half a period either side
  logic signed [POS_W+1:0] diff_r;
  logic signed [POS_W+1:0] half;
  logic signed [POS_W+1:0] limit;
  logic signed [POS_W+1:0] offset_r;
  logic signed [POS_W+1:0] magnitude;

  assign half = (POS_W + 2)'(i_period >> 1);
  assign limit = (POS_W + 2)'(i_guard_size >> 1);
  assign magnitude = offset_r < 0 ? -offset_r : offset_r;

  always_ff @(posedge i_clk) begin
    if (state_r == VER_OFFSET) begin
      diff_r <= (POS_W + 2)'(peak_pos_r) - (POS_W + 2)'(i_theta);
    end
    if (state_r == VER_CHECK) begin
      if (diff_r > half) begin
        offset_r <= diff_r - (POS_W + 2)'(i_period);
      end else if (diff_r < -half) begin
        offset_r <= diff_r + (POS_W + 2)'(i_period);
      end else begin
        offset_r <= diff_r;
      end
    end
  end

  // Position after the boundary sample that lands the next boundary on the
  // peak, over two stages from the held offset
  logic signed [POS_W+1:0] jump_sum_r;
  logic [POS_W-1:0] jump_r;
  logic jump_back_r;

  always_ff @(posedge i_clk) begin
    jump_sum_r  <= (POS_W + 2)'(i_theta) + 1'b1 - offset_r;
    jump_back_r <= offset_r > 0;
    if (jump_sum_r >= (POS_W + 2)'(i_period)) begin
      jump_r <= POS_W'(jump_sum_r - (POS_W + 2)'(i_period));
    end else if (jump_sum_r < 0) begin
      jump_r <= POS_W'(jump_sum_r + (POS_W + 2)'(i_period));
    end else begin
      jump_r <= POS_W'(jump_sum_r);
    end
  end

  // Steps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      state_r      <= VER_IDLE;
      count_r      <= '0;
      periods_r    <= '0;
      cfo_expect_r <= 1'b0;
      cfo_busy_r   <= 1'b0;
      cfo_done_r   <= 1'b0;
      cfo_start_r  <= 1'b0;
      pass_r       <= 1'b0;
    end else begin
      cfo_start_r <= 1'b0;
      if (i_cfo_valid) begin
        cfo_busy_r <= 1'b0;
        if (cfo_expect_r) begin
          cfo_expect_r <= 1'b0;
          cfo_done_r   <= 1'b1;
        end
      end
      if (state_r != VER_IDLE && state_r != VER_DONE && i_boundary) begin
        periods_r <= periods_r + 1'b1;
      end

      case (state_r)
        VER_FILL: begin
          if (i_sample) begin
            count_r <= count_r + 1'b1;
          end
          if (count_r >= (POS_W + 1)'(MARGIN) && !cfo_busy_r && !cfo_expect_r && !cfo_done_r) begin
            cfo_start_r  <= 1'b1;
            cfo_busy_r   <= 1'b1;
            cfo_expect_r <= 1'b1;
          end
          if (count_r == (POS_W + 1)'(i_period) + (POS_W + 1)'(MARGIN)) begin
            state_r <= VER_SEARCH;
            count_r <= '0;
          end
        end
        VER_SEARCH: begin
          if (i_metric_valid) begin
            count_r <= count_r + 1'b1;
            if (count_r == (POS_W + 1)'(i_period) - 1'b1) begin
              state_r <= VER_OFFSET;
            end
          end
        end
        VER_OFFSET: state_r <= VER_CHECK;
        VER_CHECK: state_r <= VER_WRAP;
        VER_WRAP: begin
          if (cfo_done_r) begin
            state_r <= VER_DONE;
            pass_r  <= magnitude <= limit;
          end
        end
        default: ;
      endcase

      if (state_r != VER_IDLE && state_r != VER_DONE && timeout) begin
        state_r <= VER_DONE;
        pass_r  <= 1'b0;
      end
      // The correlator drops its estimate on the same abort
      if (i_abort) begin
        state_r      <= VER_IDLE;
        cfo_expect_r <= 1'b0;
        cfo_busy_r   <= 1'b0;
      end
      if (i_start) begin
        state_r      <= VER_FILL;
        count_r      <= '0;
        periods_r    <= '0;
        cfo_expect_r <= 1'b0;
        cfo_done_r   <= !i_cfo_ready;
        pass_r       <= 1'b0;
      end
    end
  end

  assign o_cfo_start = cfo_start_r;
  assign o_done = state_r == VER_DONE;
  assign o_pass = pass_r;
  assign o_jump_pos = jump_r;
  assign o_jump_back = jump_back_r;

`ifndef SYNTHESIS
  a_one_estimate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) $past(
      i_rst_n
  ) && cfo_start_r |-> !$past(
      cfo_busy_r
  ))
  else $error("erd_acq_verify: frequency estimate armed while one is running");

  a_start_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_start && i_abort))
  else $error("erd_acq_verify: start and abort together");

  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      o_done && o_pass |-> magnitude <= limit)
  else $error("erd_acq_verify: passed with the peak %0d samples away", offset_r);
`endif

endmodule
