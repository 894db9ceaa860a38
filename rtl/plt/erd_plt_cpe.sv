// Common phase error and lock metric from the continual pilots of a data
// symbol. Each de-modulated pilot is stored in the pilot RAM, and the value
// it replaces (the same pilot one symbol earlier) is brought to the common
// exponent, turned by the window-shift ramp and correlated against the new
// one. The products are summed per sub-band (2, 4 or 8 by mode), and
// erd_plt_band turns the sums into the CPE and the correlation magnitude.
// The pilot-phase pair of a cold start runs through the same way, and of it
// only the slope across the sub-bands leaves, for the SCO refinement.
module erd_plt_cpe
  import erd_pkg::*;
#(
    parameter  int unsigned ACC_W    = 44,
    parameter  int unsigned SLOT_W   = 8,
    parameter  int unsigned SUBBANDS = 8,
    localparam int unsigned MAG_W    = ACC_W + 2,
    localparam int unsigned BAND_W   = $clog2(SUBBANDS)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  logic                      i_clear,
    // Symbol start
    input  logic                      i_start,
    input  sym_tag_t                  i_tag,
    // De-modulated continual pilots, then the end marker
    input  logic                      i_valid,
    input  cplx_t                     i_value,
    input  logic        [ SLOT_W-1:0] i_slot,
    input  logic        [ANGLE_W-1:0] i_theta,
    input  logic        [ BAND_W-1:0] i_band,
    input  logic        [ BAND_W-1:0] i_band_last,
    input  logic                      i_end,
    // Shared vectoring CORDIC
    output logic                      o_cordic_valid,
    output logic signed [  ACC_W-1:0] o_cordic_re,
    output logic signed [  ACC_W-1:0] o_cordic_im,
    input  logic                      i_cordic_valid,
    input  logic signed [ANGLE_W-1:0] i_cordic_angle,
    input  logic        [  MAG_W-1:0] i_cordic_mag,
    // Results
    output logic                      o_cpe_valid,
    output logic signed [ANGLE_W-1:0] o_cpe,
    output logic                      o_lock_valid,
    output logic        [       31:0] o_lock_corr,
    output logic        [       31:0] o_lock_energy,
    output logic                      o_slope_valid,
    output logic signed [ANGLE_W-1:0] o_slope,
    output logic                      o_busy,
    output logic                      o_done
);

  localparam int unsigned SLOTS = 1 << SLOT_W;
  localparam int unsigned ROT_STAGES = 16;
  localparam int unsigned ROT_LAT = ROT_STAGES + 2;
  localparam int unsigned ROT_OUT_W = MANT_W + 2;
  localparam int unsigned SHIFT_MAX = MANT_W;
  localparam int unsigned SH_W = $clog2(SHIFT_MAX + 1);
  localparam int unsigned PROD_W = MANT_W + ROT_OUT_W;
  localparam int unsigned SQ_W = 2 * MANT_W;
  localparam int unsigned LOCK_W = 32;
  localparam int unsigned LS_W = $clog2(ACC_W);
  localparam int unsigned INV_W = 16;
  localparam logic [INV_W-1:0] INV_GAIN = 16'd39797;
  localparam int unsigned CORR_HI_W = LOCK_W + 1 - INV_W;
  localparam int unsigned SUM_W = MAG_W + BAND_W;

  // History of the previous data symbol
  logic prev_valid_r;
  logic [SYM_IDX_W-1:0] prev_index_r;
  mode_e prev_mode_r;
  logic prev_map_bank_r;
  logic signed [EXP_W-1:0] prev_exp_r;

  // Current symbol
  logic busy_r;
  logic linked_r;
  logic cleared_r;
  sym_tag_t tag_r;
  logic [SH_W-1:0] shift_new_r;
  logic [SH_W-1:0] shift_old_r;

  logic linked;
  logic signed [EXP_W:0] exp_diff;

  assign linked = prev_valid_r && (prev_index_r + 1'b1 == i_tag.index) && prev_mode_r == i_tag.mode
      && prev_map_bank_r == i_tag.map_bank;
  assign exp_diff = (EXP_W + 1)'(prev_exp_r) - (EXP_W + 1)'(i_tag.exponent);

  function automatic logic [SH_W-1:0] clamp_shift(logic signed [EXP_W:0] diff);
    if (diff <= 0) begin
      return '0;
    end else if (diff >= (EXP_W + 1)'(SHIFT_MAX)) begin
      return SH_W'(SHIFT_MAX);
    end else begin
      return SH_W'(diff);
    end
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r <= 1'b0;
      linked_r <= 1'b0;
      cleared_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= 1'b1;
      linked_r <= linked && !i_clear;
      cleared_r <= i_clear;
    end else if (o_done) begin
      busy_r <= 1'b0;
      linked_r <= 1'b0;
      cleared_r <= 1'b0;
    end else if (i_clear) begin
      cleared_r <= 1'b1;
    end
  end

  // The pilot with the smaller exponent is shifted down to the other one
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      tag_r <= i_tag;
      shift_new_r <= clamp_shift(exp_diff);
      shift_old_r <= clamp_shift(-exp_diff);
    end
  end

  // Pilot store: read the old value, write the new one a clock later
  logic c1_valid_r;
  logic [SLOT_W-1:0] c1_slot_r;
  cplx_t c1_new_r;
  logic [ANGLE_W-1:0] c1_theta_r;
  logic [BAND_W-1:0] c1_band_r;
  logic c1_end_r;
  cplx_t stored;

  erd_ram_1r1w #(
      .WIDTH($bits(cplx_t)),
      .DEPTH(SLOTS)
  ) u_store (
      .i_clk  (i_clk),
      .i_we   (c1_valid_r),
      .i_waddr(c1_slot_r),
      .i_wdata(c1_new_r),
      .i_re   (i_valid),
      .i_raddr(i_slot),
      .o_rdata(stored)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      c1_valid_r <= 1'b0;
      c1_end_r   <= 1'b0;
    end else begin
      c1_valid_r <= i_valid;
      c1_end_r   <= i_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      c1_slot_r  <= i_slot;
      c1_new_r   <= i_value;
      c1_theta_r <= i_theta;
      c1_band_r  <= i_band;
    end
  end

  // Exponent alignment
  logic c2_valid_r;
  logic c2_end_r;
  cplx_t c2_new_r;
  cplx_t c2_old_r;
  logic [ANGLE_W-1:0] c2_theta_r;
  logic [BAND_W-1:0] c2_band_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      c2_valid_r <= 1'b0;
      c2_end_r   <= 1'b0;
    end else begin
      c2_valid_r <= c1_valid_r && linked_r;
      c2_end_r   <= c1_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c1_valid_r) begin
      c2_new_r.re <= c1_new_r.re >>> shift_new_r;
      c2_new_r.im <= c1_new_r.im >>> shift_new_r;
      c2_old_r.re <= stored.re >>> shift_old_r;
      c2_old_r.im <= stored.im >>> shift_old_r;
      c2_theta_r  <= c1_theta_r;
      c2_band_r   <= c1_band_r;
    end
  end

  // Shift ramp on the previous pilot. The rotator is idle once the symbol
  // has ended, so the sub-band finish borrows it for its de-ramp.
  logic rot_valid;
  logic signed [ROT_OUT_W-1:0] rot_re;
  logic signed [ROT_OUT_W-1:0] rot_im;
  logic finish_busy;
  logic finish_rot_valid;
  logic signed [MANT_W-1:0] finish_rot_re;
  logic signed [MANT_W-1:0] finish_rot_im;
  logic [ANGLE_W-1:0] finish_rot_angle;
  logic rot_ask;
  logic rot_answer;
  logic [ROT_LAT-1:0] rot_live_r;

  assign rot_ask = c2_valid_r || finish_rot_valid;

  erd_cordic_rot #(
      .IN_W        (MANT_W),
      .OUT_W       (ROT_OUT_W),
      .ANGLE_W     (ANGLE_W),
      .ITERATIONS  (ROT_STAGES),
      .PER_STAGE   (1),
      .FRAC        (2),
      .GROWTH      (3),
      .GAIN_CORRECT(1'b1)
  ) u_rot (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rot_ask),
      .i_re   (finish_busy ? finish_rot_re : c2_old_r.re),
      .i_im   (finish_busy ? finish_rot_im : c2_old_r.im),
      .i_angle(finish_busy ? finish_rot_angle : c2_theta_r),
      .o_valid(rot_valid),
      .o_re   (rot_re),
      .o_im   (rot_im)
  );

  // Rotations asked before a flush still come out of the rotator, so only
  // answers to a request made since the flush are taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rot_live_r <= '0;
    end else begin
      rot_live_r <= {rot_live_r[ROT_LAT-2:0], rot_ask};
    end
  end

  assign rot_answer = rot_valid && rot_live_r[ROT_LAT-1];

  // The new pilot, its sub-band and the end marker wait for the rotation
  cplx_t new_dly_r[ROT_LAT];
  logic [BAND_W-1:0] band_dly_r[ROT_LAT];
  logic [ROT_LAT-1:0] end_dly_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      end_dly_r <= '0;
    end else begin
      end_dly_r <= {end_dly_r[ROT_LAT-2:0], c2_end_r};
    end
  end

  always_ff @(posedge i_clk) begin
    new_dly_r[0]  <= c2_new_r;
    band_dly_r[0] <= c2_band_r;
    for (int i = 1; i < ROT_LAT; i++) begin
      new_dly_r[i]  <= new_dly_r[i-1];
      band_dly_r[i] <= band_dly_r[i-1];
    end
  end

  // Correlation products
  logic p1_valid_r;
  logic p1_end_r;
  logic signed [PROD_W-1:0] prod_rr_r;
  logic signed [PROD_W-1:0] prod_ii_r;
  logic signed [PROD_W-1:0] prod_ir_r;
  logic signed [PROD_W-1:0] prod_ri_r;
  logic [BAND_W-1:0] p1_band_r;
  cplx_t new_cur;

  assign new_cur = new_dly_r[ROT_LAT-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p1_valid_r <= 1'b0;
      p1_end_r   <= 1'b0;
    end else begin
      p1_valid_r <= rot_answer && !finish_busy;
      p1_end_r   <= end_dly_r[ROT_LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (rot_answer) begin
      p1_band_r <= band_dly_r[ROT_LAT-1];
      prod_rr_r <= PROD_W'(new_cur.re) * PROD_W'(rot_re);
      prod_ii_r <= PROD_W'(new_cur.im) * PROD_W'(rot_im);
      prod_ir_r <= PROD_W'(new_cur.im) * PROD_W'(rot_re);
      prod_ri_r <= PROD_W'(new_cur.re) * PROD_W'(rot_im);
    end
  end

  // Y times the conjugate of the turned previous pilot
  logic p2_valid_r;
  logic p2_end_r;
  logic signed [PROD_W:0] term_re_r;
  logic signed [PROD_W:0] term_im_r;
  logic [BAND_W-1:0] p2_band_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      p2_valid_r <= 1'b0;
      p2_end_r   <= 1'b0;
    end else begin
      p2_valid_r <= p1_valid_r;
      p2_end_r   <= p1_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_valid_r) begin
      p2_band_r <= p1_band_r;
      term_re_r <= (PROD_W + 1)'(prod_rr_r) + (PROD_W + 1)'(prod_ii_r);
      term_im_r <= (PROD_W + 1)'(prod_ir_r) - (PROD_W + 1)'(prod_ri_r);
    end
  end

  // Energy of both pilots, taken before the rotation
  logic e1_valid_r;
  logic [SQ_W-1:0] sq_new_re_r;
  logic [SQ_W-1:0] sq_new_im_r;
  logic [SQ_W-1:0] sq_old_re_r;
  logic [SQ_W-1:0] sq_old_im_r;
  logic e2_valid_r;
  logic [SQ_W+1:0] energy_term_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      e1_valid_r <= 1'b0;
      e2_valid_r <= 1'b0;
    end else begin
      e1_valid_r <= c2_valid_r;
      e2_valid_r <= e1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c2_valid_r) begin
      sq_new_re_r <= SQ_W'(c2_new_r.re * c2_new_r.re);
      sq_new_im_r <= SQ_W'(c2_new_r.im * c2_new_r.im);
      sq_old_re_r <= SQ_W'(c2_old_r.re * c2_old_r.re);
      sq_old_im_r <= SQ_W'(c2_old_r.im * c2_old_r.im);
    end
  end

  always_ff @(posedge i_clk) begin
    if (e1_valid_r) begin
      energy_term_r <= (SQ_W + 2)'(sq_new_re_r) + (SQ_W + 2)'(sq_new_im_r) + (SQ_W + 2)'(sq_old_re_r)
          + (SQ_W + 2)'(sq_old_im_r);
    end
  end

  // Accumulators
  logic signed [ACC_W-1:0] band_re_r[SUBBANDS];
  logic signed [ACC_W-1:0] band_im_r[SUBBANDS];
  logic [ACC_W-1:0] energy_r;
  logic acc_end_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int b = 0; b < int'(SUBBANDS); b++) begin
        band_re_r[b] <= '0;
        band_im_r[b] <= '0;
      end
      energy_r <= '0;
    end else begin
      if (p2_valid_r) begin
        band_re_r[p2_band_r] <= band_re_r[p2_band_r] + ACC_W'(term_re_r);
        band_im_r[p2_band_r] <= band_im_r[p2_band_r] + ACC_W'(term_im_r);
      end
      if (e2_valid_r) begin
        energy_r <= energy_r + ACC_W'(energy_term_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      acc_end_r <= 1'b0;
    end else begin
      acc_end_r <= p2_end_r;
    end
  end

  // Lock shift: the halved energy is brought under 2**32
  logic [ACC_W-1:0] energy_half;
  logic [ LS_W-1:0] lock_shift;

  assign energy_half = energy_r >> 1;

  always_comb begin
    lock_shift = '0;
    for (int b = LOCK_W; b < int'(ACC_W); b++) begin
      if (energy_half[b]) begin
        lock_shift = LS_W'(b - int'(LOCK_W) + 1);
      end
    end
  end

  // Finish on the sub-band sums, or at once when there is no history
  logic [LS_W-1:0] lock_shift_r;
  logic [LOCK_W-1:0] energy_out_r;
  logic report;
  logic finish_valid;
  logic signed [ANGLE_W-1:0] finish_cpe;
  logic signed [ANGLE_W-1:0] finish_slope;
  logic [SUM_W-1:0] finish_mag;

  assign report = acc_end_r && linked_r && !cleared_r && !i_clear;

  always_ff @(posedge i_clk) begin
    if (report) begin
      lock_shift_r <= lock_shift;
      energy_out_r <= LOCK_W'(energy_half >> lock_shift);
    end
  end

  erd_plt_band #(
      .ACC_W   (ACC_W),
      .SUBBANDS(SUBBANDS)
  ) u_band (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_start       (report),
      .i_band_last   (i_band_last),
      .i_sum_re      (band_re_r),
      .i_sum_im      (band_im_r),
      .o_cordic_valid(o_cordic_valid),
      .o_cordic_re   (o_cordic_re),
      .o_cordic_im   (o_cordic_im),
      .i_cordic_valid(i_cordic_valid),
      .i_cordic_angle(i_cordic_angle),
      .i_cordic_mag  (i_cordic_mag),
      .o_rot_valid   (finish_rot_valid),
      .o_rot_re      (finish_rot_re),
      .o_rot_im      (finish_rot_im),
      .o_rot_angle   (finish_rot_angle),
      .i_rot_valid   (rot_answer && finish_busy),
      .i_rot_re      (rot_re),
      .i_rot_im      (rot_im),
      .o_busy        (finish_busy),
      .o_valid       (finish_valid),
      .o_cpe         (finish_cpe),
      .o_slope       (finish_slope),
      .o_mag         (finish_mag)
  );

  // Magnitude: remove the CORDIC gain after the lock shift
  logic m1_valid_r;
  logic m2_valid_r;
  logic [LOCK_W:0] mag_scaled;
  logic [CORR_HI_W+INV_W-1:0] corr_hi_r;
  logic [2*INV_W-1:0] corr_lo_r;
  logic signed [ANGLE_W-1:0] angle_r;
  logic signed [ANGLE_W-1:0] slope_r;
  logic [LOCK_W+INV_W:0] corr_sum;

  assign mag_scaled = (LOCK_W + 1)'(finish_mag >> lock_shift_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      m1_valid_r <= 1'b0;
      m2_valid_r <= 1'b0;
    end else begin
      m1_valid_r <= finish_valid;
      m2_valid_r <= m1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (finish_valid) begin
      corr_hi_r <= mag_scaled[LOCK_W:INV_W] * INV_GAIN;
      corr_lo_r <= mag_scaled[INV_W-1:0] * INV_GAIN;
      angle_r   <= finish_cpe;
      slope_r   <= finish_slope;
    end
  end

  assign corr_sum = ((LOCK_W + INV_W + 1)'(corr_hi_r) << INV_W) + (LOCK_W + INV_W + 1)'(corr_lo_r);

  // A clear during the finish drops the result with the history
  logic keep;

  assign keep = m1_valid_r && !cleared_r && !i_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_cpe_valid   <= 1'b0;
      o_lock_valid  <= 1'b0;
      o_slope_valid <= 1'b0;
    end else begin
      o_cpe_valid   <= keep && tag_r.kind == KIND_DATA;
      o_lock_valid  <= keep && tag_r.kind == KIND_DATA;
      o_slope_valid <= keep && tag_r.kind == KIND_PHASE_B;
    end
  end

  always_ff @(posedge i_clk) begin
    if (m1_valid_r) begin
      o_cpe <= angle_r;
      o_slope <= slope_r;
      o_lock_energy <= energy_out_r;
      o_lock_corr <= (corr_sum[LOCK_W+INV_W:INV_W] > (LOCK_W + 1)'({LOCK_W{1'b1}})) ? {LOCK_W{1'b1}}
          : corr_sum[LOCK_W+INV_W-1:INV_W];
    end
  end

  assign o_done = m2_valid_r || (acc_end_r && !report);
  assign o_busy = busy_r;

  // History update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r <= 1'b0;
    end else if (i_clear || i_flush) begin
      prev_valid_r <= 1'b0;
    end else if (o_done) begin
      prev_valid_r <= !cleared_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_done) begin
      prev_index_r <= tag_r.index;
      prev_mode_r <= tag_r.mode;
      prev_map_bank_r <= tag_r.map_bank;
      prev_exp_r <= tag_r.exponent;
    end
  end

  // Parts of the tag and the low product bits are not needed here
  logic unused_bits;
  assign unused_bits = ^{tag_r, corr_sum[INV_W-1:0]};

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("erd_plt_cpe: symbol started while the previous one is still open");

  a_band_in_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_band <= i_band_last)
  else $error("erd_plt_cpe: pilot in sub-band %0d past the last one", i_band);

  a_pilot_in_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> busy_r)
  else $error("erd_plt_cpe: pilot outside a symbol");

  a_cordic_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_cordic_valid |-> ##[1:40] i_cordic_valid)
  else $error("erd_plt_cpe: no CORDIC answer");

  a_rotator_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rot_live_r[ROT_LAT-1] |-> rot_valid)
  else $error("erd_plt_cpe: rotator answer missing at the expected latency");

  a_rotator_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(c2_valid_r && finish_rot_valid))
  else $error("erd_plt_cpe: rotator asked by a pilot and by the finish together");

  a_finish_after_pilots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish_busy |-> !p1_valid_r && !p2_valid_r
      && !c2_valid_r)
  else $error("erd_plt_cpe: pilot in flight during the sub-band finish");

  // Lock correlation bound. By Cauchy-Schwarz the exact metric is at most E/2, and E comes
  // from the same aligned pilots, so alignment, products and sums add nothing. The rest adds
  // at most, in output LSB:
  //   gains left by INV_GAIN in both CORDICs, (K16 * 39797 / 2**16)**2 < 1 + 2**-18 times E/2
  //   halving and lock-shift floors, 1
  //   rotator, 3.94 per turned pilot weighted by |Y|, with sum |Y| <= sqrt(n E). Stages 1 to
  //   15 floor by under sqrt(2)/4 each, 15.06 with the growth after them, times INV_GAIN, and
  //   the output rounding adds sqrt(2)/2.
  //   magnitude CORDIC, stages 1 to 15 floor by under sqrt(2) each, 21.3 with growth, 12.93
  //   per sub-band after INV_GAIN
  // The last two scale down by the lock shift. The limit is a real so that it cannot wrap
  // near 2**32.
  localparam real GAIN_ERR = 1.0 / 262144.0;
  localparam real ROT_ERR = 3.94;
  localparam real MAG_ERR = 12.93;

  int unsigned bound_pilots;
  int unsigned bound_bands;
  real bound_energy;
  real bound_scale;
  real corr_limit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      bound_pilots <= 0;
    end else if (c2_valid_r) begin
      bound_pilots <= bound_pilots + 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (report) begin
      bound_bands <= int'(i_band_last) + 1;
    end
  end

  always_comb begin
    bound_energy = real'(o_lock_energy) + 1.0;
    bound_scale = real'(64'd1 << lock_shift_r);
    corr_limit = bound_energy * (1.0 + GAIN_ERR) +
        ROT_ERR * $sqrt(2.0 * real'(bound_pilots) * bound_energy / bound_scale) +
        MAG_ERR * real'(bound_bands) / bound_scale;
  end

  a_corr_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lock_valid |-> real'(o_lock_corr) <= corr_limit)
  else
    $error(
        "erd_plt_cpe: correlation %0d above the energy bound %0.1f (energy %0d, shift %0d)",
        o_lock_corr,
        corr_limit,
        o_lock_energy,
        lock_shift_r
    );
`endif

endmodule
