// Sampling-clock offset estimator of the SCO paper (section IV, equations
// (13) and (14)). The pair delays alpha(i, j) of a batch are summed per
// reference i, and at j = M the slope over j divided by 4 (N + Ng) gives
// beta(i). After the last symbol of the batch the histogram mode of the
// beta values is found by comparing every pair, and their mean leaves.
module erd_trk_sco
  import erd_pkg::*;
  import erd_trk_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic                       i_pair_valid,
    input  pair_result_t               i_pair,
    output logic                       o_pair_ready,
    input  logic                       i_done_valid,
    input  trk_job_t                   i_done_job,
    output logic                       o_done_ready,
    input  logic                       i_drop,
    output logic                       o_sco_valid,
    output logic signed  [RATIO_W-1:0] o_sco_est,
    output logic                       o_sco_reject,
    output logic                       o_busy
);

  localparam int unsigned LIMBS = 5;
  localparam int unsigned OP_W = 16 * LIMBS;
  localparam int unsigned RES_W = 2 * OP_W;
  localparam int unsigned NORM_W = 64;
  localparam int unsigned NORM_SHIFT_W = 7;
  localparam int unsigned OPEN = 8;
  localparam int unsigned SA_W = ALPHA_W + 6;
  localparam int unsigned SJA_W = ALPHA_W + 12;
  localparam int unsigned BETA_AW = 6;
  localparam int unsigned SUM_W = 40;
  // 2 ppm and 400 ppm in Q2.30
  localparam logic signed [32:0] BIN_HALF = 33'sd2147;
  localparam logic signed [RATIO_W-1:0] EST_LIMIT = 32'sd429497;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_Q1,
    ST_Q2,
    ST_Q3,
    ST_QNORM,
    ST_QRECIP,
    ST_ACC,
    ST_NUM,
    ST_BETA,
    ST_BSHIFT,
    ST_BWRITE,
    ST_HOUTER,
    ST_HWAIT,
    ST_HINNER,
    ST_HDRAIN,
    ST_HNEXT,
    ST_MNORM,
    ST_MRECIP,
    ST_MMUL,
    ST_MSHIFT,
    ST_OUT
  } state_e;

  state_e state_r;
  logic launched_r;

  // Batch
  logic [6:0] f_r;
  logic [5:0] m_r;
  logic [BIN_W:0] period_r;
  logic [6:0] finished_r;
  logic bad_r;
  logic [LAG_W-1:0] next_lag_r[OPEN];
  logic signed [SA_W-1:0] sum_a_r[OPEN];
  logic signed [SJA_W-1:0] sum_ja_r[OPEN];

  // Pair being added
  logic [REF_W-1:0] ref_r;
  logic [LAG_W-1:0] lag_r;
  logic signed [ALPHA_W-1:0] alpha_r;
  logic [2:0] open_index;

  assign open_index = ref_r[2:0];

  // Wide multiplier and reciprocal
  logic mac_start;
  logic signed [OP_W-1:0] mac_a;
  logic signed [OP_W-1:0] mac_b;
  logic signed [OP_W-1:0] mac_c;
  logic signed [OP_W-1:0] mac_d;
  logic mac_sub;
  logic mac_busy;
  logic mac_done;
  logic signed [RES_W-1:0] mac_result;
  logic signed [RES_W-1:0] mac_r;

  erd_trk_mac #(
      .LIMBS(LIMBS)
  ) u_mac (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (mac_start),
      .i_a     (mac_a),
      .i_b     (mac_b),
      .i_c     (mac_c),
      .i_d     (mac_d),
      .i_sub   (mac_sub),
      .o_busy  (mac_busy),
      .o_done  (mac_done),
      .o_result(mac_result)
  );

  logic recip_start;
  logic recip_busy;
  logic recip_done;
  logic [31:0] recip;
  logic [NORM_W-1:0] norm_r;
  logic [NORM_SHIFT_W-1:0] norm_count_r;

  erd_recip u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(recip_start),
      .i_d    (norm_r[NORM_W-1-:32]),
      .o_busy (recip_busy),
      .o_done (recip_done),
      .o_r    (recip)
  );

  // Batch constant 768 / (M (M^2 - 1) (N + Ng)), as K 2**(count - 94)
  logic [41:0] scale_r;
  logic [NORM_SHIFT_W-1:0] scale_count_r;

  // Histogram
  logic [BETA_AW-1:0] outer_r;
  logic [BETA_AW-1:0] inner_r;
  logic signed [31:0] centre_r;
  logic [6:0] count_r;
  logic signed [SUM_W-1:0] sum_r;
  logic [6:0] best_count_r;
  logic signed [SUM_W-1:0] best_sum_r;
  logic read_valid_r;
  logic member_valid_r;
  logic member_r;
  logic signed [31:0] member_value_r;

  // Beta store
  logic beta_we;
  logic signed [31:0] beta_wdata;
  logic beta_re;
  logic [BETA_AW-1:0] beta_raddr;
  logic [31:0] beta_rdata;

  erd_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(1 << BETA_AW)
  ) u_beta (
      .i_clk  (i_clk),
      .i_we   (beta_we),
      .i_waddr(ref_r),
      .i_wdata(beta_wdata),
      .i_re   (beta_re),
      .i_raddr(beta_raddr),
      .o_rdata(beta_rdata)
  );

  // Multiplier operands per step
  always_comb begin
    mac_a   = '0;
    mac_b   = '0;
    mac_c   = '0;
    mac_d   = '0;
    mac_sub = 1'b0;
    case (state_r)
      ST_Q1: begin
        mac_a   = OP_W'(m_r);
        mac_b   = OP_W'(m_r);
        mac_c   = OP_W'(1);
        mac_d   = OP_W'(1);
        mac_sub = 1'b1;
      end
      ST_Q2: begin
        mac_a = mac_r[OP_W-1:0];
        mac_b = OP_W'(m_r);
      end
      ST_Q3: begin
        mac_a = mac_r[OP_W-1:0];
        mac_b = OP_W'(period_r);
      end
      ST_ACC: begin
        mac_a = OP_W'(lag_r);
        mac_b = OP_W'(alpha_r);
        mac_c = OP_W'(sum_ja_r[open_index]);
        mac_d = OP_W'(1);
      end
      ST_NUM: begin
        mac_a   = OP_W'(sum_ja_r[open_index]);
        mac_b   = OP_W'(2);
        mac_c   = OP_W'(sum_a_r[open_index]);
        mac_d   = OP_W'(m_r) + OP_W'(1);
        mac_sub = 1'b1;
      end
      ST_BETA: begin
        mac_a = mac_r[OP_W-1:0];
        mac_b = OP_W'(scale_r);
      end
      default: begin
        mac_a = OP_W'(best_sum_r);
        mac_b = OP_W'(recip);
      end
    endcase
  end

  assign mac_start = !launched_r && (state_r == ST_Q1 || state_r == ST_Q2 || state_r == ST_Q3 || state_r == ST_ACC
      || state_r == ST_NUM || state_r == ST_BETA || state_r == ST_MMUL);
  assign recip_start = !launched_r && (state_r == ST_QRECIP || state_r == ST_MRECIP);

  // Rounding shift
  logic signed [RES_W-1:0] shift_val_r;
  logic [NORM_SHIFT_W-1:0] shift_left_r;
  logic signed [NORM_W-1:0] rounded;
  logic big;
  logic signed [31:0] rounded_sat;

  assign rounded = $signed(shift_val_r[NORM_W-1:0] + 1'b1) >>> 1;
  assign big = shift_val_r[RES_W-1:NORM_W-1] != '0 && shift_val_r[RES_W-1:NORM_W-1] != '1;

  always_comb begin
    if (big || (rounded[NORM_W-1:31] != '0 && rounded[NORM_W-1:31] != '1)) begin
      rounded_sat = shift_val_r[RES_W-1] ? 32'sh8000_0000 : 32'sh7FFF_FFFF;
    end else begin
      rounded_sat = rounded[31:0];
    end
  end

  // Sequence
  logic take_pair;
  logic take_done;
  logic hist_ready;

  assign o_pair_ready = state_r == ST_IDLE;
  assign o_done_ready = state_r == ST_IDLE;
  assign take_pair = state_r == ST_IDLE && i_pair_valid;
  assign take_done = state_r == ST_IDLE && i_done_valid && !i_pair_valid;
  assign hist_ready = !bad_r && !i_drop && finished_r == f_r && f_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r <= ST_IDLE;
      launched_r <= 1'b0;
      o_sco_valid <= 1'b0;
    end else begin
      o_sco_valid <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          launched_r <= 1'b0;
          if (take_pair && i_pair.sco) begin
            state_r <= ST_ACC;
          end else if (take_done && i_done_job.batch_first) begin
            state_r <= ST_Q1;
          end else if (take_done && i_done_job.batch_last && hist_ready) begin
            state_r <= ST_HOUTER;
          end
        end
        ST_Q1, ST_Q2, ST_Q3, ST_NUM, ST_BETA, ST_MMUL: begin
          launched_r <= 1'b1;
          if (mac_done) begin
            launched_r <= 1'b0;
            case (state_r)
              ST_Q1:   state_r <= ST_Q2;
              ST_Q2:   state_r <= ST_Q3;
              ST_Q3:   state_r <= ST_QNORM;
              ST_NUM:  state_r <= ST_BETA;
              ST_BETA: state_r <= ST_BSHIFT;
              default: state_r <= ST_MSHIFT;
            endcase
          end
        end
        ST_ACC: begin
          launched_r <= 1'b1;
          if (mac_done) begin
            launched_r <= 1'b0;
            state_r <= lag_r == m_r ? ST_NUM : ST_IDLE;
          end
        end
        ST_QNORM, ST_MNORM: begin
          if (norm_r[NORM_W-1]) begin
            state_r <= state_r == ST_QNORM ? ST_QRECIP : ST_MRECIP;
          end
        end
        ST_QRECIP, ST_MRECIP: begin
          launched_r <= 1'b1;
          if (recip_done) begin
            launched_r <= 1'b0;
            state_r <= state_r == ST_QRECIP ? ST_IDLE : ST_MMUL;
          end
        end
        ST_BSHIFT: begin
          if (shift_left_r == NORM_SHIFT_W'(1)) begin
            state_r <= ST_BWRITE;
          end
        end
        ST_BWRITE: begin
          state_r <= ST_IDLE;
        end
        ST_HOUTER: begin
          state_r <= ST_HWAIT;
        end
        ST_HWAIT: begin
          state_r <= ST_HINNER;
        end
        ST_HINNER: begin
          if (7'(inner_r) == f_r - 1'b1) begin
            state_r <= ST_HDRAIN;
          end
        end
        ST_HDRAIN: begin
          if (!read_valid_r && !member_valid_r) begin
            state_r <= ST_HNEXT;
          end
        end
        ST_HNEXT: begin
          state_r <= 7'(outer_r) == f_r - 1'b1 ? ST_MNORM : ST_HOUTER;
        end
        ST_MSHIFT: begin
          if (shift_left_r == NORM_SHIFT_W'(1)) begin
            state_r <= ST_OUT;
          end
        end
        default: begin
          o_sco_valid <= 1'b1;
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  // A batch that ends without an estimate, or is cut short by the next one
  logic batch_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      batch_open_r <= 1'b0;
      o_sco_reject <= 1'b0;
    end else begin
      o_sco_reject <= take_done && (i_done_job.batch_first ? batch_open_r : i_done_job.batch_last && !hist_ready);
      if (take_done && i_done_job.batch_first) begin
        batch_open_r <= 1'b1;
      end else if (take_done && i_done_job.batch_last) begin
        batch_open_r <= 1'b0;
      end
    end
  end

  // Batch start, pair sums and the beta of each reference
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      bad_r <= 1'b1;
      finished_r <= '0;
      f_r <= '0;
    end else if (take_done && i_done_job.batch_first) begin
      bad_r <= i_drop;
      finished_r <= '0;
      f_r <= i_done_job.batch_f;
    end else if (i_drop || (take_pair && i_pair.sco && i_pair.lag != LAG_W'(1)
        && i_pair.lag != next_lag_r[i_pair.ref_index[2:0]])) begin
      bad_r <= 1'b1;
    end else if (state_r == ST_BWRITE) begin
      finished_r <= finished_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_done && i_done_job.batch_first) begin
      m_r <= i_done_job.batch_m;
      period_r <= (BIN_W + 1)'(fft_n(
          i_done_job.tag.mode
      ) + guard_len(
          i_done_job.tag.mode, i_done_job.tag.guard
      ));
    end
    if (take_pair) begin
      ref_r   <= i_pair.ref_index;
      lag_r   <= i_pair.lag;
      alpha_r <= i_pair.alpha;
    end
    if (mac_done) begin
      mac_r <= mac_result;
    end
    if (state_r == ST_ACC && mac_done) begin
      next_lag_r[open_index] <= lag_r + 1'b1;
      if (lag_r == LAG_W'(1)) begin
        sum_a_r[open_index]  <= SA_W'(alpha_r);
        sum_ja_r[open_index] <= SJA_W'(alpha_r);
      end else begin
        sum_a_r[open_index]  <= sum_a_r[open_index] + SA_W'(alpha_r);
        sum_ja_r[open_index] <= mac_result[SJA_W-1:0];
      end
    end
  end

  // Normalization, reciprocal and rounding shift
  always_ff @(posedge i_clk) begin
    if (state_r == ST_Q3 && mac_done) begin
      norm_r <= mac_result[NORM_W-1:0];
      norm_count_r <= '0;
    end else if (state_r == ST_HNEXT && 7'(outer_r) == f_r - 1'b1) begin
      norm_r <= NORM_W'(count_r > best_count_r ? count_r : best_count_r);
      norm_count_r <= '0;
    end else if ((state_r == ST_QNORM || state_r == ST_MNORM) && !norm_r[NORM_W-1]) begin
      norm_r <= norm_r << 1;
      norm_count_r <= norm_count_r + 1'b1;
    end
    if (state_r == ST_QRECIP && recip_done) begin
      scale_r <= (42'(recip) << 9) + (42'(recip) << 8);
      scale_count_r <= norm_count_r;
    end
    if ((state_r == ST_BETA || state_r == ST_MMUL) && mac_done) begin
      shift_val_r  <= mac_result;
      shift_left_r <= NORM_SHIFT_W'(94) - (state_r == ST_BETA ? scale_count_r : norm_count_r);
    end else if (state_r == ST_BSHIFT || state_r == ST_MSHIFT) begin
      if (shift_left_r > NORM_SHIFT_W'(16)) begin
        shift_val_r  <= shift_val_r >>> 16;
        shift_left_r <= shift_left_r - NORM_SHIFT_W'(16);
      end else if (shift_left_r > NORM_SHIFT_W'(1)) begin
        shift_val_r  <= shift_val_r >>> 1;
        shift_left_r <= shift_left_r - 1'b1;
      end
    end
  end

  assign beta_we = state_r == ST_BWRITE && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_BSHIFT && shift_left_r == NORM_SHIFT_W'(1)) begin
      beta_wdata <= rounded_sat;
    end
  end

  // Histogram: every beta against every other, members within 2 ppm
  assign beta_re = (state_r == ST_HOUTER || state_r == ST_HINNER) && i_rst_n;
  assign beta_raddr = state_r == ST_HOUTER ? outer_r : inner_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      read_valid_r   <= 1'b0;
      member_valid_r <= 1'b0;
    end else begin
      read_valid_r   <= state_r == ST_HINNER;
      member_valid_r <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_done) begin
      outer_r <= '0;
      best_count_r <= '0;
      best_sum_r <= '0;
    end
    if (state_r == ST_HOUTER) begin
      inner_r <= '0;
      count_r <= '0;
      sum_r   <= '0;
    end
    if (state_r == ST_HWAIT) begin
      centre_r <= beta_rdata;
    end
    if (state_r == ST_HINNER) begin
      inner_r <= inner_r + 1'b1;
    end
    if (read_valid_r) begin
      logic signed [32:0] diff;
      diff = 33'(signed'(beta_rdata)) - 33'(centre_r);
      member_r <= diff <= BIN_HALF && diff >= -BIN_HALF;
      member_value_r <= beta_rdata;
    end
    if (member_valid_r && member_r) begin
      count_r <= count_r + 1'b1;
      sum_r   <= sum_r + SUM_W'(member_value_r);
    end
    if (state_r == ST_HNEXT) begin
      outer_r <= outer_r + 1'b1;
      if (count_r > best_count_r) begin
        best_count_r <= count_r;
        best_sum_r   <= sum_r;
      end
    end
  end

  // Estimate, saturated at 400 ppm
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_sco_est <= '0;
    end else if (state_r == ST_MSHIFT && shift_left_r == NORM_SHIFT_W'(1)) begin
      if (rounded_sat > EST_LIMIT) begin
        o_sco_est <= EST_LIMIT;
      end else if (rounded_sat < -EST_LIMIT) begin
        o_sco_est <= -EST_LIMIT;
      end else begin
        o_sco_est <= rounded_sat;
      end
    end
  end

  assign o_busy = state_r != ST_IDLE;

  logic unused_bits;
  assign unused_bits = ^{mac_busy, recip_busy, mac_r[RES_W-1:OP_W], i_pair, i_done_job};

`ifndef SYNTHESIS
  a_est_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sco_valid |-> o_sco_est <= EST_LIMIT
      && o_sco_est >= -EST_LIMIT)
  else $error("erd_trk_sco: estimate out of bounds");

  a_members :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_OUT |-> best_count_r >= 7'd1
      && best_count_r <= f_r)
  else $error("erd_trk_sco: histogram mode has %0d members", best_count_r);

  a_ref_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_pair && i_pair.sco |-> 7'(i_pair.ref_index) < f_r
      && i_pair.lag >= LAG_W'(1) && i_pair.lag <= m_r)
  else $error("erd_trk_sco: pair (%0d, %0d) outside the batch", i_pair.ref_index, i_pair.lag);

  a_sums_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_ACC && mac_done |->
      mac_result[RES_W-1:SJA_W-1] == '0 || mac_result[RES_W-1:SJA_W-1] == '1)
  else $error("erd_trk_sco: weighted delay sum overflow");
`endif

endmodule
