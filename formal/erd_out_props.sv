// Output order, framing and stream stability of erd_out, checked from its
// ports. A queue holds the index, mode and banks of every admitted symbol,
// taken from the input and from the free count in the clock after the first
// beat. A flush removes the symbols it catches, and a purge every symbol whose
// header has not been presented.
module erd_out_props
  import erd_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned NMAX = 2048,
    parameter bit TAGGED = 1'b0,
    localparam int unsigned OUT_FREE_W = $clog2(NMAX + 2) + 1
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_flush,
    input logic                      i_purge,
    input logic                      i_sym_start,
    input logic                      i_valid,
    input eq_beat_t                  i_beat,
    input sym_tag_t                  i_tag,
    input logic                      i_tvalid,
    input logic                      i_tready,
    input logic     [AXIS_OUT_W-1:0] i_tdata,
    input logic                      i_tuser,
    input logic                      i_tlast,
    input logic                      i_ev_drop,
    input logic     [OUT_FREE_W-1:0] i_free,
    input hold_t                     i_hold
);

  localparam int unsigned QUEUE_AW = $clog2(QUEUE_DEPTH);
  localparam int unsigned BEAT_W = BIN_W + 1;
  localparam int unsigned TAG_W = 2 * OUT_W;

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

  function automatic logic [BEAT_W-1:0] carrier_count(mode_e mode);
    case (mode)
      MODE_2K: return BEAT_W'(carriers(MODE_2K));
      MODE_4K: return BEAT_W'(carriers(MODE_4K));
      default: return BEAT_W'(carriers(MODE_8K));
    endcase
  endfunction

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Input framing, as the equalizer delivers it
  logic [BEAT_W-1:0] in_count_r;
  mode_e in_mode_r;
  mode_e in_mode;
  logic [SYM_IDX_W-1:0] in_index_r;
  logic in_index_valid_r;
  logic in_first;

  assign in_first = i_valid && in_count_r == '0;
  assign in_mode  = in_first ? i_tag.mode : in_mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_count_r       <= '0;
      in_index_valid_r <= 1'b0;
    end else if (i_valid) begin
      in_count_r <= (in_count_r + 1'b1 == carrier_count(in_mode)) ? '0 : in_count_r + 1'b1;
      if (in_first) begin
        in_mode_r        <= i_tag.mode;
        in_index_r       <= i_tag.index;
        in_index_valid_r <= 1'b1;
      end
    end
  end

  logic [SYM_IDX_W-1:0] in_index;
  logic in_beat_ok;
  logic in_tag_ok;

  assign in_index = in_first ? i_tag.index : in_index_r;

  assign in_beat_ok = !i_valid || (i_beat.first == in_first &&
      i_beat.last == (in_count_r + 1'b1 == carrier_count(
      in_mode
  )) && BEAT_W'(i_beat.carrier) == in_count_r &&
      (!in_first || (i_tag.mode != 2'd3 && (!in_index_valid_r || i_tag.index > in_index_r))));

  // In a tagged build every carrier carries the index of its own symbol in
  // its I and Q fields, so that a carrier of another symbol shows at the output.
  assign in_tag_ok = !TAGGED || !i_valid || {i_beat.im, i_beat.re} == TAG_W'(in_index);

  // Admission, seen on the drop event two clocks after the first beat
  logic [1:0] first_pipe_r;
  entry_t [1:0] entry_pipe_r;
  logic push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_pipe_r <= '0;
    end else begin
      first_pipe_r <= {first_pipe_r[0], in_first};
    end
    entry_pipe_r <= {
      entry_pipe_r[0],
      entry_t
'{
          index: i_tag.index,
          mode: i_tag.mode,
          guard: i_tag.guard,
          epoch: i_tag.epoch,
          gap: i_tag.gap,
          drop: i_tag.drop,
          bank: i_tag.bank,
          map_bank: i_tag.map_bank
      }
    };
  end

  // Pass-2 starts whose first beat has not come yet, oldest first, each
  // marked once a flush has caught it
  localparam int unsigned STARTS = 2;

  logic [1:0] start_count_r;
  logic [STARTS-1:0] start_flushed_r;
  logic [STARTS:0] starts_flushed;
  logic [1:0] starts;
  logic start_taken_flushed;

  always_comb begin
    starts_flushed = (STARTS + 1)'(start_flushed_r);
    starts = start_count_r;
    if (i_sym_start) begin
      starts_flushed[starts] = 1'b0;
      starts = starts + 1'b1;
    end
    if (i_flush) begin
      for (int slot = 0; slot <= STARTS; slot++) begin
        if (slot < 32'(starts)) begin
          starts_flushed[slot] = 1'b1;
        end
      end
    end
    start_taken_flushed = starts_flushed[0];
    if (in_first) begin
      starts_flushed = starts_flushed >> 1;
      starts = starts - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_count_r   <= '0;
      start_flushed_r <= '0;
    end else begin
      start_count_r   <= starts;
      start_flushed_r <= starts_flushed[STARTS-1:0];
    end
  end

  // A symbol is skipped if a flush comes between its pass-2 start and the
  // clock after its first beat, and taken back if a flush comes after its
  // admission up to the clock after its last beat.
  logic [1:0] skip_pipe_r;
  logic in_last_r;
  logic writer_open_r;
  logic take_back;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_pipe_r   <= '0;
      in_last_r     <= 1'b0;
      writer_open_r <= 1'b0;
    end else begin
      skip_pipe_r <= {
        first_pipe_r[0] && (skip_pipe_r[0] || i_flush), in_first && start_taken_flushed
      };
      in_last_r <= i_valid && i_beat.last;
      writer_open_r <= !i_flush && !i_purge && (push || (writer_open_r && !in_last_r));
    end
  end

  // Admission in the clock after the first beat: a symbol that is not skipped
  // is admitted if the free count of that clock holds it and no purge comes
  logic admit_drop;
  logic admit_now;
  logic admit_drop_r;
  logic [BEAT_W:0] first_words_r;

  assign admit_drop = first_pipe_r[0] && !(skip_pipe_r[0] || i_flush)
      && (i_purge || 32'(i_free) < 32'(first_words_r));
  assign admit_now = first_pipe_r[0] && !(skip_pipe_r[0] || i_flush) && !admit_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admit_drop_r <= 1'b0;
    end else begin
      admit_drop_r <= admit_drop;
    end
  end

  assign push = first_pipe_r[1] && !skip_pipe_r[1] && !admit_drop_r;
  assign take_back = i_flush && writer_open_r;

  // Admitted symbols in order
  entry_t queue_r[QUEUE_DEPTH];
  logic [QUEUE_AW-1:0] queue_wr_r;
  logic [QUEUE_AW-1:0] queue_rd_r;
  logic [QUEUE_AW:0] queue_count_r;
  entry_t head;
  logic pop;
  logic header_pop;
  logic carrier_pop;

  assign pop = i_tvalid && i_tready;
  assign header_pop = pop && i_tuser;
  assign carrier_pop = pop && !i_tuser;
  assign head = queue_r[queue_rd_r];

  // Symbols a purge drops: every admitted one but a symbol taken back and the
  // one whose header or a later beat is on the stream
  logic head_kept;
  logic [QUEUE_AW:0] purged;

  assign head_kept = i_tvalid && i_tuser && !i_tready;
  assign purged = queue_count_r + (QUEUE_AW + 1)'(push && !i_flush) - (QUEUE_AW + 1)'(header_pop)
      - (QUEUE_AW + 1)'(take_back) - (QUEUE_AW + 1)'(head_kept);

  // Drop events, an admission drop first and then the purge drops one per
  // clock, and the drop flag for the next admitted symbol
  logic [QUEUE_AW:0] owed_r;
  logic ev_expected_r;
  logic pending_r;
  logic admit_flag_r;
  entry_t push_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r        <= '0;
      ev_expected_r <= 1'b0;
      pending_r     <= 1'b0;
    end else begin
      owed_r <= owed_r - (QUEUE_AW + 1)'(owed_r != '0 && !admit_drop) + (i_purge ? purged : '0);
      ev_expected_r <= admit_drop || owed_r != '0;
      if (admit_drop || (i_purge && purged != '0)) begin
        pending_r <= 1'b1;
      end else if (admit_now) begin
        pending_r <= 1'b0;
      end
    end
    admit_flag_r <= pending_r;
  end

  always_comb begin
    push_entry      = entry_pipe_r[1];
    push_entry.drop = entry_pipe_r[1].drop || admit_flag_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_wr_r    <= '0;
      queue_rd_r    <= '0;
      queue_count_r <= '0;
    end else if (i_purge) begin
      queue_rd_r    <= queue_rd_r + QUEUE_AW'(header_pop);
      queue_wr_r    <= queue_rd_r + QUEUE_AW'(header_pop) + QUEUE_AW'(head_kept);
      queue_count_r <= (QUEUE_AW + 1)'(head_kept);
    end else begin
      if (push && !i_flush) begin
        queue_wr_r <= queue_wr_r + 1'b1;
      end else if (take_back) begin
        queue_wr_r <= queue_wr_r - 1'b1;
      end
      if (header_pop) begin
        queue_rd_r <= queue_rd_r + 1'b1;
      end
      queue_count_r <= queue_count_r + (QUEUE_AW + 1)'(push && !i_flush)
          - (QUEUE_AW + 1)'(take_back) - (QUEUE_AW + 1)'(header_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push && !i_flush && !i_purge) begin
      queue_r[queue_wr_r] <= push_entry;
    end
  end

  // Output framing
  logic out_in_symbol_r;
  logic [BEAT_W-1:0] out_count_r;
  logic [BEAT_W-1:0] out_expected_r;
  logic [SYM_IDX_W-1:0] out_index_r;
  logic out_index_valid_r;
  hold_t out_hold_r;
  logic [SYM_IDX_W-1:0] header_index;
  mode_e header_mode;
  logic header_fields_ok;
  logic header_ok;
  logic carrier_ok;

  assign header_index = i_tdata[HDR_INDEX_LSB+:SYM_IDX_W];
  assign header_mode = mode_e'(i_tdata[HDR_MODE_LSB+:2]);

  assign header_fields_ok = header_index == head.index && header_mode == head.mode &&
      i_tdata[HDR_GUARD_LSB+:2] == head.guard && i_tdata[HDR_EPOCH_LSB+:EPOCH_W] == head.epoch &&
      i_tdata[HDR_GAP_BIT] == head.gap && i_tdata[HDR_DROP_BIT] == head.drop;

  assign header_ok = !out_in_symbol_r && !i_tlast && queue_count_r != '0 && header_fields_ok &&
      (!out_index_valid_r || header_index > out_index_r);

  assign carrier_ok = out_in_symbol_r &&
      BEAT_W'(i_tdata[CAR_INDEX_LSB+:BIN_W]) == out_count_r &&
      i_tlast == (out_count_r + 1'b1 == out_expected_r) &&
      (!TAGGED || i_tdata[CAR_I_LSB+:TAG_W] == TAG_W'(out_index_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_in_symbol_r   <= 1'b0;
      out_count_r       <= '0;
      out_index_valid_r <= 1'b0;
    end else if (header_pop) begin
      out_in_symbol_r                    <= 1'b1;
      out_count_r                        <= '0;
      out_expected_r                     <= carrier_count(header_mode);
      out_index_r                        <= header_index;
      out_index_valid_r                  <= 1'b1;
      out_hold_r                         <= '0;
      out_hold_r.bank[head.bank]         <= 1'b1;
      out_hold_r.map_bank[head.map_bank] <= 1'b1;
    end else if (carrier_pop) begin
      out_count_r <= out_count_r + 1'b1;
      if (i_tlast) begin
        out_in_symbol_r <= 1'b0;
      end
    end
  end

  // Banks that admitted symbols still need, from the queue and from the
  // symbol on the stream up to its last beat
  hold_t needed;

  always_comb begin
    logic [QUEUE_AW-1:0] slot;
    needed = out_in_symbol_r ? out_hold_r : '0;
    slot   = queue_rd_r;
    for (int count = 0; count < QUEUE_DEPTH; count++) begin
      if (count < 32'(queue_count_r)) begin
        needed.bank[queue_r[slot].bank] = 1'b1;
        needed.map_bank[queue_r[slot].map_bank] = 1'b1;
      end
      slot = slot + 1'b1;
    end
  end

  // Free count against admission. The decision one clock after the first
  // beat uses the free count of that clock, and the drop event follows.
  logic first_r;
  logic decide_r;
  logic [BEAT_W:0] decide_words_r;
  logic [OUT_FREE_W-1:0] decide_free_r;
  logic free_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r  <= 1'b0;
      decide_r <= 1'b0;
    end else begin
      first_r  <= in_first && i_beat.first;
      decide_r <= first_r;
    end
    first_words_r  <= (BEAT_W + 1)'(carrier_count(i_tag.mode)) + 1'b1;
    decide_words_r <= first_words_r;
    decide_free_r  <= i_free;
  end

  assign free_ok = i_ev_drop == ev_expected_r;

  // A symbol that a purge kept on the stream, up to its last beat
  logic kept_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (carrier_pop && i_tlast)) begin
      kept_r <= 1'b0;
    end else if (i_purge && (i_tvalid || out_in_symbol_r)) begin
      kept_r <= 1'b1;
    end
  end

  // Stream stability
  logic stall_r;
  logic [AXIS_OUT_W+1:0] beat_r;

  always_ff @(posedge i_clk) begin
    stall_r <= i_rst_n && i_tvalid && !i_tready;
    beat_r  <= {i_tuser, i_tlast, i_tdata};
  end

`ifdef FORMAL
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  u_input_framing :
  assume property (@(posedge i_clk) !i_rst_n || (in_beat_ok && in_tag_ok));

  // Pass 2 starts a symbol no later than its first beat, with at most two
  // on their way
  u_start_first :
  assume property (@(posedge i_clk) !(i_rst_n && in_first) || start_count_r != '0 || i_sym_start);

  u_start_bound :
  assume property (@(posedge i_clk) !i_rst_n || 32'(start_count_r) + 32'(i_sym_start) <= STARTS);

  // Payload bits play no part in the order, so they are held at zero to
  // keep the bounded run small. The small build carries the symbol index
  // in I and Q and leaves the header fields free.
  if (TAGGED) begin : g_tagged
    u_csi_zero :
    assume property (@(posedge i_clk) i_beat.csi == '0);
  end else begin : g_untagged
    u_payload_zero :
    assume property (@(posedge i_clk)
        {i_beat.re, i_beat.im, i_beat.csi, i_tag.epoch, i_tag.gap, i_tag.drop} == '0);
  end

  a_stream_stable :
  assert property (@(posedge i_clk)
      !(started_r && i_rst_n && stall_r) || (i_tvalid && {i_tuser, i_tlast, i_tdata} == beat_r));

  a_header_in_order :
  assert property (@(posedge i_clk) !(i_rst_n && header_pop) || header_ok);

  a_carrier_framed :
  assert property (@(posedge i_clk) !(i_rst_n && carrier_pop) || carrier_ok);

  a_queue_bound :
  assert property (@(posedge i_clk) !i_rst_n || 32'(queue_count_r) < QUEUE_DEPTH);

  a_take_back_unread :
  assert property (@(posedge i_clk)
      !(i_rst_n && take_back) || 32'(queue_count_r) > 32'(header_pop));

  a_free_bound :
  assert property (@(posedge i_clk) !(started_r && i_rst_n) || 32'(i_free) <= NMAX);

  a_free_admission :
  assert property (@(posedge i_clk) !(started_r && i_rst_n) || free_ok);

  a_hold_kept :
  assert property (@(posedge i_clk) !i_rst_n || (needed & ~i_hold) == '0);

  // Reach of the bounded run
  c_header_out :
  cover property (@(posedge i_clk) i_rst_n && header_pop);

  c_carriers_out :
  cover property (@(posedge i_clk) i_rst_n && carrier_pop && out_count_r == 4);

  c_symbol_out :
  cover property (@(posedge i_clk) i_rst_n && carrier_pop && i_tlast);

  c_drop :
  cover property (@(posedge i_clk) i_rst_n && first_pipe_r[1] && i_ev_drop);

  c_purge_kept :
  cover property (@(posedge i_clk) i_rst_n && i_purge && out_in_symbol_r && purged != '0);

  c_kept_symbol_out :
  cover property (@(posedge i_clk) i_rst_n && carrier_pop && i_tlast && kept_r);
`else
  u_input_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> in_beat_ok && in_tag_ok)
  else $error("erd_out_props: input beat breaks the symbol framing");

  a_stream_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tvalid && !i_tready |=> i_tvalid && {i_tuser, i_tlast, i_tdata} == beat_r)
  else $error("erd_out_props: output beat changed before it was accepted");

  a_header_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) header_pop |-> header_ok)
  else $error("erd_out_props: header %0d out of order, repeated or inside a symbol", header_index);

  a_carrier_framed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) carrier_pop |-> carrier_ok)
  else $error("erd_out_props: carrier beat %0d outside its place", out_count_r);

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count_r) < QUEUE_DEPTH)
  else $error("erd_out_props: more admitted symbols than the model holds");

  a_take_back_unread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_back |-> 32'(queue_count_r) > 32'(header_pop))
  else $error("erd_out_props: header of a flushed symbol already left");

  a_free_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_free) <= NMAX)
  else $error("erd_out_props: free count %0d above the buffer size", i_free);

  a_free_admission :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_ok)
  else
    $error(
        "erd_out_props: drop event %b, expected %b (%0d words free, %0d needed, %0d purge drops owed)",
        i_ev_drop,
        ev_expected_r,
        decide_free_r,
        decide_words_r,
        owed_r
    );

  a_hold_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (needed & ~i_hold) == '0)
  else $error("erd_out_props: bank released while a symbol tagged with it is in the buffer");
`endif

endmodule
