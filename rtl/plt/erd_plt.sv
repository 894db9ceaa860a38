// Pass 1 over every finished FFT buffer. A data symbol is walked carrier by
// carrier in natural order with the reference PRBS alongside, and only its
// pilot bins are read: scattered pilots go to the channel estimator and
// continual pilots to the common-phase-error unit. Phase-test windows use the
// same walk to measure boosted-pilot energy, and an integer-search window
// runs a loop over the continual-pilot list that reads both buffers at once.
// A flush drops the pending results and the job in progress in one clock,
// because the FFT frees every buffer in the same clock.
module erd_plt
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_flush,
    input  cfg_bank_t   [             1:0]                i_bank,
    input  logic                                          i_clear,
    input  logic                                          i_loop_reset,
    input  logic                                          i_ctx_load,
    input  logic                                          i_ctx_data_held,
    // Output release of the SCO loop, and whether its word is batch-driven
    input  logic                                          i_release,
    input  logic        [   SYM_IDX_W-1:0]                i_release_index,
    input  logic                                          i_sco_batch,
    // Carrier-map RAM
    output logic                                          o_map_rd_en,
    output logic                                          o_map_rd_bank,
    output logic        [      MAP_AW-1:0]                o_map_rd_addr,
    input  logic        [       BIN_W-1:0]                i_map_rd_data,
    // FFT results
    input  logic                                          i_fft_done,
    input  logic        [   FFT_BUF_W-1:0]                i_fft_done_buf,
    input  sym_tag_t                                      i_fft_done_tag,
    output logic        [FFT_RD_PORTS-1:0]                o_fft_rd_en,
    output logic        [FFT_RD_PORTS-1:0][FFT_BUF_W-1:0] o_fft_rd_buf,
    output logic        [FFT_RD_PORTS-1:0][    BIN_W-1:0] o_fft_rd_bin,
    input  logic        [FFT_RD_PORTS-1:0]                i_fft_rd_valid,
    input  cplx_t       [FFT_RD_PORTS-1:0]                i_fft_rd_data,
    output logic                                          o_fft_release,
    output logic        [   FFT_BUF_W-1:0]                o_fft_release_buf,
    // Pass 1 finished
    output logic                                          o_pass1_done,
    output logic        [   FFT_BUF_W-1:0]                o_pass1_buf,
    output sym_tag_t                                      o_pass1_tag,
    // Scattered pilots
    output logic                                          o_sp_valid,
    output car_beat_t                                     o_sp,
    output sym_tag_t                                      o_sp_tag,
    // Common phase error
    output logic                                          o_cpe_valid,
    output logic signed [     ANGLE_W-1:0]                o_cpe,
    output sym_tag_t                                      o_cpe_tag,
    // Acquisition results
    output logic                                          o_int_done,
    output logic                                          o_int_ok,
    output logic signed [   INT_OFS_W-1:0]                o_int_offset,
    output logic                                          o_phase_done,
    output logic        [             1:0]                o_phase,
    output logic                                          o_lock_valid,
    output logic        [            31:0]                o_lock_corr,
    output logic        [            31:0]                o_lock_energy,
    // SCO seed of a reliable integer search
    output logic                                          o_seed_valid,
    output logic signed [     RATIO_W-1:0]                o_seed,
    // Output still held by the SCO pull-in, saved with a park
    output logic                                          o_data_held,
    output hold_t                                         o_hold
);

  localparam int unsigned ACC_W = 44;
  localparam int unsigned MAG_W = ACC_W + 2;
  localparam int unsigned PHASE_ACC_W = 48;
  localparam int unsigned SLOT_W = 8;
  localparam int unsigned LIST_W = 9;
  localparam int unsigned PEND_DEPTH = 2;
  localparam int unsigned CORDIC_STAGES = 16;
  localparam int unsigned SUBBANDS = 8;  // 8K, the most of any mode
  localparam int unsigned BAND_W = $clog2(SUBBANDS);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_LOAD,
    ST_WALK,
    ST_WALK_END,
    ST_SEARCH,
    ST_DRAIN,
    ST_DONE,
    ST_HOLD_A,
    ST_INT_FAIL,
    ST_RELEASE_B,
    ST_RELEASE_A
  } state_e;

  state_e state_r;
  state_e state_nxt;

  // Pending FFT results
  logic [FFT_BUF_W-1:0] pend_buf_r[PEND_DEPTH];
  sym_tag_t pend_tag_r[PEND_DEPTH];
  logic [PEND_DEPTH-1:0] pend_valid_r;
  logic pend_wr_r;
  logic pend_rd_r;
  logic pend_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pend_valid_r <= '0;
      pend_wr_r <= 1'b0;
      pend_rd_r <= 1'b0;
    end else begin
      if (i_fft_done) begin
        pend_wr_r <= !pend_wr_r;
      end
      if (pend_pop) begin
        pend_rd_r <= !pend_rd_r;
      end
      for (int e = 0; e < int'(PEND_DEPTH); e++) begin
        if (i_fft_done && pend_wr_r == 1'(e)) begin
          pend_valid_r[e] <= 1'b1;
        end else if (pend_pop && pend_rd_r == 1'(e)) begin
          pend_valid_r[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fft_done) begin
      pend_buf_r[pend_wr_r] <= i_fft_done_buf;
      pend_tag_r[pend_wr_r] <= i_fft_done_tag;
    end
  end

  // Current job
  logic [FFT_BUF_W-1:0] job_buf_r;
  sym_tag_t job_tag_r;
  cfg_bank_t job_bank;
  sym_kind_e kind;
  logic kind_data;
  logic kind_phase;

  assign job_bank = i_bank[job_tag_r.bank];
  assign kind = job_tag_r.kind;
  assign kind_data = kind == KIND_DATA;
  assign kind_phase = kind == KIND_PHASE_A || kind == KIND_PHASE_B;

  always_ff @(posedge i_clk) begin
    if (pend_pop) begin
      job_buf_r <= pend_buf_r[pend_rd_r];
      job_tag_r <= pend_tag_r[pend_rd_r];
    end
  end

  // Carrier walk and bin reads
  logic walk_last;
  logic search_end;
  logic cp_present;
  logic [BAND_W-1:0] band_last;
  logic ret_valid;
  logic ret_cp;
  logic [3:0] ret_hit;
  logic [SLOT_W-1:0] ret_slot;
  logic [ANGLE_W-1:0] ret_theta;
  logic [BAND_W-1:0] ret_band;
  logic [BIN_W-1:0] ret_carrier;
  logic ret_first;
  logic ret_last;
  logic ret_last_bin;
  cplx_t ret_raw;
  cplx_t ret_pilot;
  cplx_t ret_other;
  logic data_end;
  logic sp_end;
  logic sp_have;
  logic a_held_r;
  logic a_drop_r;
  logic [FFT_BUF_W-1:0] a_buf_r;
  logic a_bank_r;
  logic a_map_bank_r;

  erd_plt_walk #(
      .NMAX    (NMAX),
      .LIST_W  (LIST_W),
      .SLOT_W  (SLOT_W),
      .SUBBANDS(SUBBANDS)
  ) u_walk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_load        (state_r == ST_LOAD),
      .i_walk        (state_r == ST_WALK),
      .i_walk_end    (state_r == ST_WALK_END),
      .i_search      (state_r == ST_SEARCH),
      .i_tag         (job_tag_r),
      .i_bank        (job_bank),
      .i_buf         (job_buf_r),
      .i_other_buf   (a_buf_r),
      .o_walk_last   (walk_last),
      .o_search_end  (search_end),
      .o_cp_present  (cp_present),
      .o_band_last   (band_last),
      .o_map_rd_en   (o_map_rd_en),
      .o_map_rd_bank (o_map_rd_bank),
      .o_map_rd_addr (o_map_rd_addr),
      .i_map_rd_data (i_map_rd_data),
      .o_fft_rd_en   (o_fft_rd_en),
      .o_fft_rd_buf  (o_fft_rd_buf),
      .o_fft_rd_bin  (o_fft_rd_bin),
      .i_fft_rd_valid(i_fft_rd_valid),
      .i_fft_rd_data (i_fft_rd_data),
      .o_ret_valid   (ret_valid),
      .o_ret_cp      (ret_cp),
      .o_ret_hit     (ret_hit),
      .o_ret_slot    (ret_slot),
      .o_ret_theta   (ret_theta),
      .o_ret_band    (ret_band),
      .o_ret_carrier (ret_carrier),
      .o_ret_first   (ret_first),
      .o_ret_last    (ret_last),
      .o_ret_last_bin(ret_last_bin),
      .o_ret_raw     (ret_raw),
      .o_ret_pilot   (ret_pilot),
      .o_ret_other   (ret_other),
      .o_data_end    (data_end),
      .o_sp_valid    (o_sp_valid),
      .o_sp          (o_sp),
      .o_sp_end      (sp_end),
      .o_sp_have     (sp_have)
  );

  assign o_sp_tag = job_tag_r;

  // Shared vectoring CORDIC. Answers to requests made before a flush are
  // dropped here, so the units can start clean at once.
  logic cpe_cordic_valid;
  logic signed [ACC_W-1:0] cpe_cordic_re;
  logic signed [ACC_W-1:0] cpe_cordic_im;
  logic int_cordic_valid;
  logic signed [ACC_W-1:0] int_cordic_re;
  logic signed [ACC_W-1:0] int_cordic_im;
  logic cordic_valid;
  logic signed [ANGLE_W-1:0] cordic_angle;
  logic [MAG_W-1:0] cordic_mag;
  logic cordic_ask;
  logic cordic_answer;
  logic [CORDIC_STAGES:0] cordic_live_r;
  logic history_clear;

  assign cordic_ask = cpe_cordic_valid || int_cordic_valid;
  assign history_clear = i_clear || i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      cordic_live_r <= '0;
    end else begin
      cordic_live_r <= {cordic_live_r[CORDIC_STAGES-1:0], cordic_ask};
    end
  end

  assign cordic_answer = cordic_valid && cordic_live_r[CORDIC_STAGES];

  erd_cordic_vec #(
      .IN_W   (ACC_W),
      .ANGLE_W(ANGLE_W),
      .STAGES (CORDIC_STAGES)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cordic_ask),
      .i_re   (int_cordic_valid ? int_cordic_re : cpe_cordic_re),
      .i_im   (int_cordic_valid ? int_cordic_im : cpe_cordic_im),
      .o_valid(cordic_valid),
      .o_angle(cordic_angle),
      .o_mag  (cordic_mag)
  );

  // Common phase error
  logic cpe_done;
  logic cpe_busy;
  logic refine_valid;
  logic signed [ANGLE_W-1:0] refine_slope;

  erd_plt_cpe #(
      .ACC_W   (ACC_W),
      .SLOT_W  (SLOT_W),
      .SUBBANDS(SUBBANDS)
  ) u_cpe (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_clear       (history_clear),
      .i_start       (state_r == ST_LOAD && (kind_data || kind_phase)),
      .i_tag         (job_tag_r),
      .i_valid       (ret_valid && ret_cp),
      .i_value       (ret_pilot),
      .i_slot        (ret_slot),
      .i_theta       (ret_theta),
      .i_band        (ret_band),
      .i_band_last   (band_last),
      .i_end         (data_end || (ret_last_bin && kind_phase)),
      .o_cordic_valid(cpe_cordic_valid),
      .o_cordic_re   (cpe_cordic_re),
      .o_cordic_im   (cpe_cordic_im),
      .i_cordic_valid(cordic_answer && (kind_data || kind_phase)),
      .i_cordic_angle(cordic_angle),
      .i_cordic_mag  (cordic_mag),
      .o_cpe_valid   (o_cpe_valid),
      .o_cpe         (o_cpe),
      .o_lock_valid  (o_lock_valid),
      .o_lock_corr   (o_lock_corr),
      .o_lock_energy (o_lock_energy),
      .o_slope_valid (refine_valid),
      .o_slope       (refine_slope),
      .o_busy        (cpe_busy),
      .o_done        (cpe_done)
  );

  assign o_cpe_tag = job_tag_r;

  // Integer search
  logic int_done;
  logic int_ok;
  logic signed [INT_OFS_W-1:0] int_offset;
  logic signed [ANGLE_W+BAND_W-1:0] int_slope;
  logic [LIST_W-1:0] first_count;
  logic [BIN_W+LIST_W-1:0] first_sum;
  logic [LIST_W-1:0] last_count;
  logic [BIN_W+LIST_W-1:0] last_sum;

  erd_plt_int #(
      .ACC_W     (ACC_W),
      .SUBBANDS  (SUBBANDS),
      .CORDIC_LAT(CORDIC_STAGES + 1),
      .LIST_W    (LIST_W)
  ) u_int (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_start       (state_r == ST_LOAD && state_nxt == ST_SEARCH),
      .i_valid       (ret_valid && kind == KIND_INT_B),
      .i_b           (ret_raw),
      .i_a           (ret_other),
      .i_first       (ret_first),
      .i_last        (ret_last),
      .i_band        (ret_band),
      .i_carrier     (ret_carrier),
      .o_cordic_valid(int_cordic_valid),
      .o_cordic_re   (int_cordic_re),
      .o_cordic_im   (int_cordic_im),
      .i_cordic_valid(cordic_answer && kind == KIND_INT_B),
      .i_cordic_angle(cordic_angle),
      .i_cordic_mag  (cordic_mag),
      .o_done        (int_done),
      .o_ok          (int_ok),
      .o_offset      (int_offset),
      .o_slope       (int_slope),
      .o_first_count (first_count),
      .o_first_sum   (first_sum),
      .o_last_count  (last_count),
      .o_last_sum    (last_sum)
  );

  erd_plt_seed #(
      .LIST_W (LIST_W),
      .BAND_W (BAND_W),
      .SLOPE_W(ANGLE_W + BAND_W)
  ) u_seed (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_loop_reset  (i_loop_reset),
      .i_start       (int_done && int_ok && job_bank.trk_seed),
      .i_refine      (refine_valid && job_bank.trk_seed),
      .i_refine_slope(refine_slope),
      .i_band_last   (band_last),
      .i_guard       (job_tag_r.guard),
      .i_slope       (int_slope),
      .i_first_count (first_count),
      .i_first_sum   (first_sum),
      .i_last_count  (last_count),
      .i_last_sum    (last_sum),
      .o_valid       (o_seed_valid),
      .o_ratio       (o_seed)
  );

  assign o_int_done = int_done || state_r == ST_INT_FAIL;
  assign o_int_ok = int_done && int_ok;
  assign o_int_offset = int_done ? int_offset : '0;

  // Pilot-phase test
  logic phase_unit_done;

  erd_plt_phase #(
      .ACC_W(PHASE_ACC_W)
  ) u_phase (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_clear     (history_clear),
      .i_start     (state_r == ST_LOAD && kind_phase),
      .i_second    (kind == KIND_PHASE_B),
      .i_exponent  (job_tag_r.exponent),
      .i_valid     (ret_valid && kind_phase && ret_hit != 4'd0),
      .i_value     (ret_raw),
      .i_hit       (ret_hit),
      .i_end       (ret_last_bin && kind_phase),
      .o_done      (phase_unit_done),
      .o_phase_done(o_phase_done),
      .o_phase     (o_phase)
  );

  // Sequencer
  logic unit_done;
  logic unit_done_r;

  // A phase-test window waits for both its energy test and the CPE pass
  assign unit_done = (cpe_done && kind_data) || phase_unit_done || int_done;
  assign pend_pop  = state_r == ST_IDLE && !(a_held_r && a_drop_r) && pend_valid_r[pend_rd_r];

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (pend_pop) begin
          state_nxt = ST_LOAD;
        end
      end
      ST_LOAD: begin
        case (kind)
          KIND_INT_A: state_nxt = ST_HOLD_A;
          KIND_INT_B: begin
            if (a_held_r && !a_drop_r && cp_present) begin
              state_nxt = ST_SEARCH;
            end else begin
              state_nxt = ST_INT_FAIL;
            end
          end
          default: state_nxt = ST_WALK;
        endcase
      end
      ST_WALK: begin
        if (walk_last) begin
          state_nxt = ST_WALK_END;
        end
      end
      ST_WALK_END: state_nxt = ST_DRAIN;
      ST_SEARCH: begin
        if (search_end) begin
          state_nxt = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if ((unit_done || unit_done_r) && (sp_end || !kind_data) && !(kind_phase && cpe_busy)) begin
          state_nxt = (kind == KIND_INT_B) ? ST_RELEASE_B : ST_DONE;
        end
      end
      ST_DONE: state_nxt = ST_IDLE;
      ST_HOLD_A: state_nxt = ST_IDLE;
      ST_INT_FAIL: state_nxt = ST_RELEASE_B;
      ST_RELEASE_B: state_nxt = a_held_r ? ST_RELEASE_A : ST_IDLE;
      ST_RELEASE_A: state_nxt = ST_IDLE;
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= ST_IDLE;
      unit_done_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (state_r == ST_LOAD) begin
        unit_done_r <= 1'b0;
      end else if (unit_done) begin
        unit_done_r <= 1'b1;
      end
    end
  end

  // Window A bookkeeping
  logic a_release_idle;

  assign a_release_idle = state_r == ST_IDLE && a_held_r && a_drop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      a_held_r <= 1'b0;
      a_drop_r <= 1'b0;
    end else begin
      if (state_r == ST_HOLD_A) begin
        a_held_r <= 1'b1;
        a_drop_r <= 1'b0;
      end else if (state_r == ST_RELEASE_A || a_release_idle) begin
        a_held_r <= 1'b0;
        a_drop_r <= 1'b0;
      end else if (i_clear && a_held_r) begin
        a_drop_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_HOLD_A) begin
      a_buf_r <= job_buf_r;
      a_bank_r <= job_tag_r.bank;
      a_map_bank_r <= job_tag_r.map_bank;
    end
  end

  // Output hold of a cold start without a batch-driven SCO word. Until the
  // fourth pull-in update of the SCO loop has taken effect the window drifts
  // across the four symbols of the time interpolation, which spoils every
  // estimate. No data symbol goes to pass 2 before the symbol that erd_trk
  // names with the release, and a held buffer is handed straight back. Its
  // pilots still reach the estimator and the loops. A context load takes the
  // hold that the restored channel had at its park and forgets the release,
  // which belongs to the scanned channel. erd_trk restarts the pull-in of a
  // restored word that is not batch-driven, so its own release ends the hold.
  logic data_hold_r;
  logic release_r;
  logic [SYM_IDX_W-1:0] release_index_r;
  logic [SYM_IDX_W-1:0] release_distance;
  logic symbol_held;
  logic data_skipped_r;
  logic held_release;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_ctx_load || (int_done && int_ok)) begin
      release_r <= 1'b0;
    end else if (i_release) begin
      release_r <= 1'b1;
      release_index_r <= i_release_index;
    end
  end

  // Registered off the pass-1 path. A release in the last clock before a
  // symbol's end holds that symbol too, which only delays the first output.
  logic released_r;

  assign release_distance = job_tag_r.index - release_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r <= 1'b0;
    end else begin
      released_r <= release_r && !release_distance[SYM_IDX_W-1] && !i_ctx_load && !(int_done && int_ok);
    end
  end

  assign symbol_held = data_hold_r && !released_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_hold_r <= 1'b0;
    end else if (i_ctx_load) begin
      data_hold_r <= i_ctx_data_held;
    end else if (int_done && int_ok) begin
      data_hold_r <= !i_sco_batch;
    end else if (state_r == ST_DONE && kind_data && data_hold_r && !symbol_held) begin
      data_hold_r <= 1'b0;
    end
  end

  // A release already taken counts for a park, because the word saved beside
  // it carries the releasing update. That word moves seven clocks after the
  // update starts, in the loop filter pipeline of erd_trk, so a release counts
  // only RELEASE_SETTLE clocks after it came. A park saved in between keeps the
  // channel held, which only delays its output after the restore.
  localparam int unsigned RELEASE_SETTLE = 8;

  logic [$clog2(RELEASE_SETTLE+1)-1:0] release_settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_settle_r <= '0;
    end else if (i_release) begin
      release_settle_r <= ($clog2(RELEASE_SETTLE+1))'(RELEASE_SETTLE);
    end else if (release_settle_r != '0) begin
      release_settle_r <= release_settle_r - 1'b1;
    end
  end

  assign o_data_held = data_hold_r && !(release_r && release_settle_r == '0);

  // The first symbol after a held one opens a new sequence
  assign held_release = state_r == ST_DONE && kind_data && symbol_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_skipped_r <= 1'b0;
    end else if (state_r == ST_DONE && kind_data) begin
      data_skipped_r <= symbol_held;
    end
  end

  // Buffer release and pass 1 hand-over
  always_comb begin
    o_fft_release = 1'b0;
    o_fft_release_buf = job_buf_r;
    case (state_r)
      ST_IDLE: begin
        o_fft_release = a_release_idle;
        o_fft_release_buf = a_buf_r;
      end
      ST_HOLD_A: begin
        o_fft_release = a_held_r;
        o_fft_release_buf = a_buf_r;
      end
      ST_DONE: o_fft_release = kind_phase || held_release;
      ST_RELEASE_B: o_fft_release = 1'b1;
      ST_RELEASE_A: begin
        o_fft_release = 1'b1;
        o_fft_release_buf = a_buf_r;
      end
      default: ;
    endcase
  end

  assign o_pass1_done = state_r == ST_DONE && kind_data && !symbol_held;
  assign o_pass1_buf  = job_buf_r;

  always_comb begin
    o_pass1_tag = job_tag_r;
    o_pass1_tag.gap = job_tag_r.gap || data_skipped_r;
  end

  // Bank holds of every tag kept here
  always_comb begin
    o_hold = '0;
    for (int e = 0; e < int'(PEND_DEPTH); e++) begin
      if (pend_valid_r[e]) begin
        o_hold.bank[pend_tag_r[e].bank] = 1'b1;
        o_hold.map_bank[pend_tag_r[e].map_bank] = 1'b1;
      end
    end
    if (state_r != ST_IDLE) begin
      o_hold.bank[job_tag_r.bank] = 1'b1;
      o_hold.map_bank[job_tag_r.map_bank] = 1'b1;
    end
    if (a_held_r) begin
      o_hold.bank[a_bank_r] = 1'b1;
      o_hold.map_bank[a_map_bank_r] = 1'b1;
    end
  end


`ifndef SYNTHESIS
  a_flush_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n && i_flush
  ) |-> !o_fft_release && !o_pass1_done && !o_sp_valid && !o_cpe_valid && !o_lock_valid &&
      !o_int_done && !o_phase_done)
  else $error("erd_plt: release or result in the clock after a flush");

  a_flush_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n && i_flush
  ) |-> state_r == ST_IDLE && pend_valid_r == '0 && !a_held_r && o_fft_rd_en == '0)
  else $error("erd_plt: job, pending result or read left over after a flush");

  a_cordic_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cordic_live_r[CORDIC_STAGES] |-> cordic_valid)
  else $error("erd_plt: CORDIC answer missing at the expected latency");

  a_pending_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_fft_done |-> !pend_valid_r[pend_wr_r])
  else $error("erd_plt: FFT result arrived with no pending slot free");

  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {cpe_done && kind_data, phase_unit_done, int_done}
  ))
  else $error("erd_plt: two units finished in one clock");

  a_cordic_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cpe_cordic_valid && int_cordic_valid))
  else $error("erd_plt: CORDIC requested by two units");

  // Restored hold: nothing to pass 2 before a release, then nothing ahead of
  // the released symbol
  logic restored_held_r;
  logic restored_release_r;
  logic [SYM_IDX_W-1:0] restored_index_r;
  logic [SYM_IDX_W-1:0] restored_distance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restored_held_r    <= 1'b0;
      restored_release_r <= 1'b0;
    end else if (i_ctx_load) begin
      restored_held_r    <= i_ctx_data_held;
      restored_release_r <= 1'b0;
    end else if (int_done && int_ok) begin
      restored_release_r <= 1'b0;
    end else if (i_release && restored_held_r) begin
      restored_held_r    <= 1'b0;
      restored_release_r <= 1'b1;
      restored_index_r   <= i_release_index;
    end else if (o_pass1_done) begin
      restored_release_r <= 1'b0;
    end
  end

  assign restored_distance = o_pass1_tag.index - restored_index_r;

  a_restored_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pass1_done |-> !restored_held_r)
  else $error("erd_plt: data symbol %0d to pass 2 before the release of a restored held channel",
              o_pass1_tag.index);

  a_restored_release_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pass1_done && restored_release_r |-> !restored_distance[SYM_IDX_W-1])
  else $error("erd_plt: restored channel released at symbol %0d, ahead of the release index %0d",
              o_pass1_tag.index, restored_index_r);

  a_pass1_after_sp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pass1_done |-> sp_end && !sp_have)
  else $error("erd_plt: pass 1 done before the last scattered pilot");
`endif

endmodule
