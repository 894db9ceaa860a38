// Output framer and symbol buffer. Every symbol becomes a header word and K
// carrier words in a buffer of two single-port banks split by address parity,
// and a small prefetch FIFO feeds the 48-bit output stream from it. At the
// first beat a symbol is admitted only if all K + 1 words fit in the free
// space, and otherwise it is dropped whole and flagged in the next header. A
// symbol is read out only once its last carrier is in, so a flush can still
// take back the one being written and skip the ones already on their way.
// A purge drops, counts and flags every symbol whose header has not been
// presented on the stream, and keeps the rest of the one already presented.
module erd_out
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192,
    localparam int unsigned OUT_FREE_W = $clog2(NMAX + 2) + 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    // Sink stopped in sleep
    input  logic                      i_purge,
    // Start of every symbol that pass 2 sends towards us
    input  logic                      i_sym_start,
    // Equalized carriers
    input  logic                      i_valid,
    input  eq_beat_t                  i_beat,
    input  sym_tag_t                  i_tag,
    // Output stream
    output logic                      o_tvalid,
    input  logic                      i_tready,
    output logic     [AXIS_OUT_W-1:0] o_tdata,
    output logic                      o_tuser,
    output logic                      o_tlast,
    output logic                      o_ev_drop,
    // Free words of the buffer, header included
    output logic     [OUT_FREE_W-1:0] o_free,
    output hold_t                     o_hold
);

  // Buffer geometry
  localparam int unsigned DEPTH = NMAX;
  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned BANK_DEPTH = DEPTH / 2;
  localparam int unsigned BANK_AW = AW - 1;
  localparam int unsigned USED_W = AW + 1;

  // The bits above the carrier index are zero on the stream, so the buffer
  // keeps the header and last marks there.
  localparam int unsigned WORD_USER_BIT = AXIS_OUT_W - 1;
  localparam int unsigned WORD_LAST_BIT = AXIS_OUT_W - 2;

  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_AW = $clog2(PREFETCH_DEPTH);
  localparam int unsigned PREFETCH_CW = $clog2(PREFETCH_DEPTH + 1);

  // Symbols that can sit in the buffer at once, one more for the prefetch
  // tail and one more for the symbol being written
  localparam int unsigned SYMBOLS = DEPTH / (carriers(MODE_2K) + 1) + 2;
  localparam int unsigned SYMBOL_AW = $clog2(SYMBOLS);
  localparam int unsigned SYMBOL_CW = $clog2(SYMBOLS + 1);

  typedef logic [AXIS_OUT_W-1:0] word_t;

  typedef struct packed {
    logic bank;
    logic map_bank;
  } sym_banks_t;

  // Tag fields that reach the header or the bank holds
  typedef struct packed {
    logic [SYM_IDX_W-1:0] index;
    logic [EPOCH_W-1:0]   epoch;
    logic                 bank;
    logic                 map_bank;
    mode_e                mode;
    guard_e               guard;
    logic                 gap;
    logic                 drop;
  } head_tag_t;

  // Words a symbol needs, header included
  function automatic logic [USED_W-1:0] symbol_words(mode_e mode);
    case (mode)
      MODE_2K: return USED_W'(carriers(MODE_2K) + 1);
      MODE_4K: return USED_W'(carriers(MODE_4K) + 1);
      default: return USED_W'(carriers(MODE_8K) + 1);
    endcase
  endfunction

  // Highest fill level at which a symbol of this mode still fits
  function automatic logic [USED_W-1:0] fill_limit(mode_e mode);
    int unsigned words;
    case (mode)
      MODE_2K: words = carriers(MODE_2K) + 1;
      MODE_4K: words = carriers(MODE_4K) + 1;
      default: words = carriers(MODE_8K) + 1;
    endcase
    return (words <= DEPTH) ? USED_W'(DEPTH - words) : '0;
  endfunction

  function automatic logic mode_fits(mode_e mode);
    case (mode)
      MODE_2K: return carriers(MODE_2K) + 1 <= DEPTH;
      MODE_4K: return carriers(MODE_4K) + 1 <= DEPTH;
      default: return carriers(MODE_8K) + 1 <= DEPTH;
    endcase
  endfunction

  // Input register
  logic in_valid_r;
  eq_beat_t in_beat_r;
  head_tag_t in_tag_r;

  // Admission
  logic in_symbol_r;
  logic in_first;
  logic skip;
  logic admit;
  logic drop;
  logic complete;
  logic take_back;
  logic [1:0] upstream_r;
  logic [1:0] discard_r;
  logic [AW-1:0] symbol_ptr_r;
  logic [USED_W-1:0] symbol_words_r;
  logic [USED_W-1:0] written_r;
  logic drop_pending_r;
  logic purge_any;
  logic [USED_W-1:0] used_r;
  logic [USED_W-1:0] used_nxt;
  logic [OUT_FREE_W-1:0] free_r;

  // Buffer writes
  word_t header_word;
  word_t carrier_word;
  logic write_carrier;
  logic [AW-1:0] wr_ptr_r;
  logic [AW-1:0] carrier_addr;
  logic [1:0] bank_we;
  logic [1:0][BANK_AW-1:0] bank_wr_addr;
  word_t [1:0] bank_wdata;
  logic [1:0] write_count;
  logic [USED_W-1:0] avail_r;

  // Buffer reads
  logic rd_issue;
  logic [AW-1:0] rd_ptr_r;
  logic rd_inflight_r;
  logic rd_bank_r;
  word_t [1:0] bank_rdata;

  // Prefetch FIFO
  word_t prefetch_r[PREFETCH_DEPTH];
  logic [PREFETCH_AW-1:0] prefetch_wr_r;
  logic [PREFETCH_AW-1:0] prefetch_rd_r;
  logic [PREFETCH_CW-1:0] prefetch_count_r;
  word_t out_word;
  logic out_pop;

  // Symbols in the buffer
  sym_banks_t symbol_banks_r[SYMBOLS];
  logic [SYMBOL_AW-1:0] symbol_wr_r;
  logic [SYMBOL_AW-1:0] symbol_rd_r;
  logic [SYMBOL_CW-1:0] symbol_count_r;
  logic symbol_leave;
  logic [SYMBOL_CW-1:0] purge_drops;
  logic [SYMBOL_CW-1:0] drops_left_r;

  // Symbol on the stream
  logic [USED_W-1:0] out_left_r;
  logic presented;
  logic [USED_W-1:0] keep_words;
  logic [PREFETCH_CW-1:0] fifo_words;
  logic signed [USED_W:0] keep_excess;
  logic [USED_W-1:0] keep_ram;
  logic [PREFETCH_CW-1:0] keep_unread;

  // The kind, window shift and exponent of a tag end their use upstream
  logic unused_tag;
  assign unused_tag = ^{i_tag.kind, i_tag.shift, i_tag.exponent};

  // Input register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_beat_r <= i_beat;
    end
    if (i_valid && i_beat.first) begin
      in_tag_r <= '{
          index: i_tag.index,
          epoch: i_tag.epoch,
          bank: i_tag.bank,
          map_bank: i_tag.map_bank,
          mode: i_tag.mode,
          guard: i_tag.guard,
          gap: i_tag.gap,
          drop: i_tag.drop
      };
    end
  end

  // Whole-symbol admission. Beats that arrive outside an admitted symbol,
  // such as the tail of a symbol cut by a reset, are ignored.
  assign in_first = in_valid_r && in_beat_r.first;
  assign skip = in_first && (i_flush || discard_r != '0);
  assign admit = in_first && !skip && !i_purge && mode_fits(
      in_tag_r.mode
  ) && used_r <= fill_limit(
      in_tag_r.mode
  );
  assign drop = in_first && !skip && !admit;
  assign write_carrier = in_valid_r && !i_flush && !i_purge
      && (admit || (in_symbol_r && !in_beat_r.first));
  assign complete = write_carrier && in_beat_r.last;
  assign take_back = i_flush && in_symbol_r;

  // Symbols flushed upstream still arrive. We count every symbol that pass 2
  // starts until its first beat gets here, and at a flush all of those are
  // marked to be skipped.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upstream_r <= '0;
      discard_r  <= '0;
    end else begin
      upstream_r <= upstream_r + 2'(i_sym_start) - 2'(in_first);
      if (i_flush) begin
        discard_r <= upstream_r + 2'(i_sym_start) - 2'(in_first);
      end else if (skip) begin
        discard_r <= discard_r - 1'b1;
      end
    end
  end

  // Purge drops
  // A purge can drop several symbols, so their OUT_DROP events go out one per
  // clock, and an admission drop in the same clock goes first. The presented
  // symbol is kept, and a symbol that a flush takes back is not counted.
  assign purge_drops = symbol_count_r - SYMBOL_CW'(take_back) - SYMBOL_CW'(presented);
  assign purge_any   = i_purge && purge_drops != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drops_left_r <= '0;
    end else begin
      drops_left_r <= drops_left_r - SYMBOL_CW'(!drop && drops_left_r != '0)
          + (i_purge ? purge_drops : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_symbol_r    <= 1'b0;
      drop_pending_r <= 1'b0;
      o_ev_drop      <= 1'b0;
    end else begin
      o_ev_drop <= drop || drops_left_r != '0;
      if (i_flush || i_purge) begin
        in_symbol_r <= 1'b0;
      end else if (in_first) begin
        in_symbol_r <= admit && !in_beat_r.last;
      end else if (in_valid_r && in_beat_r.last) begin
        in_symbol_r <= 1'b0;
      end
      if (drop || purge_any) begin
        drop_pending_r <= 1'b1;
      end else if (admit) begin
        drop_pending_r <= 1'b0;
      end
    end
  end

  // Header and carrier words
  always_comb begin
    header_word = '0;
    header_word[WORD_USER_BIT] = 1'b1;
    header_word[HDR_INDEX_LSB+:SYM_IDX_W] = in_tag_r.index;
    header_word[HDR_MODE_LSB+:2] = in_tag_r.mode;
    header_word[HDR_GUARD_LSB+:2] = in_tag_r.guard;
    header_word[HDR_EPOCH_LSB+:EPOCH_W] = in_tag_r.epoch;
    header_word[HDR_GAP_BIT] = in_tag_r.gap;
    header_word[HDR_DROP_BIT] = in_tag_r.drop || drop_pending_r;

    carrier_word = '0;
    carrier_word[WORD_LAST_BIT] = in_beat_r.last;
    carrier_word[CAR_I_LSB+:OUT_W] = in_beat_r.re;
    carrier_word[CAR_Q_LSB+:OUT_W] = in_beat_r.im;
    carrier_word[CAR_CSI_LSB+:CSI_W] = in_beat_r.csi;
    carrier_word[CAR_INDEX_LSB+:BIN_W] = in_beat_r.carrier;
  end

  // Bank writes. An admitted first beat writes its header and its carrier in
  // the same clock, one into each bank.
  assign carrier_addr = admit ? wr_ptr_r + 1'b1 : wr_ptr_r;

  always_comb begin
    bank_we      = '0;
    bank_wr_addr = '0;
    bank_wdata   = '0;
    if (write_carrier) begin
      bank_we[carrier_addr[0]]      = 1'b1;
      bank_wr_addr[carrier_addr[0]] = carrier_addr[AW-1:1];
      bank_wdata[carrier_addr[0]]   = carrier_word;
    end
    if (admit) begin
      bank_we[wr_ptr_r[0]]      = 1'b1;
      bank_wr_addr[wr_ptr_r[0]] = wr_ptr_r[AW-1:1];
      bank_wdata[wr_ptr_r[0]]   = header_word;
    end
  end

  assign write_count = 2'(admit) + 2'(write_carrier);

  // Buffer reads, whenever the bank is free and the prefetch FIFO has room
  assign rd_issue = avail_r != '0 && !i_purge && !bank_we[rd_ptr_r[0]]
      && 32'(prefetch_count_r) + 32'(rd_inflight_r) < PREFETCH_DEPTH;

  // Fill levels. used_r counts words admitted and not yet read, so it
  // includes words reserved for the rest of the symbol being written. avail_r
  // counts the words of complete symbols not yet read.
  assign used_nxt = used_r + (admit ? symbol_words(
      in_tag_r.mode
  ) : '0) - USED_W'(rd_issue) - (take_back ? symbol_words_r : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_purge || complete) begin
      written_r <= '0;
    end else begin
      written_r <= written_r + USED_W'(write_count);
    end
  end

  always_ff @(posedge i_clk) begin
    if (admit) begin
      symbol_ptr_r   <= wr_ptr_r;
      symbol_words_r <= symbol_words(in_tag_r.mode);
    end
  end

  // Rest of the presented symbol, which a purge keeps. Words of later symbols
  // that the prefetch has already read are given back by moving the read
  // pointer back over them.
  assign presented = o_tvalid || out_left_r != '0;
  assign keep_words = (out_left_r != '0) ? out_left_r : presented ? symbol_words(
      mode_e'(out_word[HDR_MODE_LSB+:2])
  ) : '0;
  assign fifo_words = prefetch_count_r + PREFETCH_CW'(rd_inflight_r);
  assign keep_excess = $signed({1'b0, keep_words}) - $signed((USED_W + 1)'(fifo_words));
  assign keep_ram = (keep_excess > 0) ? USED_W'(keep_excess) : '0;
  assign keep_unread = (keep_excess < 0) ? PREFETCH_CW'(-keep_excess) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      used_r        <= '0;
      free_r        <= OUT_FREE_W'(DEPTH);
      avail_r       <= '0;
      rd_inflight_r <= 1'b0;
    end else if (i_purge) begin
      wr_ptr_r      <= rd_ptr_r + AW'(keep_excess);
      rd_ptr_r      <= rd_ptr_r - AW'(keep_unread);
      used_r        <= keep_ram;
      free_r        <= OUT_FREE_W'(DEPTH) - OUT_FREE_W'(keep_ram);
      avail_r       <= keep_ram;
      rd_inflight_r <= 1'b0;
    end else begin
      wr_ptr_r <= take_back ? symbol_ptr_r : wr_ptr_r + AW'(write_count);
      rd_ptr_r <= rd_ptr_r + AW'(rd_issue);
      used_r <= used_nxt;
      free_r <= OUT_FREE_W'(DEPTH) - OUT_FREE_W'(used_nxt);
      avail_r <= avail_r + (complete ? written_r + USED_W'(write_count) : '0) - USED_W'(rd_issue);
      rd_inflight_r <= rd_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_issue) begin
      rd_bank_r <= rd_ptr_r[0];
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic read_here;

    assign read_here = rd_issue && rd_ptr_r[0] == 1'(bank);

    erd_ram_sp #(
        .WIDTH(AXIS_OUT_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_we[bank] || read_here),
        .i_we   (bank_we[bank]),
        .i_addr (bank_we[bank] ? bank_wr_addr[bank] : rd_ptr_r[AW-1:1]),
        .i_wdata(bank_wdata[bank]),
        .o_rdata(bank_rdata[bank])
    );
  end

  // Prefetch FIFO
  assign out_pop = o_tvalid && i_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefetch_wr_r    <= '0;
      prefetch_rd_r    <= '0;
      prefetch_count_r <= '0;
    end else begin
      prefetch_wr_r <= prefetch_wr_r + PREFETCH_AW'(rd_inflight_r)
          - (i_purge ? PREFETCH_AW'(keep_unread) : '0);
      if (out_pop) begin
        prefetch_rd_r <= prefetch_rd_r + 1'b1;
      end
      prefetch_count_r <= fifo_words - PREFETCH_CW'(out_pop) - (i_purge ? keep_unread : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_inflight_r) begin
      prefetch_r[prefetch_wr_r] <= bank_rdata[rd_bank_r];
    end
  end

  assign out_word = prefetch_r[prefetch_rd_r];
  assign o_tvalid = prefetch_count_r != '0;
  assign o_tuser  = out_word[WORD_USER_BIT];
  assign o_tlast  = out_word[WORD_LAST_BIT];

  always_comb begin
    o_tdata = out_word;
    o_tdata[WORD_USER_BIT] = 1'b0;
    o_tdata[WORD_LAST_BIT] = 1'b0;
  end

  // Words of the symbol on the stream not yet taken, once its header has gone.
  // A purge keeps words by this count rather than by tlast, so that it can never
  // take the beat on the stream away.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_left_r <= '0;
    end else if (out_pop) begin
      out_left_r <= keep_words - 1'b1;
    end
  end

  // Banks of the symbols in the buffer, from admission to their last beat
  assign symbol_leave = out_pop && o_tlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      symbol_wr_r    <= '0;
      symbol_rd_r    <= '0;
      symbol_count_r <= '0;
    end else if (i_purge) begin
      symbol_wr_r    <= symbol_rd_r;
      symbol_count_r <= '0;
      if (presented && !symbol_leave) begin
        symbol_wr_r    <= (32'(symbol_rd_r) == SYMBOLS - 1) ? '0 : symbol_rd_r + 1'b1;
        symbol_count_r <= SYMBOL_CW'(1);
      end else if (symbol_leave) begin
        symbol_wr_r <= (32'(symbol_rd_r) == SYMBOLS - 1) ? '0 : symbol_rd_r + 1'b1;
        symbol_rd_r <= (32'(symbol_rd_r) == SYMBOLS - 1) ? '0 : symbol_rd_r + 1'b1;
      end
    end else begin
      if (admit) begin
        symbol_wr_r <= (32'(symbol_wr_r) == SYMBOLS - 1) ? '0 : symbol_wr_r + 1'b1;
      end else if (take_back) begin
        symbol_wr_r <= (symbol_wr_r == '0) ? SYMBOL_AW'(SYMBOLS - 1) : symbol_wr_r - 1'b1;
      end
      if (symbol_leave) begin
        symbol_rd_r <= (32'(symbol_rd_r) == SYMBOLS - 1) ? '0 : symbol_rd_r + 1'b1;
      end
      symbol_count_r <= symbol_count_r + SYMBOL_CW'(admit) - SYMBOL_CW'(symbol_leave)
          - SYMBOL_CW'(take_back);
    end
  end

  always_ff @(posedge i_clk) begin
    if (admit) begin
      symbol_banks_r[symbol_wr_r] <= '{bank: in_tag_r.bank, map_bank: in_tag_r.map_bank};
    end
  end

  always_comb begin
    logic [SYMBOL_AW-1:0] entry;
    o_hold = '0;
    entry  = symbol_rd_r;
    for (int count = 0; count < SYMBOLS; count++) begin
      if (count < 32'(symbol_count_r)) begin
        o_hold.bank[symbol_banks_r[entry].bank]         = 1'b1;
        o_hold.map_bank[symbol_banks_r[entry].map_bank] = 1'b1;
      end
      entry = (32'(entry) == SYMBOLS - 1) ? '0 : entry + 1'b1;
    end
  end

  assign o_free = free_r;

`ifndef SYNTHESIS
  // Output framing, tracked from the stream alone
  logic out_in_symbol_r;
  logic [BIN_W:0] out_carriers_r;
  logic [BIN_W:0] out_expected_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_in_symbol_r <= 1'b0;
      out_carriers_r  <= '0;
    end else if (out_pop) begin
      if (o_tuser) begin
        out_in_symbol_r <= 1'b1;
        out_carriers_r  <= '0;
        out_expected_r  <= (BIN_W + 1)'(carriers(mode_e'(o_tdata[HDR_MODE_LSB+:2])));
      end else begin
        out_carriers_r <= out_carriers_r + 1'b1;
        if (o_tlast) begin
          out_in_symbol_r <= 1'b0;
        end
      end
    end
  end

  // Index of every symbol in the buffer, in admission order
  logic [SYM_IDX_W-1:0] symbol_index_r[SYMBOLS];

  always_ff @(posedge i_clk) begin
    if (admit) begin
      symbol_index_r[symbol_wr_r] <= in_tag_r.index;
    end
  end

  a_axis_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tvalid && !i_tready |=> o_tvalid && $stable(
      o_tdata
  ) && $stable(
      o_tuser
  ) && $stable(
      o_tlast
  ))
  else $error("erd_out: output changed before it was accepted");

  a_header_between_symbols :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tvalid && o_tuser |-> !out_in_symbol_r && !o_tlast)
  else $error("erd_out: header inside a symbol");

  a_carrier_inside_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tvalid && !o_tuser |-> out_in_symbol_r)
  else $error("erd_out: carrier beat without a header");

  a_tlast_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_pop && !o_tuser |->
                   o_tlast == (out_carriers_r + 1'b1 == out_expected_r))
  else $error("erd_out: tlast not on exactly the last carrier of the symbol");

  a_header_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_pop && o_tuser |-> symbol_count_r != '0 &&
                   o_tdata[HDR_INDEX_LSB+:SYM_IDX_W] == symbol_index_r[symbol_rd_r])
  else $error("erd_out: header %0d is not the oldest symbol in the buffer", o_tdata[HDR_INDEX_LSB+:SYM_IDX_W]);

  a_carrier_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_pop && !o_tuser |-> (BIN_W + 1)'(o_tdata[CAR_INDEX_LSB+:BIN_W]) == out_carriers_r)
  else $error("erd_out: carrier %0d out of sequence", o_tdata[CAR_INDEX_LSB+:BIN_W]);

  a_not_over_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(used_r) <= DEPTH && avail_r <= used_r)
  else $error("erd_out: buffer over-full");

  a_free_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(o_free) <= DEPTH && 32'(o_free) + 32'(used_r) == DEPTH)
  else $error("erd_out: free count %0d does not match the fill %0d", o_free, used_r);

  a_free_covers_admit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_first && !skip && mode_fits(
      in_tag_r.mode
  ) |-> admit == (32'(o_free) >= 32'(symbol_words(
      in_tag_r.mode
  ))))
  else $error("erd_out: admission disagrees with the free count");

  a_prefetch_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(prefetch_count_r) <= PREFETCH_DEPTH)
  else $error("erd_out: prefetch FIFO overflow");

  a_symbol_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   admit |-> 32'(symbol_count_r) < SYMBOLS || symbol_leave)
  else $error("erd_out: too many symbols in the buffer");

  a_write_one_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   admit && write_carrier |-> carrier_addr[0] != wr_ptr_r[0])
  else $error("erd_out: header and carrier in the same bank");

  a_no_read_of_partial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(avail_r) + 32'(written_r) <= 32'(used_r))
  else $error("erd_out: words of an unfinished symbol offered for reading");

  a_take_back_unread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take_back |-> written_r <= symbol_words_r && symbol_count_r != '0)
  else $error("erd_out: flushed symbol already partly read");

  a_skip_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   in_first |-> upstream_r != '0 || i_sym_start)
  else $error("erd_out: symbol arrived that pass 2 never started");

  a_drops_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(drops_left_r) + 32'(symbol_count_r) <= SYMBOLS)
  else $error("erd_out: more drops owed than symbols the buffer can hold");

  a_purge_keeps_presented :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_purge && presented && !symbol_leave |=> symbol_count_r == SYMBOL_CW'(1)
                   && 32'(prefetch_count_r) + 32'(avail_r) == $past(
      32'(keep_words) - 32'(out_pop)
  ))
  else $error("erd_out: purge did not keep exactly the rest of the presented symbol");

  a_purge_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_purge && !(presented && !symbol_leave) |=> symbol_count_r == '0
                   && used_r == '0 && !o_tvalid)
  else $error("erd_out: purge left words of a symbol that was not presented");

  a_symbol_count_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (out_left_r != '0) == out_in_symbol_r && (!out_in_symbol_r ||
                   32'(out_left_r) == 32'(out_expected_r) - 32'(out_carriers_r)))
  else $error("erd_out: word count of the symbol on the stream disagrees with its framing");

  a_input_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_first |-> !in_symbol_r)
  else $error("erd_out: new symbol started before the last beat of the previous one");
`endif

endmodule
