// Pass 1 over every finished FFT buffer. A data symbol is walked carrier by
// carrier in natural order with the reference PRBS alongside, and only its
// pilot bins are read: scattered pilots go to the channel estimator and
// continual pilots to the common-phase-error unit. Phase-test windows use the
// same walk to measure boosted-pilot energy, and an integer-search window
// runs a loop over the continual-pilot list that reads both buffers at once.
module erd_plt
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  cfg_bank_t   [             1:0]                i_bank,
    input  logic                                          i_clear,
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
    output hold_t                                         o_hold
);

  localparam int unsigned ACC_W = 44;
  localparam int unsigned MAG_W = ACC_W + 2;
  localparam int unsigned PHASE_ACC_W = 48;
  localparam int unsigned SLOT_W = 8;
  localparam int unsigned SLOTS = 1 << SLOT_W;
  localparam int unsigned LIST_W = 9;
  localparam int unsigned SP_W = 5;
  localparam int unsigned PEND_DEPTH = 2;
  localparam int unsigned CORDIC_STAGES = 16;
  localparam int unsigned SUBBANDS = 8;  // 8K, the most of any mode
  localparam int unsigned BAND_W = $clog2(SUBBANDS);
  localparam logic signed [INT_OFS_W-1:0] OFS_LAST = INT_OFS_W'(signed'(INT_RANGE));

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

  // What travels with a bin read
  typedef struct packed {
    logic               valid;
    logic               last_bin;
    logic               sp;
    logic               cp;
    logic               negate;
    logic [3:0]         hit;
    logic [BIN_W-1:0]   carrier;
    logic [SLOT_W-1:0]  slot;
    logic [ANGLE_W-1:0] theta;
    logic [BAND_W-1:0]  band;
    logic               first;
    logic               last;
  } meta_t;

  // Sub-bands per mode: 2, 4 and 8 keep about 22 continual pilots in each
  function automatic int unsigned mode_bands(mode_e mode);
    case (mode)
      MODE_2K: return 2;
      MODE_4K: return 4;
      default: return SUBBANDS;
    endcase
  endfunction

  // Sub-band b starts at carrier ceil(b K / SUB), so that k falls in
  // floor(k SUB / K) by comparison alone. Edges past the last sub-band of the
  // mode are all ones and never reached.
  typedef logic [SUBBANDS-1:1][BIN_W-1:0] band_edges_t;

  function automatic band_edges_t band_edges(mode_e mode);
    band_edges_t edges;
    int bands;
    bands = int'(mode_bands(mode));
    for (int b = 1; b < int'(SUBBANDS); b++) begin
      if (b < bands) begin
        edges[b] = BIN_W'((b * int'(carriers(mode)) + bands - 1) / bands);
      end else begin
        edges[b] = '1;
      end
    end
    return edges;
  endfunction

  localparam band_edges_t EDGES_2K = band_edges(MODE_2K);
  localparam band_edges_t EDGES_4K = band_edges(MODE_4K);
  localparam band_edges_t EDGES_8K = band_edges(MODE_8K);

  function automatic logic [BAND_W-1:0] band_of(logic [BIN_W-1:0] carrier, band_edges_t edges);
    logic [BAND_W-1:0] band;
    band = '0;
    for (int b = 1; b < int'(SUBBANDS); b++) begin
      band += BAND_W'(carrier >= edges[b]);
    end
    return band;
  endfunction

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
    if (!i_rst_n) begin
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

  // Job constants, taken in the load state from the bank of the tag
  logic [BIN_W-1:0] last_carrier_r;
  logic [BIN_W-1:0] mask_r;
  logic [MAP_AW-1:0] cp_base_r;
  logic [LIST_W-1:0] cp_count_r;
  logic [SP_W-1:0] spacing_r;
  logic [SP_W-1:0] target_r[4];
  logic [1:0] sp_phase_r;
  logic [PRBS_W-1:0] poly_r;
  logic [ANGLE_W-1:0] theta_step_r;
  band_edges_t edges_r;
  logic [BAND_W-1:0] band_last_r;

  logic [BIN_W-1:0] kc_load;
  logic [LIST_W-1:0] cp_count_load;
  logic [SP_W-1:0] target_load[4];
  logic [SP_W:0] target_sum[4];
  logic [3:0] angle_shift;
  logic signed [ANGLE_W-1:0] shift_ext;
  logic signed [ANGLE_W-1:0] theta_start;

  assign kc_load = BIN_W'(centre_carrier(job_tag_r.mode));

  always_comb begin
    case (job_tag_r.mode)
      MODE_2K: cp_count_load = LIST_W'(job_bank.cp_count_2k);
      MODE_4K: cp_count_load = LIST_W'(job_bank.cp_count_4k);
      default: cp_count_load = job_bank.cp_count_8k;
    endcase
  end

  // Pilot offsets SP_SHIFT * p modulo SP_SPACING, one subtraction each
  always_comb begin
    target_load[0] = '0;
    target_sum[0]  = '0;
    for (int p = 1; p < 4; p++) begin
      target_sum[p] = (SP_W + 1)'(target_load[p-1]) + (SP_W + 1)'(job_bank.sp_shift);
      if (target_sum[p] >= (SP_W + 1)'(job_bank.sp_spacing)) begin
        target_load[p] = SP_W'(target_sum[p] - (SP_W + 1)'(job_bank.sp_spacing));
      end else begin
        target_load[p] = SP_W'(target_sum[p]);
      end
    end
  end

  // Shift ramp 2 pi (k - kc) delta / N as a binary angle: delta << (5 - mode) per carrier
  assign angle_shift = 4'(ANGLE_W - log2_n(job_tag_r.mode));
  assign shift_ext   = ANGLE_W'(job_tag_r.shift);
  assign theta_start = ANGLE_W'(-($signed({1'b0, kc_load}) * shift_ext)) <<< angle_shift;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_LOAD) begin
      last_carrier_r <= BIN_W'(carriers(job_tag_r.mode) - 1);
      mask_r <= BIN_W'(fft_n(job_tag_r.mode) - 1) & BIN_W'(NMAX - 1);
      cp_base_r <= MAP_AW'(cp_base(job_tag_r.mode));
      cp_count_r <= cp_count_load;
      spacing_r <= job_bank.sp_spacing;
      target_r <= target_load;
      sp_phase_r <= job_tag_r.index[1:0];
      poly_r <= job_bank.prbs_poly;
      theta_step_r <= shift_ext <<< angle_shift;
      band_last_r <= BAND_W'(mode_bands(job_tag_r.mode) - 1);
      case (job_tag_r.mode)
        MODE_2K: edges_r <= EDGES_2K;
        MODE_4K: edges_r <= EDGES_4K;
        default: edges_r <= EDGES_8K;
      endcase
    end
  end

  // Continual-pilot list, read ahead of the walk
  logic pref_issue;
  logic pref_pop;
  logic pref_have;
  logic cp_pending;
  logic [MAP_AW-1:0] pref_addr;
  logic [BIN_W-1:0] pref_head;

  erd_plt_cplist #(
      .LIST_W(LIST_W)
  ) u_cplist (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (state_r == ST_LOAD),
      .i_base       (MAP_AW'(cp_base(job_tag_r.mode))),
      .i_count      (kind_data ? cp_count_load : '0),
      .i_run        (state_r == ST_WALK),
      .i_pop        (pref_pop),
      .o_map_rd_en  (pref_issue),
      .o_map_rd_addr(pref_addr),
      .i_map_rd_data(i_map_rd_data),
      .o_have       (pref_have),
      .o_pending    (cp_pending),
      .o_head       (pref_head)
  );

  // Carrier walk
  logic [BIN_W-1:0] carrier_r;
  logic [BIN_W-1:0] walk_bin_r;
  logic [SP_W-1:0] carrier_mod_r;
  logic [PRBS_W-1:0] prbs_r;
  logic [ANGLE_W-1:0] theta_r;
  logic [LIST_W-1:0] slot_r;
  logic walk_stall;
  logic walk_step;
  logic cp_hit;
  logic [3:0] hit;
  logic walk_sp;
  logic walk_cp;
  logic walk_read;

  assign walk_stall = cp_pending && !pref_have;
  assign walk_step = state_r == ST_WALK && !walk_stall;
  assign cp_hit = cp_pending && pref_have && pref_head == carrier_r;
  assign pref_pop = walk_step && cp_hit;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      hit[p] = carrier_mod_r == target_r[p];
    end
  end

  // Only the first SLOTS continual pilots fit the store and enter the CPE
  assign walk_sp   = kind_data && hit[sp_phase_r];
  assign walk_cp   = kind_data && cp_hit && slot_r < LIST_W'(SLOTS);
  assign walk_read = walk_step && (kind_phase ? hit != 4'd0 : (walk_sp || walk_cp));

  always_ff @(posedge i_clk) begin
    if (state_r == ST_LOAD) begin
      carrier_r <= '0;
      carrier_mod_r <= '0;
      walk_bin_r <= BIN_W'(-kc_load) & BIN_W'(fft_n(job_tag_r.mode) - 1) & BIN_W'(NMAX - 1);
      prbs_r <= job_bank.prbs_seed;
      theta_r <= theta_start;
      slot_r <= '0;
    end else if (walk_step) begin
      carrier_r <= carrier_r + 1'b1;
      carrier_mod_r <= (carrier_mod_r + 1'b1 == spacing_r) ? '0 : carrier_mod_r + 1'b1;
      walk_bin_r <= (walk_bin_r + 1'b1) & mask_r;
      prbs_r <= {^(prbs_r & poly_r), prbs_r[PRBS_W-1:1]};
      theta_r <= theta_r + theta_step_r;
      if (cp_hit) begin
        slot_r <= slot_r + 1'b1;
      end
    end
  end

  // Integer search: map address, then both bin reads a clock later
  logic [LIST_W-1:0] entry_r;
  logic signed [INT_OFS_W-1:0] cand_r;
  logic [BIN_W-1:0] cand_ofs_r;
  logic search_issue;
  logic search_end;
  logic entry_last;
  logic s1_valid_r;
  logic s1_first_r;
  logic s1_last_r;
  logic [BIN_W-1:0] s1_ofs_r;

  assign search_issue = state_r == ST_SEARCH;
  assign entry_last   = entry_r == cp_count_r - 1'b1;
  assign search_end   = search_issue && entry_last && cand_r == OFS_LAST;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_LOAD) begin
      entry_r <= '0;
      cand_r <= -OFS_LAST;
      cand_ofs_r <= BIN_W'(-signed'(INT_RANGE)) - kc_load;
    end else if (search_issue) begin
      if (entry_last) begin
        entry_r <= '0;
        cand_r <= cand_r + 1'b1;
        cand_ofs_r <= cand_ofs_r + 1'b1;
      end else begin
        entry_r <= entry_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= search_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (search_issue) begin
      s1_first_r <= entry_r == '0;
      s1_last_r  <= entry_last;
      s1_ofs_r   <= cand_ofs_r;
    end
  end

  // Map read port
  assign o_map_rd_en   = pref_issue || search_issue;
  assign o_map_rd_bank = job_tag_r.map_bank;
  assign o_map_rd_addr = search_issue ? cp_base_r + MAP_AW'(entry_r) : pref_addr;

  // Held window A of the integer search
  logic a_held_r;
  logic a_drop_r;
  logic [FFT_BUF_W-1:0] a_buf_r;
  logic a_bank_r;
  logic a_map_bank_r;

  // Bin reads
  logic [FFT_RD_PORTS-1:0] req_en_r;
  logic [BIN_W-1:0] req_bin_r;
  logic [FFT_BUF_W-1:0] req_buf_r;
  meta_t req_meta_r;
  meta_t req_meta_nxt;

  always_comb begin
    req_meta_nxt = '0;
    if (s1_valid_r) begin
      req_meta_nxt.valid = 1'b1;
      req_meta_nxt.first = s1_first_r;
      req_meta_nxt.last = s1_last_r;
      req_meta_nxt.band = band_of(i_map_rd_data, edges_r);
      req_meta_nxt.carrier = i_map_rd_data;
    end else begin
      req_meta_nxt.valid = walk_read;
      req_meta_nxt.last_bin = state_r == ST_WALK_END;
      req_meta_nxt.sp = walk_sp;
      req_meta_nxt.cp = walk_cp;
      req_meta_nxt.negate = prbs_r[0];
      req_meta_nxt.hit = hit;
      req_meta_nxt.carrier = carrier_r;
      req_meta_nxt.slot = SLOT_W'(slot_r);
      req_meta_nxt.theta = theta_r;
      req_meta_nxt.band = band_of(carrier_r, edges_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_en_r   <= '0;
      req_meta_r <= '0;
    end else begin
      req_en_r   <= {s1_valid_r, s1_valid_r || walk_read};
      req_meta_r <= req_meta_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      req_bin_r <= (i_map_rd_data + s1_ofs_r) & mask_r;
    end else if (walk_read) begin
      req_bin_r <= walk_bin_r;
    end
    req_buf_r <= job_buf_r;
  end

  assign o_fft_rd_en  = req_en_r;
  assign o_fft_rd_buf = {a_buf_r, req_buf_r};
  assign o_fft_rd_bin = {req_bin_r, req_bin_r};

  // Metadata waits out the FFT read latency
  meta_t meta_dly_r[FFT_RD_LAT];
  meta_t ret_meta;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < int'(FFT_RD_LAT); s++) begin
        meta_dly_r[s] <= '0;
      end
    end else begin
      meta_dly_r[0] <= req_meta_r;
      for (int s = 1; s < int'(FFT_RD_LAT); s++) begin
        meta_dly_r[s] <= meta_dly_r[s-1];
      end
    end
  end

  assign ret_meta = meta_dly_r[FFT_RD_LAT-1];

  // De-modulation by the reference sign
  function automatic mant_t negate_sat(mant_t value);
    if (value == {1'b1, {(MANT_W - 1) {1'b0}}}) begin
      return {1'b0, {(MANT_W - 1) {1'b1}}};
    end
    return -value;
  endfunction

  meta_t r1_meta_r;
  cplx_t r1_raw_r;
  cplx_t r1_pilot_r;
  cplx_t r1_other_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_meta_r <= '0;
    end else begin
      r1_meta_r <= ret_meta;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ret_meta.valid) begin
      r1_raw_r   <= i_fft_rd_data[0];
      r1_other_r <= i_fft_rd_data[1];
      if (ret_meta.negate) begin
        r1_pilot_r.re <= negate_sat(i_fft_rd_data[0].re);
        r1_pilot_r.im <= negate_sat(i_fft_rd_data[0].im);
      end else begin
        r1_pilot_r <= i_fft_rd_data[0];
      end
    end
  end

  // Scattered pilots: each is held until the next one shows whether it is last
  car_beat_t sp_hold_r;
  logic sp_have_r;
  logic sp_first_r;
  logic sp_end_r;
  logic r1_sp;
  logic r1_data_end;

  assign r1_sp = r1_meta_r.valid && r1_meta_r.sp;
  assign r1_data_end = r1_meta_r.last_bin && kind_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sp_have_r  <= 1'b0;
      sp_first_r <= 1'b0;
      sp_end_r   <= 1'b0;
      o_sp_valid <= 1'b0;
    end else if (state_r == ST_LOAD) begin
      sp_have_r  <= 1'b0;
      sp_first_r <= 1'b1;
      sp_end_r   <= 1'b0;
      o_sp_valid <= 1'b0;
    end else begin
      o_sp_valid <= sp_have_r && (r1_sp || r1_data_end);
      if (r1_sp) begin
        sp_have_r  <= 1'b1;
        sp_first_r <= 1'b0;
      end else if (r1_data_end) begin
        sp_have_r <= 1'b0;
      end
      if (r1_data_end) begin
        sp_end_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r1_sp) begin
      sp_hold_r.value <= r1_pilot_r;
      sp_hold_r.exponent <= job_tag_r.exponent;
      sp_hold_r.carrier <= r1_meta_r.carrier;
      sp_hold_r.first <= sp_first_r;
      sp_hold_r.last <= 1'b0;
    end
    if (r1_sp || r1_data_end) begin
      o_sp <= sp_hold_r;
      o_sp.last <= r1_data_end;
    end
  end

  assign o_sp_tag = job_tag_r;

  // Shared vectoring CORDIC
  logic cpe_cordic_valid;
  logic signed [ACC_W-1:0] cpe_cordic_re;
  logic signed [ACC_W-1:0] cpe_cordic_im;
  logic int_cordic_valid;
  logic signed [ACC_W-1:0] int_cordic_re;
  logic signed [ACC_W-1:0] int_cordic_im;
  logic cordic_valid;
  logic signed [ANGLE_W-1:0] cordic_angle;
  logic [MAG_W-1:0] cordic_mag;

  erd_cordic_vec #(
      .IN_W   (ACC_W),
      .ANGLE_W(ANGLE_W),
      .STAGES (CORDIC_STAGES)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cpe_cordic_valid || int_cordic_valid),
      .i_re   (int_cordic_valid ? int_cordic_re : cpe_cordic_re),
      .i_im   (int_cordic_valid ? int_cordic_im : cpe_cordic_im),
      .o_valid(cordic_valid),
      .o_angle(cordic_angle),
      .o_mag  (cordic_mag)
  );

  // Common phase error
  logic cpe_done;

  erd_plt_cpe #(
      .ACC_W   (ACC_W),
      .SLOT_W  (SLOT_W),
      .SUBBANDS(SUBBANDS)
  ) u_cpe (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_start       (state_r == ST_LOAD && kind_data),
      .i_tag         (job_tag_r),
      .i_valid       (r1_meta_r.valid && r1_meta_r.cp),
      .i_value       (r1_pilot_r),
      .i_slot        (r1_meta_r.slot),
      .i_theta       (r1_meta_r.theta),
      .i_band        (r1_meta_r.band),
      .i_band_last   (band_last_r),
      .i_end         (r1_data_end),
      .o_cordic_valid(cpe_cordic_valid),
      .o_cordic_re   (cpe_cordic_re),
      .o_cordic_im   (cpe_cordic_im),
      .i_cordic_valid(cordic_valid && kind_data),
      .i_cordic_angle(cordic_angle),
      .i_cordic_mag  (cordic_mag),
      .o_cpe_valid   (o_cpe_valid),
      .o_cpe         (o_cpe),
      .o_lock_valid  (o_lock_valid),
      .o_lock_corr   (o_lock_corr),
      .o_lock_energy (o_lock_energy),
      .o_done        (cpe_done)
  );

  assign o_cpe_tag = job_tag_r;

  // Integer search
  logic int_done;
  logic int_ok;
  logic signed [INT_OFS_W-1:0] int_offset;

  erd_plt_int #(
      .ACC_W     (ACC_W),
      .SUBBANDS  (SUBBANDS),
      .CORDIC_LAT(CORDIC_STAGES + 1)
  ) u_int (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (state_r == ST_LOAD && state_nxt == ST_SEARCH),
      .i_valid       (r1_meta_r.valid && kind == KIND_INT_B),
      .i_b           (r1_raw_r),
      .i_a           (r1_other_r),
      .i_first       (r1_meta_r.first),
      .i_last        (r1_meta_r.last),
      .i_band        (r1_meta_r.band),
      .o_cordic_valid(int_cordic_valid),
      .o_cordic_re   (int_cordic_re),
      .o_cordic_im   (int_cordic_im),
      .i_cordic_valid(cordic_valid && kind == KIND_INT_B),
      .i_cordic_mag  (cordic_mag),
      .o_done        (int_done),
      .o_ok          (int_ok),
      .o_offset      (int_offset)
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
      .i_clear     (i_clear),
      .i_start     (state_r == ST_LOAD && kind_phase),
      .i_second    (kind == KIND_PHASE_B),
      .i_exponent  (job_tag_r.exponent),
      .i_valid     (r1_meta_r.valid && kind_phase),
      .i_value     (r1_raw_r),
      .i_hit       (r1_meta_r.hit),
      .i_end       (r1_meta_r.last_bin && kind_phase),
      .o_done      (phase_unit_done),
      .o_phase_done(o_phase_done),
      .o_phase     (o_phase)
  );

  // Sequencer
  logic unit_done;
  logic unit_done_r;

  assign unit_done = cpe_done || phase_unit_done || int_done;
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
            if (a_held_r && !a_drop_r && cp_count_load != '0) begin
              state_nxt = ST_SEARCH;
            end else begin
              state_nxt = ST_INT_FAIL;
            end
          end
          default: state_nxt = ST_WALK;
        endcase
      end
      ST_WALK: begin
        if (walk_step && carrier_r == last_carrier_r) begin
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
        if ((unit_done || unit_done_r) && (sp_end_r || !kind_data)) begin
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
    if (!i_rst_n) begin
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
    if (!i_rst_n) begin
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
      ST_DONE: o_fft_release = kind_phase;
      ST_RELEASE_B: o_fft_release = 1'b1;
      ST_RELEASE_A: begin
        o_fft_release = 1'b1;
        o_fft_release_buf = a_buf_r;
      end
      default: ;
    endcase
  end

  assign o_pass1_done = state_r == ST_DONE && kind_data;
  assign o_pass1_buf  = job_buf_r;
  assign o_pass1_tag  = job_tag_r;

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

  // Pass 1 reads only the pilot fields of the bank, and the sign is spent before r1
  logic unused_bits;
  assign unused_bits = ^{job_bank, r1_meta_r.negate};

`ifndef SYNTHESIS
  a_pending_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fft_done |-> !pend_valid_r[pend_wr_r])
  else $error("erd_plt: FFT result arrived with no pending slot free");

  a_mode_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_LOAD |-> fft_n(
      job_tag_r.mode
  ) <= NMAX)
  else $error("erd_plt: symbol mode larger than this build");

  a_pilot_pattern :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_LOAD && (kind_data || kind_phase) |-> job_bank.sp_shift < job_bank.sp_spacing)
  else $error("erd_plt: scattered-pilot shift not below the spacing");

  a_map_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_WALK && cp_pending && pref_have |-> pref_head >= carrier_r)
  else $error("erd_plt: continual-pilot list not ascending or out of range");

  function automatic logic band_fits(logic [BAND_W-1:0] band, logic [BIN_W-1:0] carrier,
                                     mode_e mode);
    int unsigned scaled;
    scaled = int'(carrier) * mode_bands(mode);
    return int'(band) * carriers(mode) <= scaled && scaled < (int'(band) + 1) * carriers(mode);
  endfunction

  a_band_of_carrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_meta_r.valid && (kind_data || kind == KIND_INT_B) |-> band_fits(
      req_meta_r.band, req_meta_r.carrier, job_tag_r.mode
  ))
  else $error("erd_plt: carrier %0d put in sub-band %0d", req_meta_r.carrier, req_meta_r.band);

  a_port0_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_meta.valid == i_fft_rd_valid[0])
  else $error("erd_plt: FFT port 0 answer out of step with its request");

  a_port1_search_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fft_rd_en[1] |-> kind == KIND_INT_B)
  else $error("erd_plt: FFT port 1 used outside the integer search");

  a_port1_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_meta.valid && kind == KIND_INT_B |-> i_fft_rd_valid[1])
  else $error("erd_plt: FFT port 1 answer missing");

  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {cpe_done, phase_unit_done, int_done}
  ))
  else $error("erd_plt: two units finished in one clock");

  a_cordic_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cpe_cordic_valid && int_cordic_valid))
  else $error("erd_plt: CORDIC requested by two units");

  logic [BIN_W-1:0] sp_last_carrier_r;

  always_ff @(posedge i_clk) begin
    if (o_sp_valid) begin
      sp_last_carrier_r <= o_sp.carrier;
    end
  end

  a_sp_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sp_valid && !o_sp.first |-> o_sp.carrier > sp_last_carrier_r)
  else $error("erd_plt: scattered pilots out of order");

  a_pass1_after_sp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pass1_done |-> sp_end_r && !sp_have_r)
  else $error("erd_plt: pass 1 done before the last scattered pilot");
`endif

endmodule
