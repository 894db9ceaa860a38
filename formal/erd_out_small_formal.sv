// erd_out in a small build, with the invariants that make its order proof inductive
module erd_out_small_formal
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 16,
    localparam int unsigned OUT_FREE_W = $clog2(NMAX + 2) + 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  logic                      i_purge,
    input  logic                      i_sym_start,
    input  logic                      i_valid,
    input  eq_beat_t                  i_beat,
    input  sym_tag_t                  i_tag,
    output logic                      o_tvalid,
    input  logic                      i_tready,
    output logic     [AXIS_OUT_W-1:0] o_tdata,
    output logic                      o_tuser,
    output logic                      o_tlast,
    output logic                      o_ev_drop,
    output logic     [OUT_FREE_W-1:0] o_free,
    output hold_t                     o_hold
);

  erd_out #(
      .NMAX(NMAX)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_valid),
      .i_beat     (i_beat),
      .i_tag      (i_tag),
      .i_flush    (i_flush),
      .i_purge    (i_purge),
      .i_sym_start(i_sym_start),
      .o_tvalid   (o_tvalid),
      .i_tready   (i_tready),
      .o_tdata    (o_tdata),
      .o_tuser    (o_tuser),
      .o_tlast    (o_tlast),
      .o_ev_drop  (o_ev_drop),
      .o_free     (o_free),
      .o_hold     (o_hold)
  );

  erd_out_props #(
      .NMAX  (NMAX),
      .TAGGED(1'b1)
  ) u_props (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_purge    (i_purge),
      .i_sym_start(i_sym_start),
      .i_valid    (i_valid),
      .i_beat     (i_beat),
      .i_tag      (i_tag),
      .i_tvalid   (o_tvalid),
      .i_tready   (i_tready),
      .i_tdata    (o_tdata),
      .i_tuser    (o_tuser),
      .i_tlast    (o_tlast),
      .i_ev_drop  (o_ev_drop),
      .i_free     (o_free),
      .i_hold     (o_hold)
  );

