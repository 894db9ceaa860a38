module erd_est
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  cfg_bank_t   [                  1:0]           i_bank,
    input  logic                                          i_clear,
    input  logic                                          i_track_en,
    // Carrier-map RAM
    output logic                                          o_map_rd_en,
    output logic                                          o_map_rd_bank,
    output logic        [           MAP_AW-1:0]           o_map_rd_addr,
    input  logic        [            BIN_W-1:0]           i_map_rd_data,
    // Interpolator coefficients, one clock after the address
    output logic        [                  1:0]           o_coef_set,
    output logic        [                  1:0]           o_coef_phase,
    output logic        [                  2:0]           o_coef_tap,
    input  logic signed [           COEF_W-1:0]           i_coef,
    // FFT results
    input  logic                                          i_fft_done,
    input  logic        [        FFT_BUF_W-1:0]           i_fft_done_buf,
    input  sym_tag_t                                      i_fft_done_tag,
    output logic        [     FFT_RD_PORTS-1:0]           o_fft_rd_en,
    output logic        [     FFT_RD_PORTS-1:0][FFT_BUF_W-1:0] o_fft_rd_buf,
    output logic        [     FFT_RD_PORTS-1:0][    BIN_W-1:0] o_fft_rd_bin,
    input  logic        [     FFT_RD_PORTS-1:0]           i_fft_rd_valid,
    input  cplx_t       [     FFT_RD_PORTS-1:0]           i_fft_rd_data,
    output logic                                          o_fft_release,
    output logic        [        FFT_BUF_W-1:0]           o_fft_release_buf,
    // Pass 1 finished
    output logic                                          o_pass1_done,
    output logic        [        FFT_BUF_W-1:0]           o_pass1_buf,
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
    output logic signed [        INT_OFS_W-1:0]           o_int_offset,
    output logic                                          o_phase_done,
    output logic        [                  1:0]           o_phase,
    output logic                                          o_lock_valid,
    output logic        [                 31:0]           o_lock_corr,
    output logic        [                 31:0]           o_lock_energy,
    // Loop outputs
    output logic signed [          PHASE_W-1:0]           o_freq_trk,
    output logic signed [          RATIO_W-1:0]           o_ratio_adj,
    output hold_t                                         o_hold
);
endmodule
