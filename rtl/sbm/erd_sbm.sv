// Pass 2 and the three-symbol delay in front of the equalizer. For each data
// symbol we read its FFT buffer in natural carrier order and write carrier k
// into the slot of the symbol three places earlier, reading that symbol's
// carrier k out of the same address just before and streaming it on o_y.
// Slots are split into even and odd carrier banks, so the read of carrier k
// and the write of carrier k-1 always land in different single-port RAMs. A
// drain streams the held symbols out oldest first with no new symbol, each
// once erd_out has room for all of it or a timeout has passed.
module erd_sbm
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192,
    localparam int unsigned OUT_FREE_W = $clog2(NMAX + 2) + 1
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_flush,
    // Drain of the held symbols, each pass once the output buffer has room
    input  logic                            i_drain,
    output logic                            o_drain_done,
    input  logic      [OUT_FREE_W-1:0]      i_out_free,
    input  logic                            i_out_empty,
    input  logic                            i_out_taken,
    // Pass 1 finished
    input  logic                            i_pass1_done,
    input  logic      [ FFT_BUF_W-1:0]      i_pass1_buf,
    input  sym_tag_t                        i_pass1_tag,
    // FFT read port and release
    output logic                            o_fft_rd_en,
    output logic      [ FFT_BUF_W-1:0]      o_fft_rd_buf,
    output logic      [     BIN_W-1:0]      o_fft_rd_bin,
    input  logic                            i_fft_rd_valid,
    input  cplx_t                           i_fft_rd_data,
    output logic                            o_fft_release,
    output logic      [ FFT_BUF_W-1:0]      o_fft_release_buf,
    // Delayed symbol to the equalizer
    output logic                            o_est_start,
    output sym_tag_t                        o_est_tag,
    output logic                            o_y_valid,
    input  logic                            i_y_ready,
    output car_beat_t                       o_y,
    output sym_tag_t                        o_y_tag,
    // SRAM power
    output logic      [PWR_GROUPS-1:0][1:0] o_pwr_req,
    input  logic      [PWR_GROUPS-1:0][1:0] i_pwr_ack,
    output logic                            o_pwr_ready,
    input  logic                            i_pwr_sleep,
    input  logic                            i_pwr_off,
    output logic                            o_pwr_down,
    output logic                            o_out_purge,
    output logic                            o_out_held,
    output logic                            o_ev_pwr_timeout,
    output hold_t                           o_hold
);

  localparam int unsigned PWR_TIMEOUT_CLKS = 4096;
  localparam int unsigned DRAIN_TIMEOUT_CLKS = 1 << 17;
  localparam int unsigned DRAIN_TIMER_W = $clog2(DRAIN_TIMEOUT_CLKS + 1);

  // Delay geometry
  localparam int unsigned SLOTS = 3;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned KMAX = (NMAX >= fft_n(
      MODE_8K
  )) ? carriers(
      MODE_8K
  ) : (NMAX >= fft_n(
      MODE_4K
  )) ? carriers(
      MODE_4K
  ) : carriers(
      MODE_2K
  );
  localparam int unsigned EVEN_DEPTH = (KMAX + 1) / 2;
  localparam int unsigned ODD_DEPTH = KMAX / 2;
  localparam int unsigned BANK_AW = $clog2(EVEN_DEPTH);

  // Skid buffers
  localparam int unsigned FETCH_DEPTH = 8;
  localparam int unsigned FETCH_CW = $clog2(FETCH_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CW = $clog2(OUT_DEPTH + 1);
  localparam int unsigned INFLIGHT_W = $clog2(FFT_RD_LAT + 1);

  typedef struct packed {
    cplx_t            value;
    logic [BIN_W-1:0] carrier;
    logic             first;
    logic             last;
  } out_entry_t;

  localparam int unsigned OUT_ENTRY_W = $bits(out_entry_t);
  localparam int unsigned CPLX_W = $bits(cplx_t);

  // Mode tables
  function automatic logic [BIN_W-1:0] carrier_count(mode_e mode);
    case (mode)
      MODE_2K: return BIN_W'(carriers(MODE_2K));
      MODE_4K: return BIN_W'(carriers(MODE_4K));
      default: return BIN_W'(carriers(MODE_8K));
    endcase
  endfunction

  // Output buffer words of a symbol, header included
  function automatic logic [OUT_FREE_W-1:0] out_words(mode_e mode);
    case (mode)
      MODE_2K: return OUT_FREE_W'(carriers(MODE_2K) + 1);
      MODE_4K: return OUT_FREE_W'(carriers(MODE_4K) + 1);
      default: return OUT_FREE_W'(carriers(MODE_8K) + 1);
    endcase
  endfunction

  function automatic logic [BIN_W-1:0] first_bin(mode_e mode);
    case (mode)
      MODE_2K: return BIN_W'(fft_n(MODE_2K) - centre_carrier(MODE_2K));
      MODE_4K: return BIN_W'(fft_n(MODE_4K) - centre_carrier(MODE_4K));
      default: return BIN_W'(fft_n(MODE_8K) - centre_carrier(MODE_8K));
    endcase
  endfunction

  function automatic logic [BIN_W-1:0] bin_mask(mode_e mode);
    case (mode)
      MODE_2K: return BIN_W'(fft_n(MODE_2K) - 1);
      MODE_4K: return BIN_W'(fft_n(MODE_4K) - 1);
      default: return BIN_W'(fft_n(MODE_8K) - 1);
    endcase
  endfunction

  // Power
  logic sbm_on;
  logic pwr_ready;
  logic pwr_sleep;
  logic all_requested_on;

  // Delay slots
  sym_tag_t [SLOTS-1:0] slot_tag_r;
  logic [SLOTS-1:0] slot_valid_r;
  logic [SLOT_W-1:0] slot_head_r;
  logic slot_full;
  logic held_any;
  logic [SLOT_W-1:0] oldest_slot;

  // Drain
  logic drain_r;
  logic drain_room_r;
  logic drain_expired;
  logic drain_start;
  logic drain_done_r;
  logic [DRAIN_TIMER_W-1:0] drain_timer_r;

  // Pass control
  logic pass_start;
  logic pass_discard;
  logic pass_done;
  logic pass_active_r;
  logic pass_reading_r;
  logic pass_writing_r;
  logic pass_draining_r;
  logic [FFT_BUF_W-1:0] pass_buf_r;
  logic [SLOT_W-1:0] pass_slot_r;
  sym_tag_t pass_rd_tag_r;
  sym_tag_t pass_wr_tag_r;
  logic [BIN_W-1:0] pass_rd_count_r;
  logic [BIN_W-1:0] pass_rd_last_r;
  logic [BIN_W-1:0] pass_wr_count_r;
  logic [BIN_W-1:0] pass_bin_mask_r;
  logic pass_released_r;
  logic [BIN_W-1:0] rd_count_start;

  // FFT fetch
  logic fetch_issue;
  logic fetch_arrive;
  logic fetch_complete;
  logic [BIN_W-1:0] fetch_k_r;
  logic [BIN_W-1:0] fetch_bin_r;
  logic [FFT_RD_LAT-1:0] fetch_pipe_r;
  logic [INFLIGHT_W-1:0] fetch_inflight_r;
  logic fetch_queue_clear;
  logic fetch_queue_valid;
  cplx_t fetch_queue_data;
  logic [FETCH_CW-1:0] fetch_queue_count;
  logic release_now;
  logic [FFT_BUF_W-1:0] release_buf;

  // Slot walk
  logic [BIN_W-1:0] seq_k_r;
  logic need_write;
  logic need_read;
  logic seq_step;
  logic out_room;
  logic wr_valid_r;
  logic [BANK_AW-1:0] wr_addr_r;
  logic wr_parity_r;
  cplx_t wr_data_r;
  logic rd_valid_r;
  logic [BIN_W-1:0] rd_k_r;
  logic rd_first_r;
  logic rd_last_r;
  logic rd_parity_r;
  cplx_t [SLOTS-1:0][1:0] ram_rdata;

  // Output queue
  out_entry_t out_push_entry;
  logic out_queue_valid;
  logic [OUT_ENTRY_W-1:0] out_queue_data;
  out_entry_t out_head;
  logic [OUT_CW-1:0] out_queue_count;
  logic out_pop;

  logic est_start_r;

  // SRAM power sequencing
  // Sleep waits until no pass runs and no drain is pending, and a pass never
  // starts once sleep has been passed on.
  assign pwr_sleep = i_pwr_sleep && !pass_active_r && !drain_r && !i_drain && !i_pass1_done;

  erd_sbm_pwr #(
      .PWR_TIMEOUT_CLKS(PWR_TIMEOUT_CLKS)
  ) u_pwr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sleep         (pwr_sleep),
      .i_off           (i_pwr_off),
      .i_out_empty     (i_out_empty),
      .i_out_taken     (i_out_taken),
      .o_pwr_req       (o_pwr_req),
      .i_pwr_ack       (i_pwr_ack),
      .o_pwr_ready     (pwr_ready),
      .o_pwr_down      (o_pwr_down),
      .o_sbm_on        (sbm_on),
      .o_out_purge     (o_out_purge),
      .o_out_held      (o_out_held),
      .o_ev_pwr_timeout(o_ev_pwr_timeout)
  );

  assign o_pwr_ready = pwr_ready;

  always_comb begin
    all_requested_on = 1'b1;
    for (int group = 0; group < PWR_GROUPS; group++) begin
      if (o_pwr_req[group] != PWR_ON) begin
        all_requested_on = 1'b0;
      end
    end
  end

  // Pass start and end
  assign slot_full = slot_valid_r[slot_head_r];
  // A symbol offered during a flush or a drain, or while the RAMs are not
  // powered, is dropped. Its FFT buffer is handed straight back, except in a
  // flush, which frees every FFT buffer itself.
  assign pass_start = i_pass1_done && !pass_active_r && !i_flush && pwr_ready && !drain_r;
  assign pass_discard = i_pass1_done && !pass_active_r && (i_flush || !pwr_ready || drain_r);
  assign rd_count_start = slot_full ? carrier_count(slot_tag_r[slot_head_r].mode) : '0;
  assign pass_done = pass_active_r && !need_write && !need_read && !wr_valid_r && !rd_valid_r
      && !out_queue_valid && pass_released_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_active_r   <= 1'b0;
      pass_reading_r  <= 1'b0;
      pass_writing_r  <= 1'b0;
      pass_draining_r <= 1'b0;
      pass_released_r <= 1'b0;
      est_start_r     <= 1'b0;
    end else begin
      est_start_r <= (pass_start && slot_full) || drain_start;
      if (pass_start) begin
        pass_active_r   <= 1'b1;
        pass_reading_r  <= slot_full;
        pass_writing_r  <= 1'b1;
        pass_draining_r <= 1'b0;
        pass_released_r <= 1'b0;
      end else if (drain_start) begin
        // A drain pass only reads, and has no FFT buffer to give back
        pass_active_r   <= 1'b1;
        pass_reading_r  <= 1'b1;
        pass_writing_r  <= 1'b0;
        pass_draining_r <= 1'b1;
        pass_released_r <= 1'b1;
      end else begin
        if (pass_done) begin
          pass_active_r   <= 1'b0;
          pass_reading_r  <= 1'b0;
          pass_writing_r  <= 1'b0;
          pass_draining_r <= 1'b0;
        end
        if (i_flush) begin
          pass_writing_r  <= 1'b0;
          pass_released_r <= 1'b1;
        end
        if (release_now) begin
          pass_released_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pass_start) begin
      pass_buf_r      <= i_pass1_buf;
      pass_slot_r     <= slot_head_r;
      pass_rd_tag_r   <= slot_tag_r[slot_head_r];
      pass_wr_tag_r   <= i_pass1_tag;
      pass_rd_count_r <= rd_count_start;
      pass_rd_last_r  <= rd_count_start - 1'b1;
      pass_wr_count_r <= carrier_count(i_pass1_tag.mode);
      pass_bin_mask_r <= bin_mask(i_pass1_tag.mode);
    end else if (drain_start) begin
      pass_slot_r     <= oldest_slot;
      pass_rd_tag_r   <= slot_tag_r[oldest_slot];
      pass_rd_count_r <= carrier_count(slot_tag_r[oldest_slot].mode);
      pass_rd_last_r  <= carrier_count(slot_tag_r[oldest_slot].mode) - 1'b1;
      pass_wr_count_r <= '0;
    end
  end

  // Slot bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      slot_head_r  <= '0;
    end else begin
      if (pass_done && pass_writing_r) begin
        slot_valid_r[pass_slot_r] <= 1'b1;
        slot_head_r <= (32'(pass_slot_r) == SLOTS - 1) ? '0 : pass_slot_r + 1'b1;
      end
      if (pass_done && pass_draining_r) begin
        slot_valid_r[pass_slot_r] <= 1'b0;
      end
      // Held symbols do not outlive a flush or the delay RAMs leaving on
      if (i_flush || o_pwr_req[PWR_GRP_SBM] != PWR_ON) begin
        slot_valid_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pass_done && pass_writing_r) begin
      slot_tag_r[pass_slot_r] <= pass_wr_tag_r;
    end
  end

  // Held symbols, oldest first. The slots fill in turn from the head, so the
  // held ones are the last of the three counted from the head.
  assign held_any = slot_valid_r != '0;

  always_comb begin
    oldest_slot = slot_head_r;
    for (int step = SLOTS - 1; step >= 0; step--) begin
      logic [SLOT_W-1:0] slot;
      slot = SLOT_W'((32'(slot_head_r) + step) % SLOTS);
      if (slot_valid_r[slot]) begin
        oldest_slot = slot;
      end
    end
  end

  // Drain. Room is looked at one clock after the previous pass, so that the
  // output buffer already counts that symbol. The wait for room gives up only
  // once the sink has taken nothing for DRAIN_TIMEOUT_CLKS.
  assign drain_expired = 32'(drain_timer_r) == DRAIN_TIMEOUT_CLKS;
  assign drain_start = drain_r && !pass_active_r && held_any && !i_flush && pwr_ready
      && (drain_room_r || drain_expired);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r       <= 1'b0;
      drain_room_r  <= 1'b0;
      drain_done_r  <= 1'b0;
      drain_timer_r <= '0;
    end else begin
      drain_room_r <= !pass_active_r && i_out_free >= out_words(slot_tag_r[oldest_slot].mode);
      drain_done_r <= drain_r && !pass_active_r && !held_any;
      if (i_drain) begin
        drain_r <= 1'b1;
      end else if (drain_r && !pass_active_r && !held_any) begin
        drain_r <= 1'b0;
      end
      if (!drain_r || pass_active_r || i_out_taken) begin
        drain_timer_r <= '0;
      end else if (!drain_expired) begin
        drain_timer_r <= drain_timer_r + 1'b1;
      end
    end
  end

  assign o_drain_done = drain_done_r;

  // FFT fetch, running ahead of the slot walk by the read latency
  assign fetch_issue = pass_active_r && pass_writing_r && !i_flush
      && fetch_k_r < pass_wr_count_r
      && 32'(fetch_queue_count) + 32'(fetch_inflight_r) < FETCH_DEPTH;
  assign fetch_arrive = fetch_pipe_r[FFT_RD_LAT-1];
  assign fetch_complete = pass_active_r && pass_writing_r && fetch_k_r == pass_wr_count_r
      && fetch_inflight_r == '0;
  assign fetch_queue_clear = i_flush || pass_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fetch_pipe_r     <= '0;
      fetch_inflight_r <= '0;
    end else begin
      fetch_pipe_r     <= {fetch_pipe_r[FFT_RD_LAT-2:0], fetch_issue};
      fetch_inflight_r <= fetch_inflight_r + INFLIGHT_W'(fetch_issue) - INFLIGHT_W'(fetch_arrive);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pass_start) begin
      fetch_k_r   <= '0;
      fetch_bin_r <= first_bin(i_pass1_tag.mode);
    end else if (fetch_issue) begin
      fetch_k_r   <= fetch_k_r + 1'b1;
      fetch_bin_r <= (fetch_bin_r + 1'b1) & pass_bin_mask_r;
    end
  end

  assign o_fft_rd_en  = fetch_issue;
  assign o_fft_rd_buf = pass_buf_r;
  assign o_fft_rd_bin = fetch_bin_r;

  erd_sbm_fifo #(
      .WIDTH(CPLX_W),
      .DEPTH(FETCH_DEPTH)
  ) u_fetch_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(fetch_queue_clear),
      .i_push (fetch_arrive),
      .i_data (i_fft_rd_data),
      .i_pop  (seq_step && need_write),
      .o_valid(fetch_queue_valid),
      .o_data (fetch_queue_data),
      .o_count(fetch_queue_count)
  );

  // Buffer release, once per pass. The release goes out a clock later, when
  // a flush in this clock has already freed the buffer, so none is sent then.
  always_comb begin
    release_now = 1'b0;
    release_buf = pass_buf_r;
    if (i_flush) begin
      release_now = 1'b0;
    end else if (pass_discard) begin
      release_now = 1'b1;
      release_buf = i_pass1_buf;
    end else if (pass_active_r && !pass_released_r && fetch_complete) begin
      release_now = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fft_release <= 1'b0;
    end else begin
      o_fft_release <= release_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (release_now) begin
      o_fft_release_buf <= release_buf;
    end
  end

  // Slot walk. A step reads carrier k of the held symbol and takes carrier k
  // of the new one, which is written in the next clock into the other bank.
  assign need_write = pass_writing_r && seq_k_r < pass_wr_count_r;
  assign need_read = pass_active_r && seq_k_r < pass_rd_count_r;
  assign out_room = 32'(out_queue_count) + 32'(rd_valid_r) < OUT_DEPTH;
  assign seq_step = pass_active_r && (need_write || need_read)
      && (!need_write || fetch_queue_valid) && (!need_read || out_room);

  always_ff @(posedge i_clk) begin
    if (pass_start || drain_start) begin
      seq_k_r <= '0;
    end else if (seq_step) begin
      seq_k_r <= seq_k_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      rd_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= seq_step && need_write && !i_flush;
      rd_valid_r <= seq_step && need_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seq_step) begin
      wr_addr_r   <= seq_k_r[BANK_AW:1];
      wr_parity_r <= seq_k_r[0];
      wr_data_r   <= fetch_queue_data;
      rd_k_r      <= seq_k_r;
      rd_first_r  <= seq_k_r == '0;
      rd_last_r   <= seq_k_r == pass_rd_last_r;
      rd_parity_r <= seq_k_r[0];
    end
  end

  // Delay RAMs, one even and one odd bank per slot
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    for (genvar parity = 0; parity < 2; parity++) begin : g_bank
      localparam int unsigned DEPTH = (parity == 0) ? EVEN_DEPTH : ODD_DEPTH;
      localparam int unsigned AW = $clog2(DEPTH);

      logic rd_hit;
      logic wr_hit;
      logic [BANK_AW-1:0] addr;

      assign rd_hit = seq_step && need_read && 32'(pass_slot_r) == slot
          && 32'(seq_k_r[0]) == parity;
      assign wr_hit = wr_valid_r && 32'(pass_slot_r) == slot && 32'(wr_parity_r) == parity;
      assign addr = wr_hit ? wr_addr_r : seq_k_r[BANK_AW:1];

      erd_ram_sp #(
          .WIDTH(CPLX_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   ((rd_hit || wr_hit) && i_rst_n),
          .i_we   (wr_hit),
          .i_addr (addr[AW-1:0]),
          .i_wdata(wr_data_r),
          .o_rdata(ram_rdata[slot][parity])
      );

