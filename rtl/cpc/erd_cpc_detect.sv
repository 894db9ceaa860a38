// Round control and decision of the blind mode and guard detection. A round
// ends when every hypothesis has finished its L_DET periods, and the next
// one starts at once. The decision then walks the hypotheses from the
// shortest guard of each size and keeps the one with the largest peak metric
// over Phi among those whose score counts (erd_cpc_track), comparing by
// cross-multiplication. A longer guard of the same size also takes over while
// its |gamma| over Phi reaches 3/4 of the kept one's. The first decision
// after enabling is the detection, later ones feed the tracking monitor.
module erd_cpc_detect
  import erd_pkg::*;
#(
    parameter int unsigned HYPS = 12,
    parameter int unsigned SCORE_W = 16,
    localparam int unsigned HYP_W = $clog2(HYPS)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Low stops and clears the detection
    input  logic                           i_enable,
    // Scores, hypothesis h = 4 * mode + guard
    input  logic   [HYPS-1:0]              i_done,
    input  logic   [HYPS-1:0]              i_ok,
    input  logic   [HYPS-1:0][  SCORE_W:0] i_score_metric,
    input  logic   [HYPS-1:0][  SCORE_W:0] i_score_mag,
    input  logic   [HYPS-1:0][SCORE_W-1:0] i_score_phi,
    output logic                           o_round_start,
    // Results
    output logic                           o_detect_valid,
    output mode_e                          o_detect_mode,
    output guard_e                         o_detect_guard,
    output logic                           o_mon_valid,
    output mode_e                          o_mon_mode,
    output guard_e                         o_mon_guard
);

  localparam int unsigned PROD_W = 2 * SCORE_W + 2;
  localparam int unsigned SCALED_W = PROD_W + 3;

  typedef enum logic [1:0] {
    DECIDE_IDLE,
    DECIDE_PRODUCT,
    DECIDE_COMPARE,
    DECIDE_REPORT
  } decide_state_e;

  decide_state_e state_r;
  logic [HYP_W-1:0] index_r;
  logic [HYP_W-1:0] best_r;
  logic have_best_r;
  logic detected_r;
  logic candidate_ok_r;
  logic signed [PROD_W-1:0] candidate_prod_r;
  logic signed [PROD_W-1:0] best_prod_r;
  logic signed [PROD_W-1:0] candidate_mag_prod_r;
  logic signed [PROD_W-1:0] best_mag_prod_r;
  logic same_size_r;
  logic round_start;
  logic longer;
  logic better;

  assign round_start = i_enable && (&i_done);

  // A window shorter than the true guard and inside it correlates as well as
  // the guard itself, while a longer one takes in uncorrelated samples and
  // halves |gamma| over Phi. So of two guards of one size that score alike
  // we keep the longer, which the shortest-first walk meets later.
  assign longer = same_size_r && (SCALED_W'(candidate_mag_prod_r) <<< 2)
      >= (SCALED_W'(best_mag_prod_r) <<< 1) + SCALED_W'(best_mag_prod_r);
  assign better = candidate_ok_r && (!have_best_r || candidate_prod_r > best_prod_r || longer);

  // Cross products of the signed metric scores and the Phi scores
  logic signed [  SCORE_W:0] candidate_metric;
  logic signed [  SCORE_W:0] best_metric;
  logic signed [  SCORE_W:0] candidate_mag;
  logic signed [  SCORE_W:0] best_mag;
  logic signed [SCORE_W+1:0] candidate_phi;
  logic signed [SCORE_W+1:0] best_phi;
  logic [1:0] candidate_size;
  logic [3:0] best_code;

  assign candidate_metric = i_score_metric[index_r];
  assign best_metric = i_score_metric[best_r];
  assign candidate_mag = i_score_mag[index_r];
  assign best_mag = i_score_mag[best_r];
  assign candidate_phi = {2'b00, i_score_phi[index_r]};
  assign best_phi = {2'b00, i_score_phi[best_r]};
  assign candidate_size = 2'(32'(index_r) >> 2);
  assign best_code = 4'(best_r);

  always_ff @(posedge i_clk) begin
    if (state_r == DECIDE_PRODUCT) begin
      candidate_ok_r       <= i_ok[index_r];
      candidate_prod_r     <= PROD_W'(candidate_metric) * PROD_W'(best_phi);
      best_prod_r          <= PROD_W'(best_metric) * PROD_W'(candidate_phi);
      candidate_mag_prod_r <= PROD_W'(candidate_mag) * PROD_W'(best_phi);
      best_mag_prod_r      <= PROD_W'(best_mag) * PROD_W'(candidate_phi);
      same_size_r          <= have_best_r && candidate_size == best_code[3:2];
    end
  end

  // Decision walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      state_r     <= DECIDE_IDLE;
      index_r     <= '0;
      best_r      <= '0;
      have_best_r <= 1'b0;
      detected_r  <= 1'b0;
    end else begin
      case (state_r)
        DECIDE_IDLE: begin
          if (round_start) begin
            state_r     <= DECIDE_PRODUCT;
            index_r     <= '0;
            best_r      <= '0;
            have_best_r <= 1'b0;
          end
        end
        DECIDE_PRODUCT: begin
          state_r <= DECIDE_COMPARE;
        end
        DECIDE_COMPARE: begin
          if (better) begin
            best_r      <= index_r;
            have_best_r <= 1'b1;
          end
          if (index_r == HYP_W'(HYPS - 1)) begin
            state_r <= DECIDE_REPORT;
          end else begin
            index_r <= index_r + 1'b1;
            state_r <= DECIDE_PRODUCT;
          end
        end
        DECIDE_REPORT: begin
          state_r <= DECIDE_IDLE;
          if (have_best_r) begin
            detected_r <= 1'b1;
          end
        end
        default: state_r <= DECIDE_IDLE;
      endcase
    end
  end

  // Results
  logic report;

  assign report = state_r == DECIDE_REPORT && have_best_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      o_detect_valid <= 1'b0;
      o_mon_valid    <= 1'b0;
      o_detect_mode  <= MODE_2K;
      o_detect_guard <= GUARD_1_32;
      o_mon_mode     <= MODE_2K;
      o_mon_guard    <= GUARD_1_32;
    end else begin
      o_detect_valid <= report && !detected_r;
      o_mon_valid    <= report && detected_r;
      if (report && !detected_r) begin
        o_detect_mode  <= mode_e'(best_code[3:2]);
        o_detect_guard <= guard_e'(best_code[1:0]);
      end
      if (report && detected_r) begin
        o_mon_mode  <= mode_e'(best_code[3:2]);
        o_mon_guard <= guard_e'(best_code[1:0]);
      end
    end
  end

  assign o_round_start = round_start;

`ifndef SYNTHESIS
  a_decided_before_round_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_enable) round_start |-> state_r == DECIDE_IDLE)
  else $error("erd_cpc_detect: round ended while the previous decision was running");

  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_enable) !(o_detect_valid && o_mon_valid))
  else $error("erd_cpc_detect: detection and monitor result together");

  a_best_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_enable) state_r != DECIDE_IDLE && have_best_r |-> i_ok[best_r])
  else $error("erd_cpc_detect: winner without a stable positive score");
`endif

endmodule
