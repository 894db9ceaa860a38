// One antenna branch of the OFDM inner receiver. Front-end samples are
// resampled and derotated, the synchronizer places an FFT window on every
// symbol, and two passes over each FFT result feed the pilot units and the
// three-symbol delay ahead of the equalizer and the output framer.
module erd_top
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Front-end samples
    input  logic                       i_s_axis_tvalid,
    input  logic [    2*IN_W-1:0]      i_s_axis_tdata,
    // APB4
    input  logic                       i_psel,
    input  logic                       i_penable,
    input  logic                       i_pwrite,
    input  logic [    APB_AW-1:0]      i_paddr,
    input  logic [    APB_DW-1:0]      i_pwdata,
    input  logic [           3:0]      i_pstrb,
    input  logic [           2:0]      i_pprot,
    output logic [    APB_DW-1:0]      o_prdata,
    output logic                       o_pready,
    output logic                       o_pslverr,
    output logic                       o_irq,
    // Equalized carriers
    output logic                       o_m_axis_tvalid,
    input  logic                       i_m_axis_tready,
    output logic [AXIS_OUT_W-1:0]      o_m_axis_tdata,
    output logic                       o_m_axis_tuser,
    output logic                       o_m_axis_tlast,
    // SRAM power and tuner handshakes
    output logic [PWR_GROUPS-1:0][1:0] o_pwr_req,
    input  logic [PWR_GROUPS-1:0][1:0] i_pwr_ack,
    output logic                       o_retune_req,
    input  logic                       i_retune_ack
);

  // Configuration
  cfg_bank_t [1:0] bank;
  cfg_sel_t sel;
  logic [3:0] dc_shift;
  bw_e bandwidth;
  logic [RATIO_W-1:0] recip;
  logic enable;
  logic restart;
  logic sleep;
  logic pwr_off;
  logic scan_park;
  logic scan_restore;
  logic scan_slot;
  logic scan_ready;
  logic scan_busy;
  logic [1:0] scan_valid;
  logic scan_last_slot;
  trk_status_t trk_status;
  hold_t hold;
  event_t events;
  acq_status_t acq_status;
  acq_status_t status_r;

  // Sample path
  logic run;
  logic pwr_ready;
  logic pwr_sleep;
  logic pwr_down;
  logic out_purge;
  logic out_held;
  logic in_valid;
  logic sample_valid;
  cplx_t sample;
  logic slip_valid;
  logic signed [3:0] slip_count;
  logic slip_busy;
  logic signed [PHASE_W-1:0] freq_acq;
  logic signed [PHASE_W-1:0] freq_trk;
  logic signed [RATIO_W-1:0] ratio_adj;
  logic [RATIO_W-1:0] ratio;

  // Synchronizer
  logic boundary;
  logic timing_valid;
  logic flush;
  logic capture_abort;
  logic win_valid;
  logic win_first;
  cplx_t win_data;
  sym_tag_t win_tag;
  logic track_en;
  logic est_clear;
  logic loop_reset;
  logic slip_req_valid;
  logic signed [SLIP_W-1:0] slip_req_count;
  logic drift;
  logic drain;
  logic drain_done;
  event_t acq_events;
  logic ctx_load;
  logic signed [PHASE_W-1:0] ctx_freq;
  logic signed [RATIO_W-1:0] ctx_ratio;
  logic ctx_gear;
  logic ctx_sco_batch;
  logic ctx_data_held;
  logic data_held;
  logic sco_forget;

  // FFT
  logic fft_overrun;
  logic fft_idle;
  logic fft_done;
  logic [FFT_BUF_W-1:0] fft_done_buf;
  sym_tag_t fft_done_tag;
  logic [FFT_RD_PORTS-1:0] fft_rd_en;
  logic [FFT_RD_PORTS-1:0][FFT_BUF_W-1:0] fft_rd_buf;
  logic [FFT_RD_PORTS-1:0][BIN_W-1:0] fft_rd_bin;
  logic [FFT_RD_PORTS-1:0] fft_rd_valid;
  cplx_t [FFT_RD_PORTS-1:0] fft_rd_data;
  logic [FFT_RD_PORTS-1:0] fft_release;
  logic [FFT_RD_PORTS-1:0][FFT_BUF_W-1:0] fft_release_buf;
  hold_t fft_hold;

  // Estimation
  logic map_rd_en;
  logic map_rd_bank;
  logic [MAP_AW-1:0] map_rd_addr;
  logic [BIN_W-1:0] map_rd_data;
  logic [2:0] coef_shift;
  logic [1:0] coef_set;
  logic [1:0] coef_phase;
  logic [2:0] coef_tap;
  logic signed [COEF_W-1:0] coef;
  logic [FFT_RD_PORTS-1:0] est_rd_en;
  logic [FFT_RD_PORTS-1:0][FFT_BUF_W-1:0] est_rd_buf;
  logic [FFT_RD_PORTS-1:0][BIN_W-1:0] est_rd_bin;
  logic pass1_done;
  logic [FFT_BUF_W-1:0] pass1_buf;
  sym_tag_t pass1_tag;
  logic h_valid;
  logic h_ready;
  car_beat_t h_beat;
  logic int_done;
  logic int_ok;
  logic signed [INT_OFS_W-1:0] int_offset;
  logic phase_done;
  logic [1:0] phase;
  logic lock_valid;
  logic [31:0] lock_corr;
  logic [31:0] lock_energy;
  logic lock_miss;
  hold_t est_hold;

  // Pass 2 and output
  logic sbm_rd_en;
  logic [FFT_BUF_W-1:0] sbm_rd_buf;
  logic [BIN_W-1:0] sbm_rd_bin;
  logic est_start;
  sym_tag_t est_tag;
  logic y_valid;
  logic y_ready;
  car_beat_t y_beat;
  sym_tag_t y_tag;
  logic ev_pwr_timeout;
  hold_t sbm_hold;
  logic eq_valid;
  eq_beat_t eq_beat;
  sym_tag_t eq_tag;
  hold_t eqz_hold;
  logic ev_out_drop;
  logic [$clog2(NMAX + 2):0] out_free;
  hold_t out_hold;

  // Resampler settings follow the newest committed bank
  assign dc_shift = bank[sel.bank].dc_shift;
  assign bandwidth = bank[sel.bank].bw;
  assign recip = bank[sel.bank].recip[bandwidth];
  assign ratio = bank[sel.bank].ratio[bandwidth] + ratio_adj;
  assign run = enable && pwr_ready;
  assign in_valid = i_s_axis_tvalid && run;

  // Every cold launch clears the resampler for one clock, as power-up does,
  // so the 1x count behind TIMING_EST starts from a known input phase
  logic rsmp_enable;
  assign rsmp_enable = run && !loop_reset;

  erd_cfg u_cfg (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .o_prdata        (o_prdata),
      .o_pready        (o_pready),
      .o_pslverr       (o_pslverr),
      .o_irq           (o_irq),
      .o_bank          (bank),
      .o_sel           (sel),
      .o_enable        (enable),
      .o_restart       (restart),
      .o_sleep         (sleep),
      .o_pwr_off       (pwr_off),
      .o_scan_park     (scan_park),
      .o_scan_restore  (scan_restore),
      .o_scan_slot     (scan_slot),
      .i_scan_ready    (scan_ready),
      .i_scan_busy     (scan_busy),
      .i_scan_valid    (scan_valid),
      .i_scan_last_slot(scan_last_slot),
      .i_boundary      (boundary),
      .i_timing_valid  (timing_valid),
      .i_hold          (hold),
      .i_map_rd_en     (map_rd_en),
      .i_map_rd_bank   (map_rd_bank),
      .i_map_rd_addr   (map_rd_addr),
      .o_map_rd_data   (map_rd_data),
      .i_coef_shift    (coef_shift),
      .i_coef_set      (coef_set),
      .i_coef_phase    (coef_phase),
      .i_coef_tap      (coef_tap),
      .o_coef          (coef),
      .i_acq_status    (status_r),
      .i_trk_status    (trk_status),
      .i_pwr_ready     (pwr_ready),
      .i_out_held      (out_held),
      .i_event         (events)
  );

  erd_rsmp u_rsmp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (rsmp_enable),
      .i_in_valid  (in_valid),
      .i_in_data   (i_s_axis_tdata),
      .i_dc_shift  (dc_shift),
      .i_ratio     (ratio),
      .i_recip     (recip),
      .i_freq_acq  (freq_acq),
      .i_freq_trk  (freq_trk),
      .i_slip_valid(slip_valid),
      .i_slip_count(slip_count),
      .o_slip_busy (slip_busy),
      .o_valid     (sample_valid),
      .o_data      (sample)
  );

  erd_acq #(
      .NMAX(NMAX)
  ) u_acq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (enable),
      .i_pwr_ready     (pwr_ready),
      .i_in_valid      (in_valid),
      .i_valid         (sample_valid),
      .i_data          (sample),
      .i_bank          (bank),
      .i_sel           (sel),
      .i_restart       (restart),
      .o_boundary      (boundary),
      .o_timing_valid  (timing_valid),
      .o_win_valid     (win_valid),
      .o_win_first     (win_first),
      .o_win_data      (win_data),
      .o_win_tag       (win_tag),
      .i_fft_overrun   (fft_overrun),
      .i_fft_idle      (fft_idle),
      .o_flush         (flush),
      .o_capture_abort (capture_abort),
      .o_freq_acq      (freq_acq),
      .o_slip_valid    (slip_valid),
      .o_slip_count    (slip_count),
      .i_slip_busy     (slip_busy),
      .i_slip_req_valid(slip_req_valid),
      .i_slip_req_count(slip_req_count),
      .i_drift         (drift),
      .i_sleep         (sleep),
      .o_drain         (drain),
      .i_drain_done    (drain_done),
      .i_out_empty     (out_free == $bits(out_free)'(NMAX)),
      .o_pwr_sleep     (pwr_sleep),
      .i_pwr_down      (pwr_down),
      .i_pwr_off       (pwr_off),
      .i_scan_park     (scan_park),
      .i_scan_restore  (scan_restore),
      .i_scan_slot     (scan_slot),
      .o_scan_ready    (scan_ready),
      .o_scan_busy     (scan_busy),
      .o_scan_valid    (scan_valid),
      .o_scan_last_slot(scan_last_slot),
      .o_retune_req    (o_retune_req),
      .i_retune_ack    (i_retune_ack),
      .i_freq_trk      (freq_trk),
      .i_trk_status    (trk_status),
      .o_ctx_load      (ctx_load),
      .o_ctx_freq      (ctx_freq),
      .o_ctx_ratio     (ctx_ratio),
      .o_ctx_gear      (ctx_gear),
      .o_ctx_sco_batch (ctx_sco_batch),
      .i_data_held     (data_held),
      .o_ctx_data_held (ctx_data_held),
      .o_sco_forget    (sco_forget),
      .i_int_done      (int_done),
      .i_int_ok        (int_ok),
      .i_int_offset    (int_offset),
      .i_phase_done    (phase_done),
      .i_phase         (phase),
      .i_lock_valid    (lock_valid),
      .i_lock_corr     (lock_corr),
      .i_lock_energy   (lock_energy),
      .o_lock_miss     (lock_miss),
      .o_track_en      (track_en),
      .o_est_clear     (est_clear),
      .o_loop_reset    (loop_reset),
      .o_status        (acq_status),
      .o_events        (acq_events)
  );

  erd_fft #(
      .NMAX(NMAX)
  ) u_fft (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (flush),
      .i_abort      (capture_abort),
      .i_in_valid   (win_valid),
      .i_in_first   (win_first),
      .i_in_data    (win_data),
      .i_in_tag     (win_tag),
      .o_overrun    (fft_overrun),
      .o_done       (fft_done),
      .o_done_buf   (fft_done_buf),
      .o_done_tag   (fft_done_tag),
      .i_rd_en      (fft_rd_en),
      .i_rd_buf     (fft_rd_buf),
      .i_rd_bin     (fft_rd_bin),
      .o_rd_valid   (fft_rd_valid),
      .o_rd_data    (fft_rd_data),
      .i_release    (fft_release),
      .i_release_buf(fft_release_buf),
      .o_hold       (fft_hold),
      .o_idle       (fft_idle)
  );

  // Read port 1 serves the integer search and pass 2, which never overlap
  always_comb begin
    fft_rd_en  = est_rd_en;
    fft_rd_buf = est_rd_buf;
    fft_rd_bin = est_rd_bin;
    if (sbm_rd_en) begin
      fft_rd_en[1]  = 1'b1;
      fft_rd_buf[1] = sbm_rd_buf;
      fft_rd_bin[1] = sbm_rd_bin;
    end
  end

  erd_est #(
      .NMAX(NMAX)
  ) u_est (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (flush),
      .i_bank           (bank),
      .i_clear          (est_clear),
      .i_loop_reset     (loop_reset),
      .i_track_en       (track_en),
      .i_lock           (acq_status.lock),
      .i_lock_miss      (lock_miss),
      .i_ctx_load       (ctx_load),
      .i_ctx_freq       (ctx_freq),
      .i_ctx_ratio      (ctx_ratio),
      .i_ctx_gear       (ctx_gear),
      .i_ctx_sco_batch  (ctx_sco_batch),
      .i_ctx_data_held  (ctx_data_held),
      .i_sco_forget     (sco_forget),
      .o_map_rd_en      (map_rd_en),
      .o_map_rd_bank    (map_rd_bank),
      .o_map_rd_addr    (map_rd_addr),
      .i_map_rd_data    (map_rd_data),
      .o_coef_shift     (coef_shift),
      .o_coef_set       (coef_set),
      .o_coef_phase     (coef_phase),
      .o_coef_tap       (coef_tap),
      .i_coef           (coef),
      .i_fft_done       (fft_done),
      .i_fft_done_buf   (fft_done_buf),
      .i_fft_done_tag   (fft_done_tag),
      .o_fft_rd_en      (est_rd_en),
      .o_fft_rd_buf     (est_rd_buf),
      .o_fft_rd_bin     (est_rd_bin),
      .i_fft_rd_valid   (fft_rd_valid),
      .i_fft_rd_data    (fft_rd_data),
      .o_fft_release    (fft_release[0]),
      .o_fft_release_buf(fft_release_buf[0]),
      .o_pass1_done     (pass1_done),
      .o_pass1_buf      (pass1_buf),
      .o_pass1_tag      (pass1_tag),
      .i_est_start      (est_start),
      .i_est_tag        (est_tag),
      .o_h_valid        (h_valid),
      .i_h_ready        (h_ready),
      .o_h              (h_beat),
      .o_int_done       (int_done),
      .o_int_ok         (int_ok),
      .o_int_offset     (int_offset),
      .o_phase_done     (phase_done),
      .o_phase          (phase),
      .o_lock_valid     (lock_valid),
      .o_lock_corr      (lock_corr),
      .o_lock_energy    (lock_energy),
      .o_freq_trk       (freq_trk),
      .o_ratio_adj      (ratio_adj),
      .o_slip_req_valid (slip_req_valid),
      .o_slip_req_count (slip_req_count),
      .o_drift          (drift),
      .o_trk_status     (trk_status),
      .o_data_held      (data_held),
      .o_hold           (est_hold)
  );

  erd_sbm #(
      .NMAX(NMAX)
  ) u_sbm (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (flush),
      .i_drain          (drain),
      .o_drain_done     (drain_done),
      .i_out_free       (out_free),
      .i_out_empty      (out_hold == '0),
      .i_out_taken      (o_m_axis_tvalid && i_m_axis_tready),
      .i_pass1_done     (pass1_done),
      .i_pass1_buf      (pass1_buf),
      .i_pass1_tag      (pass1_tag),
      .o_fft_rd_en      (sbm_rd_en),
      .o_fft_rd_buf     (sbm_rd_buf),
      .o_fft_rd_bin     (sbm_rd_bin),
      .i_fft_rd_valid   (fft_rd_valid[1]),
      .i_fft_rd_data    (fft_rd_data[1]),
      .o_fft_release    (fft_release[1]),
      .o_fft_release_buf(fft_release_buf[1]),
      .o_est_start      (est_start),
      .o_est_tag        (est_tag),
      .o_y_valid        (y_valid),
      .i_y_ready        (y_ready),
      .o_y              (y_beat),
      .o_y_tag          (y_tag),
      .o_pwr_req        (o_pwr_req),
      .i_pwr_ack        (i_pwr_ack),
      .o_pwr_ready      (pwr_ready),
      .i_pwr_sleep      (pwr_sleep),
      .i_pwr_off        (pwr_off),
      .o_pwr_down       (pwr_down),
      .o_out_purge      (out_purge),
      .o_out_held       (out_held),
      .o_ev_pwr_timeout (ev_pwr_timeout),
      .o_hold           (sbm_hold)
  );

  erd_eqz u_eqz (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_bank   (bank),
      .i_y_valid(y_valid),
      .o_y_ready(y_ready),
      .i_y      (y_beat),
      .i_y_tag  (y_tag),
      .i_h_valid(h_valid),
      .o_h_ready(h_ready),
      .i_h      (h_beat),
      .o_valid  (eq_valid),
      .o_beat   (eq_beat),
      .o_tag    (eq_tag),
      .o_hold   (eqz_hold)
  );

  erd_out #(
      .NMAX(NMAX)
  ) u_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (flush),
      .i_purge    (out_purge),
      .i_sym_start(est_start),
      .i_valid    (eq_valid),
      .i_beat     (eq_beat),
      .i_tag      (eq_tag),
      .o_tvalid   (o_m_axis_tvalid),
      .i_tready   (i_m_axis_tready),
      .o_tdata    (o_m_axis_tdata),
      .o_tuser    (o_m_axis_tuser),
      .o_tlast    (o_m_axis_tlast),
      .o_ev_drop  (ev_out_drop),
      .o_free     (out_free),
      .o_hold     (out_hold)
  );

  // Status shows the derotator's total frequency, acquisition plus loop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
    end else begin
      status_r <= acq_status;
      status_r.freq <= freq_acq + freq_trk;
    end
  end

  // Bank holds of every symbol in flight
  assign hold = fft_hold | est_hold | sbm_hold | eqz_hold | out_hold;

  // Events
  always_comb begin
    events = acq_events;
    events.out_drop = ev_out_drop;
    events.pwr_timeout = ev_pwr_timeout;
    events.restart = restart;
  end

  // APB protection attributes carry no meaning for this block
  logic unused_pins;
  assign unused_pins = ^i_pprot;

