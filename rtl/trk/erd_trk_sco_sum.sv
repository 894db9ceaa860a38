// Per-position sums of the pilot products of an SCO batch. Products of
// symbols 4 and later of the batch are aligned to the exponent of its first
// product, sent out to the shared rotation to turn out the shift ramp, and
// added into one word per position by a read-add-write. The passes read the
// same store, narrowed to 18 bits with the one shift the batch needs.
module erd_trk_sco_sum
  import erd_pkg::*;
  import erd_trk_pkg::*;
#(
    parameter  int unsigned NMAX      = 8192,
    parameter  int unsigned NS_W      = 18,
    parameter  int unsigned ROT_W     = NS_W + 2,
    parameter  int unsigned ROT_LAT   = 18,
    localparam int unsigned POSITIONS = 4 * (576 * NMAX / 8192),
    localparam int unsigned PAW       = $clog2(POSITIONS)
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic                                               i_clear,
    // Batch
    input  logic                                               i_restart,
    input  logic                                               i_open,
    input  logic                                               i_idle,
    input  logic        [    SYM_IDX_W-1:0]                    i_start,
    input  logic        [      BATCH_W-1:0]                    i_len,
    // Products of the D = 4 pair of each pilot
    input  logic                                               i_prod_valid,
    input  logic                                               i_prod_last,
    input  logic signed [         PN_W-1:0]                    i_prod_re,
    input  logic signed [         PN_W-1:0]                    i_prod_im,
    input  logic signed [          X_W-1:0]                    i_prod_x,
    input  logic        [COUNT_PILOT_W-1:0]                    i_prod_ord,
    input  logic signed [        CUM_W-1:0]                    i_prod_shift,
    input  logic signed [        EXP_W-1:0]                    i_prod_exp,
    input  sym_tag_t                                           i_prod_tag,
    // Shared rotation
    output logic                                               o_rot_valid,
    output logic signed [         NS_W-1:0]                    o_rot_re,
    output logic signed [         NS_W-1:0]                    o_rot_im,
    output logic        [             15:0]                    o_rot_angle,
    input  logic                                               i_rot_valid,
    input  logic signed [        ROT_W-1:0]                    i_rot_re,
    input  logic signed [        ROT_W-1:0]                    i_rot_im,
    // Reads of the passes
    input  logic                                               i_scan,
    input  logic                                               i_pass,
    input  logic                                               i_pass_read,
    input  logic        [          PAW-1:0]                    i_pass_addr,
    output logic signed [          X_W-1:0]                    o_word_x,
    output logic signed [         NS_W-1:0]                    o_word_re,
    output logic signed [         NS_W-1:0]                    o_word_im,
    output logic        [              3:0][COUNT_PILOT_W-1:0] o_count,
    output logic                                               o_busy
);

  localparam int unsigned S_W = 24;
  localparam int unsigned WORD_W = X_W + 2 * S_W;
  localparam int unsigned NS_SHIFT_W = 4;

  function automatic logic signed [NS_W-1:0] narrow(logic signed [S_W-1:0] value,
                                                    logic [NS_SHIFT_W-1:0] shift);
    logic signed [S_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > S_W'(2 ** (NS_W - 1) - 1)) begin
      return NS_W'(2 ** (NS_W - 1) - 1);
    end else if (shifted < -S_W'(2 ** (NS_W - 1) - 1)) begin
      return -NS_W'(2 ** (NS_W - 1) - 1);
    end
    return shifted[NS_W-1:0];
  endfunction

  function automatic logic signed [S_W-1:0] add_sat(logic signed [S_W-1:0] a,
                                                    logic signed [ROT_W-1:0] b);
    logic signed [S_W:0] sum;
    sum = (S_W + 1)'(a) + (S_W + 1)'(b);
    if (sum > (S_W + 1)'(2 ** (S_W - 1) - 1)) begin
      return S_W'(2 ** (S_W - 1) - 1);
    end else if (sum < -(S_W + 1)'(2 ** (S_W - 1) - 1)) begin
      return -S_W'(2 ** (S_W - 1) - 1);
    end
    return sum[S_W-1:0];
  endfunction

  // Products of the batch's pairs, symbols 4 and later of the batch. The
  // first four cover every position once and start its sum.
  logic [SYM_IDX_W-1:0] prod_pos;
  logic prod_in_batch;
  logic prod_take;

  assign prod_pos = i_prod_tag.index - i_start;
  assign prod_in_batch = i_prod_valid && i_open && prod_pos >= SYM_IDX_W'(4) && prod_pos < SYM_IDX_W'(i_len);
  assign prod_take = prod_in_batch && i_idle;

  // Products are aligned to the exponent of the first one of the batch
  logic exp_have_r;
  logic signed [EXP_W-1:0] batch_exp_r;
  logic signed [EXP_W-1:0] rel_exp;
  logic signed [PN_W-1:0] prod_re_aligned;
  logic signed [PN_W-1:0] prod_im_aligned;

  function automatic logic signed [PN_W-1:0] align(logic signed [PN_W-1:0] value,
                                                   logic signed [EXP_W-1:0] rel);
    logic signed [PN_W+3:0] wide;
    if (rel < 0) begin
      return value >>> (rel < -EXP_W'(8) ? 8 : -rel);
    end
    wide = (PN_W + 4)'(value) <<< (rel > EXP_W'(3) ? 3 : rel);
    if (wide > (PN_W + 4)'(2 ** (PN_W - 1) - 1)) begin
      return PN_W'(2 ** (PN_W - 1) - 1);
    end else if (wide < -(PN_W + 4)'(2 ** (PN_W - 1) - 1)) begin
      return -PN_W'(2 ** (PN_W - 1) - 1);
    end
    return wide[PN_W-1:0];
  endfunction

  assign rel_exp = exp_have_r ? i_prod_exp - batch_exp_r : '0;
  assign prod_re_aligned = align(i_prod_re, rel_exp);
  assign prod_im_aligned = align(i_prod_im, rel_exp);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_restart) begin
      exp_have_r <= 1'b0;
    end else if (prod_take && !exp_have_r) begin
      exp_have_r  <= 1'b1;
      batch_exp_r <= i_prod_exp;
    end
  end

  logic a1_valid_r;
  logic a1_fw_r;
  logic a1_last_r;
  logic signed [NS_W-1:0] a1_re_r;
  logic signed [NS_W-1:0] a1_im_r;
  logic signed [X_W-1:0] a1_x_r;
  logic [PAW-1:0] a1_addr_r;
  logic [15:0] a1_angle_r;
  logic signed [X_W+CUM_W-1:0] ramp;

  assign ramp = X_W'(i_prod_x) * i_prod_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      a1_valid_r <= 1'b0;
    end else begin
      a1_valid_r <= prod_take;
    end
  end

  // The ramp 2 pi x shift / N is turned out, as the fit removes it
  always_ff @(posedge i_clk) begin
    if (prod_take) begin
      a1_fw_r <= prod_pos < SYM_IDX_W'(8);
      a1_last_r <= i_prod_last;
      a1_re_r <= prod_re_aligned;
      a1_im_r <= prod_im_aligned;
      a1_x_r <= i_prod_x;
      a1_addr_r <= PAW'({i_prod_ord, i_prod_tag.index[1:0]});
      a1_angle_r <= -16'(ramp <<< (5 - int'(i_prod_tag.mode)));
    end
  end

  assign o_rot_valid = a1_valid_r;
  assign o_rot_re = a1_re_r;
  assign o_rot_im = a1_im_r;
  assign o_rot_angle = a1_angle_r;

  logic [ROT_LAT-1:0] side_acc_r;
  logic [ROT_LAT-1:0] side_fw_r;
  logic [ROT_LAT-1:0] side_last_r;
  logic [ROT_LAT-1:0][PAW-1:0] side_addr_r;
  logic [ROT_LAT-1:0][X_W-1:0] side_x_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      side_acc_r <= '0;
    end else begin
      side_acc_r <= {side_acc_r[ROT_LAT-2:0], a1_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    side_fw_r   <= {side_fw_r[ROT_LAT-2:0], a1_fw_r};
    side_last_r <= {side_last_r[ROT_LAT-2:0], a1_last_r};
    side_addr_r <= {side_addr_r[ROT_LAT-2:0], a1_addr_r};
    side_x_r    <= {side_x_r[ROT_LAT-2:0], a1_x_r};
  end

  // Sum store, one word per position: x, then the two rails
  logic ram_we;
  logic [PAW-1:0] ram_waddr;
  logic [WORD_W-1:0] ram_wdata;
  logic ram_re;
  logic [PAW-1:0] ram_raddr;
  logic [WORD_W-1:0] ram_rdata;

  erd_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(POSITIONS)
  ) u_sums (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  logic signed [X_W-1:0] word_x;
  logic signed [S_W-1:0] word_re;
  logic signed [S_W-1:0] word_im;

  assign word_x  = $signed(ram_rdata[2*S_W+:X_W]);
  assign word_re = $signed(ram_rdata[S_W+:S_W]);
  assign word_im = $signed(ram_rdata[S_W-1:0]);

  // Read, add, write
  logic acc_out;
  logic r1_valid_r;
  logic r1_fw_r;
  logic r1_last_r;
  logic [PAW-1:0] r1_addr_r;
  logic signed [X_W-1:0] r1_x_r;
  logic signed [ROT_W-1:0] r1_re_r;
  logic signed [ROT_W-1:0] r1_im_r;
  logic w_valid_r;
  logic [PAW-1:0] w_addr_r;
  logic [WORD_W-1:0] w_data_r;
  logic [3:0][COUNT_PILOT_W-1:0] count_q_r;

  assign acc_out = i_rot_valid && side_acc_r[ROT_LAT-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      r1_valid_r <= 1'b0;
      w_valid_r  <= 1'b0;
    end else begin
      r1_valid_r <= acc_out;
      w_valid_r  <= r1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_out) begin
      r1_fw_r   <= side_fw_r[ROT_LAT-1];
      r1_last_r <= side_last_r[ROT_LAT-1];
      r1_addr_r <= side_addr_r[ROT_LAT-1];
      r1_x_r    <= side_x_r[ROT_LAT-1];
      r1_re_r   <= i_rot_re;
      r1_im_r   <= i_rot_im;
    end
    if (r1_valid_r) begin
      w_addr_r <= r1_addr_r;
      if (r1_fw_r) begin
        w_data_r <= {r1_x_r, S_W'(r1_re_r), S_W'(r1_im_r)};
      end else begin
        w_data_r <= {r1_x_r, add_sat(word_re, r1_re_r), add_sat(word_im, r1_im_r)};
      end
      if (r1_fw_r && r1_last_r) begin
        count_q_r[r1_addr_r[1:0]] <= COUNT_PILOT_W'(r1_addr_r[PAW-1:2]) + 1'b1;
      end
    end
  end

  assign ram_we = w_valid_r && i_rst_n;

  // Bits in use by the sums of the batch, so that the passes narrow them to
  // 18 bits with one shift and keep the precision of small batches
  logic [S_W-2:0] used_r;
  logic [NS_SHIFT_W-1:0] ns_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      used_r <= '0;
    end else if (w_valid_r) begin
      used_r <= used_r | (w_data_r[S_W+:S_W-1] ^ {(S_W - 1) {w_data_r[2*S_W-1]}})
          | (w_data_r[S_W-2:0] ^ {(S_W - 1) {w_data_r[S_W-1]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_scan) begin
      ns_shift_r <= '0;
      for (int b = NS_W - 1; b < S_W - 1; b++) begin
        if (used_r[b]) begin
          ns_shift_r <= NS_SHIFT_W'(b - (NS_W - 2));
        end
      end
    end
  end
  assign ram_waddr = w_addr_r;
  assign ram_wdata = w_data_r;

  // Reads of the passes, and otherwise of the accumulation
  logic acc_read;

  assign acc_read = acc_out && !side_fw_r[ROT_LAT-1];

  always_comb begin
    if (i_pass) begin
      ram_re = i_pass_read && i_rst_n;
      ram_raddr = i_pass_addr;
    end else begin
      ram_re = acc_read && i_rst_n;
      ram_raddr = side_addr_r[ROT_LAT-1];
    end
  end

  assign o_word_x = word_x;
  assign o_word_re = narrow(word_re, ns_shift_r);
  assign o_word_im = narrow(word_im, ns_shift_r);
  assign o_count = count_q_r;
  assign o_busy = a1_valid_r || side_acc_r != '0 || r1_valid_r || w_valid_r;

  logic unused_bits;
  assign unused_bits = ^{i_prod_tag};

`ifndef SYNTHESIS
  a_no_product_in_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prod_in_batch |-> i_idle)
  else $error("erd_trk_sco_sum: product of the batch while the passes run");

  a_read_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_re && ram_we |-> ram_raddr != ram_waddr)
  else $error("erd_trk_sco_sum: sum read and written in one clock");
`endif

endmodule
