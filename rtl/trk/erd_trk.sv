// Carrier-frequency tracking loop. The common phase error of each data
// symbol is turned into a frequency-word error e(n) by a constant multiply
// for the symbol's mode and guard, and the loop filter (KP + KI z^-1) /
// (1 - z^-1) adds KP e(n) + KI e(n-1) to the accumulated word u. Only u is
// state besides e(n-1), so a change of gains never steps the output.
module erd_trk
  import erd_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  cfg_bank_t   [        1:0] i_bank,
    input  logic                      i_clear,
    input  logic                      i_loop_reset,
    input  logic                      i_track_en,
    input  logic                      i_lock,
    // Scattered pilots of each data symbol
    input  logic                      i_sp_valid,
    input  car_beat_t                 i_sp,
    input  sym_tag_t                  i_sp_tag,
    // Common phase error of each data symbol
    input  logic                      i_cpe_valid,
    input  logic signed [ANGLE_W-1:0] i_cpe,
    input  sym_tag_t                  i_cpe_tag,
    // Channel delay of each data symbol
    input  logic                      i_delay_valid,
    input  logic signed [DELAY_W-1:0] i_delay,
    input  sym_tag_t                  i_delay_tag,
    // Loop outputs
    output logic signed [PHASE_W-1:0] o_freq_trk,
    output logic signed [RATIO_W-1:0] o_ratio_adj,
    // Window drift
    output logic                      o_slip_req_valid,
    output logic signed [ SLIP_W-1:0] o_slip_req_count,
    output logic                      o_drift,
    // Per-symbol fit and per-batch SCO estimate
    output logic                      o_fit_valid,
    output logic signed [ANGLE_W-1:0] o_fit_a,
    output logic signed [       31:0] o_fit_b,
    output logic                      o_sco_valid,
    output logic signed [RATIO_W-1:0] o_sco_est,
    output trk_status_t               o_status
);

  // e = cpe * 2**16 / (N + Ng) = cpe * m(guard) / 2**(11 + mode)
  localparam int unsigned SCALE_W = 16;
  localparam int unsigned SCALE_FRAC = 11;
  localparam int unsigned PROD_W = ANGLE_W + SCALE_W + 1;
  localparam int unsigned ERR_W = 24;
  localparam int unsigned ERR_LO_W = 16;
  localparam int unsigned ERR_HI_W = ERR_W - ERR_LO_W;
  localparam int unsigned PART_W = GAIN_W + ERR_LO_W;
  localparam int unsigned STEP_W = GAIN_W + ERR_W;
  localparam int unsigned U_W = PHASE_W + GAIN_W;

  // round(2**(10 - g) / (2**(5 - g) + 1) * 2**11) for guard g
  function automatic logic [SCALE_W-1:0] guard_scale(guard_e guard);
    case (guard)
      GUARD_1_32: return 16'd63550;
      GUARD_1_16: return 16'd61681;
      GUARD_1_8: return 16'd58254;
      default: return 16'd52429;
    endcase
  endfunction

  // Gains and scale of the symbol
  logic t1_valid_r;
  logic signed [ANGLE_W-1:0] cpe_r;
  logic [SCALE_W-1:0] scale_r;
  logic [4:0] scale_shift_r;
  logic [GAIN_W-1:0] kp_r;
  logic [GAIN_W-1:0] ki_r;
  cfg_bank_t cpe_bank;
  logic accept;

  assign cpe_bank = i_bank[i_cpe_tag.bank];
  assign accept   = i_cpe_valid && i_track_en && !i_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_valid_r <= 1'b0;
    end else begin
      t1_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      cpe_r <= i_cpe;
      scale_r <= guard_scale(i_cpe_tag.guard);
      scale_shift_r <= 5'(SCALE_FRAC + int'(i_cpe_tag.mode));
      kp_r <= cpe_bank.kp[i_cpe_tag.mode][LOOP_CFO][0];
      ki_r <= cpe_bank.ki[i_cpe_tag.mode][LOOP_CFO][0];
    end
  end

  // Angle times scale
  logic t2_valid_r;
  logic signed [PROD_W-1:0] prod_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t2_valid_r <= 1'b0;
    end else begin
      t2_valid_r <= t1_valid_r && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t1_valid_r) begin
      prod_r <= PROD_W'(cpe_r) * $signed({1'b0, scale_r});
    end
  end

  // Error word, rounded
  logic t3_valid_r;
  logic signed [ERR_W-1:0] err_r;
  logic signed [ERR_W-1:0] err_prev_r;
  logic signed [PROD_W-1:0] prod_round;

  assign prod_round = prod_r + (PROD_W'(1) <<< (scale_shift_r - 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t3_valid_r <= 1'b0;
    end else begin
      t3_valid_r <= t2_valid_r && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t2_valid_r) begin
      err_r <= ERR_W'(prod_round >>> scale_shift_r);
    end
  end

  // KP e(n) and KI e(n-1) as split products
  logic t4_valid_r;
  logic signed [PART_W:0] kp_lo_r;
  logic signed [PART_W-ERR_LO_W+ERR_HI_W:0] kp_hi_r;
  logic signed [PART_W:0] ki_lo_r;
  logic signed [PART_W-ERR_LO_W+ERR_HI_W:0] ki_hi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t4_valid_r <= 1'b0;
    end else begin
      t4_valid_r <= t3_valid_r && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t3_valid_r) begin
      kp_lo_r <= $signed({1'b0, PART_W'(kp_r) * PART_W'(err_r[ERR_LO_W-1:0])});
      kp_hi_r <= $signed({1'b0, kp_r}) * $signed(err_r[ERR_W-1:ERR_LO_W]);
      ki_lo_r <= $signed({1'b0, PART_W'(ki_r) * PART_W'(err_prev_r[ERR_LO_W-1:0])});
      ki_hi_r <= $signed({1'b0, ki_r}) * $signed(err_prev_r[ERR_W-1:ERR_LO_W]);
    end
  end

  logic t5_valid_r;
  logic signed [STEP_W:0] kp_term_r;
  logic signed [STEP_W:0] ki_term_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t5_valid_r <= 1'b0;
    end else begin
      t5_valid_r <= t4_valid_r && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t4_valid_r) begin
      kp_term_r <= ((STEP_W + 1)'(kp_hi_r) <<< ERR_LO_W) + (STEP_W + 1)'(kp_lo_r);
      ki_term_r <= ((STEP_W + 1)'(ki_hi_r) <<< ERR_LO_W) + (STEP_W + 1)'(ki_lo_r);
    end
  end

  // Accumulate: u carries GAIN_W fraction bits below the frequency word
  logic t6_valid_r;
  logic signed [STEP_W+1:0] step_r;
  logic signed [U_W-1:0] u_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t6_valid_r <= 1'b0;
    end else begin
      t6_valid_r <= t5_valid_r && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t5_valid_r) begin
      step_r <= (STEP_W + 2)'(kp_term_r) + (STEP_W + 2)'(ki_term_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u_r <= '0;
      err_prev_r <= '0;
    end else if (i_clear) begin
      u_r <= '0;
      err_prev_r <= '0;
    end else begin
      if (t6_valid_r) begin
        u_r <= u_r + U_W'(step_r);
      end
      // e(n-1) moves on once both products of the symbol are taken
      if (t3_valid_r) begin
        err_prev_r <= err_r;
      end else if (!i_track_en) begin
        err_prev_r <= '0;
      end
    end
  end

  assign o_freq_trk  = u_r[U_W-1:GAIN_W];

  // The sampling-clock loop is not built yet, so the ratio stays nominal
  assign o_ratio_adj = '0;

  // Only the gains of the bank and the bank, mode and guard of the tag are used,
  // and u keeps its fraction bits
  logic unused_bits;
  assign unused_bits = ^{cpe_bank, i_cpe_tag, u_r[GAIN_W-1:0], i_loop_reset, i_lock, i_sp_valid, i_sp,
                         i_sp_tag, i_delay_valid, i_delay, i_delay_tag};

  assign o_slip_req_valid = 1'b0;
  assign o_slip_req_count = '0;
  assign o_drift = 1'b0;
  assign o_fit_valid = 1'b0;
  assign o_fit_a = '0;
  assign o_fit_b = '0;
  assign o_sco_valid = 1'b0;
  assign o_sco_est = '0;
  assign o_status = '0;

`ifndef SYNTHESIS
  a_one_symbol_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpe_valid |-> !(t1_valid_r || t2_valid_r || t3_valid_r
      || t4_valid_r || t5_valid_r || t6_valid_r))
  else $error("erd_trk: CPE arrived while the previous update is in flight");

  a_cpe_of_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpe_valid |-> i_cpe_tag.kind == KIND_DATA)
  else $error("erd_trk: CPE of a symbol that is not data");

  a_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_track_en && !t1_valid_r && !t2_valid_r && !t3_valid_r
      && !t4_valid_r && !t5_valid_r && !t6_valid_r |=> $stable(
      u_r
  ) || $past(
      i_clear
  ))
  else $error("erd_trk: loop moved while frozen");
`endif

endmodule
