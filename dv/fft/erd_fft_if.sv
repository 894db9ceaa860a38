// Signals of the erd_fft testbench

interface erd_fft_if (
    input logic i_clk
);
  import erd_pkg::*;

  logic                                       i_rst_n;
  logic                                       i_flush;
  logic                                       i_abort;
  logic                                       i_in_valid;
  logic                                       i_in_first;
  cplx_t                                      i_in_data;
  sym_tag_t                                   i_in_tag;
  logic                                       o_overrun;
  logic                                       o_done;
  logic     [   FFT_BUF_W-1:0]                o_done_buf;
  sym_tag_t                                   o_done_tag;
  logic     [FFT_RD_PORTS-1:0]                i_rd_en;
  logic     [FFT_RD_PORTS-1:0][FFT_BUF_W-1:0] i_rd_buf;
  logic     [FFT_RD_PORTS-1:0][    BIN_W-1:0] i_rd_bin;
  logic     [FFT_RD_PORTS-1:0]                o_rd_valid;
  cplx_t    [FFT_RD_PORTS-1:0]                o_rd_data;
  logic     [FFT_RD_PORTS-1:0]                i_release;
  logic     [FFT_RD_PORTS-1:0][FFT_BUF_W-1:0] i_release_buf;
  hold_t                                      o_hold;
  logic                                       o_idle;

endinterface
