// Symbol traffic with gaps, stalls and drops for the erd_out order properties
module tb_erd_out_formal
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 2048,
    parameter bit TAGGED = 1'b0
);

  localparam int unsigned CYCLES = 150_000;
  localparam int unsigned RESET_EVERY = 9_973;

  logic clk = 1'b0;
  logic rst_n;
  logic in_valid;
  eq_beat_t in_beat;
  sym_tag_t in_tag;
  logic tvalid;
  logic tready;
  logic [AXIS_OUT_W-1:0] tdata;
  logic tuser;
  logic tlast;
  logic [$clog2(NMAX + 2):0] free;
  logic ev_drop;
  hold_t hold;

  always #5 clk = ~clk;

  erd_out_formal #(
      .NMAX  (NMAX),
      .TAGGED(TAGGED)
  ) u_wrap (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_purge  (1'b0),
      .i_valid  (in_valid),
      .i_beat   (in_beat),
      .i_tag    (in_tag),
      .o_tvalid (tvalid),
      .i_tready (tready),
      .o_tdata  (tdata),
      .o_tuser  (tuser),
      .o_tlast  (tlast),
      .o_ev_drop(ev_drop),
      .o_free   (free),
      .o_hold   (hold)
  );

  // Resets in mid-traffic only with +resets
  logic mid_resets;

  // Payload of every symbol sent, by index
  logic [CSI_W+2*OUT_W-1:0] sent[int][];

  int unsigned cycle;
  int unsigned count;
  int unsigned length;
  logic [SYM_IDX_W-1:0] index;
  mode_e mode;
  logic [1:0] banks;
  logic [11:0] header_bits;
  int unsigned stall;
  int unsigned symbols_in;
  int unsigned symbols_out;
  int unsigned drops;
  int unsigned mismatches;
  int unsigned out_index;
  int unsigned out_count;

  // A tagged build carries the symbol index in I and Q and no CSI
  function automatic logic [CSI_W+2*OUT_W-1:0] payload(logic [SYM_IDX_W-1:0] symbol);
    if (TAGGED) begin
      return (CSI_W + 2 * OUT_W)'(symbol);
    end
    return (CSI_W + 2 * OUT_W)'({$urandom, $urandom});
  endfunction

  // Input side: whole symbols with random gaps, mostly 2K. The small build
  // also sends 8K symbols, which fit only an empty buffer.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= cycle > 3 && !(mid_resets && cycle % RESET_EVERY < 2);
    in_valid <= 1'b0;
    if (!rst_n) begin
      count <= 0;
    end else if ($urandom_range(0, 9) < 8) begin
      logic [CSI_W+2*OUT_W-1:0] word;
      mode_e beat_mode;
      int unsigned beat_length;
      logic [SYM_IDX_W-1:0] beat_index;
      logic [1:0] beat_banks;
      logic [11:0] beat_header;
      int unsigned pick;
      beat_mode   = mode;
      beat_length = length;
      beat_index  = index;
      beat_banks  = banks;
      beat_header = header_bits;
      if (count == 0) begin
        pick = $urandom_range(0, 9);
        case (pick)
          0: beat_mode = MODE_4K;
          1: beat_mode = TAGGED ? MODE_8K : MODE_2K;
          default: beat_mode = MODE_2K;
        endcase
        beat_length = carriers(beat_mode);
        beat_index  = index + SYM_IDX_W'($urandom_range(1, 3));
        beat_banks  = 2'($urandom);
        beat_header = 12'($urandom) & {1'b0, {11{1'b1}}};
        if ($urandom_range(0, 19) == 0) begin
          beat_header[11] = 1'b1;
        end
        banks <= beat_banks;
        header_bits <= beat_header;
        mode <= beat_mode;
        length <= beat_length;
        index <= beat_index;
        sent[int'(beat_index)] = new[beat_length];
        symbols_in <= symbols_in + 1;
      end
      word = payload(beat_index);
      sent[int'(beat_index)][count] = word;
      in_valid <= 1'b1;
      in_beat <= '{
          re: word[OUT_W-1:0],
          im: word[2*OUT_W-1:OUT_W],
          csi: word[CSI_W+2*OUT_W-1:2*OUT_W],
          carrier: BIN_W'(count),
          first: count == 0,
          last: count + 1 == beat_length
      };
      in_tag <= '0;
      in_tag.guard <= guard_e'(beat_header[1:0]);
      in_tag.epoch <= beat_header[9:2];
      in_tag.gap <= beat_header[10];
      in_tag.drop <= beat_header[11];
      in_tag.index <= beat_index;
      in_tag.mode <= beat_mode;
      in_tag.bank <= beat_banks[0];
      in_tag.map_bank <= beat_banks[1];
      count <= (count + 1 == beat_length) ? 0 : count + 1;
    end
  end

  // Output side: random backpressure with long stalls now and then
  always @(posedge clk) begin
    if (stall != 0) begin
      stall  <= stall - 1;
      tready <= 1'b0;
    end else if ($urandom_range(0, 9999) == 0) begin
      stall  <= $urandom_range(2000, 5000);
      tready <= 1'b0;
    end else begin
      tready <= $urandom_range(0, 3) != 0;
    end
    if (ev_drop) begin
      drops <= drops + 1;
    end
    if (tvalid && tready) begin
      if (tuser) begin
        out_index   <= int'(tdata[HDR_INDEX_LSB+:SYM_IDX_W]);
        out_count   <= 0;
        symbols_out <= symbols_out + 1;
      end else begin
        if (!sent.exists(
                out_index
            ) || tdata[CAR_I_LSB+:OUT_W] != sent[out_index][out_count][OUT_W-1:0] ||
                tdata[CAR_Q_LSB+:OUT_W] != sent[out_index][out_count][2*OUT_W-1:OUT_W] || tdata[
                CAR_CSI_LSB+:CSI_W] != sent[out_index][out_count][CSI_W+2*OUT_W-1:2*OUT_W]) begin
          mismatches <= mismatches + 1;
        end
        out_count <= out_count + 1;
        if (tlast) begin
          sent.delete(out_index);
        end
      end
    end
  end

  initial begin
    void'($urandom(5));
    mid_resets = $test$plusargs("resets");
    cycle = 0;
    count = 0;
    length = 0;
    index = '0;
    mode = MODE_2K;
    banks = '0;
    header_bits = '0;
    stall = 0;
    symbols_in = 0;
    symbols_out = 0;
    drops = 0;
    mismatches = 0;
    out_index = 0;
    out_count = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    tready = 1'b0;
    wait (cycle == CYCLES);
    $display("symbols_in %0d symbols_out %0d drops %0d mismatches %0d", symbols_in, symbols_out,
             drops, mismatches);
    if (symbols_out > 20 && drops > 2 && mismatches == 0) begin
      $display("RESULT PASS");
    end else begin
      $display("RESULT FAIL too few symbols or drops, or carrier data mismatches");
    end
    $finish;
  end

endmodule
