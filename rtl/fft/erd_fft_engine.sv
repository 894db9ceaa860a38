// Stage sequencer and datapath of the FFT. Each stage reads one buffer and
// writes the other, one radix-4 butterfly (or two radix-2 butterflies) per
// clock, and the two swap roles for the next stage. Samples sit in
// digit-reversed order, so the stages run decimation in time and the result
// lands in natural order. Before each stage the largest magnitude estimate of
// the previous outputs sets a common pre-shift, and the shifts add up to the
// block exponent.
module erd_fft_engine
  import erd_pkg::*;
#(
    parameter  int unsigned NMAX     = 8192,
    localparam int unsigned LOG2NMAX = $clog2(NMAX),
    localparam int unsigned AW       = LOG2NMAX - 2
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_flush,
    // Start of a transform
    input  logic                                i_start,
    input  logic        [FFT_BUF_W-1:0]         i_start_src,
    input  logic        [FFT_BUF_W-1:0]         i_start_dst,
    input  mode_e                               i_start_mode,
    input  logic        [   MANT_W-1:0]         i_start_peak,
    output logic                                o_busy,
    output logic        [FFT_BUF_W-1:0]         o_src_buf,
    output logic        [FFT_BUF_W-1:0]         o_dst_buf,
    // Bank ports of the two buffers in use
    output logic                                o_rd_en,
    output logic        [          3:0][AW-1:0] o_rd_addr,
    input  cplx_t       [          3:0]         i_rd_data,
    output logic                                o_wr_en,
    output logic        [          3:0][AW-1:0] o_wr_addr,
    output cplx_t       [          3:0]         o_wr_data,
    // Progress, for checks
    output logic                                o_issue,
    output logic                                o_stage_begin,
    // Result
    output logic                                o_done,
    output logic        [FFT_BUF_W-1:0]         o_done_buf,
    output logic signed [    EXP_W-1:0]         o_done_exponent
);

  localparam int unsigned FRAC_W = 3;
  localparam int unsigned LANE_W = MANT_W + FRAC_W;
  localparam int unsigned EXP_ACC_W = 8;
  // Pipeline steps after issue: address 1, RAM 2, lanes 3..5, butterfly
  // 6..7, write 8, magnitude estimate 8..11
  localparam int unsigned WRITE_STEP = 8;
  localparam int unsigned LAST_STEP = 11;

  typedef enum logic [1:0] {
    ENG_IDLE,
    ENG_SCALE,
    ENG_RUN,
    ENG_DRAIN
  } engine_state_e;

  engine_state_e                 state_r;
  mode_e                         mode_r;
  logic          [          2:0] stage_r;
  logic          [       AW-1:0] count_r;
  logic          [FFT_BUF_W-1:0] src_r;
  logic          [FFT_BUF_W-1:0] dst_r;
  logic          [   MANT_W-1:0] peak_r;
  logic          [          4:0] shift_r;
  logic signed   [EXP_ACC_W-1:0] exponent_r;
  logic          [  LAST_STEP:1] valid_r;
  logic          [          6:1] radix2_r;
  logic                          new_peak_valid;
  logic          [   MANT_W-1:0] new_peak;

  // Mode arithmetic
  logic          [          3:0] log2n;
  logic          [          2:0] last_stage;
  logic          [       AW-1:0] last_count;
  logic                          radix2;

  assign log2n      = 4'(log2_n(mode_r));
  assign last_stage = log2n[0] ? 3'(log2n >> 1) : 3'((log2n >> 1) - 4'd1);
  assign last_count = AW'((1 << (log2n - 4'd2)) - 1);
  assign radix2     = log2n[0] && (stage_r == last_stage);

  // Stage sequencing
  logic [3:0] peak_msb;
  logic       pipeline_empty;

  always_comb begin
    peak_msb = '0;
    for (int bit_index = 0; bit_index < MANT_W; bit_index++) begin
      if (peak_r[bit_index]) begin
        peak_msb = 4'(bit_index);
      end
    end
  end

  assign pipeline_empty = (valid_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= ENG_IDLE;
      o_done  <= 1'b0;
    end else begin
      o_done <= 1'b0;
      case (state_r)
        ENG_IDLE: begin
          if (i_start) begin
            state_r <= ENG_SCALE;
          end
        end
        ENG_SCALE: begin
          state_r <= ENG_RUN;
        end
        ENG_RUN: begin
          if (count_r == last_count) begin
            state_r <= ENG_DRAIN;
          end
        end
        default: begin
          if (pipeline_empty) begin
            if (stage_r == last_stage) begin
              state_r <= ENG_IDLE;
              o_done  <= 1'b1;
            end else begin
              state_r <= ENG_SCALE;
            end
          end
        end
      endcase
    end
  end

  // Stage pre-shift: the shifter drops 13 bits plus the stage scaling, so a
  // shift of 13 means no scaling. Radix-4 keeps two guard bits and radix-2
  // one.
  always_ff @(posedge i_clk) begin
    case (state_r)
      ENG_IDLE: begin
        if (i_start) begin
          mode_r     <= (NMAX < NMAX_FULL) ? MODE_2K : i_start_mode;
          src_r      <= i_start_src;
          dst_r      <= i_start_dst;
          stage_r    <= '0;
          peak_r     <= i_start_peak;
          exponent_r <= '0;
        end
        count_r <= '0;
      end
      ENG_SCALE: begin
        if (peak_r == '0) begin
          shift_r <= 5'd13;
        end else if (radix2) begin
          shift_r    <= 5'(peak_msb);
          exponent_r <= exponent_r + EXP_ACC_W'(peak_msb) - EXP_ACC_W'(13);
        end else begin
          shift_r    <= 5'(peak_msb) + 5'd1;
          exponent_r <= exponent_r + EXP_ACC_W'(peak_msb) - EXP_ACC_W'(12);
        end
        peak_r  <= '0;
        count_r <= '0;
      end
      ENG_RUN: begin
        count_r <= count_r + AW'(1);
        if (new_peak_valid && new_peak > peak_r) begin
          peak_r <= new_peak;
        end
      end
      default: begin
        if (new_peak_valid && new_peak > peak_r) begin
          peak_r <= new_peak;
        end
        if (pipeline_empty && stage_r != last_stage) begin
          stage_r <= stage_r + 3'd1;
          src_r   <= dst_r;
          dst_r   <= src_r;
        end
      end
    endcase
  end

  assign o_busy        = (state_r != ENG_IDLE);
  assign o_src_buf     = src_r;
  assign o_dst_buf     = dst_r;
  assign o_issue       = (state_r == ENG_RUN);
  assign o_stage_begin = (state_r == ENG_SCALE);

  always_ff @(posedge i_clk) begin
    o_done_buf      <= dst_r;
    o_done_exponent <= EXP_W'(exponent_r);
  end

  // Butterfly positions and twiddle angles
  logic [LOG2NMAX-1:0]               count_wide;
  logic [         3:0]               digit_shift;
  logic [LOG2NMAX-1:0]               low;
  logic [LOG2NMAX-1:0]               base;
  logic [LOG2NMAX-1:0]               half;
  logic [         3:0][LOG2NMAX-1:0] position;
  logic [         3:1][LOG2NMAX-1:0] angle;

  assign count_wide  = LOG2NMAX'(count_r);
  assign digit_shift = {stage_r, 1'b0};
  assign low         = count_wide & ((LOG2NMAX'(1) << digit_shift) - LOG2NMAX'(1));
  assign half        = LOG2NMAX'(1) << (log2n - 4'd1);

  always_comb begin
    if (radix2) begin
      // Pairs (q, q+N/2) and (q+2, q+2+N/2) fill four different banks
      base        = ((count_wide >> 1) << 2) | (count_wide & LOG2NMAX'(1));
      position[0] = base;
      position[1] = base | half;
      position[2] = base | LOG2NMAX'(2);
      position[3] = base | LOG2NMAX'(2) | half;
      angle[1]    = base << (LOG2NMAX - 32'(log2n));
      angle[2]    = '0;
      angle[3]    = (base + LOG2NMAX'(2)) << (LOG2NMAX - 32'(log2n));
    end else begin
      base = ((count_wide >> digit_shift) << (digit_shift + 4'd2)) | low;
      for (int lane = 0; lane < 4; lane++) begin
        position[lane] = base | (LOG2NMAX'(lane) << digit_shift);
      end
      angle[1] = low << (LOG2NMAX - 2 - 32'(digit_shift));
      angle[2] = angle[1] << 1;
      angle[3] = angle[1] + angle[2];
    end
  end

  // Pipeline control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAST_STEP-1:1], o_issue};
    end
  end

  always_ff @(posedge i_clk) begin
    radix2_r <= {radix2_r[5:1], radix2};
  end

  // Step 1: banks and read addresses
  logic [3:0][LOG2NMAX-1:0] position_r;
  logic [3:1][LOG2NMAX-1:0] angle_r;
  logic [3:0][         1:0] bank;

  always_ff @(posedge i_clk) begin
    position_r <= position;
    angle_r    <= angle;
  end

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      bank[lane] = '0;
      for (int digit = 0; digit < LOG2NMAX; digit += 2) begin
        bank[lane] = bank[lane] + 2'(position_r[lane] >> digit);
      end
    end
  end

  always_comb begin
    o_rd_en   = valid_r[1];
    o_rd_addr = '0;
    for (int lane = 0; lane < 4; lane++) begin
      o_rd_addr[bank[lane]] = AW'(position_r[lane] >> 2);
    end
  end

  // Lane bank and address, held until write back
  logic [3:0][   1:0] lane_bank_r   [2:WRITE_STEP];
  logic [3:0][AW-1:0] lane_address_r[2:WRITE_STEP];

  always_ff @(posedge i_clk) begin
    lane_bank_r[2] <= bank;
    for (int lane = 0; lane < 4; lane++) begin
      lane_address_r[2][lane] <= AW'(position_r[lane] >> 2);
    end
    for (int step = 3; step <= WRITE_STEP; step++) begin
      lane_bank_r[step]    <= lane_bank_r[step-1];
      lane_address_r[step] <= lane_address_r[step-1];
    end
  end

  // Step 2: read data to lanes
  cplx_t [3:0] lane_data_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 4; lane++) begin
      lane_data_r[lane] <= i_rd_data[lane_bank_r[2][lane]];
    end
  end

  // Steps 1..5: twiddles, products and scaling
  logic        [3:0][      15:0] mag_cos;
  logic        [3:0][      15:0] mag_sin;
  logic        [3:0]             neg_cos;
  logic        [3:0]             neg_sin;
  logic signed [3:0][LANE_W-1:0] lane_re;
  logic signed [3:0][LANE_W-1:0] lane_im;

  assign mag_cos[0] = '0;
  assign mag_sin[0] = '0;
  assign neg_cos[0] = 1'b0;
  assign neg_sin[0] = 1'b0;

  for (genvar lane = 1; lane < 4; lane++) begin : g_twiddle
    erd_fft_twiddle #(
        .NMAX(NMAX)
    ) u_twiddle (
        .i_clk    (i_clk),
        .i_angle  (angle_r[lane]),
        .o_mag_cos(mag_cos[lane]),
        .o_mag_sin(mag_sin[lane]),
        .o_neg_cos(neg_cos[lane]),
        .o_neg_sin(neg_sin[lane])
    );
  end

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    erd_fft_lane #(
        .MULTIPLY(lane != 0),
        .FRAC_W  (FRAC_W),
        .LANE_W  (LANE_W)
    ) u_lane (
        .i_clk    (i_clk),
        .i_data   (lane_data_r[lane]),
        .i_mag_cos(mag_cos[lane]),
        .i_mag_sin(mag_sin[lane]),
        .i_neg_cos(neg_cos[lane]),
        .i_neg_sin(neg_sin[lane]),
        .i_shift  (shift_r),
        .o_re     (lane_re[lane]),
        .o_im     (lane_im[lane])
    );
  end

  // Steps 6..7: butterfly and rounding
  cplx_t [3:0] result;

  erd_fft_butterfly #(
      .FRAC_W(FRAC_W),
      .LANE_W(LANE_W)
  ) u_butterfly (
      .i_clk   (i_clk),
      .i_radix2(radix2_r[6]),
      .i_re    (lane_re),
      .i_im    (lane_im),
      .o_data  (result)
  );

  // Step 8: write back
  always_comb begin
    o_wr_en   = valid_r[WRITE_STEP];
    o_wr_addr = '0;
    o_wr_data = '0;
    for (int lane = 0; lane < 4; lane++) begin
      o_wr_addr[lane_bank_r[WRITE_STEP][lane]] = lane_address_r[WRITE_STEP][lane];
      o_wr_data[lane_bank_r[WRITE_STEP][lane]] = result[lane];
    end
  end

  // Steps 8..11: largest magnitude estimate, larger rail plus half the smaller
  logic [       3:0][MANT_W-1:0] larger_r;
  logic [       3:0][MANT_W-1:0] smaller_r;
  logic [       3:0][MANT_W-1:0] estimate_r;
  logic [       1:0][MANT_W-1:0] pair_peak;
  logic [MANT_W-1:0]             group_peak_r;

  logic [       3:0][MANT_W-1:0] rail_re;
  logic [       3:0][MANT_W-1:0] rail_im;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      rail_re[lane] = result[lane].re[MANT_W-1] ? -result[lane].re : result[lane].re;
      rail_im[lane] = result[lane].im[MANT_W-1] ? -result[lane].im : result[lane].im;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 4; lane++) begin
      larger_r[lane]  <= (rail_re[lane] > rail_im[lane]) ? rail_re[lane] : rail_im[lane];
      smaller_r[lane] <= (rail_re[lane] > rail_im[lane]) ? rail_im[lane] : rail_re[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 4; lane++) begin
      estimate_r[lane] <= larger_r[lane] + (smaller_r[lane] >> 1);
    end
  end

  always_comb begin
    for (int pair = 0; pair < 2; pair++) begin
      pair_peak[pair] = (estimate_r[2*pair] > estimate_r[2*pair+1]) ?
          estimate_r[2*pair] : estimate_r[2*pair+1];
    end
  end

  always_ff @(posedge i_clk) begin
    group_peak_r <= (pair_peak[0] > pair_peak[1]) ? pair_peak[0] : pair_peak[1];
  end

  assign new_peak_valid = valid_r[LAST_STEP];
  assign new_peak       = group_peak_r;

`ifndef SYNTHESIS
  a_exponent_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ENG_DRAIN && pipeline_empty && stage_r == last_stage
      |-> exponent_r >= -EXP_ACC_W'(32) && exponent_r <= EXP_ACC_W'(31))
  else $error("erd_fft_engine: block exponent out of range");

  a_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[1] |-> bank[0] != bank[1] && bank[0] != bank[2] && bank[0] != bank[3]
      && bank[1] != bank[2] && bank[1] != bank[3] && bank[2] != bank[3])
  else $error("erd_fft_engine: bank conflict");

  a_no_start_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ENG_IDLE)
  else $error("erd_fft_engine: start while busy");
`endif

endmodule
