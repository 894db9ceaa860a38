module erd_fft
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_flush,
    // Window capture
    input  logic                                        i_in_valid,
    input  logic                                        i_in_first,
    input  cplx_t                                       i_in_data,
    input  sym_tag_t                                    i_in_tag,
    output logic                                        o_overrun,
    // Result
    output logic                                        o_done,
    output logic     [FFT_BUF_W-1:0]                    o_done_buf,
    output sym_tag_t                                    o_done_tag,
    // Bin read ports
    input  logic     [FFT_RD_PORTS-1:0]                 i_rd_en,
    input  logic     [FFT_RD_PORTS-1:0][FFT_BUF_W-1:0]  i_rd_buf,
    input  logic     [FFT_RD_PORTS-1:0][    BIN_W-1:0]  i_rd_bin,
    output logic     [FFT_RD_PORTS-1:0]                 o_rd_valid,
    output cplx_t    [FFT_RD_PORTS-1:0]                 o_rd_data,
    // Buffer release
    input  logic     [FFT_RD_PORTS-1:0]                 i_release,
    input  logic     [FFT_RD_PORTS-1:0][FFT_BUF_W-1:0]  i_release_buf,
    output hold_t                                       o_hold
);
endmodule
