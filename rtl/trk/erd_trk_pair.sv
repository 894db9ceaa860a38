// Phase sums of one pair (s, r). Each pilot of s is multiplied by the
// conjugate of the stored pilot of r, and the CORDIC angle of every product
// is kept in a small buffer. The angles are unwrapped against a line, whose
// slope is the angle of sum P(k) P*(k - 1) over the pilot spacing and which
// passes through the strongest pilot, and a second pass over the buffer
// removes the ramp of the net tagged shift and forms the sums of p and x p.
module erd_trk_pair
  import erd_pkg::*;
  import erd_trk_pkg::*;
#(
    parameter int unsigned NMAX = 8192
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_clear,
    input  logic                            i_valid,
    input  logic                            i_first,
    input  logic                            i_last,
    input  logic signed [          X_W-1:0] i_x,
    input  logic        [COUNT_PILOT_W-1:0] i_ord,
    input  mode_e                           i_mode,
    input  logic signed [        CUM_W-1:0] i_shift,
    input  cplx_t                           i_new,
    input  cplx_t                           i_ref,
    // Narrowed product of each pilot, for the SCO batch sums
    output logic                            o_prod_valid,
    output logic                            o_prod_last,
    output logic signed [         PN_W-1:0] o_prod_re,
    output logic signed [         PN_W-1:0] o_prod_im,
    output logic signed [          X_W-1:0] o_prod_x,
    output logic        [COUNT_PILOT_W-1:0] o_prod_ord,
    output logic                            o_done,
    output logic signed [         SP_W-1:0] o_sum_p,
    output logic signed [        SXP_W-1:0] o_sum_xp,
    output logic                            o_busy
);

  localparam int unsigned CORDIC_STAGES = 16;
  localparam int unsigned CORDIC_LAT = CORDIC_STAGES + 1;
  localparam int unsigned PROD_W = 2 * MANT_W;
  localparam int unsigned VEC_W = PROD_W + 1;
  localparam int unsigned MAG_W = VEC_W + 2;
  localparam int unsigned RAMP_W = X_W + CUM_W;
  localparam int unsigned HALF_W = SXP_W - 16;
  localparam int unsigned DEPTH = 576 * NMAX / 8192;
  localparam int unsigned AW = $clog2(DEPTH);

  // Neighbour products and their sum
  localparam int unsigned NARROW_SHIFT = 14;
  localparam int unsigned NARROW_W = 18;
  localparam int unsigned NPROD_W = 2 * NARROW_W;
  localparam int unsigned NSUM_W = NPROD_W + 11;
  localparam int unsigned SUM_SHIFT = NSUM_W - VEC_W;
  localparam logic signed [NARROW_W-1:0] NARROW_MAX = NARROW_W'(2 ** (NARROW_W - 1) - 1);

  // Line slope in 2**-21 turn per carrier
  localparam int unsigned RECIP_W = 16;
  localparam int unsigned SLOPE_SHIFT = 11;
  localparam int unsigned SLOPE_W = 20;
  localparam int unsigned DX_W = X_W + 1;
  localparam int unsigned OFFSET_W = SLOPE_W + DX_W;

  // round(2**16 / spacing) for the spacings the store keeps
  function automatic logic [RECIP_W-1:0] spacing_recip(logic signed [X_W-1:0] spacing);
    case (spacing)
      14'sd4:  return 16'd16384;
      14'sd8:  return 16'd8192;
      14'sd12: return 16'd5461;
      14'sd16: return 16'd4096;
      default: return 16'd0;
    endcase
  endfunction

  function automatic logic signed [NARROW_W-1:0] narrow(logic signed [VEC_W-1:0] value);
    logic signed [VEC_W-1:0] shifted;
    shifted = value >>> NARROW_SHIFT;
    if (shifted > VEC_W'(NARROW_MAX)) begin
      return NARROW_MAX;
    end else if (shifted < -VEC_W'(NARROW_MAX)) begin
      return -NARROW_MAX;
    end
    return shifted[NARROW_W-1:0];
  endfunction

  // Four products of Y(s) Y*(r)
  logic p1_valid_r;
  logic p1_first_r;
  logic p1_last_r;
  logic signed [X_W-1:0] p1_x_r;
  logic [COUNT_PILOT_W-1:0] p1_ord_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      p1_first_r <= i_first;
      p1_last_r <= i_last;
      p1_x_r <= i_x;
      p1_ord_r <= i_ord;
    end
  end

  logic p2_valid_r;
  logic p2_first_r;
  logic p2_last_r;
  logic signed [X_W-1:0] p2_x_r;
  logic [COUNT_PILOT_W-1:0] p2_ord_r;
  logic signed [VEC_W-1:0] vec_re;
  logic signed [VEC_W-1:0] vec_im;

  always_ff @(posedge i_clk) begin
    if (p1_valid_r) begin
      p2_first_r <= p1_first_r;
      p2_last_r <= p1_last_r;
      p2_x_r <= p1_x_r;
      p2_ord_r <= p1_ord_r;
    end
  end

  assign o_prod_valid = p2_valid_r;
  assign o_prod_last = p2_last_r;
  assign o_prod_re = PN_W'(narrow(vec_re));
  assign o_prod_im = PN_W'(narrow(vec_im));
  assign o_prod_x = p2_x_r;
  assign o_prod_ord = p2_ord_r;

  erd_conj_mult u_conj (
      .i_clk       (i_clk),
      .i_product_en(i_valid),
      .i_a         (i_new),
      .i_b         (i_ref),
      .i_sum_en    (p1_valid_r),
      .o_re        (vec_re),
      .o_im        (vec_im)
  );

  // Narrowed product and its neighbour
  logic n1_valid_r;
  logic n1_first_r;
  logic n1_second_r;
  logic n1_last_r;
  logic signed [X_W-1:0] n1_x_r;
  logic signed [X_W-1:0] n1_gap_r;
  logic signed [NARROW_W-1:0] n1_re_r;
  logic signed [NARROW_W-1:0] n1_im_r;
  logic signed [NARROW_W-1:0] n1_prev_re_r;
  logic signed [NARROW_W-1:0] n1_prev_im_r;

  always_ff @(posedge i_clk) begin
    if (p2_valid_r) begin
      n1_first_r <= p2_first_r;
      n1_second_r <= !p2_first_r && n1_first_r;
      n1_last_r <= p2_last_r;
      n1_x_r <= p2_x_r;
      n1_gap_r <= p2_x_r - n1_x_r;
      n1_re_r <= narrow(vec_re);
      n1_im_r <= narrow(vec_im);
      n1_prev_re_r <= n1_re_r;
      n1_prev_im_r <= n1_im_r;
    end
  end

  // Pilot spacing from the first two pilots. A gap that differs (the last
  // pilot of a thinned pattern) stays out of the sum.
  logic n2_valid_r;
  logic n2_first_r;
  logic n2_last_r;
  logic n2_take_r;
  logic signed [X_W-1:0] spacing_r;
  logic signed [NPROD_W-1:0] rr_r;
  logic signed [NPROD_W-1:0] ii_r;
  logic signed [NPROD_W-1:0] ir_r;
  logic signed [NPROD_W-1:0] ri_r;

  always_ff @(posedge i_clk) begin
    if (n1_valid_r) begin
      n2_first_r <= n1_first_r;
      n2_last_r  <= n1_last_r;
      n2_take_r  <= !n1_first_r && (n1_second_r || n1_gap_r == spacing_r);
      if (n1_first_r) begin
        spacing_r <= '0;
      end else if (n1_second_r) begin
        spacing_r <= n1_gap_r;
      end
      rr_r <= n1_re_r * n1_prev_re_r;
      ii_r <= n1_im_r * n1_prev_im_r;
      ir_r <= n1_im_r * n1_prev_re_r;
      ri_r <= n1_re_r * n1_prev_im_r;
    end
  end

  logic signed [NSUM_W-1:0] nsum_re_r;
  logic signed [NSUM_W-1:0] nsum_im_r;
  logic signed [NSUM_W-1:0] term_re;
  logic signed [NSUM_W-1:0] term_im;
  logic line_go_r;

  assign term_re = n2_take_r ? NSUM_W'(rr_r) + NSUM_W'(ii_r) : '0;
  assign term_im = n2_take_r ? NSUM_W'(ir_r) - NSUM_W'(ri_r) : '0;

  always_ff @(posedge i_clk) begin
    if (n2_valid_r) begin
      nsum_re_r <= (n2_first_r ? '0 : nsum_re_r) + term_re;
      nsum_im_r <= (n2_first_r ? '0 : nsum_im_r) + term_im;
    end
  end

  // The CORDIC takes the pilot products and then, once, the neighbour sum
  logic cordic_in_valid;
  logic signed [VEC_W-1:0] cordic_re;
  logic signed [VEC_W-1:0] cordic_im;
  logic cordic_valid;
  logic signed [ANGLE_W-1:0] cordic_angle;
  logic [MAG_W-1:0] magnitude;

  assign cordic_in_valid = p2_valid_r || line_go_r;
  assign cordic_re = line_go_r ? VEC_W'(nsum_re_r >>> SUM_SHIFT) : vec_re;
  assign cordic_im = line_go_r ? VEC_W'(nsum_im_r >>> SUM_SHIFT) : vec_im;

  erd_cordic_vec #(
      .IN_W   (VEC_W),
      .ANGLE_W(ANGLE_W),
      .STAGES (CORDIC_STAGES)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cordic_in_valid),
      .i_re   (cordic_re),
      .i_im   (cordic_im),
      .o_valid(cordic_valid),
      .o_angle(cordic_angle),
      .o_mag  (magnitude)
  );

  // Side data delayed with the CORDIC
  logic [CORDIC_LAT-1:0] side_valid_r;
  logic [CORDIC_LAT-1:0] side_line_r;
  logic [CORDIC_LAT-1:0] side_first_r;
  logic [CORDIC_LAT-1:0][X_W-1:0] side_x_r;
  logic side_out;
  logic pilot_out;
  logic line_out;

  always_ff @(posedge i_clk) begin
    side_line_r  <= {side_line_r[CORDIC_LAT-2:0], line_go_r};
    side_first_r <= {side_first_r[CORDIC_LAT-2:0], p2_first_r};
    side_x_r     <= {side_x_r[CORDIC_LAT-2:0], p2_x_r};
  end

  assign side_out  = cordic_valid && side_valid_r[CORDIC_LAT-1];
  assign pilot_out = side_out && !side_line_r[CORDIC_LAT-1];
  assign line_out  = side_out && side_line_r[CORDIC_LAT-1];

  // Angle store and the strongest pilot
  logic [COUNT_PILOT_W-1:0] count_r;
  logic [COUNT_PILOT_W-1:0] write_addr;
  logic [MAG_W-1:0] best_mag_r;
  logic signed [ANGLE_W-1:0] anchor_angle_r;
  logic signed [X_W-1:0] anchor_x_r;
  logic pilot_first;

  assign pilot_first = side_first_r[CORDIC_LAT-1];
  assign write_addr  = pilot_first ? '0 : count_r;

  always_ff @(posedge i_clk) begin
    if (pilot_out) begin
      count_r <= write_addr + 1'b1;
      if (pilot_first || magnitude > best_mag_r) begin
        best_mag_r <= magnitude;
        anchor_angle_r <= cordic_angle;
        anchor_x_r <= $signed(side_x_r[CORDIC_LAT-1]);
      end
    end
  end

  logic reading_r;
  logic [COUNT_PILOT_W-1:0] read_addr_r;
  logic [ANGLE_W+X_W-1:0] store_rdata;

  erd_ram_1r1w #(
      .WIDTH(ANGLE_W + X_W),
      .DEPTH(DEPTH)
  ) u_store (
      .i_clk  (i_clk),
      .i_we   (pilot_out && i_rst_n),
      .i_waddr(AW'(write_addr)),
      .i_wdata({side_x_r[CORDIC_LAT-1], cordic_angle}),
      .i_re   (reading_r && i_rst_n),
      .i_raddr(AW'(read_addr_r)),
      .o_rdata(store_rdata)
  );

  // Line slope: angle over spacing
  logic l1_valid_r;
  logic l2_valid_r;
  logic signed [ANGLE_W-1:0] line_angle_r;
  logic [RECIP_W-1:0] recip_r;
  logic signed [ANGLE_W+RECIP_W:0] slope_full;
  logic signed [SLOPE_W-1:0] slope_r;

  assign slope_full = line_angle_r * $signed({1'b0, recip_r});

  always_ff @(posedge i_clk) begin
    if (line_out) begin
      line_angle_r <= cordic_angle;
      recip_r <= spacing_recip(spacing_r);
    end
    if (l1_valid_r) begin
      slope_r <= SLOPE_W'(slope_full >>> SLOPE_SHIFT);
    end
  end

  // Second pass over the stored angles
  logic read_last;

  assign read_last = read_addr_r == count_r - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      reading_r <= 1'b0;
    end else if (l2_valid_r) begin
      reading_r <= 1'b1;
    end else if (reading_r && read_last) begin
      reading_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (l2_valid_r) begin
      read_addr_r <= '0;
    end else if (reading_r) begin
      read_addr_r <= read_addr_r + 1'b1;
    end
  end

  logic r1_valid_r;
  logic r1_first_r;
  logic r1_last_r;

  always_ff @(posedge i_clk) begin
    if (reading_r) begin
      r1_first_r <= read_addr_r == '0;
      r1_last_r  <= read_last;
    end
  end

  // Offset of the line from the strongest pilot
  logic r2_valid_r;
  logic r2_first_r;
  logic r2_last_r;
  logic signed [X_W-1:0] r2_x_r;
  logic signed [ANGLE_W-1:0] r2_angle_r;
  logic signed [DX_W-1:0] r2_dx_r;
  logic r3_valid_r;
  logic r3_first_r;
  logic r3_last_r;
  logic signed [X_W-1:0] r3_x_r;
  logic signed [ANGLE_W-1:0] r3_angle_r;
  logic signed [OFFSET_W-1:0] r3_offset_r;
  logic r4_valid_r;
  logic r4_first_r;
  logic r4_last_r;
  logic signed [X_W-1:0] r4_x_r;
  logic signed [ANGLE_W-1:0] r4_angle_r;
  logic signed [P_W-1:0] r4_line_r;

  always_ff @(posedge i_clk) begin
    if (r1_valid_r) begin
      r2_first_r <= r1_first_r;
      r2_last_r <= r1_last_r;
      r2_x_r <= $signed(store_rdata[ANGLE_W+:X_W]);
      r2_angle_r <= $signed(store_rdata[ANGLE_W-1:0]);
      r2_dx_r <= DX_W'($signed(store_rdata[ANGLE_W+:X_W])) - DX_W'(anchor_x_r);
    end
    if (r2_valid_r) begin
      r3_first_r <= r2_first_r;
      r3_last_r <= r2_last_r;
      r3_x_r <= r2_x_r;
      r3_angle_r <= r2_angle_r;
      r3_offset_r <= r2_dx_r * slope_r;
    end
    if (r3_valid_r) begin
      r4_first_r <= r3_first_r;
      r4_last_r <= r3_last_r;
      r4_x_r <= r3_x_r;
      r4_angle_r <= r3_angle_r;
      r4_line_r <= P_W'(anchor_angle_r) + P_W'(r3_offset_r >>> (21 - ANGLE_W));
    end
  end

  // Unwrap against the line: the angle plus the whole turns of the line
  logic u1_valid_r;
  logic u1_last_r;
  logic u1_first_r;
  logic signed [X_W-1:0] u1_x_r;
  logic signed [P_W-1:0] unwrapped_r;
  logic signed [RAMP_W-1:0] ramp_r;
  logic signed [ANGLE_W-1:0] deviation;

  assign deviation = r4_angle_r - r4_line_r[ANGLE_W-1:0];

  always_ff @(posedge i_clk) begin
    if (r4_valid_r) begin
      u1_first_r <= r4_first_r;
      u1_last_r <= r4_last_r;
      u1_x_r <= r4_x_r;
      unwrapped_r <= r4_line_r + P_W'(deviation);
      ramp_r <= r4_x_r * i_shift;
    end
  end

  // Remove the ramp 2 pi (k - kc) shift / N, full turn = 2**16
  logic u2_valid_r;
  logic u2_first_r;
  logic u2_last_r;
  logic signed [X_W-1:0] u2_x_r;
  logic signed [P_W-1:0] phase_r;

  always_ff @(posedge i_clk) begin
    if (u1_valid_r) begin
      u2_first_r <= u1_first_r;
      u2_last_r <= u1_last_r;
      u2_x_r <= u1_x_r;
      phase_r <= unwrapped_r - (P_W'(ramp_r) <<< (5 - int'(i_mode)));
    end
  end

  // x p in two halves
  logic u3_valid_r;
  logic u3_first_r;
  logic u3_last_r;
  logic signed [P_W-1:0] u3_phase_r;
  logic signed [X_W+16:0] xp_low_r;
  logic signed [X_W+15:0] xp_high_r;

  always_ff @(posedge i_clk) begin
    if (u2_valid_r) begin
      u3_first_r <= u2_first_r;
      u3_last_r  <= u2_last_r;
      u3_phase_r <= phase_r;
      xp_low_r   <= u2_x_r * $signed({1'b0, phase_r[15:0]});
      xp_high_r  <= u2_x_r * $signed(phase_r[P_W-1:16]);
    end
  end

  // Sums
  logic u4_valid_r;
  logic u4_last_r;
  logic signed [HALF_W-1:0] sum_xp_low_r;
  logic signed [HALF_W-1:0] sum_xp_high_r;

  always_ff @(posedge i_clk) begin
    if (u3_valid_r) begin
      u4_last_r <= u3_last_r;
      if (u3_first_r) begin
        o_sum_p <= SP_W'(u3_phase_r);
        sum_xp_low_r <= HALF_W'(xp_low_r);
        sum_xp_high_r <= HALF_W'(xp_high_r);
      end else begin
        o_sum_p <= o_sum_p + SP_W'(u3_phase_r);
        sum_xp_low_r <= sum_xp_low_r + HALF_W'(xp_low_r);
        sum_xp_high_r <= sum_xp_high_r + HALF_W'(xp_high_r);
      end
    end
    if (u4_valid_r && u4_last_r) begin
      o_sum_xp <= (SXP_W'(sum_xp_high_r) <<< 16) + SXP_W'(sum_xp_low_r);
    end
  end

  // Valid chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      p1_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
      n1_valid_r <= 1'b0;
      n2_valid_r <= 1'b0;
      line_go_r <= 1'b0;
      side_valid_r <= '0;
      l1_valid_r <= 1'b0;
      l2_valid_r <= 1'b0;
      r1_valid_r <= 1'b0;
      r2_valid_r <= 1'b0;
      r3_valid_r <= 1'b0;
      r4_valid_r <= 1'b0;
      u1_valid_r <= 1'b0;
      u2_valid_r <= 1'b0;
      u3_valid_r <= 1'b0;
      u4_valid_r <= 1'b0;
      o_done <= 1'b0;
    end else begin
      p1_valid_r <= i_valid;
      p2_valid_r <= p1_valid_r;
      n1_valid_r <= p2_valid_r;
      n2_valid_r <= n1_valid_r;
      line_go_r <= n2_valid_r && n2_last_r;
      side_valid_r <= {side_valid_r[CORDIC_LAT-2:0], cordic_in_valid};
      l1_valid_r <= line_out;
      l2_valid_r <= l1_valid_r;
      r1_valid_r <= reading_r;
      r2_valid_r <= r1_valid_r;
      r3_valid_r <= r2_valid_r;
      r4_valid_r <= r3_valid_r;
      u1_valid_r <= r4_valid_r;
      u2_valid_r <= u1_valid_r;
      u3_valid_r <= u2_valid_r;
      u4_valid_r <= u3_valid_r;
      o_done <= u4_valid_r && u4_last_r;
    end
  end

  assign o_busy = p1_valid_r || p2_valid_r || n1_valid_r || n2_valid_r || line_go_r || side_valid_r != '0
      || l1_valid_r || l2_valid_r || reading_r || r1_valid_r || r2_valid_r || r3_valid_r || r4_valid_r
      || u1_valid_r || u2_valid_r || u3_valid_r || u4_valid_r || o_done;

`ifndef SYNTHESIS
  // A clear empties the side data but not the CORDIC, whose late outputs
  // are then dropped
  a_cordic_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) side_valid_r[CORDIC_LAT-1] |-> cordic_valid)
  else $error("erd_trk_pair: CORDIC and side data out of step");

  a_line_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_go_r |-> !p2_valid_r && !i_valid && !reading_r)
  else $error("erd_trk_pair: neighbour sum met a pilot at the CORDIC");

  a_pilot_during_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_first |-> !o_busy)
  else $error("erd_trk_pair: pilot of the next symbol before the second pass ended");

  a_store_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pilot_out |-> 32'(write_addr) < DEPTH)
  else $error("erd_trk_pair: more pilots than the angle store holds");

  a_spacing_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) l1_valid_r && line_angle_r != '0 |-> recip_r != '0)
  else $error("erd_trk_pair: pilot spacing %0d has no line slope", spacing_r);

  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u1_valid_r |-> i_shift >= -16'sd1024 && i_shift <= 16'sd1024)
  else $error("erd_trk_pair: net shift %0d out of range", i_shift);

  // The unwrapped phase stays within 4096 turns, which keeps every sum and
  // fit product inside its width
  a_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u3_valid_r |-> u3_phase_r >= -(32'sd1 <<< 28)
      && u3_phase_r <= (32'sd1 <<< 28))
  else $error("erd_trk_pair: unwrapped phase out of range");
`endif

endmodule
