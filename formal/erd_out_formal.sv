// erd_out with its order and framing properties. With PURGE set the purge is a
// free input, which only the stream proof can take.
module erd_out_formal
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 2048,
    parameter bit TAGGED = 1'b0,
    parameter bit PURGE = 1'b0,
    localparam int unsigned OUT_FREE_W = $clog2(NMAX + 2) + 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_purge,
    input  logic                      i_valid,
    input  eq_beat_t                  i_beat,
    input  sym_tag_t                  i_tag,
    output logic                      o_tvalid,
    input  logic                      i_tready,
    output logic     [AXIS_OUT_W-1:0] o_tdata,
    output logic                      o_tuser,
    output logic                      o_tlast,
    output logic                      o_ev_drop,
    output logic     [OUT_FREE_W-1:0] o_free,
    output hold_t                     o_hold
);

  erd_out #(
      .NMAX(NMAX)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_valid),
      .i_beat     (i_beat),
      .i_tag      (i_tag),
      .i_flush    (1'b0),
      .i_purge    (PURGE && i_purge),
      .i_sym_start(i_valid && i_beat.first),
      .o_tvalid   (o_tvalid),
      .i_tready   (i_tready),
      .o_tdata    (o_tdata),
      .o_tuser    (o_tuser),
      .o_tlast    (o_tlast),
      .o_ev_drop  (o_ev_drop),
      .o_free     (o_free),
      .o_hold     (o_hold)
  );

  erd_out_props #(
      .NMAX  (NMAX),
      .TAGGED(TAGGED)
  ) u_props (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (1'b0),
      .i_purge    (PURGE && i_purge),
      .i_sym_start(i_valid && i_beat.first),
      .i_valid    (i_valid),
      .i_beat     (i_beat),
      .i_tag      (i_tag),
      .i_tvalid   (o_tvalid),
      .i_tready   (i_tready),
      .i_tdata    (o_tdata),
      .i_tuser    (o_tuser),
      .i_tlast    (o_tlast),
      .i_ev_drop  (o_ev_drop),
      .i_free     (o_free),
      .i_hold     (o_hold)
  );

`ifdef FORMAL
  // Induction strengthening for the prefetch FIFO
  a_prefetch_room :
  assert property (@(posedge i_clk)
      !i_rst_n || 32'(u_dut.prefetch_count_r) + 32'(u_dut.rd_inflight_r) <= 4);

  a_prefetch_pointers :
  assert property (@(posedge i_clk)
      !i_rst_n || u_dut.prefetch_wr_r - u_dut.prefetch_rd_r == 2'(u_dut.prefetch_count_r));

  // Reach of the write side. At the real carrier counts nothing leaves within
  // the bounded run, because a symbol is read out only once it is complete.
  c_carriers_written :
  cover property (@(posedge i_clk) i_rst_n && u_dut.in_symbol_r && u_dut.written_r == 13);
`endif

endmodule
