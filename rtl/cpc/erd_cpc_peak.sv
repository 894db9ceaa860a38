// Coarse and fine timing from the full-band and the low-pass metric streams.
// Coarse timing takes the running argmax of each stream over one symbol
// period, and uses the full-band peak when it keeps three quarters of the
// correlation that rho assumes, else the low-pass peak when it keeps half, else
// it searches the next period. Fine timing adds the chosen metric of every
// position of the period over L_FINE periods in an accumulator RAM (the last
// position in a register), with the coarse peak N/2 into the window, and takes
// the argmax during the last pass (synchronization thesis, section 2.1.2). We
// report it only when it keeps half the correlation, otherwise coarse timing
// starts again.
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
    // Full-band metric stream and its rho term
    input  logic                       i_valid,
    input  logic        [   POS_W-1:0] i_pos,
    input  logic signed [METRIC_W-1:0] i_metric,
    input  logic        [METRIC_W-1:0] i_term,
    // Low-pass metric stream and its rho term
    input  logic                       i_lp_valid,
    input  logic        [   POS_W-1:0] i_lp_pos,
    input  logic signed [METRIC_W-1:0] i_lp_metric,
    input  logic        [METRIC_W-1:0] i_lp_term,
    // Estimates
    output logic                       o_coarse_valid,
    output logic        [   POS_W-1:0] o_coarse_pos,
    output logic                       o_fine_valid,
    output logic        [   POS_W-1:0] o_fine_pos
);

  localparam int unsigned ACC_DEPTH = NMAX + NMAX / 4;
  localparam int unsigned ACC_AW = $clog2(ACC_DEPTH);
  localparam int unsigned BANDS = 2;
  localparam int unsigned FULL = 0;
  localparam int unsigned LOW = 1;
  localparam int unsigned TEST_W = METRIC_W + 3;
  localparam int unsigned CHECK_W = ACC_W + 2;

  typedef enum logic [2:0] {
    PEAK_COARSE,
    PEAK_LOWPASS,
    PEAK_WAIT,
    PEAK_FINE,
    PEAK_CHECK,
    PEAK_DONE
  } peak_state_e;

  // Sizes of the current mode
  logic [POS_W-1:0] fft_size;
  logic [POS_W-1:0] period;
  logic [POS_W-1:0] window_last;
  logic [3:0] passes;

  assign fft_size  = POS_W'(fft_n(i_mode));
  assign period    = fft_size + POS_W'(guard_len(i_mode, i_guard));
  assign window_last = period - 1'b1;
  assign passes    = (i_l_fine == '0) ? 4'd1 : i_l_fine;

  // Streams by band
  logic [BANDS-1:0] valid;
  logic [POS_W-1:0] pos[BANDS];
  logic signed [METRIC_W-1:0] metric[BANDS];
  logic [METRIC_W-1:0] term[BANDS];

  assign valid  = {i_lp_valid, i_valid};
  assign pos    = '{i_pos, i_lp_pos};
  assign metric = '{i_metric, i_lp_metric};
  assign term   = '{i_term, i_lp_term};

  // Coarse argmax over one period of each stream
  peak_state_e state_r;
  logic searching;
  logic restart;
  logic [POS_W-1:0] count_r[BANDS];
  logic signed [METRIC_W-1:0] coarse_max_r[BANDS];
  logic [METRIC_W-1:0] coarse_term_r[BANDS];
  logic [POS_W-1:0] coarse_pos_r[BANDS];
  logic [BANDS-1:0] coarse_end_r;
  logic [BANDS-1:0] coarse_count;
  logic [BANDS-1:0] coarse_take;

  assign searching = state_r == PEAK_COARSE || state_r == PEAK_LOWPASS;

  always_comb begin
    for (int unsigned b = 0; b < BANDS; b++) begin
      coarse_count[b] = valid[b] && searching && !coarse_end_r[b];
      coarse_take[b]  = coarse_count[b] && (count_r[b] == '0 || metric[b] > coarse_max_r[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || restart) begin
      count_r      <= '{default: '0};
      coarse_end_r <= '0;
    end else begin
      for (int unsigned b = 0; b < BANDS; b++) begin
        if (coarse_count[b]) begin
          count_r[b] <= count_r[b] + 1'b1;
          coarse_end_r[b] <= count_r[b] == period - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned b = 0; b < BANDS; b++) begin
      if (coarse_take[b]) begin
        coarse_max_r[b]  <= metric[b];
        coarse_term_r[b] <= term[b];
        coarse_pos_r[b]  <= pos[b];
      end
    end
  end

  // Coarse tests: 4M + T >= 0 keeps |gamma| >= 3/4 rho Phi, and 2M + T > 0
  // keeps |gamma| > 1/2 rho Phi
  logic signed [TEST_W-1:0] full_test;
  logic signed [TEST_W-1:0] low_test;
  logic take_full;
  logic take_low;
  logic drop_low;

  assign full_test = (TEST_W'(coarse_max_r[FULL]) <<< 2) + $signed({3'b0, coarse_term_r[FULL]});
  assign low_test  = (TEST_W'(coarse_max_r[LOW]) <<< 1) + $signed({3'b0, coarse_term_r[LOW]});
  assign take_full = state_r == PEAK_COARSE && coarse_end_r[FULL] && full_test >= 0;
  assign take_low  = state_r == PEAK_LOWPASS && coarse_end_r[LOW] && low_test > 0;
  assign drop_low  = state_r == PEAK_LOWPASS && coarse_end_r[LOW] && low_test <= 0;

  // Band of the fine search and window start, N/2 ahead of the coarse peak
  logic band_r;
  logic [POS_W-1:0] chosen_pos;
  logic [POS_W:0] start_sum;
  logic [POS_W-1:0] start_r;

  assign chosen_pos = (state_r == PEAK_LOWPASS) ? coarse_pos_r[LOW] : coarse_pos_r[FULL];
  assign start_sum  = (POS_W + 1)'(chosen_pos) + (POS_W + 1)'(period) - (POS_W + 1)'(fft_size >> 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      band_r <= 1'b0;
    end else if (take_full || take_low) begin
      band_r <= take_low;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_full || take_low) begin
      start_r <= (start_sum >= (POS_W + 1)'(period)) ? POS_W'(start_sum - (POS_W + 1)'(period))
                                                     : POS_W'(start_sum);
    end
  end

  // Stage 1: index within the window, which covers the whole period so that a
  // peak that moved during the passes (a dropout, for example) is still found
  logic sel_valid;
  logic [POS_W-1:0] sel_pos;
  logic signed [POS_W:0] offset;
  logic [POS_W-1:0] index;
  logic f1_valid_r;
  logic [POS_W-1:0] f1_index_r;
  logic signed [METRIC_W-1:0] f1_metric_r;
  logic [METRIC_W-1:0] f1_term_r;

  assign sel_valid = valid[band_r];
  assign sel_pos = pos[band_r];
  assign offset = $signed({1'b0, sel_pos}) - $signed({1'b0, start_r});
  assign index = (offset < 0) ? POS_W'(offset + $signed({1'b0, period})) : POS_W'(offset);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      f1_valid_r <= 1'b0;
    end else begin
      f1_valid_r <= sel_valid && (state_r == PEAK_WAIT || state_r == PEAK_FINE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (sel_valid) begin
      f1_index_r  <= index;
      f1_metric_r <= metric[band_r];
      f1_term_r   <= term[band_r];
    end
  end

  // Pass bookkeeping and accumulator read
  logic [3:0] pass_r;
  logic [3:0] pass;
  logic f1_take;
  logic f1_last_index;

  assign pass = (state_r == PEAK_WAIT) ? 4'd1 : pass_r;
  assign f1_take = f1_valid_r && (state_r == PEAK_FINE || f1_index_r == '0);
  assign f1_last_index = f1_index_r == window_last;

  logic fine_end_r;
  logic fine_ok;

  assign restart = drop_low || (fine_end_r && !fine_ok);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || restart) begin
      state_r <= PEAK_COARSE;
      pass_r  <= '0;
    end else begin
      if (state_r == PEAK_COARSE && coarse_end_r[FULL]) begin
        state_r <= take_full ? PEAK_WAIT : PEAK_LOWPASS;
      end
      if (take_low) begin
        state_r <= PEAK_WAIT;
      end
      if (f1_take) begin
        state_r <= PEAK_FINE;
        pass_r  <= pass;
        if (f1_last_index) begin
          pass_r <= pass + 1'b1;
          if (pass == passes) begin
            state_r <= PEAK_CHECK;
          end
        end
      end
      if (fine_end_r) begin
        state_r <= PEAK_DONE;
      end
    end
  end

  // Stage 2: add and write back
  logic f2_valid_r;
  logic f2_first_r;
  logic f2_last_r;
  logic [POS_W-1:0] f2_index_r;
  logic signed [METRIC_W-1:0] f2_metric_r;
  logic [METRIC_W-1:0] f2_term_r;
  logic signed [ACC_W-1:0] acc_rdata;
  logic signed [ACC_W-1:0] acc_end_r;
  logic signed [ACC_W-1:0] acc_prev;
  logic signed [ACC_W-1:0] acc_sum;
  logic f2_ram;

  assign f2_ram   = f2_index_r < window_last;
  assign acc_prev = f2_first_r ? '0 : (f2_ram ? acc_rdata : acc_end_r);
  assign acc_sum  = acc_prev + ACC_W'(f2_metric_r);

  erd_ram_sp #(
      .WIDTH(ACC_W),
      .DEPTH(ACC_DEPTH)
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
      f2_term_r   <= f1_term_r;
    end
    if (f2_valid_r && !f2_ram) begin
      acc_end_r <= acc_sum;
    end
  end

  // Stage 3: running argmax during the last pass. The rho term of the last
  // pass times L_FINE stands in for the summed one in the final test.
  logic f3_valid_r;
  logic [POS_W-1:0] f3_index_r;
  logic signed [ACC_W-1:0] f3_sum_r;
  logic [ACC_W-1:0] f3_term_r;
  logic signed [ACC_W-1:0] fine_max_r;
  logic [ACC_W-1:0] fine_term_r;
  logic [POS_W-1:0] fine_index_r;
  logic fine_take;

  assign fine_take = (f3_index_r == '0) || (f3_sum_r > fine_max_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      f3_valid_r <= 1'b0;
      fine_end_r <= 1'b0;
    end else begin
      f3_valid_r <= f2_valid_r && f2_last_r;
      fine_end_r <= f3_valid_r && f3_index_r == window_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (f2_valid_r) begin
      f3_index_r <= f2_index_r;
      f3_sum_r   <= acc_sum;
      f3_term_r  <= ACC_W'(f2_term_r) * ACC_W'(passes);
    end
    if (f3_valid_r && fine_take) begin
      fine_max_r   <= f3_sum_r;
      fine_term_r  <= f3_term_r;
      fine_index_r <= f3_index_r;
    end
  end

  // Final test 2 sum(M) + L T > 0
  logic signed [CHECK_W-1:0] fine_test;

  assign fine_test = (CHECK_W'(fine_max_r) <<< 1) + $signed({2'b0, fine_term_r});
  assign fine_ok   = fine_test > 0;

  // Fine position back in period coordinates
  logic [POS_W:0] fine_sum;
  logic fine_valid_r;
  logic [POS_W-1:0] fine_pos_r;

  assign fine_sum = (POS_W + 1)'(start_r) + (POS_W + 1)'(fine_index_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      fine_valid_r <= 1'b0;
    end else begin
      fine_valid_r <= fine_end_r && fine_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fine_end_r) begin
      fine_pos_r <= (fine_sum >= (POS_W + 1)'(period)) ? POS_W'(fine_sum - (POS_W + 1)'(period))
                                                       : POS_W'(fine_sum);
    end
  end

  assign o_coarse_valid = take_full || take_low;
  assign o_coarse_pos = chosen_pos;
  assign o_fine_valid = fine_valid_r;
  assign o_fine_pos = fine_pos_r;

`ifndef SYNTHESIS
  a_one_metric_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) sel_valid |-> !f1_valid_r && !f2_valid_r && !f3_valid_r)
  else $error("erd_cpc_peak: metrics closer than four clocks");

  a_metric_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_valid |-> i_pos < period)
  else $error("erd_cpc_peak: metric position %0d outside the period", i_pos);

  a_lowpass_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_lp_valid |-> i_lp_pos < period)
  else $error("erd_cpc_peak: low-pass metric position %0d outside the period", i_lp_pos);

  a_fine_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) fine_end_r |-> state_r == PEAK_CHECK)
  else $error("erd_cpc_peak: fine timing ended outside the last pass");

`endif

endmodule