`ifndef SYNTHESIS
  a_rd_port1_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sbm_rd_en && est_rd_en[1]))
  else $error("erd_top: pass 2 and the integer search share FFT read port 1");

  // Epoch of the last restart commit, and whether a drain has ended since
  logic [EPOCH_W-1:0] restart_epoch_r;
  logic restart_drained_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_drained_r <= 1'b0;
    end else if (restart) begin
      restart_epoch_r   <= sel.epoch;
      restart_drained_r <= 1'b0;
    end else if (drain_done) begin
      restart_drained_r <= 1'b1;
    end
  end

  a_no_old_epoch_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass1_done && restart_drained_r |-> EPOCH_W'(pass1_tag.epoch - restart_epoch_r) < EPOCH_W'(1 << (EPOCH_W - 1)))
  else $error("erd_top: pass 2 of a symbol from before the restart, after its drain");

  // Pass-2 starts whose first beat has not reached erd_out yet. The order
  // proof of erd_out assumes at most two.
  logic out_first_r;
  logic [2:0] out_upstream_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_first_r    <= 1'b0;
      out_upstream_r <= '0;
    end else begin
      out_first_r    <= eq_valid && eq_beat.first;
      out_upstream_r <= out_upstream_r + 3'(est_start) - 3'(out_first_r);
    end
  end

  a_out_upstream_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(out_upstream_r) + 32'(est_start) <= 2)
  else $error("erd_top: more than two symbols between their pass-2 start and erd_out");

  a_out_empty_unpowered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_pwr_req[PWR_GRP_OUT] != PWR_ON |-> out_hold == '0 && !o_m_axis_tvalid)
  else $error("erd_top: output buffer holds a symbol while its group is not on");

  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_m_axis_tvalid && !o_irq)
  else $error("erd_top: output active in reset");
`endif

endmodule
