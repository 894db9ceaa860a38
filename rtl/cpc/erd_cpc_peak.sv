// Coarse and fine timing from the metric stream. The coarse position is the
// running argmax over the first symbol period of metrics. Fine timing then
// adds the metric of the N+1 positions centred on it over L_FINE periods in
// an accumulator RAM (the last position in a register) and takes a running
// argmax during the last pass, as in the synchronization thesis, section 2.1.2.
module erd_cpc_peak
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192,
    parameter int unsigned METRIC_W = 28,
    localparam int unsigned POS_W = $clog2(NMAX + NMAX / 4),
    localparam int unsigned ACC_W = METRIC_W + 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_run,
    input  mode_e                      i_mode,
    input  guard_e                     i_guard,
    input  logic        [         3:0] i_l_fine,
    // Metric stream
    input  logic                       i_valid,
    input  logic        [   POS_W-1:0] i_pos,
    input  logic signed [METRIC_W-1:0] i_metric,
    // Estimates
    output logic                       o_coarse_valid,
    output logic        [   POS_W-1:0] o_coarse_pos,
    output logic                       o_fine_valid,
    output logic        [   POS_W-1:0] o_fine_pos
);

  localparam int unsigned ACC_AW = $clog2(NMAX);

  typedef enum logic [1:0] {
    PEAK_COARSE,
    PEAK_WAIT,
    PEAK_FINE,
    PEAK_DONE
  } peak_state_e;

  // Sizes of the current mode
  logic [POS_W-1:0] fft_size;
  logic [POS_W-1:0] period;
  logic [3:0] passes;

  assign fft_size = POS_W'(fft_n(i_mode));
  assign period   = fft_size + POS_W'(guard_len(i_mode, i_guard));
  assign passes   = (i_l_fine == '0) ? 4'd1 : i_l_fine;

  // Coarse argmax over one period
  peak_state_e state_r;
  logic [POS_W-1:0] count_r;
  logic signed [METRIC_W-1:0] coarse_max_r;
  logic [POS_W-1:0] coarse_pos_r;
  logic coarse_done_r;
  logic coarse_take;

  assign coarse_take = (count_r == '0) || (i_metric > coarse_max_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      count_r <= '0;
      coarse_done_r <= 1'b0;
    end else begin
      coarse_done_r <= 1'b0;
      if (i_valid && state_r == PEAK_COARSE) begin
        count_r <= count_r + 1'b1;
        coarse_done_r <= count_r == period - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && state_r == PEAK_COARSE && coarse_take) begin
      coarse_max_r <= i_metric;
      coarse_pos_r <= i_pos;
    end
  end

  // Window start, N/2 ahead of the coarse position
  logic [  POS_W:0] start_sum;
  logic [POS_W-1:0] start_r;

  assign start_sum = (POS_W + 1)'(coarse_pos_r) + (POS_W + 1)'(period) - (POS_W + 1)'(fft_size >> 1);

  always_ff @(posedge i_clk) begin
    if (coarse_done_r) begin
      start_r <= (start_sum >= (POS_W + 1)'(period)) ? POS_W'(start_sum - (POS_W + 1)'(period))
                                                     : POS_W'(start_sum);
    end
  end

  // Stage 1: candidate index within the window
  logic signed [POS_W:0] offset;
  logic [POS_W-1:0] index;
  logic f1_valid_r;
  logic [POS_W-1:0] f1_index_r;
  logic signed [METRIC_W-1:0] f1_metric_r;

  assign offset = $signed({1'b0, i_pos}) - $signed({1'b0, start_r});
  assign index  = (offset < 0) ? POS_W'(offset + $signed({1'b0, period})) : POS_W'(offset);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      f1_valid_r <= 1'b0;
    end else begin
      f1_valid_r <= i_valid && (state_r == PEAK_WAIT || state_r == PEAK_FINE) && index <= fft_size;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      f1_index_r  <= index;
      f1_metric_r <= i_metric;
    end
  end

  // Pass bookkeeping and accumulator read
  logic [3:0] pass_r;
  logic [3:0] pass;
  logic f1_take;
  logic f1_last_index;

  assign pass = (state_r == PEAK_WAIT) ? 4'd1 : pass_r;
  assign f1_take = f1_valid_r && (state_r == PEAK_FINE || f1_index_r == '0);
  assign f1_last_index = f1_index_r == fft_size;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      state_r <= PEAK_COARSE;
      pass_r  <= '0;
    end else begin
      if (coarse_done_r) begin
        state_r <= PEAK_WAIT;
      end
      if (f1_take) begin
        state_r <= PEAK_FINE;
        pass_r  <= pass;
        if (f1_last_index) begin
          pass_r <= pass + 1'b1;
          if (pass == passes) begin
            state_r <= PEAK_DONE;
          end
        end
      end
    end
  end

  // Stage 2: add and write back
  logic f2_valid_r;
  logic f2_first_r;
  logic f2_last_r;
  logic [POS_W-1:0] f2_index_r;
  logic signed [METRIC_W-1:0] f2_metric_r;
  logic signed [ACC_W-1:0] acc_rdata;
  logic signed [ACC_W-1:0] acc_end_r;
  logic signed [ACC_W-1:0] acc_prev;
  logic signed [ACC_W-1:0] acc_sum;
  logic f2_ram;

  assign f2_ram   = f2_index_r < fft_size;
  assign acc_prev = f2_first_r ? '0 : (f2_ram ? acc_rdata : acc_end_r);
  assign acc_sum  = acc_prev + ACC_W'(f2_metric_r);

  erd_ram_sp #(
      .WIDTH(ACC_W),
      .DEPTH(NMAX)
  ) u_acc (
      .i_clk  (i_clk),
      .i_en   ((f1_take && !f1_last_index) || (f2_valid_r && f2_ram)),
      .i_we   (f2_valid_r),
      .i_addr (f2_valid_r ? ACC_AW'(f2_index_r) : ACC_AW'(f1_index_r)),
      .i_wdata(acc_sum),
      .o_rdata(acc_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      f2_valid_r <= 1'b0;
    end else begin
      f2_valid_r <= f1_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (f1_take) begin
      f2_first_r  <= pass == 4'd1;
      f2_last_r   <= pass == passes;
      f2_index_r  <= f1_index_r;
      f2_metric_r <= f1_metric_r;
    end
    if (f2_valid_r && !f2_ram) begin
      acc_end_r <= acc_sum;
    end
  end

  // Stage 3: running argmax during the last pass
  logic f3_valid_r;
  logic [POS_W-1:0] f3_index_r;
  logic signed [ACC_W-1:0] f3_sum_r;
  logic signed [ACC_W-1:0] fine_max_r;
  logic [POS_W-1:0] fine_index_r;
  logic fine_end_r;
  logic fine_take;

  assign fine_take = (f3_index_r == '0) || (f3_sum_r > fine_max_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      f3_valid_r <= 1'b0;
      fine_end_r <= 1'b0;
    end else begin
      f3_valid_r <= f2_valid_r && f2_last_r;
      fine_end_r <= f3_valid_r && f3_index_r == fft_size;
    end
  end

  always_ff @(posedge i_clk) begin
    if (f2_valid_r) begin
      f3_index_r <= f2_index_r;
      f3_sum_r   <= acc_sum;
    end
    if (f3_valid_r && fine_take) begin
      fine_max_r   <= f3_sum_r;
      fine_index_r <= f3_index_r;
    end
  end

  // Fine position back in period coordinates
  logic [POS_W:0] fine_sum;
  logic fine_valid_r;
  logic [POS_W-1:0] fine_pos_r;

  assign fine_sum = (POS_W + 1)'(start_r) + (POS_W + 1)'(fine_index_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      fine_valid_r <= 1'b0;
    end else begin
      fine_valid_r <= fine_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fine_end_r) begin
      fine_pos_r <= (fine_sum >= (POS_W + 1)'(period)) ? POS_W'(fine_sum - (POS_W + 1)'(period))
                                                       : POS_W'(fine_sum);
    end
  end

  assign o_coarse_valid = coarse_done_r;
  assign o_coarse_pos = coarse_pos_r;
  assign o_fine_valid = fine_valid_r;
  assign o_fine_pos = fine_pos_r;

`ifndef SYNTHESIS
  a_one_metric_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_valid |-> !f1_valid_r && !f2_valid_r && !f3_valid_r)
  else $error("erd_cpc_peak: metrics closer than four clocks");

  a_metric_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_valid |-> i_pos < period)
  else $error("erd_cpc_peak: metric position %0d outside the period", i_pos);

  a_fine_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) fine_end_r |-> state_r == PEAK_DONE)
  else $error("erd_cpc_peak: fine timing ended outside the last pass");
`endif

endmodule
