module erd_acq
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_enable,
    // Elementary-rate samples
    input  logic                                i_valid,
    input  cplx_t                               i_data,
    // Configuration
    input  cfg_bank_t   [                  1:0] i_bank,
    input  cfg_sel_t                            i_sel,
    input  logic                                i_restart,
    output logic                                o_boundary,
    output logic                                o_timing_valid,
    // FFT windows
    output logic                                o_win_valid,
    output logic                                o_win_first,
    output cplx_t                               o_win_data,
    output sym_tag_t                            o_win_tag,
    input  logic                                i_fft_overrun,
    output logic                                o_flush,
    // Resampler control
    output logic signed [          PHASE_W-1:0] o_freq_acq,
    output logic                                o_slip_valid,
    output logic signed [                  3:0] o_slip_count,
    input  logic                                i_slip_busy,
    // Pilot results
    input  logic                                i_int_done,
    input  logic                                i_int_ok,
    input  logic signed [        INT_OFS_W-1:0] i_int_offset,
    input  logic                                i_phase_done,
    input  logic        [                  1:0] i_phase,
    input  logic                                i_lock_valid,
    input  logic        [                 31:0] i_lock_corr,
    input  logic        [                 31:0] i_lock_energy,
    // Tracking control
    output logic                                o_track_en,
    output logic                                o_est_clear,
    // Status
    output acq_status_t                         o_status,
    output logic                                o_ev_lock_acquired,
    output logic                                o_ev_lock_lost,
    output logic                                o_ev_int_fail
);
endmodule
