// Channel delay of each data symbol from its own scattered pilots. The angle
// of Y(m) Y*(m-1) between neighbouring pilots is the unwrapped phase step,
// and the least-squares slope over the symbol is the sum of step m weighted by
// m (M - m), so no absolute phase is needed. The denominator depends only on
// the pilot count M and the spacing, which the mode, pilot shift and phase
// fix, so a constant from a small table turns the sum into the delay in 1/256
// of a 1x sample, counted from the end of the guard interval.
module erd_che_delay
  import erd_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_clear,
    input  logic                      i_sp_valid,
    // Carrier and exponent of the pilots are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  car_beat_t                 i_sp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sym_tag_t                  i_sp_tag,
    input  logic        [        2:0] i_shift,
    output logic                      o_delay_valid,
    output logic signed [DELAY_W-1:0] o_delay,
    output sym_tag_t                  o_delay_tag
);

  localparam int unsigned PROD_W = 2 * MANT_W;
  localparam int unsigned VEC_W = PROD_W + 1;
  localparam int unsigned VEC_STAGES = 16;
  localparam int unsigned VEC_LAT = VEC_STAGES + 1;
  localparam int unsigned PILOTS_W = 10;
  localparam int unsigned WEIGHT_W = 19;
  localparam int unsigned TERM_W = ANGLE_W + WEIGHT_W;
  localparam int unsigned ACC_W = 44;
  localparam int unsigned SCALED_W = 32;
  localparam int unsigned HALF_W = SCALED_W / 2;
  localparam int unsigned RECIP_W = 16;
  localparam int unsigned TOTAL_W = SCALED_W + RECIP_W + 1;
  localparam int unsigned SCALE_W = 4;
  // The delay is -sum * RECIP * 2**-(31 + scale), a shift by scale and then by 31
  localparam int unsigned OUT_SHIFT = 31;

  logic run_n;

  assign run_n = i_rst_n && !i_clear;

  // Pilot count, reciprocal and scale of the symbol. With spacing D = 4 S the
  // scale is 4 + 2 mode, one more for S = 2 and one less for S = 4, which keeps
  // RECIP = round(6 N / (256 D M (M**2 - 1)) * 2**(31 + scale)) above 2**15.
  // Shift 4 in 2K is the one pattern whose short pilot phase is the last.
  logic [PILOTS_W-1:0] count;
  logic [ RECIP_W-1:0] recip;
  logic [ SCALE_W-1:0] scale;
  logic [         1:0] phase;
  logic                long_phase;

  assign phase = i_sp_tag.index[1:0];
  assign long_phase = (i_shift == 3'd4 && i_sp_tag.mode == MODE_2K) ? phase != 2'd3 : phase == 2'd0;

  always_comb begin
    case (i_shift)
      3'd2: begin
        scale = SCALE_W'(5 + 2 * 32'(i_sp_tag.mode));
        case (i_sp_tag.mode)
          MODE_2K: begin
            count = long_phase ? PILOTS_W'(214) : PILOTS_W'(213);
            recip = long_phase ? 16'd42073 : 16'd42668;
          end
          MODE_4K: begin
            count = long_phase ? PILOTS_W'(427) : PILOTS_W'(426);
            recip = long_phase ? 16'd42368 : 16'd42667;
          end
          default: begin
            count = long_phase ? PILOTS_W'(853) : PILOTS_W'(852);
            recip = long_phase ? 16'd42517 : 16'd42667;
          end
        endcase
      end
      3'd4: begin
        scale = SCALE_W'(3 + 2 * 32'(i_sp_tag.mode));
        case (i_sp_tag.mode)
          MODE_2K: begin
            count = long_phase ? PILOTS_W'(107) : PILOTS_W'(106);
            recip = long_phase ? 16'd42075 : 16'd43278;
          end
          MODE_4K: begin
            count = long_phase ? PILOTS_W'(214) : PILOTS_W'(213);
            recip = long_phase ? 16'd42073 : 16'd42668;
          end
          default: begin
            count = long_phase ? PILOTS_W'(427) : PILOTS_W'(426);
            recip = long_phase ? 16'd42368 : 16'd42667;
          end
        endcase
      end
      default: begin
        scale = SCALE_W'(4 + 2 * 32'(i_sp_tag.mode));
        case (i_sp_tag.mode)
          MODE_2K: begin
            count = long_phase ? PILOTS_W'(143) : PILOTS_W'(142);
            recip = long_phase ? 16'd47003 : 16'd48003;
          end
          MODE_4K: begin
            count = long_phase ? PILOTS_W'(285) : PILOTS_W'(284);
            recip = long_phase ? 16'd47497 : 16'd48001;
          end
          default: begin
            count = long_phase ? PILOTS_W'(569) : PILOTS_W'(568);
            recip = long_phase ? 16'd47748 : 16'd48001;
          end
        endcase
      end
    endcase
  end

  // The window starts Ng/8 samples before the end of the guard, 256 samples
  // in 8K GI 1/4, which is past the 128 samples of the output. We add back
  // its pilot step of D 2**(8 + guard) LSB, so the delay counts from the end
  // of the guard and the +-N/(2 D) range of the steps is centred there. With
  // D = 16 in GI 1/4 that step is half a turn, which wraps to -2**15.
  logic        [        4:0] spacing;
  logic signed [ANGLE_W-1:0] backoff_step;

  assign spacing = (i_shift == 3'd2 || i_shift == 3'd4) ? {i_shift, 2'b00} : 5'd12;
  assign backoff_step = ANGLE_W'(spacing) <<< (8 + int'(i_sp_tag.guard));

  // Symbol being received
  logic                       data_r;
  sym_tag_t                   tag_r;
  logic        [PILOTS_W-1:0] count_r;
  logic        [PILOTS_W-1:0] seen_r;
  logic        [ RECIP_W-1:0] recip_r;
  logic        [ SCALE_W-1:0] scale_r;
  logic signed [ ANGLE_W-1:0] backoff_step_r;

  always_ff @(posedge i_clk) begin
    if (!run_n) begin
      data_r <= 1'b0;
    end else if (i_sp_valid && i_sp.first) begin
      data_r <= i_sp_tag.kind == KIND_DATA;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sp_valid && i_sp.first) begin
      tag_r <= i_sp_tag;
      count_r <= count;
      recip_r <= recip;
      scale_r <= scale;
      backoff_step_r <= backoff_step;
      seen_r <= PILOTS_W'(1);
    end else if (i_sp_valid) begin
      seen_r <= seen_r + 1'b1;
    end
  end

  logic take;

  assign take = i_sp_valid && (i_sp.first ? i_sp_tag.kind == KIND_DATA : data_r);

  // Stage 1: pilot and its predecessor
  logic  valid1_r;
  logic  first1_r;
  logic  last1_r;
  cplx_t value1_r;
  cplx_t prev_r;

  always_ff @(posedge i_clk) begin
    if (!run_n) begin
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      first1_r <= i_sp.first;
      last1_r  <= i_sp.last;
      value1_r <= i_sp.value;
    end
    if (valid1_r) begin
      prev_r <= value1_r;
    end
  end

  // Stage 2: Y(m) Y*(m-1)
  logic valid2_r;
  logic last2_r;
  logic first2_r;
  logic second_r;

  always_ff @(posedge i_clk) begin
    if (!run_n) begin
      valid2_r <= 1'b0;
      second_r <= 1'b0;
    end else begin
      valid2_r <= valid1_r && !first1_r;
      if (valid1_r) begin
        second_r <= first1_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      first2_r <= second_r;
      last2_r  <= last1_r;
    end
  end

  // Stage 3: sums into the vectoring CORDIC
  logic                    valid3_r;
  logic                    first3_r;
  logic                    last3_r;
  logic signed [VEC_W-1:0] re3;
  logic signed [VEC_W-1:0] im3;

  always_ff @(posedge i_clk) begin
    if (!run_n) begin
      valid3_r <= 1'b0;
    end else begin
      valid3_r <= valid2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid2_r) begin
      first3_r <= first2_r;
      last3_r  <= last2_r;
    end
  end

  erd_conj_mult u_conj (
      .i_clk       (i_clk),
      .i_product_en(valid1_r),
      .i_a         (value1_r),
      .i_b         (prev_r),
      .i_sum_en    (valid2_r),
      .o_re        (re3),
      .o_im        (im3)
  );

  logic                      step_valid;
  logic signed [ANGLE_W-1:0] step;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  VEC_W+1:0] step_mag;
  /* verilator lint_on UNUSEDSIGNAL */

  erd_cordic_vec #(
      .IN_W   (VEC_W),
      .ANGLE_W(ANGLE_W),
      .STAGES (VEC_STAGES)
  ) u_vec (
      .i_clk  (i_clk),
      .i_rst_n(run_n),
      .i_valid(valid3_r),
      .i_re   (re3),
      .i_im   (im3),
      .o_valid(step_valid),
      .o_angle(step),
      .o_mag  (step_mag)
  );

  // Step markers wait out the CORDIC
  logic [VEC_LAT-1:0] first_dly_r;
  logic [VEC_LAT-1:0] last_dly_r;

  always_ff @(posedge i_clk) begin
    first_dly_r <= {first_dly_r[VEC_LAT-2:0], first3_r};
    last_dly_r  <= {last_dly_r[VEC_LAT-2:0], last3_r};
  end

  logic step_first;
  logic step_last;

  assign step_first = first_dly_r[VEC_LAT-1];
  assign step_last  = last_dly_r[VEC_LAT-1];

  // Symbol handed to the finish when its last pilot enters
  logic                    pending_r;
  sym_tag_t                done_tag_r;
  logic     [PILOTS_W-1:0] done_count_r;
  logic     [ RECIP_W-1:0] done_recip_r;
  logic     [ SCALE_W-1:0] done_scale_r;

  always_ff @(posedge i_clk) begin
    if (!run_n) begin
      pending_r <= 1'b0;
    end else if (take && i_sp.last) begin
      pending_r <= 1'b1;
    end else if (o_delay_valid) begin
      pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && i_sp.last) begin
      done_tag_r   <= tag_r;
      done_count_r <= count_r;
      done_recip_r <= recip_r;
      done_scale_r <= scale_r;
    end
  end

  // Weight m (M - m) of step m, from M - 1 in steps of M - 3, M - 5, ...
  logic signed [WEIGHT_W-1:0] weight_r;
  logic signed [WEIGHT_W-1:0] increment_r;
  logic signed [WEIGHT_W-1:0] weight;
  logic signed [WEIGHT_W-1:0] increment;

  assign weight    = step_first ? WEIGHT_W'(count_r) - WEIGHT_W'(1) : weight_r;
  assign increment = step_first ? WEIGHT_W'(count_r) - WEIGHT_W'(3) : increment_r;

  logic                     term_valid_r;
  logic                     term_first_r;
  logic                     term_last_r;
  logic signed [TERM_W-1:0] term_r;

  always_ff @(posedge i_clk) begin
    if (!run_n) begin
      term_valid_r <= 1'b0;
    end else begin
      term_valid_r <= step_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_valid) begin
      weight_r     <= weight + increment;
      increment_r  <= increment - WEIGHT_W'(2);
      term_first_r <= step_first;
      term_last_r  <= step_last;
      term_r       <= ANGLE_W'(step + backoff_step_r) * weight;
    end
  end

  // Weighted sum
  logic                    sum_done_r;
  logic signed [ACC_W-1:0] sum_r;

  always_ff @(posedge i_clk) begin
    if (!run_n) begin
      sum_done_r <= 1'b0;
    end else begin
      sum_done_r <= term_valid_r && term_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (term_valid_r) begin
      sum_r <= (term_first_r ? '0 : sum_r) + ACC_W'(term_r);
    end
  end

  // Finish 1: scaling, clipped where the delay saturates anyway
  localparam logic signed [ACC_W-1:0] SCALED_MAX = ACC_W'((64'sd1 <<< (SCALED_W - 1)) - 1);

  logic signed [   ACC_W-1:0] sum_scaled;
  logic                       fin1_r;
  logic signed [SCALED_W-1:0] scaled1_r;

  assign sum_scaled = sum_r >>> done_scale_r;

  always_ff @(posedge i_clk) begin
    if (!run_n) begin
      fin1_r <= 1'b0;
    end else begin
      fin1_r <= sum_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_done_r) begin
      if (sum_scaled > SCALED_MAX) begin
        scaled1_r <= SCALED_W'(SCALED_MAX);
      end else if (sum_scaled < -SCALED_MAX) begin
        scaled1_r <= SCALED_W'(-SCALED_MAX);
      end else begin
        scaled1_r <= SCALED_W'(sum_scaled);
      end
    end
  end

  // Finish 2: two half products with the reciprocal
  logic                             fin2_r;
  logic signed [  HALF_W+RECIP_W:0] high2_r;
  logic        [HALF_W+RECIP_W-1:0] low2_r;

  always_ff @(posedge i_clk) begin
    if (!run_n) begin
      fin2_r <= 1'b0;
    end else begin
      fin2_r <= fin1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fin1_r) begin
      high2_r <= $signed(scaled1_r[SCALED_W-1-:HALF_W]) * $signed({1'b0, done_recip_r});
      low2_r  <= scaled1_r[HALF_W-1:0] * done_recip_r;
    end
  end

  // Finish 3: negated total
  logic                      fin3_r;
  logic signed [TOTAL_W-1:0] total3_r;

  always_ff @(posedge i_clk) begin
    if (!run_n) begin
      fin3_r <= 1'b0;
    end else begin
      fin3_r <= fin2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fin2_r) begin
      total3_r <= -(TOTAL_W'(high2_r) <<< HALF_W) - TOTAL_W'({1'b0, low2_r});
    end
  end

  // Finish 4: rounding and saturation
  localparam int unsigned ROUNDED_W = TOTAL_W - OUT_SHIFT + 1;

  logic signed [  TOTAL_W-1:0] total_biased;
  logic signed [ROUNDED_W-1:0] rounded;
  logic                        out_valid_r;

  assign total_biased = total3_r + (TOTAL_W'(1) <<< (OUT_SHIFT - 1));
  assign rounded      = ROUNDED_W'(total_biased >>> OUT_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!run_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= fin3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fin3_r) begin
      o_delay_tag <= done_tag_r;
      if (rounded > ROUNDED_W'(32767)) begin
        o_delay <= 16'sh7FFF;
      end else if (rounded < -ROUNDED_W'(32767)) begin
        o_delay <= -16'sh7FFF;
      end else begin
        o_delay <= DELAY_W'(rounded);
      end
    end
  end

  assign o_delay_valid = out_valid_r;

  // The rounded-away low bits of the total
  logic unused_low;
  assign unused_low = ^total_biased[OUT_SHIFT-1:0];

`ifndef SYNTHESIS
  a_pilot_count :
  assert property (@(posedge i_clk) disable iff (!run_n) take && i_sp.last && !i_sp.first |-> seen_r + 1'b1 == count_r)
  else
    $error("erd_che: %0d pilots in symbol %0d, %0d expected", seen_r + 1'b1, tag_r.index, count_r);

  a_known_shift :
  assert property (@(posedge i_clk) disable iff (!run_n) take && i_sp.first |-> i_shift inside {3'd2, 3'd3, 3'd4})
  else $error("erd_che: delay pilots with shift %0d", i_shift);

  a_single_pilot :
  assert property (@(posedge i_clk) disable iff (!run_n) take |-> !(i_sp.first && i_sp.last))
  else $error("erd_che: symbol with a single pilot");

  // The finish holds one symbol, and a symbol lasts far longer than the pipeline
  a_finish_free :
  assert property (@(posedge i_clk) disable iff (!run_n) take && i_sp.last |-> !pending_r)
  else $error("erd_che: delay of the previous symbol still in flight");

  a_one_delay :
  assert property (@(posedge i_clk) disable iff (!run_n) o_delay_valid |-> pending_r)
  else $error("erd_che: delay without a symbol");

  a_weight_end :
  assert property (@(posedge i_clk) disable iff (!run_n) step_valid && step_last |-> weight == WEIGHT_W'(done_count_r) - WEIGHT_W'(1))
  else $error("erd_che: delay weights out of step with the pilot count");
`endif

endmodule
