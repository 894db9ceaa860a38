// Memory-based 2K/4K/8K FFT with three rotating buffers. A window is
// captured into a free buffer in digit-reversed order, then the engine runs
// its stages between that buffer and a second free one, while the third
// captures the next window. The result stays in its buffer, where two read
// ports fetch bins in natural order until the buffer is released. A window
// that starts while every buffer is taken, but a 2K transform is running,
// collects its samples in a FIFO until that transform frees its source.
// An abort drops only the window still being captured.
module erd_fft
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_flush,
    // Window capture
    input  logic                                       i_abort,
    input  logic                                       i_in_valid,
    input  logic                                       i_in_first,
    input  cplx_t                                      i_in_data,
    input  sym_tag_t                                   i_in_tag,
    output logic                                       o_overrun,
    // Result
    output logic                                       o_done,
    output logic     [   FFT_BUF_W-1:0]                o_done_buf,
    output sym_tag_t                                   o_done_tag,
    // Bin read ports
    input  logic     [FFT_RD_PORTS-1:0]                i_rd_en,
    input  logic     [FFT_RD_PORTS-1:0][FFT_BUF_W-1:0] i_rd_buf,
    input  logic     [FFT_RD_PORTS-1:0][    BIN_W-1:0] i_rd_bin,
    output logic     [FFT_RD_PORTS-1:0]                o_rd_valid,
    output cplx_t    [FFT_RD_PORTS-1:0]                o_rd_data,
    // Buffer release
    input  logic     [FFT_RD_PORTS-1:0]                i_release,
    input  logic     [FFT_RD_PORTS-1:0][FFT_BUF_W-1:0] i_release_buf,
    output hold_t                                      o_hold,
    output logic                                       o_idle
);

  localparam int unsigned LOG2NMAX = $clog2(NMAX);
  localparam int unsigned AW = LOG2NMAX - 2;
  localparam int unsigned DEPTH = NMAX / 4;
  localparam int unsigned BANKS = 4;

  // A 2K transform takes about 3,200 clocks, so a window held back behind
  // it gathers about 400 samples at one sample per 8 clocks.
  localparam int unsigned DEFER_DEPTH = 512;

  typedef struct packed {
    cplx_t               data;
    logic [LOG2NMAX-1:0] position;
    logic                first;
    logic                last;
  } defer_entry_t;

  typedef enum logic [2:0] {
    BUF_FREE,
    BUF_CAPTURE,
    BUF_READY,
    BUF_BUSY,
    BUF_RESULT
  } buffer_state_e;

  function automatic logic [1:0] bank_of(logic [LOG2NMAX-1:0] position);
    logic [1:0] sum;
    sum = '0;
    for (int digit = 0; digit < LOG2NMAX; digit += 2) begin
      sum = sum + 2'(position >> digit);
    end
    return sum;
  endfunction

  // Buffer bookkeeping
  buffer_state_e                                state_r              [FFT_BUFS];
  buffer_state_e                                state_nxt            [FFT_BUFS];
  sym_tag_t                                     tag_r                [FFT_BUFS];
  logic          [   MANT_W-1:0]                peak_r               [FFT_BUFS];
  logic          [ FFT_BUFS-1:0][FFT_BUF_W-1:0] queue_r;
  logic          [FFT_BUF_W-1:0]                queue_count_r;

  // Engine interface
  logic                                         start;
  logic          [FFT_BUF_W-1:0]                start_src;
  logic          [FFT_BUF_W-1:0]                start_dst;
  logic                                         engine_busy;
  logic          [FFT_BUF_W-1:0]                engine_src;
  logic          [FFT_BUF_W-1:0]                engine_dst;
  logic                                         engine_rd_en;
  logic          [    BANKS-1:0][       AW-1:0] engine_rd_addr;
  cplx_t         [    BANKS-1:0]                engine_rd_data;
  logic                                         engine_wr_en;
  logic          [    BANKS-1:0][       AW-1:0] engine_wr_addr;
  cplx_t         [    BANKS-1:0]                engine_wr_data;
  logic                                         engine_issue;
  logic                                         engine_stage_begin;
  logic                                         engine_done;
  logic          [FFT_BUF_W-1:0]                engine_done_buf;
  logic signed   [    EXP_W-1:0]                engine_done_exponent;

  // Bank ports
  logic          [    BANKS-1:0]                ram_en               [FFT_BUFS];
  logic          [    BANKS-1:0]                ram_we               [FFT_BUFS];
  logic          [    BANKS-1:0][       AW-1:0] ram_addr             [FFT_BUFS];
  cplx_t         [    BANKS-1:0]                ram_wdata            [FFT_BUFS];
  cplx_t         [    BANKS-1:0]                ram_rdata            [FFT_BUFS];

  // Free buffers. A waiting transform takes its second buffer ahead of a
  // new window, because a capture taking the last free buffer while two
  // windows wait would leave no buffer for either transform.
  logic          [ FFT_BUFS-1:0]                free;
  logic          [ FFT_BUFS-1:0]                free_for_capture;
  logic                                         capture_free_found;
  logic          [FFT_BUF_W-1:0]                capture_free_buf;

  always_comb begin
    for (int buffer = 0; buffer < FFT_BUFS; buffer++) begin
      free[buffer] = (state_r[buffer] == BUF_FREE);
    end
  end

  always_comb begin
    start     = 1'b0;
    start_src = queue_r[0];
    start_dst = '0;
    for (int buffer = FFT_BUFS - 1; buffer >= 0; buffer--) begin
      if (free[buffer]) begin
        start_dst = FFT_BUF_W'(buffer);
      end
    end
    if (queue_count_r != '0 && !engine_busy && free != '0) begin
      start = 1'b1;
    end
  end

  always_comb begin
    free_for_capture = free;
    if (start) begin
      free_for_capture[start_dst] = 1'b0;
    end
    capture_free_found = (free_for_capture != '0);
    capture_free_buf   = '0;
    for (int buffer = FFT_BUFS - 1; buffer >= 0; buffer--) begin
      if (free_for_capture[buffer]) begin
        capture_free_buf = FFT_BUF_W'(buffer);
      end
    end
  end

  // Capture
  logic                         capture_active_r;
  logic         [FFT_BUF_W-1:0] capture_buf_r;
  logic         [    BIN_W-1:0] capture_count_r;
  mode_e                        capture_mode_r;
  logic         [   MANT_W-1:0] capture_peak_r;
  logic                         first;
  logic                         accept_first;
  logic                         take;
  logic         [FFT_BUF_W-1:0] take_buf;
  logic         [    BIN_W-1:0] take_index;
  mode_e                        take_mode;
  logic                         take_last;
  logic         [ LOG2NMAX-1:0] take_position;

  // Deferred capture
  logic                         defer_r;
  logic                         defer_claimed_r;
  logic         [FFT_BUF_W-1:0] defer_buf_r;
  sym_tag_t                     defer_tag_r;
  logic                         engine_2k;
  logic                         defer_ok;
  logic                         defer_begin;
  logic                         defer_restart;
  logic                         take_defer;
  logic                         defer_claim;
  logic                         defer_clear;
  logic                         defer_pop_valid;
  defer_entry_t                 defer_push_entry;
  defer_entry_t                 defer_pop_entry;
  logic                         defer_last_out;

  // Abort of the window being captured. A sample in the abort clock belongs
  // to that window or opens one that would be aborted at once, so it is dropped.
  logic in_valid;
  logic abort_capture;
  logic abort_defer;

  assign in_valid = i_in_valid && !i_abort;
  assign abort_capture = i_abort && capture_active_r;
  assign abort_defer = abort_capture && defer_r;

  // Every buffer taken, but the running 2K transform frees its source soon
  assign engine_2k = (NMAX < NMAX_FULL) || tag_r[engine_src].mode == MODE_2K;
  assign defer_ok = engine_busy && engine_2k && queue_count_r == '0 && !defer_r;

  assign first = in_valid && i_in_first;
  assign defer_begin = first && !capture_active_r && !capture_free_found && defer_ok;
  assign defer_restart = first && capture_active_r && defer_r;
  // A deferred window that is complete but not yet written blocks the next one
  assign accept_first = first && (capture_active_r || (!defer_r && (capture_free_found || defer_ok)));
  assign take = accept_first || (in_valid && !i_in_first && capture_active_r);
  assign take_defer = take && (defer_begin || (defer_r && capture_active_r));
  assign take_buf = (first && !capture_active_r) ? capture_free_buf : capture_buf_r;
  assign take_index = first ? '0 : capture_count_r;
  assign take_mode = (NMAX < NMAX_FULL) ? MODE_2K : (first ? i_in_tag.mode : capture_mode_r);
  assign take_last = (32'(take_index) == fft_n(take_mode) - 1);

  // Digit-reversed position of the sample. Odd sizes keep the last sample
  // bit on top, where the final radix-2 stage pairs the two halves.
  always_comb begin
    logic [12:0] index;
    index         = 13'(take_index);
    take_position = '0;
    case (take_mode)
      MODE_2K: begin
        for (int digit = 0; digit < 5; digit++) begin
          take_position[2*digit+:2] = index[9-2*digit+:2];
        end
        take_position[10] = index[0];
      end
      MODE_4K: begin
        for (int digit = 0; digit < 6; digit++) begin
          take_position[2*digit+:2] = index[10-2*digit+:2];
        end
      end
      default: begin
        for (int digit = 0; digit < 6; digit++) begin
          take_position[2*digit+:2] = index[11-2*digit+:2];
        end
        take_position[LOG2NMAX-1] = index[0];
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || abort_capture) begin
      capture_active_r <= 1'b0;
    end else if (take) begin
      capture_active_r <= !take_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      capture_buf_r   <= take_buf;
      capture_count_r <= take_index + BIN_W'(1);
      capture_mode_r  <= take_mode;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_overrun <= 1'b0;
    end else begin
      o_overrun <= first && !i_flush
          && (capture_active_r || defer_r || (!capture_free_found && !defer_ok));
    end
  end

  // Capture write and input peak
  logic                  write_valid_r;
  logic                  write_first_r;
  logic                  write_last_r;
  logic  [FFT_BUF_W-1:0] write_buf_r;
  logic  [ LOG2NMAX-1:0] write_position_r;
  cplx_t                 write_data_r;
  logic                  peak_valid_r;
  logic                  peak_first_r;
  logic                  peak_last_r;
  logic  [FFT_BUF_W-1:0] peak_buf_r;
  logic  [   MANT_W-1:0] larger_r;
  logic  [   MANT_W-1:0] smaller_r;
  logic  [   MANT_W-1:0] rail_re;
  logic  [   MANT_W-1:0] rail_im;
  logic  [   MANT_W-1:0] estimate;
  logic  [   MANT_W-1:0] window_peak;
  logic                  window_done;

  // Deferred samples, written once a buffer is claimed
  assign defer_clear = i_flush || defer_restart || abort_defer;
  assign defer_claim = defer_r && !defer_claimed_r && capture_free_found && !abort_defer;
  assign defer_push_entry = '{
          data: i_in_data,
          position: take_position,
          first: first,
          last: take_last
      };

  erd_fft_defer #(
      .WIDTH($bits(defer_entry_t)),
      .DEPTH(DEFER_DEPTH)
  ) u_defer (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (defer_clear),
      .i_push  (take_defer),
      .i_data  (defer_push_entry),
      .i_pop_en(defer_claimed_r),
      .o_valid (defer_pop_valid),
      .o_data  (defer_pop_entry)
  );

  assign defer_last_out = defer_pop_valid && defer_pop_entry.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || abort_defer) begin
      defer_r         <= 1'b0;
      defer_claimed_r <= 1'b0;
    end else begin
      if (defer_begin) begin
        defer_r <= 1'b1;
      end else if (defer_last_out) begin
        defer_r         <= 1'b0;
        defer_claimed_r <= 1'b0;
      end
      if (defer_claim) begin
        defer_claimed_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (defer_claim) begin
      defer_buf_r <= capture_free_buf;
    end
    if (take_defer && first) begin
      defer_tag_r <= i_in_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || abort_capture) begin
      write_valid_r <= 1'b0;
      peak_valid_r  <= 1'b0;
    end else begin
      write_valid_r <= (take && !take_defer) || defer_pop_valid;
      peak_valid_r  <= write_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (defer_pop_valid) begin
      write_first_r    <= defer_pop_entry.first;
      write_last_r     <= defer_pop_entry.last;
      write_buf_r      <= defer_buf_r;
      write_position_r <= defer_pop_entry.position;
      write_data_r     <= defer_pop_entry.data;
    end else begin
      write_first_r    <= first;
      write_last_r     <= take_last;
      write_buf_r      <= take_buf;
      write_position_r <= take_position;
      write_data_r     <= i_in_data;
    end
  end

  assign rail_re = write_data_r.re[MANT_W-1] ? -write_data_r.re : write_data_r.re;
  assign rail_im = write_data_r.im[MANT_W-1] ? -write_data_r.im : write_data_r.im;

  always_ff @(posedge i_clk) begin
    larger_r    <= (rail_re > rail_im) ? rail_re : rail_im;
    smaller_r   <= (rail_re > rail_im) ? rail_im : rail_re;
    peak_first_r <= write_first_r;
    peak_last_r <= write_last_r;
    peak_buf_r  <= write_buf_r;
  end

  assign estimate    = larger_r + (smaller_r >> 1);
  assign window_peak = (peak_first_r || estimate > capture_peak_r) ? estimate : capture_peak_r;
  assign window_done = peak_valid_r && peak_last_r;

  always_ff @(posedge i_clk) begin
    if (peak_valid_r) begin
      capture_peak_r <= window_peak;
    end
  end

  // Releases after a flush. A consumer that registers its release in the
  // flush clock presents it one clock later, when the flush has already
  // freed every buffer, so we drop it rather than free a new capture.
  logic                    flush_r;
  logic [FFT_RD_PORTS-1:0] release_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
    end else begin
      flush_r <= i_flush;
    end
  end

  assign release_take = flush_r ? '0 : i_release;

  // Buffer states
  always_comb begin
    for (int buffer = 0; buffer < FFT_BUFS; buffer++) begin
      state_nxt[buffer] = state_r[buffer];
    end
    for (int port = 0; port < FFT_RD_PORTS; port++) begin
      if (release_take[port]) begin
        state_nxt[i_release_buf[port]] = BUF_FREE;
      end
    end
    if (engine_done) begin
      state_nxt[engine_done_buf] = BUF_RESULT;
      state_nxt[engine_src]      = BUF_FREE;
    end
    if (start) begin
      state_nxt[start_src] = BUF_BUSY;
      state_nxt[start_dst] = BUF_BUSY;
    end
    if ((first && !capture_active_r && capture_free_found && !defer_r) || defer_claim) begin
      state_nxt[capture_free_buf] = BUF_CAPTURE;
    end
    if (window_done) begin
      state_nxt[peak_buf_r] = BUF_READY;
    end
    if (abort_defer && defer_claimed_r) begin
      state_nxt[defer_buf_r] = BUF_FREE;
    end else if (abort_capture && !defer_r) begin
      state_nxt[capture_buf_r] = BUF_FREE;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int buffer = 0; buffer < FFT_BUFS; buffer++) begin
      if (!i_rst_n || i_flush) begin
        state_r[buffer] <= BUF_FREE;
      end else begin
        state_r[buffer] <= state_nxt[buffer];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept_first && !take_defer) begin
      tag_r[take_buf] <= i_in_tag;
    end
    if (defer_claim) begin
      tag_r[capture_free_buf] <= (take_defer && first) ? i_in_tag : defer_tag_r;
    end else if (defer_claimed_r && take_defer && first) begin
      tag_r[defer_buf_r] <= i_in_tag;
    end
    if (start) begin
      tag_r[start_dst] <= tag_r[start_src];
    end
    if (engine_done) begin
      tag_r[engine_done_buf].exponent <= engine_done_exponent;
    end
    if (window_done) begin
      peak_r[peak_buf_r] <= window_peak;
    end
  end

  // Transform queue, in window order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      queue_count_r <= '0;
    end else begin
      queue_count_r <= queue_count_r + FFT_BUF_W'(window_done) - FFT_BUF_W'(start);
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      for (int slot = 0; slot < FFT_BUFS - 1; slot++) begin
        queue_r[slot] <= queue_r[slot+1];
      end
    end
    if (window_done) begin
      queue_r[queue_count_r-FFT_BUF_W'(start)] <= peak_buf_r;
    end
  end

  // Engine
  erd_fft_engine #(
      .NMAX(NMAX)
  ) u_engine (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_start        (start),
      .i_start_src    (start_src),
      .i_start_dst    (start_dst),
      .i_start_mode   (tag_r[start_src].mode),
      .i_start_peak   (peak_r[start_src]),
      .o_busy         (engine_busy),
      .o_src_buf      (engine_src),
      .o_dst_buf      (engine_dst),
      .o_rd_en        (engine_rd_en),
      .o_rd_addr      (engine_rd_addr),
      .i_rd_data      (engine_rd_data),
      .o_wr_en        (engine_wr_en),
      .o_wr_addr      (engine_wr_addr),
      .o_wr_data      (engine_wr_data),
      .o_issue        (engine_issue),
      .o_stage_begin  (engine_stage_begin),
      .o_done         (engine_done),
      .o_done_buf     (engine_done_buf),
      .o_done_exponent(engine_done_exponent)
  );

  assign engine_rd_data = ram_rdata[engine_src];

  // Result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_done <= 1'b0;
    end else begin
      o_done <= engine_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (engine_done) begin
      o_done_buf          <= engine_done_buf;
      o_done_tag          <= tag_r[engine_src];
      o_done_tag.exponent <= engine_done_exponent;
    end
  end

  // Read ports: request, RAM, bank select, output
  logic  [FFT_RD_PORTS-1:0]                request_valid_r;
  logic  [FFT_RD_PORTS-1:0][FFT_BUF_W-1:0] request_buf_r;
  logic  [FFT_RD_PORTS-1:0][          1:0] request_bank_r;
  logic  [FFT_RD_PORTS-1:0][       AW-1:0] request_addr_r;
  logic  [FFT_RD_PORTS-1:0]                fetch_valid_r;
  logic  [FFT_RD_PORTS-1:0][FFT_BUF_W-1:0] fetch_buf_r;
  logic  [FFT_RD_PORTS-1:0][          1:0] fetch_bank_r;
  logic  [FFT_RD_PORTS-1:0]                select_valid_r;
  cplx_t [FFT_RD_PORTS-1:0]                select_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_valid_r <= '0;
      fetch_valid_r   <= '0;
      select_valid_r  <= '0;
      o_rd_valid      <= '0;
    end else begin
      request_valid_r <= i_rd_en;
      fetch_valid_r   <= request_valid_r;
      select_valid_r  <= fetch_valid_r;
      o_rd_valid      <= select_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < FFT_RD_PORTS; port++) begin
      request_buf_r[port]  <= i_rd_buf[port];
      request_bank_r[port] <= bank_of(LOG2NMAX'(i_rd_bin[port]));
      request_addr_r[port] <= AW'(i_rd_bin[port] >> 2);
      fetch_buf_r[port]    <= request_buf_r[port];
      fetch_bank_r[port]   <= request_bank_r[port];
      select_data_r[port]  <= ram_rdata[fetch_buf_r[port]][fetch_bank_r[port]];
      o_rd_data[port]      <= select_data_r[port];
    end
  end

  // Bank port selection by buffer role
  always_comb begin
    for (int buffer = 0; buffer < FFT_BUFS; buffer++) begin
      ram_en[buffer]    = '0;
      ram_we[buffer]    = '0;
      ram_addr[buffer]  = '0;
      ram_wdata[buffer] = '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (state_r[buffer] == BUF_CAPTURE) begin
          if (write_valid_r && write_buf_r == FFT_BUF_W'(buffer) && bank_of(
                  write_position_r
              ) == 2'(bank)) begin
            ram_en[buffer][bank]    = 1'b1;
            ram_we[buffer][bank]    = 1'b1;
            ram_addr[buffer][bank]  = AW'(write_position_r >> 2);
            ram_wdata[buffer][bank] = write_data_r;
          end
        end else if (state_r[buffer] == BUF_BUSY) begin
          if (engine_src == FFT_BUF_W'(buffer)) begin
            ram_en[buffer][bank]   = engine_rd_en;
            ram_addr[buffer][bank] = engine_rd_addr[bank];
          end else begin
            ram_en[buffer][bank]    = engine_wr_en;
            ram_we[buffer][bank]    = 1'b1;
            ram_addr[buffer][bank]  = engine_wr_addr[bank];
            ram_wdata[buffer][bank] = engine_wr_data[bank];
          end
        end else begin
          for (int port = 0; port < FFT_RD_PORTS; port++) begin
            if (request_valid_r[port] && request_buf_r[port] == FFT_BUF_W'(buffer)
                && request_bank_r[port] == 2'(bank)) begin
              ram_en[buffer][bank]   = 1'b1;
              ram_addr[buffer][bank] = request_addr_r[port];
            end
          end
        end
      end
    end
  end

  for (genvar buffer = 0; buffer < FFT_BUFS; buffer++) begin : g_buffer
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      erd_ram_sp #(
          .WIDTH($bits(cplx_t)),
          .DEPTH(DEPTH)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (ram_en[buffer][bank]),
          .i_we   (ram_we[buffer][bank]),
          .i_addr (ram_addr[buffer][bank]),
          .i_wdata(ram_wdata[buffer][bank]),
          .o_rdata(ram_rdata[buffer][bank])
      );
    end
  end

  // Nothing captured, queued, transformed or held
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b0;
    end else begin
      o_idle <= free == '1 && !capture_active_r && !defer_r;
    end
  end

  // Bank holds, including a window still waiting for its buffer
  always_comb begin
    o_hold = '0;
    if (defer_r) begin
      o_hold.bank[defer_tag_r.bank]         = 1'b1;
      o_hold.map_bank[defer_tag_r.map_bank] = 1'b1;
    end
    for (int buffer = 0; buffer < FFT_BUFS; buffer++) begin
      if (state_r[buffer] != BUF_FREE) begin
        o_hold.bank[tag_r[buffer].bank]         = 1'b1;
        o_hold.map_bank[tag_r[buffer].map_bank] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Checker state
  logic [12:0] issue_count_r;
  logic        stage_open_r;
  logic [ 1:0] window_sequence_r[FFT_BUFS];
  logic [ 1:0] next_window_r;
  logic [ 1:0] next_result_r;
  logic [12:0] engine_quarter;
  logic [ 1:0] busy_count;

  assign engine_quarter = 13'(fft_n((NMAX < NMAX_FULL) ? MODE_2K : tag_r[engine_src].mode) / 4);

  always_comb begin
    busy_count = '0;
    for (int buffer = 0; buffer < FFT_BUFS; buffer++) begin
      busy_count = busy_count + 2'(state_r[buffer] == BUF_BUSY);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stage_open_r  <= 1'b0;
      issue_count_r <= '0;
      next_window_r <= '0;
      next_result_r <= '0;
    end else begin
      if (engine_stage_begin) begin
        stage_open_r  <= 1'b1;
        issue_count_r <= '0;
      end else if (engine_issue) begin
        issue_count_r <= issue_count_r + 13'd1;
      end
      if (engine_done) begin
        stage_open_r <= 1'b0;
      end
      if (start) begin
        window_sequence_r[start_dst] <= window_sequence_r[start_src];
      end
      if (window_done) begin
        window_sequence_r[peak_buf_r] <= next_window_r;
        next_window_r <= next_window_r + 2'd1;
      end
      if (engine_done) begin
        next_result_r <= next_result_r + 2'd1;
      end
    end
  end

  // Buffer ownership
  for (genvar buffer = 0; buffer < FFT_BUFS; buffer++) begin : g_check
    a_capture_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_valid_r && write_buf_r == FFT_BUF_W'(buffer) |-> state_r[buffer] == BUF_CAPTURE)
    else $error("erd_fft: capture write into buffer %0d it does not own", buffer);

    a_single_read_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(request_valid_r[0] && request_valid_r[1]
          && request_buf_r[0] == FFT_BUF_W'(buffer) && request_buf_r[1] == FFT_BUF_W'(buffer)))
    else $error("erd_fft: both read ports on buffer %0d", buffer);
  end

  a_engine_buffers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_busy |-> engine_src != engine_dst
      && state_r[engine_src] == BUF_BUSY && state_r[engine_dst] == BUF_BUSY)
  else $error("erd_fft: engine buffers not owned by the transform");

  a_busy_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_count == ((engine_busy || engine_done) ? 2'd2 : 2'd0))
  else $error("erd_fft: %0d buffers busy", busy_count);

  a_engine_quiet_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !engine_busy |-> !engine_rd_en && !engine_wr_en)
  else $error("erd_fft: engine access outside a transform");

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count_r) < FFT_BUFS)
  else $error("erd_fft: transform queue overflow");

  // Issue clocks per stage
  a_stage_issues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      stage_open_r && (engine_stage_begin || engine_done) |-> issue_count_r == engine_quarter)
  else $error("erd_fft: stage issued %0d butterflies, expected %0d", issue_count_r, engine_quarter);

  // Capture is never lost while a buffer is free
  a_capture_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first && !i_flush && !defer_r && !defer_begin && (capture_active_r || free_for_capture != '0)
      |=> capture_active_r && state_r[capture_buf_r] == BUF_CAPTURE
      && tag_r[capture_buf_r] == $past(
      i_in_tag
  ))
  else $error("erd_fft: window lost with a free buffer");

  a_overrun_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_overrun |-> $past(
      first && (capture_active_r || defer_r || (free_for_capture == '0 && !defer_ok))
  ))
  else $error("erd_fft: overrun without cause");

  // Deferred capture
  a_defer_source_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      defer_begin |-> engine_busy && engine_2k && queue_count_r == '0)
  else $error("erd_fft: window held back with no transform to free a buffer");

  a_defer_one_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      defer_pop_valid |-> !(take && !take_defer))
  else $error("erd_fft: deferred and direct samples in the same clock");

  a_defer_claimed_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      defer_pop_valid |-> defer_claimed_r && state_r[defer_buf_r] == BUF_CAPTURE)
  else $error("erd_fft: deferred sample written to a buffer it does not own");

  a_defer_no_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      defer_r && !defer_claimed_r |-> queue_count_r == '0)
  else $error("erd_fft: window waits for a transform while another waits for a buffer");

  // Results in window order
  a_result_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      engine_done |-> window_sequence_r[engine_done_buf] == next_result_r)
  else $error("erd_fft: result out of window order");

  // Port rules
  for (genvar port = 0; port < FFT_RD_PORTS; port++) begin : g_port_check
    a_read_result :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_en[port] |-> state_r[i_rd_buf[port]] == BUF_RESULT)
    else $error("erd_fft: port %0d reads buffer %0d without a result", port, i_rd_buf[port]);

    a_read_bin :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_en[port] |-> 32'(i_rd_bin[port]) < fft_n(
        tag_r[i_rd_buf[port]].mode
    ))
    else $error("erd_fft: port %0d reads bin %0d past the size", port, i_rd_bin[port]);

    a_release_result :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        release_take[port] |-> state_r[i_release_buf[port]] == BUF_RESULT)
    else
      $error("erd_fft: port %0d releases buffer %0d without a result", port, i_release_buf[port]);
  end

  a_read_ports_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en[0] && i_rd_en[1] |-> i_rd_buf[0] != i_rd_buf[1])
  else $error("erd_fft: both read ports address buffer %0d", i_rd_buf[0]);

  a_release_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release[0] && i_release[1] |-> i_release_buf[0] != i_release_buf[1])
  else $error("erd_fft: buffer %0d released twice", i_release_buf[0]);

  a_mode_supported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first |-> i_in_tag.mode inside {MODE_2K, MODE_4K, MODE_8K}
      && (NMAX >= NMAX_FULL || i_in_tag.mode == MODE_2K))
  else $error("erd_fft: mode %0d not supported by this build", i_in_tag.mode);
`endif

endmodule
