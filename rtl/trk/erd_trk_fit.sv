// Least-squares fit of the pair phases of one symbol. From the sums of the
// job it forms den = n Sxx - Sx^2, normalizes it and takes its reciprocal,
// then per lane b = (n Sxp - Sx Sp) / den and a = (Sxx Sp - Sx Sxp) / den on
// the wide multiplier. Results leave one pair at a time, then the symbol.
module erd_trk_fit
  import erd_pkg::*;
  import erd_trk_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic                       i_job_valid,
    input  trk_job_t                   i_job,
    // Pair results
    output logic                       o_pair_valid,
    output pair_result_t               o_pair,
    input  logic                       i_pair_ready,
    // Symbol done
    output logic                       o_done_valid,
    output trk_job_t                   o_done_job,
    output logic                       o_done_fit,
    output logic signed  [ANGLE_W-1:0] o_done_a,
    input  logic                       i_done_ready,
    output logic                       o_busy
);

  localparam int unsigned LIMBS = 5;
  localparam int unsigned OP_W = 16 * LIMBS;
  localparam int unsigned RES_W = 2 * OP_W;
  localparam int unsigned NORM_W = 64;
  localparam int unsigned NORM_SHIFT_W = 7;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_DEN,
    ST_NORM,
    ST_RECIP,
    ST_BNUM,
    ST_BMUL,
    ST_ANUM,
    ST_AMUL,
    ST_SHIFT,
    ST_PAIR,
    ST_NEXT,
    ST_DONE
  } state_e;

  state_e state_r;
  state_e after_shift_r;
  trk_job_t job_r;
  logic lane_r;
  logic launched_r;

  // Wide multiplier
  logic mac_start;
  logic signed [OP_W-1:0] mac_a;
  logic signed [OP_W-1:0] mac_b;
  logic signed [OP_W-1:0] mac_c;
  logic signed [OP_W-1:0] mac_d;
  logic mac_sub;
  logic mac_busy;
  logic mac_done;
  logic signed [RES_W-1:0] mac_result;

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

  // Reciprocal of the normalized denominator, unsigned Q2.30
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

  lane_sums_t lane;
  logic signed [OP_W-1:0] count_op;
  logic signed [OP_W-1:0] sum_x_op;
  logic signed [OP_W-1:0] sum_xx_op;
  logic signed [OP_W-1:0] sum_p_op;
  logic signed [OP_W-1:0] sum_xp_op;
  logic [31:0] recip_r;
  logic signed [OP_W-1:0] numer_r;

  assign lane = job_r.lanes[lane_r];
  assign count_op = OP_W'(job_r.count);
  assign sum_x_op = OP_W'(job_r.sum_x);
  assign sum_xx_op = OP_W'(job_r.sum_xx);
  assign sum_p_op = OP_W'(lane.sum_p);
  assign sum_xp_op = OP_W'(lane.sum_xp);

  always_comb begin
    mac_a   = '0;
    mac_b   = '0;
    mac_c   = '0;
    mac_d   = '0;
    mac_sub = 1'b1;
    case (state_r)
      ST_DEN: begin
        mac_a = count_op;
        mac_b = sum_xx_op;
        mac_c = sum_x_op;
        mac_d = sum_x_op;
      end
      ST_BNUM: begin
        mac_a = count_op;
        mac_b = sum_xp_op;
        mac_c = sum_x_op;
        mac_d = sum_p_op;
      end
      ST_ANUM: begin
        mac_a = sum_xx_op;
        mac_b = sum_p_op;
        mac_c = sum_x_op;
        mac_d = sum_xp_op;
      end
      default: begin
        mac_a = numer_r;
        mac_b = OP_W'(recip_r);
      end
    endcase
  end

  assign mac_start = !launched_r && (state_r == ST_DEN || state_r == ST_BNUM || state_r == ST_BMUL
      || state_r == ST_ANUM || state_r == ST_AMUL);
  assign recip_start = !launched_r && state_r == ST_RECIP;

  // Rounding shift: by 16 or by 1 per clock, and the last bit rounds
  logic signed [RES_W-1:0] shift_val_r;
  logic [NORM_SHIFT_W-1:0] shift_left_r;
  logic signed [NORM_W-1:0] rounded;
  logic big;

  assign rounded = $signed(shift_val_r[NORM_W-1:0] + 1'b1) >>> 1;
  assign big = shift_val_r[RES_W-1:NORM_W-1] != '0 && shift_val_r[RES_W-1:NORM_W-1] != '1;

  // Results of the lane
  logic signed [31:0] b_r;
  logic signed [ANGLE_W-1:0] a_r;
  logic done_fit_r;
  logic signed [ANGLE_W-1:0] done_a_r;
  logic signed [31:0] b_sat;

  always_comb begin
    if (big || (rounded[NORM_W-1:31] != '0 && rounded[NORM_W-1:31] != '1)) begin
      b_sat = shift_val_r[RES_W-1] ? 32'sh8000_0000 : 32'sh7FFF_FFFF;
    end else begin
      b_sat = rounded[31:0];
    end
  end

  logic den_ok;

  assign den_ok = !mac_result[RES_W-1] && mac_result != '0 && mac_result[RES_W-1:NORM_W-1] == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r <= ST_IDLE;
      launched_r <= 1'b0;
      lane_r <= 1'b0;
      done_fit_r <= 1'b0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          launched_r <= 1'b0;
          lane_r <= 1'b0;
          done_fit_r <= 1'b0;
          if (i_job_valid) begin
            state_r <= (i_job.lanes[0].active || i_job.lanes[1].active) && i_job.count >= COUNT_PILOT_W'(2)
                ? ST_DEN : ST_DONE;
          end
        end
        ST_DEN: begin
          launched_r <= 1'b1;
          if (mac_done) begin
            launched_r <= 1'b0;
            state_r <= den_ok ? ST_NORM : ST_DONE;
          end
        end
        ST_NORM: begin
          if (norm_r[NORM_W-1]) begin
            state_r <= ST_RECIP;
          end
        end
        ST_RECIP: begin
          launched_r <= 1'b1;
          if (recip_done) begin
            launched_r <= 1'b0;
            state_r <= job_r.lanes[0].active ? ST_BNUM : ST_NEXT;
          end
        end
        ST_BNUM, ST_ANUM: begin
          launched_r <= 1'b1;
          if (mac_done) begin
            launched_r <= 1'b0;
            state_r <= state_r == ST_BNUM ? ST_BMUL : ST_AMUL;
          end
        end
        ST_BMUL, ST_AMUL: begin
          launched_r <= 1'b1;
          if (mac_done) begin
            launched_r <= 1'b0;
            after_shift_r <= state_r == ST_BMUL ? ST_ANUM : ST_PAIR;
            state_r <= ST_SHIFT;
          end
        end
        ST_SHIFT: begin
          if (shift_left_r == NORM_SHIFT_W'(1)) begin
            state_r <= after_shift_r;
          end
        end
        ST_PAIR: begin
          if (i_pair_ready || !(lane.sco || lane.fit)) begin
            state_r <= ST_NEXT;
            if (lane.fit) begin
              done_fit_r <= 1'b1;
              done_a_r   <= a_r;
            end
          end
        end
        ST_NEXT: begin
          if (!lane_r && job_r.lanes[1].active) begin
            lane_r  <= 1'b1;
            state_r <= ST_BNUM;
          end else begin
            state_r <= ST_DONE;
          end
        end
        default: begin
          if (i_done_ready) begin
            state_r <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_job_valid) begin
      job_r <= i_job;
    end
    if (state_r == ST_DEN && mac_done) begin
      norm_r <= mac_result[NORM_W-1:0];
      norm_count_r <= '0;
    end else if (state_r == ST_NORM && !norm_r[NORM_W-1]) begin
      norm_r <= norm_r << 1;
      norm_count_r <= norm_count_r + 1'b1;
    end
    if (recip_done) begin
      recip_r <= recip;
    end
    if ((state_r == ST_BNUM || state_r == ST_ANUM) && mac_done) begin
      numer_r <= mac_result[OP_W-1:0];
    end
    if ((state_r == ST_BMUL || state_r == ST_AMUL) && mac_done) begin
      shift_val_r  <= mac_result;
      // b keeps 16 more fraction bits than a, in turns per carrier times 2**32
      shift_left_r <= state_r == ST_BMUL ? NORM_SHIFT_W'(78) - norm_count_r : NORM_SHIFT_W'(94) - norm_count_r;
    end else if (state_r == ST_SHIFT) begin
      if (shift_left_r > NORM_SHIFT_W'(16)) begin
        shift_val_r  <= shift_val_r >>> 16;
        shift_left_r <= shift_left_r - NORM_SHIFT_W'(16);
      end else if (shift_left_r > NORM_SHIFT_W'(1)) begin
        shift_val_r  <= shift_val_r >>> 1;
        shift_left_r <= shift_left_r - 1'b1;
      end
    end
    if (state_r == ST_SHIFT && shift_left_r == NORM_SHIFT_W'(1)) begin
      if (after_shift_r == ST_ANUM) begin
        b_r <= b_sat;
      end else begin
        a_r <= rounded[ANGLE_W-1:0];
      end
    end
  end

  // Pair result: the delay of the pair is -b N in 1x samples
  assign o_pair_valid = state_r == ST_PAIR && (lane.sco || lane.fit);
  assign o_pair.fit = lane.fit;
  assign o_pair.sco = lane.sco;
  assign o_pair.ref_index = lane.ref_index;
  assign o_pair.lag = lane.lag;
  assign o_pair.a = a_r;
  assign o_pair.b = b_r;
  assign o_pair.alpha = -(ALPHA_W'(b_r) <<< int'(job_r.tag.mode));

  assign o_done_valid = state_r == ST_DONE;
  assign o_done_job = job_r;
  assign o_done_fit = done_fit_r;
  assign o_done_a = done_a_r;
  assign o_busy = state_r != ST_IDLE;

  logic unused_bits;
  assign unused_bits = ^{mac_busy, recip_busy, lane};

`ifndef SYNTHESIS
  a_job_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> state_r == ST_IDLE)
  else $error("erd_trk_fit: job arrived while the previous one is in the fit");

  a_numerator_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_BNUM || state_r == ST_ANUM) && mac_done |->
      mac_result[RES_W-1:OP_W-1] == '0 || mac_result[RES_W-1:OP_W-1] == '1)
  else $error("erd_trk_fit: fit numerator overflow");

  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_SHIFT |-> shift_left_r >= NORM_SHIFT_W'(1)
      && shift_left_r <= NORM_SHIFT_W'(96))
  else $error("erd_trk_fit: shift out of range");

  a_den_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_DEN && mac_done && job_r.count >=
      COUNT_PILOT_W'(3) |-> den_ok)
  else $error("erd_trk_fit: denominator not positive");
`endif

endmodule
