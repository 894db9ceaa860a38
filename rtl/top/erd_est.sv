module erd_est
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
    input  logic                                          i_track_en,
    input  logic                                          i_lock,
    input  logic                                          i_lock_miss,
    input  logic                                          i_ctx_load,
    input  logic signed [     PHASE_W-1:0]                i_ctx_freq,
    input  logic signed [     RATIO_W-1:0]                i_ctx_ratio,
    input  logic                                          i_ctx_gear,
    input  logic                                          i_ctx_sco_batch,
    input  logic                                          i_ctx_data_held,
    input  logic                                          i_sco_forget,
    // Carrier-map RAM
    output logic                                          o_map_rd_en,
    output logic                                          o_map_rd_bank,
    output logic        [      MAP_AW-1:0]                o_map_rd_addr,
    input  logic        [       BIN_W-1:0]                i_map_rd_data,
    // Interpolator coefficients, one clock after the address
    output logic        [             2:0]                o_coef_shift,
    output logic        [             1:0]                o_coef_set,
    output logic        [             1:0]                o_coef_phase,
    output logic        [             2:0]                o_coef_tap,
    input  logic signed [      COEF_W-1:0]                i_coef,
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
    // Channel estimate for the symbol that pass 2 is sending
    input  logic                                          i_est_start,
    input  sym_tag_t                                      i_est_tag,
    output logic                                          o_h_valid,
    input  logic                                          i_h_ready,
    output car_beat_t                                     o_h,
    // Acquisition results
    output logic                                          o_int_done,
    output logic                                          o_int_ok,
    output logic signed [   INT_OFS_W-1:0]                o_int_offset,
    output logic                                          o_phase_done,
    output logic        [             1:0]                o_phase,
    output logic                                          o_lock_valid,
    output logic        [            31:0]                o_lock_corr,
    output logic        [            31:0]                o_lock_energy,
    // Loop outputs
    output logic signed [     PHASE_W-1:0]                o_freq_trk,
    output logic signed [     RATIO_W-1:0]                o_ratio_adj,
    output logic                                          o_slip_req_valid,
    output logic signed [      SLIP_W-1:0]                o_slip_req_count,
    output logic                                          o_drift,
    output trk_status_t                                   o_trk_status,
    output logic                                          o_data_held,
    output hold_t                                         o_hold
);

  // Pass 1
  logic sp_valid;
  car_beat_t sp;
  sym_tag_t sp_tag;
  logic cpe_valid;
  logic signed [ANGLE_W-1:0] cpe;
  sym_tag_t cpe_tag;
  logic delay_valid;
  logic signed [DELAY_W-1:0] delay;
  sym_tag_t delay_tag;

  // Pair fits, and the SCO observation points seen by the unit testbench
  logic fit_valid;
  logic signed [ANGLE_W-1:0] fit_a;
  logic signed [31:0] fit_b;
  logic sco_valid;
  logic signed [RATIO_W-1:0] sco_est;
  logic release_valid;
  logic [SYM_IDX_W-1:0] release_index;
  logic seed_valid;
  logic signed [RATIO_W-1:0] seed;

  erd_plt #(
      .NMAX(NMAX)
  ) u_plt (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_bank           (i_bank),
      .i_clear          (i_clear),
      .i_loop_reset     (i_loop_reset),
      .i_ctx_load       (i_ctx_load),
      .i_ctx_data_held  (i_ctx_data_held),
      .i_release        (release_valid),
      .i_release_index  (release_index),
      .i_sco_batch      (o_trk_status.sco_batch),
      .o_map_rd_en      (o_map_rd_en),
      .o_map_rd_bank    (o_map_rd_bank),
      .o_map_rd_addr    (o_map_rd_addr),
      .i_map_rd_data    (i_map_rd_data),
      .i_fft_done       (i_fft_done),
      .i_fft_done_buf   (i_fft_done_buf),
      .i_fft_done_tag   (i_fft_done_tag),
      .o_fft_rd_en      (o_fft_rd_en),
      .o_fft_rd_buf     (o_fft_rd_buf),
      .o_fft_rd_bin     (o_fft_rd_bin),
      .i_fft_rd_valid   (i_fft_rd_valid),
      .i_fft_rd_data    (i_fft_rd_data),
      .o_fft_release    (o_fft_release),
      .o_fft_release_buf(o_fft_release_buf),
      .o_pass1_done     (o_pass1_done),
      .o_pass1_buf      (o_pass1_buf),
      .o_pass1_tag      (o_pass1_tag),
      .o_sp_valid       (sp_valid),
      .o_sp             (sp),
      .o_sp_tag         (sp_tag),
      .o_cpe_valid      (cpe_valid),
      .o_cpe            (cpe),
      .o_cpe_tag        (cpe_tag),
      .o_int_done       (o_int_done),
      .o_int_ok         (o_int_ok),
      .o_int_offset     (o_int_offset),
      .o_phase_done     (o_phase_done),
      .o_phase          (o_phase),
      .o_lock_valid     (o_lock_valid),
      .o_lock_corr      (o_lock_corr),
      .o_lock_energy    (o_lock_energy),
      .o_seed_valid     (seed_valid),
      .o_seed           (seed),
      .o_data_held      (o_data_held),
      .o_hold           (o_hold)
  );

  // Tracking loops
  erd_trk #(
      .NMAX(NMAX)
  ) u_trk (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bank          (i_bank),
      .i_clear         (i_clear),
      .i_loop_reset    (i_loop_reset),
      .i_track_en      (i_track_en),
      .i_lock          (i_lock),
      .i_lock_miss     (i_lock_miss),
      .i_ctx_load      (i_ctx_load),
      .i_ctx_freq      (i_ctx_freq),
      .i_ctx_ratio     (i_ctx_ratio),
      .i_ctx_gear      (i_ctx_gear),
      .i_ctx_sco_batch (i_ctx_sco_batch),
      .i_sco_forget    (i_sco_forget),
      .i_seed_valid    (seed_valid),
      .i_seed          (seed),
      .i_sp_valid      (sp_valid),
      .i_sp            (sp),
      .i_sp_tag        (sp_tag),
      .i_cpe_valid     (cpe_valid),
      .i_cpe           (cpe),
      .i_cpe_tag       (cpe_tag),
      .i_delay_valid   (delay_valid),
      .i_delay         (delay),
      .i_delay_tag     (delay_tag),
      .o_freq_trk      (o_freq_trk),
      .o_ratio_adj     (o_ratio_adj),
      .o_slip_req_valid(o_slip_req_valid),
      .o_slip_req_count(o_slip_req_count),
      .o_drift         (o_drift),
      .o_fit_valid     (fit_valid),
      .o_fit_a         (fit_a),
      .o_fit_b         (fit_b),
      .o_sco_valid     (sco_valid),
      .o_sco_est       (sco_est),
      .o_release       (release_valid),
      .o_release_index (release_index),
      .o_status        (o_trk_status)
  );

  logic unused_observation;
  assign unused_observation = ^{fit_valid, fit_a, fit_b, sco_valid, sco_est};

  // Channel estimation
  erd_che #(
      .NMAX(NMAX)
  ) u_che (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bank       (i_bank),
      .i_clear      (i_clear),
      .i_sp_valid   (sp_valid),
      .i_sp         (sp),
      .i_sp_tag     (sp_tag),
      .i_cpe_valid  (cpe_valid),
      .i_cpe        (cpe),
      .i_est_start  (i_est_start),
      .i_est_tag    (i_est_tag),
      .o_h_valid    (o_h_valid),
      .i_h_ready    (i_h_ready),
      .o_h          (o_h),
      .o_delay_valid(delay_valid),
      .o_delay      (delay),
      .o_delay_tag  (delay_tag),
      .o_coef_shift (o_coef_shift),
      .o_coef_set   (o_coef_set),
      .o_coef_phase (o_coef_phase),
      .o_coef_tap   (o_coef_tap),
      .i_coef       (i_coef)
  );

`ifndef SYNTHESIS
  a_cpe_after_pilots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpe_valid |-> !sp_valid)
  else $error("erd_est: CPE and a scattered pilot in one clock");

  // The release comes at the fourth pull-in update at the latest, before the
  // word can become batch-driven. A held slot with a batch-driven word would
  // restore into the steady gear, which never releases.
  a_held_in_pull_in :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_data_held |-> !o_trk_status.sco_batch)
  else $error("erd_est: output held by the SCO pull-in with a batch-driven word");
`endif

endmodule
