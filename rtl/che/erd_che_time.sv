// Time interpolation of the pilot grid for one symbol d. Each position is
// read from both banks in turn, and each value is weighted, turned into the
// window and common phase of d by one CORDIC, and brought to the exponent of
// the estimate. The two values of a position are then summed and queued for
// the frequency interpolator, with credits so that the queue never overflows.
// The same rotation takes out the phase ramp of the window's early start,
// which erd_che_fir puts back after the frequency interpolation.
module erd_che_time
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192,
    localparam int unsigned GRID_DEPTH = NMAX / 2 + NMAX / 4 + NMAX / 16 + NMAX / 32,
    localparam int unsigned GRID_AW = $clog2(GRID_DEPTH),
    localparam int unsigned SLOTS = 8,
    localparam int unsigned SLOT_IDX_W = 8,
    localparam int unsigned WINDOW_W = 16
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    // Request
    input  logic                                         i_start,
    input  mode_e                                        i_mode,
    input  guard_e                                       i_guard,
    input  logic        [           2:0]                 i_shift,
    input  logic        [   GRID_AW-1:0]                 i_last_position,
    input  logic        [     BIN_W-1:0]                 i_centre,
    input  logic        [SLOT_IDX_W-1:0]                 i_index,
    input  logic        [  WINDOW_W-1:0]                 i_window,
    input  logic        [   ANGLE_W-1:0]                 i_phase,
    input  logic signed [     EXP_W-1:0]                 i_exponent,
    // Symbol table
    input  logic        [     SLOTS-1:0]                 i_slot_valid,
    input  logic        [     SLOTS-1:0][SLOT_IDX_W-1:0] i_slot_index,
    input  logic signed [     SLOTS-1:0][     EXP_W-1:0] i_slot_exponent,
    input  logic        [     SLOTS-1:0][  WINDOW_W-1:0] i_slot_window,
    input  logic        [     SLOTS-1:0][   ANGLE_W-1:0] i_slot_phase,
    // Grid read
    output logic        [           1:0]                 o_rd_en,
    output logic        [   GRID_AW-1:0]                 o_rd_addr,
    input  cplx_t       [           1:0]                 i_rd_data,
    // Interpolated positions, in order, three before the band and four after
    output logic                                         o_pos_valid,
    output cplx_t                                        o_pos,
    input  logic                                         i_pos_pop,
    output logic                                         o_busy
);

  localparam int unsigned CW = 22;
  localparam int unsigned FRAC = 4;
  localparam int unsigned SUM_W = CW + 1;
  localparam int unsigned ROT_LAT = 9;
  localparam int unsigned QUEUE = 8;
  localparam int unsigned QUEUE_AW = $clog2(QUEUE);
  localparam int unsigned EDGE = 3;
  localparam int unsigned SEQ_W = GRID_AW + 1;

  // 1/1.6468 in Q0.16, which cancels the CORDIC gain
  localparam int unsigned INV_GAIN = 39797;

  function automatic logic [15:0] weight_gain(logic [2:0] quarters);
    return 16'((32'(quarters) * INV_GAIN + 2) >> 2);
  endfunction

  // Issue
  logic               issuing_r;
  logic [  SEQ_W-1:0] count_r;
  logic               half_r;
  logic [GRID_AW-1:0] address;
  logic [  SEQ_W-1:0] count_end;
  logic               credit;
  logic               issue;
  logic [ QUEUE_AW:0] queue_count_r;
  logic [ QUEUE_AW:0] in_flight_r;
  logic               push;

  assign count_end = SEQ_W'(i_last_position) + SEQ_W'(2 * EDGE + 1);
  assign credit    = (queue_count_r + in_flight_r) < (QUEUE_AW + 1)'(QUEUE);
  assign issue     = issuing_r && (half_r || credit);

  always_comb begin
    if (count_r < SEQ_W'(EDGE)) begin
      address = '0;
    end else if (count_r - SEQ_W'(EDGE) > SEQ_W'(i_last_position)) begin
      address = i_last_position;
    end else begin
      address = GRID_AW'(count_r - SEQ_W'(EDGE));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issuing_r <= 1'b0;
      count_r   <= '0;
      half_r    <= 1'b0;
    end else if (i_start) begin
      issuing_r <= 1'b1;
      count_r   <= '0;
      half_r    <= 1'b0;
    end else if (issue) begin
      half_r <= !half_r;
      if (half_r) begin
        count_r <= count_r + 1'b1;
        if (count_r == count_end) begin
          issuing_r <= 1'b0;
        end
      end
    end
  end

  assign o_rd_en   = {issue && half_r, issue && !half_r};
  assign o_rd_addr = address;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      in_flight_r <= '0;
    end else begin
      in_flight_r <= in_flight_r + (QUEUE_AW + 1)'(issue && !half_r) - (QUEUE_AW + 1)'(push);
    end
  end

  // Stage 1: weights from the symbol table
  logic               valid1_r;
  logic               bank1_r;
  logic [GRID_AW-1:0] position1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    bank1_r     <= half_r;
    position1_r <= address;
  end

  logic        [           2:0] slot0;
  logic        [           2:0] slot1;
  logic        [           2:0] slot;
  logic signed [SLOT_IDX_W-1:0] newer;
  logic                         latest1;
  logic signed [SLOT_IDX_W-1:0] distance;
  logic        [           2:0] older_weight;
  logic        [           2:0] weight;

  assign slot0    = {1'b0, position1_r[1:0]};
  assign slot1    = {1'b1, position1_r[1:0]};
  assign slot     = bank1_r ? slot1 : slot0;
  assign newer    = i_slot_index[slot1] - i_slot_index[slot0];
  assign latest1  = newer > 0;
  assign distance = (latest1 ? i_slot_index[slot1] : i_slot_index[slot0]) - i_index;

  // Older weight in quarters: zero at or past the latest pilot, one whole
  // value four symbols back
  always_comb begin
    if (distance <= 0) begin
      older_weight = 3'd0;
    end else if (distance >= 4) begin
      older_weight = 3'd4;
    end else begin
      older_weight = 3'(distance);
    end
  end

  always_comb begin
    if (i_slot_valid[slot0] && i_slot_valid[slot1]) begin
      weight = (bank1_r == latest1) ? 3'd4 - older_weight : older_weight;
    end else if (i_slot_valid[slot]) begin
      weight = 3'd4;
    end else begin
      weight = 3'd0;
    end
  end

  logic                       valid2_r;
  logic                       bank2_r;
  cplx_t                      value2_r;
  logic        [        15:0] gain2_r;
  logic        [         4:0] align2_r;
  logic        [WINDOW_W-1:0] delta2_r;
  logic        [ ANGLE_W-1:0] phase2_r;
  logic signed [     BIN_W:0] bin2_r;
  logic signed [     EXP_W:0] exp_gap;
  logic        [     BIN_W:0] carrier1;

  // Carrier of the position, shift times the position
  always_comb begin
    case (i_shift)
      3'd1: carrier1 = (BIN_W + 1)'(position1_r);
      3'd2: carrier1 = (BIN_W + 1)'({position1_r, 1'b0});
      3'd4: carrier1 = (BIN_W + 1)'({position1_r, 2'b00});
      default: carrier1 = (BIN_W + 1)'(position1_r) + (BIN_W + 1)'({position1_r, 1'b0});
    endcase
  end

  assign exp_gap = (EXP_W + 1)'(i_exponent) - (EXP_W + 1)'($signed(i_slot_exponent[slot]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
    end else begin
      valid2_r <= valid1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    bank2_r  <= bank1_r;
    value2_r <= i_rd_data[bank1_r];
    gain2_r  <= weight_gain(weight);
    if (exp_gap < 0) begin
      align2_r <= '0;
    end else if (exp_gap > 31) begin
      align2_r <= 5'd31;
    end else begin
      align2_r <= 5'(exp_gap);
    end
    delta2_r <= i_window - i_slot_window[slot];
    phase2_r <= i_phase - i_slot_phase[slot];
    bin2_r   <= carrier1 - (BIN_W + 1)'(i_centre);
  end

  // Stage 3: weight and gain, window ramp
  logic                        valid3_r;
  logic                        bank3_r;
  logic signed [   2*MANT_W:0] product_re3_r;
  logic signed [   2*MANT_W:0] product_im3_r;
  logic        [          4:0] align3_r;
  logic        [  ANGLE_W-1:0] ramp3_r;
  logic        [  ANGLE_W-1:0] backoff3_r;
  logic        [  ANGLE_W-1:0] phase3_r;
  logic signed [         16:0] gain_signed;
  // The ramp is only needed modulo a full turn
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [2*ANGLE_W-1:0] ramp_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign gain_signed = {1'b0, gain2_r};
  assign ramp_full   = (2 * ANGLE_W)'(bin2_r) * (2 * ANGLE_W)'($signed(delta2_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid3_r <= 1'b0;
    end else begin
      valid3_r <= valid2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    bank3_r       <= bank2_r;
    product_re3_r <= value2_r.re * gain_signed;
    product_im3_r <= value2_r.im * gain_signed;
    align3_r      <= align2_r;
    ramp3_r       <= ramp_full[ANGLE_W-1:0];
    backoff3_r    <= ANGLE_W'(bin2_r) << (8 + int'(i_guard));
    phase3_r      <= phase2_r;
  end

  // Stage 4: CORDIC input and angle. The ramp is 2 pi b delta / N, which is
  // b delta 2**(5 - mode) in binary angle. The window starts Ng/8 early,
  // which turns carrier b by -b 2**(8 + guard) in every mode, so we add that
  // back.
  logic                      valid4_r;
  logic                      bank4_r;
  logic signed [     CW-1:0] x_re4_r;
  logic signed [     CW-1:0] x_im4_r;
  logic        [        4:0] align4_r;
  logic        [ANGLE_W-1:0] angle4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid4_r <= 1'b0;
    end else begin
      valid4_r <= valid3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    bank4_r  <= bank3_r;
    x_re4_r  <= CW'(product_re3_r >>> (16 - FRAC));
    x_im4_r  <= CW'(product_im3_r >>> (16 - FRAC));
    align4_r <= align3_r;
    angle4_r <= (ramp3_r << (3'd5 - 3'(i_mode))) + backoff3_r + phase3_r;
  end

  // Stages 5 to 13: rotation
  logic                 rot_valid;
  logic signed [CW-1:0] rot_re;
  logic signed [CW-1:0] rot_im;

  // Gain stays in, the weights take it out
  erd_cordic_rot #(
      .IN_W        (CW),
      .OUT_W       (CW),
      .ANGLE_W     (ANGLE_W),
      .ITERATIONS  (16),
      .PER_STAGE   (2),
      .FRAC        (0),
      .GROWTH      (0),
      .GAIN_CORRECT(1'b0)
  ) u_rot (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid4_r),
      .i_re   (x_re4_r),
      .i_im   (x_im4_r),
      .i_angle(angle4_r),
      .o_valid(rot_valid),
      .o_re   (rot_re),
      .o_im   (rot_im)
  );

  logic [ROT_LAT-1:0] bank_rot_r;
  logic [        4:0] align_rot_r[ROT_LAT];

  always_ff @(posedge i_clk) begin
    bank_rot_r     <= {bank_rot_r[ROT_LAT-2:0], bank4_r};
    align_rot_r[0] <= align4_r;
    for (int i = 1; i < ROT_LAT; i++) begin
      align_rot_r[i] <= align_rot_r[i-1];
    end
  end

  // Stage 14: exponent alignment
  logic                 valid14_r;
  logic                 bank14_r;
  logic signed [CW-1:0] aligned_re14_r;
  logic signed [CW-1:0] aligned_im14_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid14_r <= 1'b0;
    end else begin
      valid14_r <= rot_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    bank14_r       <= bank_rot_r[ROT_LAT-1];
    aligned_re14_r <= rot_re >>> align_rot_r[ROT_LAT-1];
    aligned_im14_r <= rot_im >>> align_rot_r[ROT_LAT-1];
  end

  // Stage 15: sum of the two values
  logic                    valid15_r;
  logic signed [   CW-1:0] held_re_r;
  logic signed [   CW-1:0] held_im_r;
  logic signed [SUM_W-1:0] sum_re15_r;
  logic signed [SUM_W-1:0] sum_im15_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid15_r <= 1'b0;
    end else begin
      valid15_r <= valid14_r && bank14_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid14_r && !bank14_r) begin
      held_re_r <= aligned_re14_r;
      held_im_r <= aligned_im14_r;
    end
    sum_re15_r <= SUM_W'(held_re_r) + SUM_W'(aligned_re14_r);
    sum_im15_r <= SUM_W'(held_im_r) + SUM_W'(aligned_im14_r);
  end

  // Stage 16: round into units of 2**(exponent + 1) and queue
  function automatic mant_t round_position(logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-1:0] rounded;
    rounded = (value + SUM_W'(1 << FRAC)) >>> (FRAC + 1);
    if (rounded > SUM_W'(32767)) begin
      return 16'sh7FFF;
    end else if (rounded < -SUM_W'(32768)) begin
      return 16'sh8000;
    end
    return MANT_W'(rounded);
  endfunction

  cplx_t                queue_r    [QUEUE];
  logic  [QUEUE_AW-1:0] queue_wr_r;
  logic  [QUEUE_AW-1:0] queue_rd_r;

  assign push = valid15_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      queue_wr_r    <= '0;
      queue_rd_r    <= '0;
      queue_count_r <= '0;
    end else begin
      if (push) begin
        queue_wr_r <= queue_wr_r + 1'b1;
      end
      if (i_pos_pop) begin
        queue_rd_r <= queue_rd_r + 1'b1;
      end
      queue_count_r <= queue_count_r + (QUEUE_AW + 1)'(push) - (QUEUE_AW + 1)'(i_pos_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_r[queue_wr_r] <= '{re: round_position(sum_re15_r), im: round_position(sum_im15_r)};
    end
  end

  assign o_pos_valid = queue_count_r != '0;
  assign o_pos       = queue_r[queue_rd_r];
  assign o_busy      = issuing_r || in_flight_r != '0;

`ifndef SYNTHESIS
  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> queue_count_r < (QUEUE_AW + 1)'(QUEUE) || i_pos_pop)
  else $error("erd_che: position queue overflow");

  a_queue_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pos_pop |-> o_pos_valid)
  else $error("erd_che: position queue read while empty");

  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count_r + in_flight_r <= (QUEUE_AW + 1)'(QUEUE))
  else $error("erd_che: position credits exceeded");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy && !o_pos_valid)
  else $error("erd_che: time interpolation restarted while busy");
`endif

endmodule
