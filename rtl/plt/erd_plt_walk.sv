// Carrier walk and bin reads of pass 1. In a data or phase-test window the
// walk steps through the carriers with the reference PRBS, the pilot pattern
// and the shift ramp, and reads only pilot bins. In the integer search it
// reads both windows at every candidate offset of each continual pilot. The
// answers come back with their metadata, de-modulated, and scattered pilots
// leave here in carrier order.
module erd_plt_walk
  import erd_pkg::*;
#(
    parameter  int unsigned NMAX     = 8192,
    parameter  int unsigned LIST_W   = 9,
    parameter  int unsigned SLOT_W   = 8,
    parameter  int unsigned SUBBANDS = 8,
    localparam int unsigned BAND_W   = $clog2(SUBBANDS)
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_flush,
    // Sequencer state and job
    input  logic                                        i_load,
    input  logic                                        i_walk,
    input  logic                                        i_walk_end,
    input  logic                                        i_search,
    // Only the mode, kind, map bank, pilot phase, shift and exponent are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  sym_tag_t                                    i_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cfg_bank_t                                   i_bank,
    input  logic      [   FFT_BUF_W-1:0]                i_buf,
    input  logic      [   FFT_BUF_W-1:0]                i_other_buf,
    output logic                                        o_walk_last,
    output logic                                        o_search_end,
    output logic                                        o_cp_present,
    output logic      [      BAND_W-1:0]                o_band_last,
    // Carrier-map RAM
    output logic                                        o_map_rd_en,
    output logic                                        o_map_rd_bank,
    output logic      [      MAP_AW-1:0]                o_map_rd_addr,
    input  logic      [       BIN_W-1:0]                i_map_rd_data,
    // FFT reads
    output logic      [FFT_RD_PORTS-1:0]                o_fft_rd_en,
    output logic      [FFT_RD_PORTS-1:0][FFT_BUF_W-1:0] o_fft_rd_buf,
    output logic      [FFT_RD_PORTS-1:0][    BIN_W-1:0] o_fft_rd_bin,
    input  logic      [FFT_RD_PORTS-1:0]                i_fft_rd_valid,
    input  cplx_t     [FFT_RD_PORTS-1:0]                i_fft_rd_data,
    // Answers, one clock after the FFT data
    output logic                                        o_ret_valid,
    output logic                                        o_ret_cp,
    output logic      [             3:0]                o_ret_hit,
    output logic      [      SLOT_W-1:0]                o_ret_slot,
    output logic      [     ANGLE_W-1:0]                o_ret_theta,
    output logic      [      BAND_W-1:0]                o_ret_band,
    output logic      [       BIN_W-1:0]                o_ret_carrier,
    output logic                                        o_ret_first,
    output logic                                        o_ret_last,
    output logic                                        o_ret_last_bin,
    output cplx_t                                       o_ret_raw,
    output cplx_t                                       o_ret_pilot,
    output cplx_t                                       o_ret_other,
    output logic                                        o_data_end,
    // Scattered pilots
    output logic                                        o_sp_valid,
    output car_beat_t                                   o_sp,
    output logic                                        o_sp_end,
    output logic                                        o_sp_have
);

  localparam int unsigned SLOTS = 1 << SLOT_W;
  localparam int unsigned SP_W = 5;
  localparam logic signed [INT_OFS_W-1:0] OFS_LAST = INT_OFS_W'(signed'(INT_RANGE));

  // What travels with a bin read
  typedef struct packed {
    logic               valid;
    logic               flushed;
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


  sym_kind_e kind;
  logic kind_data;
  logic kind_phase;

  assign kind = i_tag.kind;
  assign kind_data = kind == KIND_DATA;
  assign kind_phase = kind == KIND_PHASE_A || kind == KIND_PHASE_B;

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

  assign kc_load = BIN_W'(centre_carrier(i_tag.mode));

  always_comb begin
    case (i_tag.mode)
      MODE_2K: cp_count_load = LIST_W'(i_bank.cp_count_2k);
      MODE_4K: cp_count_load = LIST_W'(i_bank.cp_count_4k);
      default: cp_count_load = i_bank.cp_count_8k;
    endcase
  end

  // Pilot offsets SP_SHIFT * p modulo SP_SPACING, one subtraction each
  always_comb begin
    target_load[0] = '0;
    target_sum[0]  = '0;
    for (int p = 1; p < 4; p++) begin
      target_sum[p] = (SP_W + 1)'(target_load[p-1]) + (SP_W + 1)'(i_bank.sp_shift);
      if (target_sum[p] >= (SP_W + 1)'(i_bank.sp_spacing)) begin
        target_load[p] = SP_W'(target_sum[p] - (SP_W + 1)'(i_bank.sp_spacing));
      end else begin
        target_load[p] = SP_W'(target_sum[p]);
      end
    end
  end

  // Shift ramp 2 pi (k - kc) delta / N as a binary angle: delta << (5 - mode) per carrier
  assign angle_shift = 4'(ANGLE_W - log2_n(i_tag.mode));
  assign shift_ext   = ANGLE_W'(i_tag.shift);
  assign theta_start = ANGLE_W'(-($signed({1'b0, kc_load}) * shift_ext)) <<< angle_shift;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      last_carrier_r <= BIN_W'(carriers(i_tag.mode) - 1);
      mask_r <= BIN_W'(fft_n(i_tag.mode) - 1) & BIN_W'(NMAX - 1);
      cp_base_r <= MAP_AW'(cp_base(i_tag.mode));
      cp_count_r <= cp_count_load;
      spacing_r <= i_bank.sp_spacing;
      target_r <= target_load;
      sp_phase_r <= i_tag.index[1:0];
      poly_r <= i_bank.prbs_poly;
      theta_step_r <= shift_ext <<< angle_shift;
      band_last_r <= BAND_W'(mode_bands(i_tag.mode) - 1);
      case (i_tag.mode)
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
      .i_load       (i_load),
      .i_base       (MAP_AW'(cp_base(i_tag.mode))),
      .i_count      ((kind_data || kind_phase) ? cp_count_load : '0),
      .i_run        (i_walk),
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
  assign walk_step = i_walk && !walk_stall;
  assign cp_hit = cp_pending && pref_have && pref_head == carrier_r;
  assign pref_pop = walk_step && cp_hit;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      hit[p] = carrier_mod_r == target_r[p];
    end
  end

  // Only the first SLOTS continual pilots fit the store and enter the CPE.
  // Phase-test windows read them too, for the SCO refinement.
  assign walk_sp   = kind_data && hit[sp_phase_r];
  assign walk_cp   = (kind_data || kind_phase) && cp_hit && slot_r < LIST_W'(SLOTS);
  assign walk_read = walk_step && (kind_phase ? hit != 4'd0 || walk_cp : (walk_sp || walk_cp));

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      carrier_r <= '0;
      carrier_mod_r <= '0;
      walk_bin_r <= BIN_W'(-kc_load) & BIN_W'(fft_n(i_tag.mode) - 1) & BIN_W'(NMAX - 1);
      prbs_r <= i_bank.prbs_seed;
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

  assign search_issue = i_search;
  assign entry_last   = entry_r == cp_count_r - 1'b1;
  assign search_end   = search_issue && entry_last && cand_r == OFS_LAST;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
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
    if (!i_rst_n || i_flush) begin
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
  assign o_map_rd_bank = i_tag.map_bank;
  assign o_map_rd_addr = search_issue ? cp_base_r + MAP_AW'(entry_r) : pref_addr;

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
      req_meta_nxt.last_bin = i_walk_end;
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
    if (!i_rst_n || i_flush) begin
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
    req_buf_r <= i_buf;
  end

  assign o_fft_rd_en  = req_en_r;
  assign o_fft_rd_buf = {i_other_buf, req_buf_r};
  assign o_fft_rd_bin = {req_bin_r, req_bin_r};

  // Metadata waits out the FFT read latency. Reads already issued at a flush
  // still return, so their metadata stays in step and is only marked flushed.
  meta_t meta_dly_r[FFT_RD_LAT];
  meta_t ret_meta;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < int'(FFT_RD_LAT); s++) begin
        meta_dly_r[s] <= '0;
      end
    end else begin
      meta_dly_r[0] <= req_meta_r;
      meta_dly_r[0].flushed <= req_meta_r.flushed || i_flush;
      for (int s = 1; s < int'(FFT_RD_LAT); s++) begin
        meta_dly_r[s] <= meta_dly_r[s-1];
        meta_dly_r[s].flushed <= meta_dly_r[s-1].flushed || i_flush;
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
    if (!i_rst_n || i_flush || ret_meta.flushed) begin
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
    if (!i_rst_n || i_flush) begin
      sp_have_r  <= 1'b0;
      sp_first_r <= 1'b0;
      sp_end_r   <= 1'b0;
      o_sp_valid <= 1'b0;
    end else if (i_load) begin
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
      sp_hold_r.exponent <= i_tag.exponent;
      sp_hold_r.carrier <= r1_meta_r.carrier;
      sp_hold_r.first <= sp_first_r;
      sp_hold_r.last <= 1'b0;
    end
    if (r1_sp || r1_data_end) begin
      o_sp <= sp_hold_r;
      o_sp.last <= r1_data_end;
    end
  end


  // Hand-over to the sequencer and the units
  assign o_walk_last    = walk_step && carrier_r == last_carrier_r;
  assign o_search_end   = search_end;
  assign o_cp_present   = cp_count_load != '0;
  assign o_band_last    = band_last_r;
  assign o_ret_valid    = r1_meta_r.valid;
  assign o_ret_cp       = r1_meta_r.cp;
  assign o_ret_hit      = r1_meta_r.hit;
  assign o_ret_slot     = r1_meta_r.slot;
  assign o_ret_theta    = r1_meta_r.theta;
  assign o_ret_band     = r1_meta_r.band;
  assign o_ret_carrier  = r1_meta_r.carrier;
  assign o_ret_first    = r1_meta_r.first;
  assign o_ret_last     = r1_meta_r.last;
  assign o_ret_last_bin = r1_meta_r.last_bin;
  assign o_ret_raw      = r1_raw_r;
  assign o_ret_pilot    = r1_pilot_r;
  assign o_ret_other    = r1_other_r;
  assign o_data_end     = r1_data_end;
  assign o_sp_end       = sp_end_r;
  assign o_sp_have      = sp_have_r;

  // Pass 1 reads only the pilot fields of the bank, and the sign is spent before r1
  logic unused_bits;
  assign unused_bits = ^{i_bank, r1_meta_r.negate, r1_meta_r.flushed};

`ifndef SYNTHESIS
  a_mode_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> fft_n(i_tag.mode) <= NMAX)
  else $error("erd_plt: symbol mode larger than this build");

  a_pilot_pattern :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load && (kind_data || kind_phase) |-> i_bank.sp_shift < i_bank.sp_spacing)
  else $error("erd_plt: scattered-pilot shift not below the spacing");

  a_map_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk && cp_pending && pref_have |-> pref_head >= carrier_r)
  else $error("erd_plt: continual-pilot list not ascending or out of range");

  function automatic logic band_fits(logic [BAND_W-1:0] band, logic [BIN_W-1:0] carrier,
                                     mode_e mode);
    int unsigned scaled;
    scaled = int'(carrier) * mode_bands(mode);
    return int'(band) * carriers(mode) <= scaled && scaled < (int'(band) + 1) * carriers(mode);
  endfunction

  a_band_of_carrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_meta_r.valid && (kind_data || kind_phase || kind == KIND_INT_B) |-> band_fits(
      req_meta_r.band, req_meta_r.carrier, i_tag.mode
  ))
  else $error("erd_plt: carrier %0d put in sub-band %0d", req_meta_r.carrier, req_meta_r.band);

  a_port0_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ret_meta.valid == i_fft_rd_valid[0])
  else $error("erd_plt: FFT port 0 answer out of step with its request");

  a_port1_search_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fft_rd_en[1] |-> kind == KIND_INT_B)
  else $error("erd_plt: FFT port 1 used outside the integer search");

  a_port1_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ret_meta.valid && !ret_meta.flushed && kind == KIND_INT_B |-> i_fft_rd_valid[1])
  else $error("erd_plt: FFT port 1 answer missing");

  logic [BIN_W-1:0] sp_last_carrier_r;

  always_ff @(posedge i_clk) begin
    if (o_sp_valid) begin
      sp_last_carrier_r <= o_sp.carrier;
    end
  end

  a_sp_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sp_valid && !o_sp.first |-> o_sp.carrier > sp_last_carrier_r)
  else $error("erd_plt: scattered pilots out of order");

`endif

endmodule
