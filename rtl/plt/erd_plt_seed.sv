// SCO seed of a cold start. The sub-band phase step s of the best integer
// offset spans the distance between the continual-pilot centroids of the
// first and last sub-band, and we turn it into the ratio error in Q2.30 as
// s scale(guard) n_f n_l / (4 (n_f S_l - n_l S_f)), inverting the distance
// with erd_recip. The pilot-phase pair, taken at the seeded ratio, is free of
// the interference that limits the seed, and its slope refines the seed with
// the factor kept from it.
module erd_plt_seed
  import erd_pkg::*;
#(
    parameter  int unsigned LIST_W   = 9,
    parameter  int unsigned BAND_W   = 3,
    parameter  int unsigned SLOPE_W  = ANGLE_W + BAND_W,
    localparam int unsigned MOMENT_W = BIN_W + LIST_W
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_loop_reset,
    // Result of a reliable integer search
    input  logic                       i_start,
    input  guard_e                     i_guard,
    input  logic signed [ SLOPE_W-1:0] i_slope,
    input  logic        [  LIST_W-1:0] i_first_count,
    input  logic        [MOMENT_W-1:0] i_first_sum,
    input  logic        [  LIST_W-1:0] i_last_count,
    input  logic        [MOMENT_W-1:0] i_last_sum,
    // Slope of the pilot-phase pair
    input  logic                       i_refine,
    input  logic signed [ ANGLE_W-1:0] i_refine_slope,
    input  logic        [  BAND_W-1:0] i_band_last,
    // Ratio seed
    output logic                       o_valid,
    output logic signed [ RATIO_W-1:0] o_ratio
);

  localparam int unsigned SCALE_W = 16;
  localparam int unsigned CROSS_W = LIST_W + MOMENT_W;
  localparam int unsigned SPAN_W = CROSS_W + 1;
  localparam int unsigned PAIR_W = 16;
  localparam int unsigned NUM_W = SCALE_W + PAIR_W;
  localparam int unsigned POS_W = 6;
  localparam int unsigned MANT_LO = 16;
  localparam int unsigned PROD_W = SLOPE_W + MANT_LO;
  // 300 ppm in Q2.30, the limit of the SCO loop word
  localparam logic signed [RATIO_W-1:0] RATIO_LIMIT = 32'sd322123;

  // N / (N + Ng) times 2**16 for guard g
  function automatic logic [SCALE_W-1:0] guard_scale(guard_e guard);
    case (guard)
      GUARD_1_32: return 16'd63550;
      GUARD_1_16: return 16'd61681;
      GUARD_1_8: return 16'd58254;
      default: return 16'd52429;
    endcase
  endfunction

  function automatic logic [POS_W-1:0] leading_one(logic [31:0] value);
    logic [POS_W-1:0] position;
    position = '0;
    for (int b = 0; b < 32; b++) begin
      if (value[b]) begin
        position = POS_W'(b);
      end
    end
    return position;
  endfunction

  // Inputs
  logic t1_valid_r;
  logic signed [SLOPE_W-1:0] slope_r;
  logic [LIST_W-1:0] first_count_r;
  logic [LIST_W-1:0] last_count_r;
  logic [MOMENT_W-1:0] first_sum_r;
  logic [MOMENT_W-1:0] last_sum_r;
  logic [SCALE_W-1:0] scale_r;

  // The refinement slope is the mean step between neighbouring sub-bands, so
  // it is scaled to the first-to-last step of the seed
  logic refine_go;
  logic refine_r;
  logic have_seed_r;
  logic seed_busy;

  assign refine_go = i_refine && have_seed_r && !seed_busy;

  always_ff @(posedge i_clk) begin
    if (refine_go) begin
      slope_r <= SLOPE_W'(i_refine_slope * $signed({1'b0, i_band_last}));
    end else if (i_start) begin
      slope_r <= i_slope;
      first_count_r <= i_first_count;
      last_count_r <= i_last_count;
      first_sum_r <= i_first_sum;
      last_sum_r <= i_last_sum;
      scale_r <= guard_scale(i_guard);
    end
  end

  // Cross products and the pilot pair count
  logic t2_valid_r;
  logic [CROSS_W-1:0] cross_last_r;
  logic [CROSS_W-1:0] cross_first_r;
  logic [PAIR_W-1:0] pairs_r;

  always_ff @(posedge i_clk) begin
    if (t1_valid_r) begin
      cross_last_r <= CROSS_W'(first_count_r) * CROSS_W'(last_sum_r);
      cross_first_r <= CROSS_W'(last_count_r) * CROSS_W'(first_sum_r);
      // n_f + n_l is at most 511, so n_f n_l stays under 2**16
      pairs_r <= PAIR_W'(first_count_r * last_count_r);
    end
  end

  // Centroid distance times n_f n_l, and the numerator
  logic t3_valid_r;
  logic signed [SPAN_W-1:0] span_r;
  logic [NUM_W-1:0] num_r;

  always_ff @(posedge i_clk) begin
    if (t2_valid_r) begin
      span_r <= SPAN_W'(cross_last_r) - SPAN_W'(cross_first_r);
      num_r  <= NUM_W'(scale_r * pairs_r);
    end
  end

  // Leading ones, then both normalized to bit 31
  logic t4_valid_r;
  logic [POS_W-1:0] span_pos_r;
  logic [POS_W-1:0] num_pos_r;
  logic [31:0] span_word_r;
  logic [31:0] num_word_r;
  logic usable;
  logic in_range;

  assign usable = span_r > 0 && num_r != '0;

  always_ff @(posedge i_clk) begin
    if (t3_valid_r) begin
      span_word_r <= 32'(span_r);
      num_word_r  <= 32'(num_r);
      span_pos_r  <= leading_one(32'(span_r));
      num_pos_r   <= leading_one(32'(num_r));
    end
  end

  logic recip_start_r;
  logic [31:0] span_norm_r;
  logic [15:0] num_norm_r;
  logic [POS_W-1:0] shift_r;

  // A centroid distance far under one carrier would need a left shift
  assign in_range = span_pos_r + POS_W'(16) >= num_pos_r;

  always_ff @(posedge i_clk) begin
    if (t4_valid_r) begin
      span_norm_r <= span_word_r << (POS_W'(31) - span_pos_r);
      num_norm_r  <= 16'((num_word_r << (POS_W'(31) - num_pos_r)) >> 16);
      shift_r     <= span_pos_r + POS_W'(16) - num_pos_r;
    end
  end

  // Reciprocal of the normalized distance
  logic recip_busy;
  logic recip_done;
  logic [31:0] recip;
  logic waiting_r;

  erd_recip u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(recip_start_r),
      .i_d    (span_norm_r),
      .o_busy (recip_busy),
      .o_done (recip_done),
      .o_r    (recip)
  );

  // Numerator over the distance, kept as a 15-bit mantissa
  logic t5_valid_r;
  logic [15:0] recip_mant;
  logic [31:0] quotient;
  logic [14:0] quotient_r;

  assign recip_mant = recip[31] ? 16'hFFFF : recip[30:15];
  assign quotient   = num_norm_r * recip_mant;

  always_ff @(posedge i_clk) begin
    if (recip_done) begin
      quotient_r <= quotient[31:17];
    end
  end

  // Slope times the quotient in two parts
  logic t6_valid_r;
  logic [31:0] part_lo_r;
  logic signed [SLOPE_W-MANT_LO+16:0] part_hi_r;
  logic [14:0] quotient_mant;

  assign quotient_mant = quotient_r;

  always_ff @(posedge i_clk) begin
    if (t5_valid_r) begin
      part_lo_r <= 32'(slope_r[MANT_LO-1:0]) * 32'(quotient_mant);
      part_hi_r <= $signed(slope_r[SLOPE_W-1:MANT_LO]) * $signed({1'b0, quotient_mant});
    end
  end

  logic t7_valid_r;
  logic signed [PROD_W+16:0] product_r;

  always_ff @(posedge i_clk) begin
    if (t6_valid_r) begin
      product_r <= ((PROD_W + 17)'(part_hi_r) <<< MANT_LO) + (PROD_W + 17)'(part_lo_r);
    end
  end

  // Rounded shift, the refinement added to the seed, then the loop limit
  logic t8_valid_r;
  logic signed [PROD_W+16:0] shifted_r;
  logic signed [PROD_W+16:0] rounding;
  logic signed [PROD_W+16:0] total;

  assign rounding = (shift_r == '0) ? '0 : (PROD_W + 17)'(1) <<< (shift_r - 1'b1);
  assign total = refine_r ? shifted_r + (PROD_W + 17)'(o_ratio) : shifted_r;

  always_ff @(posedge i_clk) begin
    if (t7_valid_r) begin
      shifted_r <= (product_r + rounding) >>> shift_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t8_valid_r) begin
      if (total > (PROD_W + 17)'(RATIO_LIMIT)) begin
        o_ratio <= RATIO_LIMIT;
      end else if (total < -(PROD_W + 17)'(RATIO_LIMIT)) begin
        o_ratio <= -RATIO_LIMIT;
      end else begin
        o_ratio <= RATIO_W'(total);
      end
    end
  end

  // Valid chain. A flush or a loop reset drops a seed in progress, since it
  // belongs to a search that the synchronizer has abandoned.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_loop_reset) begin
      t1_valid_r <= 1'b0;
      t2_valid_r <= 1'b0;
      t3_valid_r <= 1'b0;
      t4_valid_r <= 1'b0;
      recip_start_r <= 1'b0;
      waiting_r <= 1'b0;
      t5_valid_r <= 1'b0;
      t6_valid_r <= 1'b0;
      t7_valid_r <= 1'b0;
      t8_valid_r <= 1'b0;
      o_valid <= 1'b0;
    end else begin
      t1_valid_r <= i_start;
      t2_valid_r <= t1_valid_r;
      t3_valid_r <= t2_valid_r && first_count_r != '0 && last_count_r != '0;
      t4_valid_r <= t3_valid_r && usable;
      recip_start_r <= t4_valid_r && in_range && !recip_busy;
      if (recip_start_r) begin
        waiting_r <= 1'b1;
      end else if (recip_done) begin
        waiting_r <= 1'b0;
      end
      t5_valid_r <= (recip_done && waiting_r) || refine_go;
      t6_valid_r <= t5_valid_r;
      t7_valid_r <= t6_valid_r;
      t8_valid_r <= t7_valid_r;
      o_valid <= t8_valid_r;
    end
  end

  assign seed_busy = t1_valid_r || t2_valid_r || t3_valid_r || t4_valid_r || recip_start_r || waiting_r
      || t5_valid_r || t6_valid_r || t7_valid_r || t8_valid_r;

  // A refinement needs the quotient of a seed of the same launch, and only
  // one refinement is taken per seed. The cold start after a restart drain
  // has no flush, so the loop reset of the launch must clear the seed too.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_loop_reset || i_start) begin
      have_seed_r <= 1'b0;
    end else if (t8_valid_r && !refine_r) begin
      have_seed_r <= 1'b1;
    end else if (refine_go) begin
      have_seed_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      refine_r <= 1'b0;
    end else if (refine_go) begin
      refine_r <= 1'b1;
    end
  end

  // The reciprocal and the quotient are kept to 16 and 15 bits
  logic unused_bits;
  assign unused_bits = ^{recip[14:0], quotient[16:0]};

`ifndef SYNTHESIS
  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recip_start_r |-> span_norm_r[31] && num_norm_r[15])
  else $error("erd_plt_seed: operand not normalized");

  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t5_valid_r |-> shift_r <= POS_W'(48))
  else $error("erd_plt_seed: shift %0d out of range", shift_r);

  a_seed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_ratio <= RATIO_LIMIT && o_ratio >= -RATIO_LIMIT)
  else $error("erd_plt_seed: seed beyond the loop limit");
`endif

endmodule
