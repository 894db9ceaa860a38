module erd_sbm
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_flush,
    // Pass 1 finished
    input  logic                                    i_pass1_done,
    input  logic      [    FFT_BUF_W-1:0]           i_pass1_buf,
    input  sym_tag_t                                i_pass1_tag,
    // FFT read port and release
    output logic                                    o_fft_rd_en,
    output logic      [    FFT_BUF_W-1:0]           o_fft_rd_buf,
    output logic      [        BIN_W-1:0]           o_fft_rd_bin,
    input  logic                                    i_fft_rd_valid,
    input  cplx_t                                   i_fft_rd_data,
    output logic                                    o_fft_release,
    output logic      [    FFT_BUF_W-1:0]           o_fft_release_buf,
    // Delayed symbol to the equalizer
    output logic                                    o_est_start,
    output sym_tag_t                                o_est_tag,
    output logic                                    o_y_valid,
    input  logic                                    i_y_ready,
    output car_beat_t                               o_y,
    output sym_tag_t                                o_y_tag,
    // SRAM power
    output logic      [   PWR_GROUPS-1:0][     1:0] o_pwr_req,
    input  logic      [   PWR_GROUPS-1:0][     1:0] i_pwr_ack,
    output logic                                    o_pwr_ready,
    output logic                                    o_ev_pwr_timeout,
    output hold_t                                   o_hold
);
endmodule