`ifdef FORMAL
  localparam int unsigned DEPTH = NMAX;
  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_AW = $clog2(PREFETCH_DEPTH);
  localparam int unsigned SYMBOLS = DEPTH / (carriers(MODE_2K) + 1) + 2;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_AW = $clog2(QUEUE_DEPTH);
  localparam int unsigned BEAT_W = BIN_W + 1;
  localparam int unsigned TAG_W = 2 * OUT_W;
  localparam int unsigned WORDS = PREFETCH_DEPTH + 1 + DEPTH;

  typedef logic [AXIS_OUT_W-1:0] word_t;

  function automatic logic [BEAT_W-1:0] carrier_count(mode_e mode);
    case (mode)
      MODE_2K: return BEAT_W'(carriers(MODE_2K));
      MODE_4K: return BEAT_W'(carriers(MODE_4K));
      default: return BEAT_W'(carriers(MODE_8K));
    endcase
  endfunction

  // Words on their way out, oldest first: the prefetch FIFO, the read in
  // flight and the buffer from the read pointer, up to the last word written
  // of the symbol being written
  word_t words[WORDS];
  logic [WORDS-1:0] word_valid;

  always_comb begin
    for (int slot = 0; slot < PREFETCH_DEPTH; slot++) begin
      words[slot] = u_dut.prefetch_r[PREFETCH_AW'(u_dut.prefetch_rd_r+slot)];
      word_valid[slot] = slot < 32'(u_dut.prefetch_count_r);
    end
    words[PREFETCH_DEPTH] = u_dut.bank_rdata[u_dut.rd_bank_r];
    word_valid[PREFETCH_DEPTH] = u_dut.rd_inflight_r;
    for (int slot = 0; slot < DEPTH; slot++) begin
      logic [AW-1:0] address;
      address = u_dut.rd_ptr_r + AW'(slot);
      words[PREFETCH_DEPTH+1+slot] = address[0] ?
          u_dut.g_bank[1].u_ram.g_flop.mem[address[AW-1:1]] :
          u_dut.g_bank[0].u_ram.g_flop.mem[address[AW-1:1]];
      word_valid[PREFETCH_DEPTH+1+slot] = slot < 32'(u_dut.avail_r) + 32'(u_dut.written_r);
    end
  end

  // Admitted symbols without a header out yet, with the one pushed now
  typedef struct packed {
    logic [SYM_IDX_W-1:0] index;
    mode_e                mode;
    guard_e               guard;
    logic [EPOCH_W-1:0]   epoch;
    logic                 gap;
    logic                 drop;
    logic                 bank;
    logic                 map_bank;
  } entry_t;

  entry_t entries[QUEUE_DEPTH+1];
  int unsigned entry_count;

  always_comb begin
    for (int count = 0; count < QUEUE_DEPTH; count++) begin
      entries[count] = u_props.queue_r[QUEUE_AW'(u_props.queue_rd_r+count)];
    end
    entries[QUEUE_DEPTH] = u_props.push_entry;
    entry_count = 32'(u_props.queue_count_r) + 32'(u_props.push);
    if (u_props.push) begin
      entries[u_props.queue_count_r] = u_props.push_entry;
    end
  end

  // Walk the words from the framing state of the stream and check that they
  // are the rest of the current symbol and the admitted symbols in order
  logic walk_ok;
  logic walk_in_symbol;
  logic [BEAT_W-1:0] walk_count;
  logic [BEAT_W-1:0] walk_expected;
  logic [SYM_IDX_W-1:0] walk_index;
  logic walk_index_valid;
  int unsigned walk_headers;
  int unsigned fifo_headers;

  always_comb begin
    walk_ok = 1'b1;
    walk_in_symbol = u_props.out_in_symbol_r;
    walk_count = u_props.out_count_r;
    walk_expected = u_props.out_expected_r;
    walk_index = u_props.out_index_r;
    walk_index_valid = u_props.out_index_valid_r;
    walk_headers = '0;
    fifo_headers = '0;
    for (int slot = 0; slot < WORDS; slot++) begin
      if (slot == PREFETCH_DEPTH + 1) begin
        fifo_headers = walk_headers;
      end
      if (word_valid[slot]) begin
        word_t  word;
        entry_t entry;
        word  = words[slot];
        entry = entries[walk_headers];
        if (word[AXIS_OUT_W-1]) begin
          walk_ok = walk_ok && !walk_in_symbol && !word[AXIS_OUT_W-2] &&
              walk_headers < entry_count &&
              word[HDR_INDEX_LSB+:SYM_IDX_W] == entry.index &&
              word[HDR_MODE_LSB+:2] == entry.mode &&
              word[HDR_GUARD_LSB+:2] == entry.guard &&
              word[HDR_EPOCH_LSB+:EPOCH_W] == entry.epoch &&
              word[HDR_GAP_BIT] == entry.gap && word[HDR_DROP_BIT] == entry.drop &&
              (!walk_index_valid || entry.index > walk_index);
          walk_in_symbol = 1'b1;
          walk_count = '0;
          walk_expected = carrier_count(entry.mode);
          walk_index = entry.index;
          walk_index_valid = 1'b1;
          walk_headers = walk_headers + 1;
        end else begin
          walk_ok = walk_ok && walk_in_symbol &&
              BEAT_W'(word[CAR_INDEX_LSB+:BIN_W]) == walk_count &&
              word[AXIS_OUT_W-2] == (walk_count + 1'b1 == walk_expected) &&
              word[CAR_I_LSB+:TAG_W] == TAG_W'(walk_index);
          walk_count = walk_count + 1'b1;
          if (word[AXIS_OUT_W-2]) begin
            walk_in_symbol = 1'b0;
          end
        end
      end
    end
  end

  // Input side: the beat in the input register against the input framing
  logic [BEAT_W-1:0] in_carriers;
  logic [BEAT_W-1:0] in_last_carrier;
  logic in_register_ok;

  assign in_carriers = carrier_count(u_props.in_mode_r);
  assign in_last_carrier = (u_props.in_count_r == '0) ? in_carriers - 1'b1 : u_props.in_count_r - 1'b1;
  assign in_register_ok = !u_dut.in_valid_r || (u_props.in_index_valid_r &&
      BEAT_W'(u_dut.in_beat_r.carrier) == in_last_carrier &&
      u_dut.in_beat_r.first == (in_last_carrier == '0) &&
      u_dut.in_beat_r.last == (u_props.in_count_r == '0) &&
      {u_dut.in_beat_r.im, u_dut.in_beat_r.re} == TAG_W'(u_props.in_index_r) &&
      u_dut.in_beat_r.csi == '0);

  // Symbol being written: the walk ends inside it, at the carrier in the
  // input register or the next one to arrive. Its words lie past avail_r and
  // its whole size stays reserved in used_r until it is complete.
  logic [BEAT_W-1:0] written;
  logic writer_ok;

  assign written = u_dut.in_valid_r ? in_last_carrier : u_props.in_count_r;
  assign writer_ok = u_dut.in_symbol_r ?
      (written != '0 && walk_in_symbol && walk_index == u_props.in_index_r && walk_expected == in_carriers &&
       walk_count == written && u_props.in_index_valid_r &&
       32'(u_dut.written_r) == 32'(written) + 1 &&
       32'(u_dut.symbol_words_r) == 32'(in_carriers) + 1 &&
       32'(u_dut.used_r) - 32'(u_dut.avail_r) == 32'(in_carriers) + 1 &&
       u_dut.wr_ptr_r - u_dut.symbol_ptr_r == AW'(u_dut.written_r)) :
      (!walk_in_symbol && u_dut.used_r == u_dut.avail_r && u_dut.written_r == '0);

  // Banks of the symbols in the buffer, on the stream first
  logic ring_ok;

  always_comb begin
    logic [$clog2(SYMBOLS)-1:0] position;
    ring_ok  = 32'(u_dut.symbol_count_r) == 32'(entry_count) + 32'(u_props.out_in_symbol_r);
    position = u_dut.symbol_rd_r;
    for (int count = 0; count < SYMBOLS; count++) begin
      if (count < 32'(u_dut.symbol_count_r)) begin
        hold_t expected;
        expected = '0;
        if (u_props.out_in_symbol_r && count == 0) begin
          expected = u_props.out_hold_r;
        end else begin
          entry_t entry;
          entry = entries[count-32'(u_props.out_in_symbol_r)];
          expected.bank[entry.bank] = 1'b1;
          expected.map_bank[entry.map_bank] = 1'b1;
        end
        ring_ok = ring_ok && expected.bank[u_dut.symbol_banks_r[position].bank] &&
            expected.map_bank[u_dut.symbol_banks_r[position].map_bank] &&
            $countones(expected.bank) == 1 && $countones(expected.map_bank) == 1;
      end
      position = (32'(position) == SYMBOLS - 1) ? '0 : position + 1'b1;
    end
  end

  // Buffer, prefetch FIFO, symbol ring and model queue
  logic buffer_ok;
  logic queue_ok;
  logic stream_ok;
  logic input_ok;
  logic admission_ok;
  logic drop_ok;

  assign buffer_ok = 32'(u_dut.prefetch_count_r) + 32'(u_dut.rd_inflight_r) <= PREFETCH_DEPTH &&
      u_dut.prefetch_wr_r - u_dut.prefetch_rd_r == PREFETCH_AW'(u_dut.prefetch_count_r) &&
      32'(u_dut.used_r) <= DEPTH && u_dut.avail_r <= u_dut.used_r &&
      32'(u_dut.free_r) + 32'(u_dut.used_r) == DEPTH &&
      u_dut.wr_ptr_r - u_dut.rd_ptr_r == AW'(32'(u_dut.avail_r) + 32'(u_dut.written_r));

  assign queue_ok = 32'(u_dut.symbol_count_r) <= SYMBOLS && 32'(u_dut.symbol_rd_r) < SYMBOLS &&
      (32'(u_dut.symbol_wr_r) == 32'(u_dut.symbol_rd_r) + 32'(u_dut.symbol_count_r) ||
       32'(u_dut.symbol_wr_r) + SYMBOLS == 32'(u_dut.symbol_rd_r) + 32'(u_dut.symbol_count_r)) &&
      32'(u_props.queue_count_r) < QUEUE_DEPTH &&
      u_props.queue_wr_r - u_props.queue_rd_r == QUEUE_AW'(u_props.queue_count_r);

  // Stream framing and the beat held under backpressure
  assign stream_ok = (!u_props.out_in_symbol_r || (u_props.out_index_valid_r &&
      u_props.out_count_r < u_props.out_expected_r &&
      (u_props.out_expected_r == carrier_count(
      MODE_2K
  ) || u_props.out_expected_r == carrier_count(
      MODE_4K
  ) || u_props.out_expected_r == carrier_count(
      MODE_8K
  )))) && (!u_props.out_index_valid_r ||
           (u_props.in_index_valid_r && u_props.out_index_r <= u_props.in_index_r)) &&
      (!walk_index_valid || (u_props.in_index_valid_r && walk_index <= u_props.in_index_r &&
                             (!u_props.first_pipe_r[0] || walk_index < u_props.in_index_r))) &&
      (!u_props.stall_r || (o_tvalid && {o_tuser, o_tlast, o_tdata} == u_props.beat_r));

  // Input count and the tag in the input register
  assign input_ok = u_props.in_count_r < in_carriers &&
      (u_props.in_count_r == '0 || (u_props.in_mode_r != 2'd3 && u_props.in_index_valid_r)) &&
      (!u_props.in_index_valid_r || (u_dut.in_tag_r.index == u_props.in_index_r &&
       u_dut.in_tag_r.mode == u_props.in_mode_r));

  // Admission pipeline, from the first beat to the drop event
  logic tag_taken;

  assign tag_taken = u_dut.in_tag_r.index == u_props.entry_pipe_r[0].index &&
      u_dut.in_tag_r.mode == u_props.entry_pipe_r[0].mode &&
      u_dut.in_tag_r.guard == u_props.entry_pipe_r[0].guard &&
      u_dut.in_tag_r.epoch == u_props.entry_pipe_r[0].epoch &&
      u_dut.in_tag_r.gap == u_props.entry_pipe_r[0].gap &&
      u_dut.in_tag_r.drop == u_props.entry_pipe_r[0].drop &&
      u_dut.in_tag_r.bank == u_props.entry_pipe_r[0].bank &&
      u_dut.in_tag_r.map_bank == u_props.entry_pipe_r[0].map_bank;

  assign admission_ok = u_props.first_pipe_r[0] == (u_dut.in_valid_r && u_dut.in_beat_r.first) &&
      !(u_props.first_pipe_r[0] && u_props.first_pipe_r[1]) &&
      u_props.first_r == u_props.first_pipe_r[0] && u_props.decide_r == u_props.first_pipe_r[1] &&
      (!u_props.first_pipe_r[0] || (u_props.in_count_r == 1 &&
       u_props.first_words_r == carrier_count(
      u_dut.in_tag_r.mode
  ) + 1'b1 && tag_taken));

  // Skip counters and the symbol being written against the flush model
  logic skip_ok;

  assign skip_ok = 32'(u_props.start_count_r) <= 2 &&
      !(u_props.start_flushed_r[1] && !u_props.start_flushed_r[0]) &&
      (u_props.start_count_r > 1 || !u_props.start_flushed_r[1]) &&
      (u_props.start_count_r > 0 || !u_props.start_flushed_r[0]) &&
      (!u_props.start_flushed_r[0] || (!u_props.writer_open_r &&
       (!u_props.first_pipe_r[0] || u_props.skip_pipe_r[0]) &&
       (!u_props.first_pipe_r[1] || u_props.skip_pipe_r[1]))) &&
      u_dut.upstream_r == u_props.start_count_r + 2'(u_props.first_pipe_r[0]) &&
      u_dut.discard_r == 2'(u_props.start_flushed_r[0]) + 2'(u_props.start_flushed_r[1]) +
      2'(u_props.skip_pipe_r[0]) &&
      (!u_props.skip_pipe_r[0] || u_props.first_pipe_r[0]) &&
      (!u_props.skip_pipe_r[1] || u_props.first_pipe_r[1]) &&
      (!u_props.first_pipe_r[1] || !u_props.in_last_r) &&
      (!u_props.writer_open_r || u_props.first_pipe_r == '0) &&
      u_dut.in_symbol_r == (u_props.writer_open_r || u_props.push) &&
      (!u_props.writer_open_r || u_props.queue_count_r != '0) &&
      u_props.in_last_r == (u_dut.in_valid_r && u_dut.in_beat_r.last);

  assign drop_ok = u_dut.drop_pending_r == u_props.pending_r &&
      32'(u_dut.drops_left_r) + 32'(u_dut.symbol_count_r) <= SYMBOLS &&
      32'(u_dut.drops_left_r) == 32'(u_props.owed_r) && u_dut.o_ev_drop == u_props.ev_expected_r &&
      (!u_props.admit_drop_r || (u_props.first_pipe_r[1] && !u_props.skip_pipe_r[1]));

  // Words of the symbol on the stream still to leave
  logic left_ok;

  assign left_ok = (u_dut.out_left_r != '0) == u_props.out_in_symbol_r &&
      (!u_props.out_in_symbol_r || 32'(u_dut.out_left_r) ==
       32'(u_props.out_expected_r) - 32'(u_props.out_count_r));

  // Immediate, so that a step of induction sees its own state
  always_comb begin
    if (u_props.started_r) begin
      a_buffer : assert (buffer_ok);
      a_queue : assert (queue_ok);
      a_ring_banks : assert (ring_ok);
      a_words_in_order :
      assert (walk_ok && walk_headers == entry_count && fifo_headers <= 32'(u_props.queue_count_r));
      a_writer : assert (writer_ok);
      a_stream : assert (stream_ok);
      a_input : assert (input_ok);
      a_input_register : assert (in_register_ok);
      a_admission : assert (admission_ok);
      a_drop_pending : assert (drop_ok);
      a_out_left : assert (left_ok);
      a_skip : assert (skip_ok);
    end
  end

`endif

endmodule
