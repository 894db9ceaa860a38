// Zero-forcing equalizer. We join the data and estimate streams carrier by
// carrier and compute X = Y * conj(H) * boost / |H|^2, with 1/|H|^2 from a
// normalized mantissa and a Newton-Raphson reciprocal, at one carrier per
// clock. The exponents of Y and H only set the final shift, which rounds and
// saturates to 12 bits, and the CSI reuses the mantissa with a reciprocal of boost^2.
module erd_eqz
  import erd_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  cfg_bank_t [1:0] i_bank,
    // Data carriers from pass 2
    input  logic            i_y_valid,
    output logic            o_y_ready,
    input  car_beat_t       i_y,
    input  sym_tag_t        i_y_tag,
    // Channel estimate
    input  logic            i_h_valid,
    output logic            o_h_ready,
    input  car_beat_t       i_h,
    // Equalized carriers
    output logic            o_valid,
    output eq_beat_t        o_beat,
    output sym_tag_t        o_tag,
    output hold_t           o_hold
);

  localparam int unsigned LAT = 16;
  localparam int unsigned TAGS = 2;
  localparam int unsigned PROD_W = 2 * MANT_W + 1;
  localparam int unsigned WIDE_W = PROD_W + 13;
  localparam int signed SHIFT_MIN = -12;
  localparam int signed SHIFT_MAX = 34;
  localparam int signed OUT_MAX = (1 << (OUT_W - 1)) - 1;
  localparam int unsigned CSI_MAX = (1 << CSI_W) - 1;
  localparam int unsigned CSI_HALF_W = CSI_W + 1;
  localparam int unsigned CSI_HALF_MAX = 2 * CSI_MAX;

  typedef struct packed {
    logic             bank;
    logic             map_bank;
    logic [BIN_W-1:0] carrier;
    logic             first;
    logic             last;
  } side_t;

  // Leading bits that repeat the sign, i.e. the safe left shift
  function automatic logic [4:0] sign_bits16(logic signed [15:0] value);
    logic [4:0] count;
    count = 5'd15;
    for (int i = 14; i >= 0; i--) begin
      if (value[i] != value[15]) begin
        count = 5'(14 - i);
        break;
      end
    end
    return count;
  endfunction

  function automatic logic [5:0] sign_bits33(logic signed [PROD_W-1:0] value);
    logic [5:0] count;
    count = 6'(PROD_W - 1);
    for (int i = PROD_W - 2; i >= 0; i--) begin
      if (value[i] != value[PROD_W-1]) begin
        count = 6'(PROD_W - 2 - i);
        break;
      end
    end
    return count;
  endfunction

  function automatic logic [4:0] msb32(logic [31:0] value);
    logic [4:0] index;
    index = '0;
    for (int i = 0; i < 32; i++) begin
      if (value[i]) begin
        index = 5'(i);
      end
    end
    return index;
  endfunction

  // Handshake and join
  logic run_r;
  logic tag_room;
  logic fire;
  logic bank_sel;
  logic cur_bank_r;
  logic cur_map_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // A new symbol needs a free tag slot
  logic [1:0] tag_count_r;
  assign tag_room  = !i_y.first || (tag_count_r < 2'(TAGS));
  assign o_y_ready = i_rst_n && run_r && tag_room && i_h_valid;
  assign o_h_ready = i_rst_n && run_r && tag_room && i_y_valid;
  assign fire      = o_y_ready && i_y_valid;
  assign bank_sel  = i_y.first ? i_y_tag.bank : cur_bank_r;

  always_ff @(posedge i_clk) begin
    if (fire && i_y.first) begin
      cur_bank_r     <= i_y_tag.bank;
      cur_map_bank_r <= i_y_tag.map_bank;
    end
  end

  // Side information for every stage
  logic  [LAT-1:0] valid_r;
  side_t           side_r  [LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAT-2:0], fire};
    end
  end

  always_ff @(posedge i_clk) begin
    side_r[0] <= '{
        bank: bank_sel,
        map_bank: i_y.first ? i_y_tag.map_bank : cur_map_bank_r,
        carrier: i_y.carrier,
        first: i_y.first,
        last: i_y.last
    };
    for (int i = 1; i < LAT; i++) begin
      side_r[i] <= side_r[i-1];
    end
  end

  // Stage 1: accept
  cplx_t                     y1_r;
  cplx_t                     h1_r;
  logic signed [    EXP_W:0] exp_diff1_r;
  logic signed [  EXP_W-1:0] exp_h1_r;
  logic        [BOOST_W-1:0] boost1_r;
  logic        [  CSI_W-1:0] gain1_r;

  always_ff @(posedge i_clk) begin
    y1_r        <= i_y.value;
    h1_r        <= i_h.value;
    exp_diff1_r <= (EXP_W + 1)'(i_y.exponent) - (EXP_W + 1)'(i_h.exponent);
    exp_h1_r    <= i_h.exponent;
    boost1_r    <= i_bank[bank_sel].boost;
    gain1_r     <= i_bank[bank_sel].csi_gain;
  end

  // Stage 2: normalizing shift of H
  cplx_t                     y2_r;
  cplx_t                     h2_r;
  logic        [        4:0] norm2_r;
  logic signed [    EXP_W:0] exp_diff2_r;
  logic signed [  EXP_W-1:0] exp_h2_r;
  logic        [BOOST_W-1:0] boost2_r;
  logic        [  CSI_W-1:0] gain2_r;
  logic        [        4:0] norm_re;
  logic        [        4:0] norm_im;

  assign norm_re = sign_bits16(h1_r.re);
  assign norm_im = sign_bits16(h1_r.im);

  always_ff @(posedge i_clk) begin
    y2_r        <= y1_r;
    h2_r        <= h1_r;
    norm2_r     <= (norm_re < norm_im) ? norm_re : norm_im;
    exp_diff2_r <= exp_diff1_r;
    exp_h2_r    <= exp_h1_r;
    boost2_r    <= boost1_r;
    gain2_r     <= gain1_r;
  end

  // Stage 3: normalize H
  cplx_t                     y3_r;
  cplx_t                     hn3_r;
  logic        [        4:0] norm3_r;
  logic signed [    EXP_W:0] exp_diff3_r;
  logic signed [  EXP_W-1:0] exp_h3_r;
  logic        [BOOST_W-1:0] boost3_r;
  logic        [  CSI_W-1:0] gain3_r;

  always_ff @(posedge i_clk) begin
    y3_r        <= y2_r;
    hn3_r.re    <= h2_r.re <<< norm2_r;
    hn3_r.im    <= h2_r.im <<< norm2_r;
    norm3_r     <= norm2_r;
    exp_diff3_r <= exp_diff2_r;
    exp_h3_r    <= exp_h2_r;
    boost3_r    <= boost2_r;
    gain3_r     <= gain2_r;
  end

  // Stage 4: products
  logic signed [2*MANT_W-1:0] sq_re4_r;
  logic signed [2*MANT_W-1:0] sq_im4_r;
  logic signed [2*MANT_W-1:0] yr_hr4_r;
  logic signed [2*MANT_W-1:0] yi_hi4_r;
  logic signed [2*MANT_W-1:0] yi_hr4_r;
  logic signed [2*MANT_W-1:0] yr_hi4_r;
  logic        [         4:0] norm4_r;
  logic signed [     EXP_W:0] exp_diff4_r;
  logic signed [   EXP_W-1:0] exp_h4_r;
  logic        [ BOOST_W-1:0] boost4_r;
  logic        [   CSI_W-1:0] gain4_r;

  always_ff @(posedge i_clk) begin
    sq_re4_r    <= hn3_r.re * hn3_r.re;
    sq_im4_r    <= hn3_r.im * hn3_r.im;
    yr_hr4_r    <= y3_r.re * hn3_r.re;
    yi_hi4_r    <= y3_r.im * hn3_r.im;
    yi_hr4_r    <= y3_r.im * hn3_r.re;
    yr_hi4_r    <= y3_r.re * hn3_r.im;
    norm4_r     <= norm3_r;
    exp_diff4_r <= exp_diff3_r;
    exp_h4_r    <= exp_h3_r;
    boost4_r    <= boost3_r;
    gain4_r     <= gain3_r;
  end

  // Stage 5: |Hn|^2 and Y * conj(Hn), boost^2
  logic        [       31:0] power5_r;
  logic signed [ PROD_W-1:0] z_re5_r;
  logic signed [ PROD_W-1:0] z_im5_r;
  logic        [        4:0] norm5_r;
  logic signed [    EXP_W:0] exp_diff5_r;
  logic signed [  EXP_W-1:0] exp_h5_r;
  logic        [BOOST_W-1:0] boost5_r;
  logic        [       31:0] boost_sq5_r;
  logic        [  CSI_W-1:0] gain5_r;

  always_ff @(posedge i_clk) begin
    power5_r    <= 32'(sq_re4_r) + 32'(sq_im4_r);
    z_re5_r     <= PROD_W'(yr_hr4_r) + PROD_W'(yi_hi4_r);
    z_im5_r     <= PROD_W'(yi_hr4_r) - PROD_W'(yr_hi4_r);
    norm5_r     <= norm4_r;
    exp_diff5_r <= exp_diff4_r;
    exp_h5_r    <= exp_h4_r;
    boost5_r    <= boost4_r;
    boost_sq5_r <= boost4_r * boost4_r;
    gain5_r     <= gain4_r;
  end

  // Stage 6: leading bits
  logic        [       31:0] power6_r;
  logic        [        4:0] power_msb6_r;
  logic signed [ PROD_W-1:0] z_re6_r;
  logic signed [ PROD_W-1:0] z_im6_r;
  logic        [        5:0] z_norm6_r;
  logic        [        4:0] norm6_r;
  logic signed [    EXP_W:0] exp_diff6_r;
  logic signed [  EXP_W-1:0] exp_h6_r;
  logic        [BOOST_W-1:0] boost6_r;
  logic        [       31:0] boost_sq6_r;
  logic        [        4:0] boost_msb6_r;
  logic        [  CSI_W-1:0] gain6_r;
  logic        [        5:0] z_norm_re;
  logic        [        5:0] z_norm_im;

  assign z_norm_re = sign_bits33(z_re5_r);
  assign z_norm_im = sign_bits33(z_im5_r);

  always_ff @(posedge i_clk) begin
    power6_r     <= power5_r;
    power_msb6_r <= msb32(power5_r);
    z_re6_r      <= z_re5_r;
    z_im6_r      <= z_im5_r;
    z_norm6_r    <= (z_norm_re < z_norm_im) ? z_norm_re : z_norm_im;
    norm6_r      <= norm5_r;
    exp_diff6_r  <= exp_diff5_r;
    exp_h6_r     <= exp_h5_r;
    boost6_r     <= boost5_r;
    boost_sq6_r  <= boost_sq5_r;
    boost_msb6_r <= msb32(boost_sq5_r);
    gain6_r      <= gain5_r;
  end

  // Stage 7: mantissas
  logic        [       15:0] power_mant7_r;
  logic                      h_zero7_r;
  logic signed [ MANT_W-1:0] zn_re7_r;
  logic signed [ MANT_W-1:0] zn_im7_r;
  logic signed [        7:0] shift7_r;
  logic        [       15:0] boost_mant7_r;
  logic signed [        7:0] csi_shift7_r;
  logic                      boost_zero7_r;
  logic        [BOOST_W-1:0] boost7_r;
  logic        [  CSI_W-1:0] gain7_r;
  // Only the top bits of the normalized values are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [       31:0] power_left;
  logic        [       31:0] boost_left;
  logic signed [ PROD_W-1:0] z_re_left;
  logic signed [ PROD_W-1:0] z_im_left;
  /* verilator lint_on UNUSEDSIGNAL */

  assign power_left = power6_r << (5'd31 - power_msb6_r);
  assign boost_left = boost_sq6_r << (5'd31 - boost_msb6_r);
  assign z_re_left  = z_re6_r <<< z_norm6_r;
  assign z_im_left  = z_im6_r <<< z_norm6_r;

  always_ff @(posedge i_clk) begin
    power_mant7_r <= power_left[31:16];
    h_zero7_r <= (power6_r == '0);
    zn_re7_r <= z_re_left[PROD_W-1-:MANT_W];
    zn_im7_r <= z_im_left[PROD_W-1-:MANT_W];
    // Right shift of Zn * RB: msb(P) + u - s - 12 - (ey - eh)
    shift7_r <= 8'(power_msb6_r) + 8'(z_norm6_r) - 8'(norm6_r) - 8'sd12 - 8'(exp_diff6_r);
    boost_mant7_r <= boost_left[31:16];
    // Left shift of gain * Q17: msb(P) - msb(B^2) + 2 eh - 2 s - 25
    csi_shift7_r  <= 8'(power_msb6_r) - 8'(boost_msb6_r) + 8'(exp_h6_r) + 8'(exp_h6_r)
                     - 8'(norm6_r) - 8'(norm6_r) - 8'sd25;
    boost_zero7_r <= (boost_sq6_r == '0);
    boost7_r <= boost6_r;
    gain7_r <= gain6_r;
  end

  // Stages 8 to 12: reciprocals of |Hn|^2 and boost^2
  logic [15:0] recip_power;
  logic [15:0] recip_boost;

  erd_eqz_recip u_recip_power (
      .i_clk  (i_clk),
      .i_mant (power_mant7_r),
      .o_recip(recip_power)
  );

  erd_eqz_recip u_recip_boost (
      .i_clk  (i_clk),
      .i_mant (boost_mant7_r),
      .o_recip(recip_boost)
  );

  localparam int unsigned RECIP_LAT = 5;

  typedef struct packed {
    logic                     h_zero;
    logic signed [MANT_W-1:0] zn_re;
    logic signed [MANT_W-1:0] zn_im;
    logic signed [7:0]        shift;
    logic [15:0]              power_mant;
    logic signed [7:0]        csi_shift;
    logic                     boost_zero;
    logic [BOOST_W-1:0]       boost;
    logic [CSI_W-1:0]         gain;
  } wait_t;

  wait_t wait_r[RECIP_LAT];

  always_ff @(posedge i_clk) begin
    wait_r[0] <= '{
        h_zero: h_zero7_r,
        zn_re: zn_re7_r,
        zn_im: zn_im7_r,
        shift: shift7_r,
        power_mant: power_mant7_r,
        csi_shift: csi_shift7_r,
        boost_zero: boost_zero7_r,
        boost: boost7_r,
        gain: gain7_r
    };
    for (int i = 1; i < RECIP_LAT; i++) begin
      wait_r[i] <= wait_r[i-1];
    end
  end

  wait_t w12;
  assign w12 = wait_r[RECIP_LAT-1];

  // Stage 13: boost / |Hn|^2 and |Hn|^2 / boost^2
  logic                     h_zero13_r;
  logic signed [MANT_W-1:0] zn_re13_r;
  logic signed [MANT_W-1:0] zn_im13_r;
  logic signed [       7:0] shift13_r;
  logic        [      15:0] scale13_r;
  logic        [      17:0] csi_ratio13_r;
  logic signed [       7:0] csi_shift13_r;
  logic                     boost_zero13_r;
  logic        [ CSI_W-1:0] gain13_r;
  // The products are below 2**31 and their low bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [      31:0] scale_full;
  logic        [      31:0] ratio_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Round the scale here because it is the coarsest factor of the product
  assign scale_full = recip_power * w12.boost + 32'h0000_4000;
  assign ratio_full = w12.power_mant * recip_boost;

  always_ff @(posedge i_clk) begin
    h_zero13_r     <= w12.h_zero;
    zn_re13_r      <= w12.zn_re;
    zn_im13_r      <= w12.zn_im;
    shift13_r      <= w12.shift;
    scale13_r      <= scale_full[30:15];
    csi_ratio13_r  <= ratio_full[30:13];
    csi_shift13_r  <= w12.csi_shift;
    boost_zero13_r <= w12.boost_zero;
    gain13_r       <= w12.gain;
  end

  // Stage 14: final products
  logic signed [PROD_W-1:0] x_re14_r;
  logic signed [PROD_W-1:0] x_im14_r;
  logic signed [       7:0] shift14_r;
  logic        [      25:0] csi_value14_r;
  logic signed [       7:0] csi_shift14_r;
  logic                     csi_zero14_r;
  logic                     csi_full14_r;
  logic signed [      16:0] scale_signed;

  assign scale_signed = {1'b0, scale13_r};

  always_ff @(posedge i_clk) begin
    x_re14_r      <= h_zero13_r ? '0 : PROD_W'(zn_re13_r * scale_signed);
    x_im14_r      <= h_zero13_r ? '0 : PROD_W'(zn_im13_r * scale_signed);
    shift14_r     <= shift13_r;
    csi_value14_r <= gain13_r * csi_ratio13_r;
    csi_shift14_r <= csi_shift13_r;
    csi_zero14_r  <= h_zero13_r || (gain13_r == '0);
    csi_full14_r  <= boost_zero13_r;
  end

  // Stage 15: shifts
  logic signed [    WIDE_W-1:0] x_re15_r;
  logic signed [    WIDE_W-1:0] x_im15_r;
  logic        [CSI_HALF_W-1:0] csi_half15_r;
  logic        [           5:0] right_shift;
  logic        [          25:0] csi_down;

  always_comb begin
    if (shift14_r < 8'(SHIFT_MIN)) begin
      right_shift = '0;
    end else if (shift14_r > 8'(SHIFT_MAX)) begin
      right_shift = 6'(SHIFT_MAX - SHIFT_MIN);
    end else begin
      right_shift = 6'(shift14_r - 8'(SHIFT_MIN));
    end
  end

  // CSI in halves of an LSB, so that stage 16 can round it. The shift is
  // -csi_shift - 1, written as the complement to keep an adder off this stage.
  assign csi_down = (csi_shift14_r < -8'sd27) ? '0 : csi_value14_r >> 6'(~csi_shift14_r);

  always_ff @(posedge i_clk) begin
    // One extra LSB is kept for rounding
    x_re15_r <= (WIDE_W'(x_re14_r) <<< 13) >>> right_shift;
    x_im15_r <= (WIDE_W'(x_im14_r) <<< 13) >>> right_shift;
    // Every value from 2 * CSI_MAX - 1 up rounds to CSI_MAX
    if (csi_zero14_r) begin
      csi_half15_r <= '0;
    end else if (csi_full14_r || csi_shift14_r >= 0 || csi_down > 26'(CSI_HALF_MAX)) begin
      csi_half15_r <= CSI_HALF_W'(CSI_HALF_MAX);
    end else begin
      csi_half15_r <= CSI_HALF_W'(csi_down);
    end
  end

  // Stage 16: round and saturate
  function automatic logic signed [OUT_W-1:0] round_sat(logic signed [WIDE_W-1:0] value);
    logic signed [WIDE_W-1:0] rounded;
    rounded = (value + WIDE_W'(1)) >>> 1;
    if (rounded > WIDE_W'(OUT_MAX)) begin
      return OUT_W'(OUT_MAX);
    end else if (rounded < -WIDE_W'(OUT_MAX + 1)) begin
      return OUT_W'(-(OUT_MAX + 1));
    end
    return OUT_W'(rounded);
  endfunction

  always_ff @(posedge i_clk) begin
    o_beat.re      <= round_sat(x_re15_r);
    o_beat.im      <= round_sat(x_im15_r);
    o_beat.csi     <= CSI_W'((csi_half15_r + 1'b1) >> 1);
    o_beat.carrier <= side_r[LAT-2].carrier;
    o_beat.first   <= side_r[LAT-2].first;
    o_beat.last    <= side_r[LAT-2].last;
  end

  assign o_valid = valid_r[LAT-1];

  // Tags of the symbols inside, from the first beat in to the last beat out
  sym_tag_t            tags_r     [TAGS];
  logic     [TAGS-1:0] tag_used_r;
  logic     [     0:0] tag_wr_r;
  logic     [     0:0] tag_rd_r;
  logic                tag_push;
  logic                tag_pop;

  assign tag_push = fire && i_y.first;
  assign tag_pop  = o_valid && o_beat.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_wr_r    <= '0;
      tag_rd_r    <= '0;
      tag_count_r <= '0;
      tag_used_r  <= '0;
    end else begin
      if (tag_push) begin
        tag_wr_r <= tag_wr_r + 1'b1;
      end
      if (tag_pop) begin
        tag_rd_r <= tag_rd_r + 1'b1;
      end
      tag_count_r <= tag_count_r + 2'(tag_push) - 2'(tag_pop);
      for (int i = 0; i < TAGS; i++) begin
        if (tag_push && tag_wr_r == 1'(i)) begin
          tag_used_r[i] <= 1'b1;
        end else if (tag_pop && tag_rd_r == 1'(i)) begin
          tag_used_r[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_push) begin
      tags_r[tag_wr_r] <= i_y_tag;
    end
  end

  assign o_tag = tags_r[tag_rd_r];

  always_comb begin
    o_hold = '0;
    for (int i = 0; i < TAGS; i++) begin
      if (tag_used_r[i]) begin
        o_hold.bank[tags_r[i].bank]         = 1'b1;
        o_hold.map_bank[tags_r[i].map_bank] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Input protocol
  logic in_symbol_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_symbol_r <= 1'b0;
    end else if (fire) begin
      in_symbol_r <= !i_y.last;
    end
  end

  a_carrier_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fire |-> i_y.carrier == i_h.carrier && i_y.first == i_h.first && i_y.last == i_h.last)
  else
    $error("erd_eqz: data carrier %0d joined with estimate carrier %0d", i_y.carrier, i_h.carrier);

  a_first_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> i_y.first == !in_symbol_r)
  else $error("erd_eqz: first flag out of order");

  a_y_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_y_valid && !o_y_ready |=> i_y_valid && $stable(
      i_y
  ))
  else $error("erd_eqz: data beat changed while waiting");

  a_h_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_h_valid && !o_h_ready |=> i_h_valid && $stable(
      i_h
  ))
  else $error("erd_eqz: estimate beat changed while waiting");

  // Tag slots
  a_tag_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_push |-> tag_count_r < 2'(TAGS) || tag_pop)
  else $error("erd_eqz: tag slots overflow");

  a_tag_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_pop |-> tag_count_r != '0)
  else $error("erd_eqz: last beat out with no tag");

  a_tag_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_count_r == 2'($countones(
      tag_used_r
  )))
  else $error("erd_eqz: tag count and slot flags disagree");

  // The CSI in halves must not reach the value that rounds past CSI_MAX
  a_csi_half_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[LAT-2] |-> csi_half15_r <= CSI_HALF_W'(CSI_HALF_MAX))
  else $error("erd_eqz: CSI %0d halves before rounding", csi_half15_r);

  a_no_output_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid)
  else $error("erd_eqz: output during reset");
`endif

endmodule