`ifndef SYNTHESIS
      a_one_access :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_hit && wr_hit))
      else $error("erd_sbm: read and write meet in slot %0d bank %0d", slot, parity);

      a_powered :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_hit || wr_hit |-> sbm_on)
      else $error("erd_sbm: delay RAM accessed while its power group is not on");
`endif
    end
  end

  // Output queue
  always_comb begin
    out_push_entry.value   = ram_rdata[pass_slot_r][rd_parity_r];
    out_push_entry.carrier = rd_k_r;
    out_push_entry.first   = rd_first_r;
    out_push_entry.last    = rd_last_r;
  end

  assign out_pop = out_queue_valid && i_y_ready;

  erd_sbm_fifo #(
      .WIDTH(OUT_ENTRY_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (rd_valid_r),
      .i_data (out_push_entry),
      .i_pop  (out_pop),
      .o_valid(out_queue_valid),
      .o_data (out_queue_data),
      .o_count(out_queue_count)
  );

  assign out_head = out_entry_t'(out_queue_data);

  always_comb begin
    o_y.value    = out_head.value;
    o_y.exponent = pass_rd_tag_r.exponent;
    o_y.carrier  = out_head.carrier;
    o_y.first    = out_head.first;
    o_y.last     = out_head.last;
  end

  assign o_y_valid   = out_queue_valid;
  assign o_y_tag     = pass_rd_tag_r;
  assign o_est_start = est_start_r;
  assign o_est_tag   = pass_rd_tag_r;

  // Bank holds
  always_comb begin
    o_hold = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_valid_r[slot]) begin
        o_hold.bank[slot_tag_r[slot].bank]         = 1'b1;
        o_hold.map_bank[slot_tag_r[slot].map_bank] = 1'b1;
      end
    end
    if (pass_active_r && pass_writing_r) begin
      o_hold.bank[pass_wr_tag_r.bank]         = 1'b1;
      o_hold.map_bank[pass_wr_tag_r.map_bank] = 1'b1;
    end
    if (pass_reading_r) begin
      o_hold.bank[pass_rd_tag_r.bank]         = 1'b1;
      o_hold.map_bank[pass_rd_tag_r.map_bank] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Pass length, counted for the throughput check
  localparam int unsigned PASS_SLACK = 16;
  int unsigned pass_clocks;
  int unsigned stall_clocks;
  logic pass_clean_r;

  always_ff @(posedge i_clk) begin
    if (pass_start || drain_start) begin
      pass_clocks  <= 0;
      stall_clocks <= 0;
      pass_clean_r <= 1'b1;
    end else if (pass_active_r) begin
      pass_clocks <= pass_clocks + 1;
      if (o_y_valid && !i_y_ready) begin
        stall_clocks <= stall_clocks + 1;
      end
      if (i_flush) begin
        pass_clean_r <= 1'b0;
      end
    end
  end

  a_pass_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pass_done && pass_clean_r |->
                   pass_clocks <= 32'(pass_wr_count_r > pass_rd_count_r ?
                                      pass_wr_count_r : pass_rd_count_r)
                                  + PASS_SLACK + stall_clocks)
  else $error("erd_sbm: pass 2 slower than one carrier per clock (%0d clocks)", pass_clocks);

  a_pass1_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass1_done |-> !pass_active_r)
  else $error("erd_sbm: pass 1 finished while pass 2 was still running");

  a_data_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_pass1_done |-> i_pass1_tag.kind == KIND_DATA)
  else $error("erd_sbm: pass 2 offered a symbol that is not data");

  a_mode_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass1_done |-> fft_n(
      i_pass1_tag.mode
  ) <= NMAX && i_pass1_tag.mode != 2'd3)
  else $error("erd_sbm: symbol mode larger than the build");

  a_powered_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass1_done |-> sbm_on)
  else $error("erd_sbm: pass 2 requested before the delay RAMs are on");

  a_no_pass_unpowered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_active_r |-> all_requested_on)
  else $error("erd_sbm: pass 2 running while a power group is not requested on");

  a_no_symbol_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass1_done |-> !drain_r)
  else $error("erd_sbm: new symbol offered during a drain");

  // Drain order: the drained slot is held and every other held slot is younger
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_drain_order
    logic [SYM_IDX_W-1:0] younger_by;
    assign younger_by = slot_tag_r[slot].index - slot_tag_r[oldest_slot].index;

    a_drain_oldest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     drain_start && slot_valid_r[slot] && 32'(oldest_slot) != slot |->
                     younger_by != '0 && !younger_by[SYM_IDX_W-1])
    else
      $error("erd_sbm: drain of symbol %0d ahead of an older one", slot_tag_r[oldest_slot].index);
  end

  a_drain_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_start |-> slot_valid_r[oldest_slot])
  else $error("erd_sbm: drain pass on an empty slot");

  a_drain_done_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_drain_done |-> !drain_r && slot_valid_r == '0 && !pass_active_r)
  else $error("erd_sbm: drain done with symbols still held");

  a_drain_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && drain_start && !drain_expired |-> $past(
      i_out_free
  ) >= out_words(
      slot_tag_r[oldest_slot].mode
  ))
  else $error("erd_sbm: drain pass started without room in the output buffer");

  a_fft_data_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_arrive |-> i_fft_rd_valid)
  else $error("erd_sbm: FFT read data missing at the expected latency");

  a_no_release_after_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> !o_fft_release)
  else $error("erd_sbm: FFT buffer released after a flush freed it");

  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   release_now && !pass_discard |-> !pass_released_r)
  else $error("erd_sbm: FFT buffer released twice");

  a_y_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_y_valid && !i_y_ready |=> o_y_valid && $stable(
      o_y
  ) && $stable(
      o_y_tag
  ))
  else $error("erd_sbm: o_y changed while stalled");

  a_est_start_with_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_est_start |-> pass_reading_r)
  else $error("erd_sbm: estimate started without a held symbol");
`endif

endmodule
