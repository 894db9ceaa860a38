// Symbol timer. It counts 1x samples modulo the symbol period and marks the
// boundaries. While timing is valid it measures the clocks of eight periods,
// and in a gap (sleep, dropout) it coasts: a rate accumulator makes virtual
// samples at the measured rate, so the position and the boundaries go on as
// if the input had never stopped. The first real sample after the input
// resumes ends the coast. It also watches the front end for a dropout. A
// restored scan context loads the position and the measured rate at once.
module erd_acq_timer
  import erd_pkg::*;
#(
    parameter  int unsigned NMAX  = 8192,
    localparam int unsigned POS_W = $clog2(NMAX + NMAX / 4)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_run,
    input  logic               i_rebase,
    input  mode_e              i_mode,
    input  guard_e             i_guard,
    input  logic   [POS_W-1:0] i_period,
    input  logic   [POS_W-1:0] i_theta,
    input  logic               i_timing_valid,
    // Samples
    input  logic               i_valid,
    input  logic               i_in_valid,
    // Control from the sequencer
    input  logic               i_measure,
    input  logic               i_measure_restart,
    input  logic               i_coast_start,
    input  logic               i_resume,
    input  logic               i_jump,
    input  logic   [POS_W-1:0] i_jump_pos,
    input  logic               i_jump_back,
    input  logic               i_watch,
    // Restore of a parked context
    input  logic               i_load,
    input  logic   [POS_W-1:0] i_load_pos,
    input  logic   [     23:0] i_load_clocks8,
    // Position and boundaries
    output logic               o_sample,
    output logic   [POS_W-1:0] o_pos,
    output logic               o_boundary,
    output logic               o_coasting,
    output logic               o_coast_end,
    output logic               o_behind,
    output logic               o_rate_valid,
    output logic   [     23:0] o_clocks8,
    output logic               o_dropout
);

  localparam int unsigned CLK_W = 24;
  // Every coast starts with the input running or at a dropout verdict, so no
  // more than the dropout time passes between the last sample and the coast,
  // and at most one tick is owed per clock of it
  localparam int unsigned OWED_W = $clog2(2 * DROPOUT_CLKS);
  localparam int unsigned IDLE_W = $clog2(DROPOUT_CLKS + 1);
  localparam int unsigned SPAN = 8;

  // Tick selection
  logic coasting_r;
  logic [OWED_W-1:0] owed_r;
  logic coast_exit;
  logic vtick;
  logic sample;
  logic tick;
  logic [POS_W-1:0] pos_r;
  logic at_theta;
  logic jumped_r;
  logic jump_now;
  logic at_boundary;

  assign coast_exit = coasting_r && i_resume && i_valid;
  assign vtick = coasting_r && !coast_exit && owed_r != '0;
  assign sample = i_run && (coasting_r ? coast_exit : i_valid);
  assign tick = sample || (i_run && vtick);
  assign at_theta = tick && i_timing_valid && pos_r == i_theta;

  // A jump moves the boundary onto the verified peak once. When the peak
  // lies later, the predicted boundary is not one: the count steps back and
  // the true boundary follows a few samples on.
  assign jump_now = at_theta && i_jump && !jumped_r;
  assign at_boundary = at_theta && !(jump_now && i_jump_back);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || !i_jump) begin
      jumped_r <= 1'b0;
    end else if (jump_now) begin
      jumped_r <= 1'b1;
    end
  end

  // Count since the cold start in every period of the build
  localparam int unsigned HYPS = 16;

  logic counted;
  logic [POS_W-1:0] origin_q[HYPS];
  logic [POS_W-1:0] rebase_pos;

  assign counted = tick || (i_rebase && i_valid);

  for (genvar h = 0; h < HYPS; h++) begin : g_origin
    localparam mode_e MODE = mode_e'(h / 4);
    localparam guard_e GUARD = guard_e'(h % 4);
    localparam int unsigned PERIOD = fft_n(MODE) + guard_len(MODE, GUARD);

    if (h / 4 < 3 && fft_n(MODE) <= NMAX) begin : g_count
      always_ff @(posedge i_clk) begin
        if (!i_rst_n || (!i_run && !i_rebase)) begin
          origin_q[h] <= '0;
        end else if (counted) begin
          origin_q[h] <= (origin_q[h] == POS_W'(PERIOD - 1)) ? '0 : origin_q[h] + 1'b1;
        end
      end
    end else begin : g_none
      assign origin_q[h] = '0;
    end
  end

  // The relaunch after blind detection keeps the cold start's count, so
  // TIMING_EST has the same origin with and without AUTO
  always_comb begin
    rebase_pos = origin_q[{i_mode, i_guard}];
    if (counted) begin
      rebase_pos = (rebase_pos == i_period - 1'b1) ? '0 : rebase_pos + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (!i_run && !i_rebase)) begin
      pos_r <= '0;
    end else if (i_rebase) begin
      pos_r <= rebase_pos;
    end else if (i_load) begin
      pos_r <= i_load_pos;
    end else if (tick) begin
      if (jump_now) begin
        pos_r <= i_jump_pos;
      end else begin
        pos_r <= (pos_r == i_period - 1'b1) ? '0 : pos_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      coasting_r <= 1'b0;
    end else if (i_coast_start) begin
      coasting_r <= 1'b1;
    end else if (coast_exit) begin
      coasting_r <= 1'b0;
    end
  end

  // Clocks of eight periods, between real boundaries
  logic measuring_r;
  logic [2:0] span_r;
  logic [CLK_W-1:0] clocks_r;
  logic [CLK_W-1:0] clocks8_r;
  logic rate_valid_r;
  logic real_boundary;

  assign real_boundary = at_boundary && !coasting_r && !jump_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      measuring_r  <= 1'b0;
      span_r       <= '0;
      clocks_r     <= '0;
      clocks8_r    <= '0;
      rate_valid_r <= 1'b0;
    end else begin
      if (clocks_r != '1) begin
        clocks_r <= clocks_r + 1'b1;
      end
      if (i_load) begin
        measuring_r  <= 1'b0;
        clocks8_r    <= i_load_clocks8;
        rate_valid_r <= 1'b1;
      end else if (!i_measure || i_measure_restart || coasting_r) begin
        measuring_r <= 1'b0;
      end else if (real_boundary) begin
        measuring_r <= 1'b1;
        span_r <= span_r + 1'b1;
        if (!measuring_r) begin
          span_r   <= '0;
          clocks_r <= CLK_W'(1);
        end else if (span_r == 3'(SPAN - 1)) begin
          clocks8_r    <= clocks_r;
          rate_valid_r <= 1'b1;
          clocks_r     <= CLK_W'(1);
        end
      end
    end
  end

  // Virtual samples: eight periods of samples spread over clocks8 clocks.
  // Ticks owed since the last real sample are paid once the coast starts,
  // so the gap between the last sample and the dropout verdict is counted.
  logic [CLK_W-1:0] step;
  logic [CLK_W:0] acc_sum;
  logic [CLK_W:0] acc_over;
  logic over;
  logic [CLK_W-1:0] acc_r;

  assign step = CLK_W'({i_period, 3'b000});
  assign acc_sum = (CLK_W + 1)'(acc_r) + (CLK_W + 1)'(step);
  assign acc_over = acc_sum - (CLK_W + 1)'(clocks8_r);
  assign over = !acc_over[CLK_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || (i_valid && !coasting_r)) begin
      acc_r  <= '0;
      owed_r <= '0;
    end else begin
      acc_r <= over ? CLK_W'(acc_over) : CLK_W'(acc_sum);
      if (over && !vtick && owed_r != '1) begin
        owed_r <= owed_r + 1'b1;
      end else if (!over && vtick) begin
        owed_r <= owed_r - 1'b1;
      end
    end
  end

  // Dropout watch
  logic [IDLE_W-1:0] idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_in_valid) begin
      idle_r <= '0;
    end else if (idle_r != IDLE_W'(DROPOUT_CLKS)) begin
      idle_r <= idle_r + 1'b1;
    end
  end

  assign o_sample = sample;
  assign o_pos = pos_r;
  assign o_boundary = at_boundary;
  assign o_coasting = coasting_r;
  assign o_coast_end = coast_exit;
  assign o_behind = owed_r != '0;
  assign o_rate_valid = rate_valid_r;
  assign o_clocks8 = clocks8_r;
  assign o_dropout = i_watch && idle_r == IDLE_W'(DROPOUT_CLKS);

`ifndef SYNTHESIS
  a_coast_with_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_coast_start |-> rate_valid_r)
  else $error("erd_acq_timer: coast without a measured rate");

  a_rate_measured :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) $past(
      i_rst_n
  ) && $rose(
      rate_valid_r
  ) |-> $past(
      i_load
  ) || $past(
      i_measure
  ))
  else $error("erd_acq_timer: rate valid without a measurement or a restore");

  // The count only matters once a coast pays it, so it is checked there
  a_owed_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_coast_start && !coasting_r |-> owed_r != '1)
  else $error("erd_acq_timer: coast started with more samples owed than the count holds");

  a_pos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) pos_r < i_period)
  else $error("erd_acq_timer: position %0d outside the period", pos_r);

  a_jump_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) jump_now |-> i_jump_pos < i_period)
  else $error("erd_acq_timer: jump outside the period");
`endif

endmodule
