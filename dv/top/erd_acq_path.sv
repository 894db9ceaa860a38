// This is erd_top without the units behind the FFT window. We keep the registers,
// resampler, synchronizer and SRAM power control wired as in erd_top, so a timing
// trial sees the same path up to the timing decision at a fraction of the cost.
// Tracking inputs rest at their reset values, as in erd_top before tracking starts,
// and no symbol is ever held.
module erd_acq_path
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_s_axis_tvalid,
    input  logic [    2*IN_W-1:0]      i_s_axis_tdata,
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
    output logic                       o_m_axis_tvalid,
    input  logic                       i_m_axis_tready,
    output logic [AXIS_OUT_W-1:0]      o_m_axis_tdata,
    output logic                       o_m_axis_tuser,
    output logic                       o_m_axis_tlast,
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
  event_t events;
  acq_status_t acq_status;
  acq_status_t status_r;

  // Sample path
  logic run;
  logic pwr_ready;
  logic pwr_sleep;
  logic pwr_down;
  logic ev_pwr_timeout;
  logic sbm_on;
  logic in_valid;
  logic sample_valid;
  cplx_t sample;
  logic slip_valid;
  logic signed [3:0] slip_count;
  logic slip_busy;
  logic signed [PHASE_W-1:0] freq_acq;
  logic [RATIO_W-1:0] ratio;

  // Synchronizer
  logic boundary;
  logic timing_valid;
  logic flush;
  logic win_valid;
  logic win_first;
  cplx_t win_data;
  sym_tag_t win_tag;
  logic track_en;
  logic est_clear;
  logic loop_reset;
  logic drain;
  event_t acq_events;
  logic ctx_load;
  logic signed [PHASE_W-1:0] ctx_freq;
  logic signed [RATIO_W-1:0] ctx_ratio;
  logic ctx_gear;

  // Units behind the window at rest
  localparam logic signed [PHASE_W-1:0] FREQ_TRK_REST = '0;
  localparam trk_status_t TRK_STATUS_REST = '0;

  assign dc_shift = bank[sel.bank].dc_shift;
  assign bandwidth = bank[sel.bank].bw;
  assign recip = bank[sel.bank].recip[bandwidth];
  assign ratio = bank[sel.bank].ratio[bandwidth];
  assign run = enable && pwr_ready;
  assign in_valid = i_s_axis_tvalid && run;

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
      .i_hold          ('0),
      .i_map_rd_en     (1'b0),
      .i_map_rd_bank   (1'b0),
      .i_map_rd_addr   ('0),
      .o_map_rd_data   (),
      .i_coef_shift    (3'd3),
      .i_coef_set      ('0),
      .i_coef_phase    ('0),
      .i_coef_tap      ('0),
      .o_coef          (),
      .i_acq_status    (status_r),
      .i_trk_status    (TRK_STATUS_REST),
      .i_pwr_ready     (pwr_ready),
      .i_out_held      (1'b0),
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
      .i_freq_trk  (FREQ_TRK_REST),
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
      .i_fft_overrun   (1'b0),
      .i_fft_idle      (1'b1),
      .o_flush         (flush),
      .o_capture_abort (),
      .o_freq_acq      (freq_acq),
      .o_slip_valid    (slip_valid),
      .o_slip_count    (slip_count),
      .i_slip_busy     (slip_busy),
      .i_slip_req_valid(1'b0),
      .i_slip_req_count('0),
      .i_drift         (1'b0),
      .i_sleep         (sleep),
      .o_drain         (drain),
      .i_drain_done    (drain),
      .i_out_empty     (1'b1),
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
      .i_freq_trk      (FREQ_TRK_REST),
      .i_trk_status    (TRK_STATUS_REST),
      .o_ctx_load      (ctx_load),
      .o_ctx_freq      (ctx_freq),
      .o_ctx_ratio     (ctx_ratio),
      .o_ctx_gear      (ctx_gear),
      .o_ctx_sco_batch (),
      .i_data_held     (1'b0),
      .o_ctx_data_held (),
      .o_sco_forget    (),
      .i_int_done      (1'b0),
      .i_int_ok        (1'b0),
      .i_int_offset    ('0),
      .i_phase_done    (1'b0),
      .i_phase         ('0),
      .i_lock_valid    (1'b0),
      .i_lock_corr     ('0),
      .i_lock_energy   ('0),
      .o_track_en      (track_en),
      .o_est_clear     (est_clear),
      .o_loop_reset    (loop_reset),
      .o_status        (acq_status),
      .o_events        (acq_events)
  );

  erd_sbm_pwr u_pwr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sleep         (pwr_sleep),
      .i_off           (pwr_off),
      .o_pwr_req       (o_pwr_req),
      .i_pwr_ack       (i_pwr_ack),
      .o_pwr_ready     (pwr_ready),
      .o_pwr_down      (pwr_down),
      .o_sbm_on        (sbm_on),
      .i_out_empty     (1'b1),
      .i_out_taken     (1'b0),
      .o_out_purge     (),
      .o_out_held      (),
      .o_ev_pwr_timeout(ev_pwr_timeout)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
    end else begin
      status_r <= acq_status;
      status_r.freq <= freq_acq + FREQ_TRK_REST;
    end
  end

  always_comb begin
    events = acq_events;
    events.out_drop = 1'b0;
    events.pwr_timeout = ev_pwr_timeout;
    events.restart = restart;
  end

  assign o_m_axis_tvalid = 1'b0;
  assign o_m_axis_tdata  = '0;
  assign o_m_axis_tuser  = 1'b0;
  assign o_m_axis_tlast  = 1'b0;

endmodule
