// FFT window of N samples, its start in the symbol period and its tag
module erd_acq_win
  import erd_pkg::*;
#(
    parameter  int unsigned NMAX  = 8192,
    localparam int unsigned POS_W = $clog2(NMAX + NMAX / 4)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_run,
    input  logic                        i_abort,
    // Samples, and the symbol timing that places the window
    input  logic                        i_valid,
    input  cplx_t                       i_data,
    input  logic                        i_setup,
    input  logic                        i_plan,
    input  logic        [    POS_W-1:0] i_pos,
    input  logic        [    POS_W-1:0] i_theta,
    input  logic        [    POS_W-1:0] i_guard_size,
    input  logic        [    POS_W-1:0] i_period,
    output logic                        o_start,
    input  logic        [    POS_W-1:0] i_fft_size,
    // Tag fields, and the boundary that takes the selection
    input  logic                        i_boundary,
    output logic                        o_boundary,
    input  cfg_sel_t                    i_sel,
    input  mode_e                       i_mode,
    input  guard_e                      i_guard,
    input  logic        [SYM_IDX_W-1:0] i_index,
    input  sym_kind_e                   i_kind,
    input  logic                        i_gap,
    input  logic signed [          3:0] i_shift,
    // Window
    output logic                        o_win_valid,
    output logic                        o_win_first,
    output logic                        o_win_last,
    output cplx_t                       o_win_data,
    output sym_tag_t                    o_win_tag
);

  // The window starts Ng/8 into the guard interval (at least 8 samples in
  // every mode). This margin keeps it clear of the next symbol under timing
  // error and delay spread, and the channel estimator absorbs the linear
  // phase that the early start puts on the carriers.
  localparam int unsigned BACKOFF_SHIFT = 3;

  // Window start, Ng/8 samples ahead of the end of the guard interval
  logic [POS_W:0] start_sum;
  logic [POS_W-1:0] start_pos_r;
  logic start;

  assign start_sum = (POS_W + 1)'(i_theta) + (POS_W + 1)'(i_guard_size)
      - (POS_W + 1)'(i_guard_size >> BACKOFF_SHIFT);
  // A flush in automatic mode keeps the plan, so it can meet the start. We
  // hold the start back then, and the window of that period is not captured.
  assign start = i_valid && i_plan && !i_abort && i_pos == start_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_pos_r <= '0;
    end else if (i_setup) begin
      start_pos_r <= (start_sum >= (POS_W + 1)'(i_period)) ? POS_W'(start_sum - (POS_W + 1)'(i_period))
                                                           : POS_W'(start_sum);
    end
  end

  // Sample count
  logic active_r;
  logic [POS_W-1:0] left_r;
  logic valid_r;
  logic first_r;
  logic last_r;
  cplx_t data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) begin
      active_r <= 1'b0;
      valid_r  <= 1'b0;
      first_r  <= 1'b0;
      last_r   <= 1'b0;
    end else if (i_abort) begin
      active_r <= 1'b0;
      valid_r  <= 1'b0;
      first_r  <= 1'b0;
      last_r   <= 1'b0;
    end else begin
      valid_r <= i_valid && (start || active_r);
      first_r <= start;
      last_r  <= i_valid && active_r && left_r == POS_W'(1);
      if (start) begin
        active_r <= 1'b1;
      end else if (i_valid && active_r && left_r == POS_W'(1)) begin
        active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
    end else if (start) begin
      left_r <= i_fft_size - 1'b1;
    end else if (i_valid && active_r) begin
      left_r <= left_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      data_r <= i_data;
    end
  end

  // Tag
  // The boundary goes out one clock late, and the selection is sampled one
  // clock after that, because a commit taken in the clock of the outgoing
  // boundary shows on i_sel only in the next one.
  logic boundary_r;
  logic boundary_late_r;
  cfg_sel_t sel_r;
  sym_tag_t tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      boundary_r      <= 1'b0;
      boundary_late_r <= 1'b0;
    end else begin
      boundary_r      <= i_boundary;
      boundary_late_r <= boundary_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (boundary_late_r) begin
      sel_r <= i_sel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      tag_r.index    <= i_index;
      tag_r.epoch    <= sel_r.epoch;
      tag_r.bank     <= sel_r.bank;
      tag_r.map_bank <= sel_r.map_bank;
      tag_r.mode     <= i_mode;
      tag_r.guard    <= i_guard;
      tag_r.kind     <= i_kind;
      tag_r.shift    <= SHIFT_W'(i_shift);
      tag_r.exponent <= '0;
      tag_r.gap      <= i_gap;
      tag_r.drop     <= 1'b0;
    end
  end

  // A stop decided in the clock of a window sample (a restore, a cold restart
  // or a cold sleep) clears i_run in the clock in which that sample leaves,
  // along with the flush. We hold the sample back, because timing is gone.
  assign o_start = start;
  assign o_boundary = boundary_r;
  assign o_win_valid = valid_r && i_run;
  assign o_win_first = first_r && i_run;
  assign o_win_last = last_r && i_run;
  assign o_win_data = data_r;
  assign o_win_tag = tag_r;

`ifndef SYNTHESIS
  logic [POS_W:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || i_abort) begin
      count_r <= '0;
    end else if (o_win_first) begin
      count_r <= 1;
    end else if (o_win_valid) begin
      count_r <= count_r + 1'b1;
    end
  end

  a_window_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      (o_win_first |-> count_r == 0 || count_r == (POS_W + 1)'(i_fft_size))
      and (o_win_valid && !o_win_first |-> count_r != 0 && count_r < (POS_W + 1)'(i_fft_size)))
  else $error("erd_acq_win: window of other than N samples");

  a_no_start_on_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_abort |-> !start)
  else $error("erd_acq_win: window opened with an abort");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) start |-> !active_r)
  else $error("erd_acq_win: window opened inside another");
`endif

endmodule
