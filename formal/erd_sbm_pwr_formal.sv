// erd_sbm_pwr with its handshake properties
module erd_sbm_pwr_formal
  import erd_pkg::*;
#(
    parameter int unsigned PWR_TIMEOUT_CLKS = 4096
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    output logic [PWR_GROUPS-1:0][1:0] o_pwr_req,
    input  logic [PWR_GROUPS-1:0][1:0] i_pwr_ack,
    output logic                       o_pwr_ready,
    output logic                       o_sbm_on,
    output logic                       o_ev_pwr_timeout
);

  erd_sbm_pwr #(
      .PWR_TIMEOUT_CLKS(PWR_TIMEOUT_CLKS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_pwr_req       (o_pwr_req),
      .i_pwr_ack       (i_pwr_ack),
      .o_pwr_ready     (o_pwr_ready),
      .o_sbm_on        (o_sbm_on),
      .o_ev_pwr_timeout(o_ev_pwr_timeout)
  );

  erd_sbm_pwr_props u_props (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_pwr_req       (o_pwr_req),
      .i_pwr_ack       (i_pwr_ack),
      .i_pwr_ready     (o_pwr_ready),
      .i_ev_pwr_timeout(o_ev_pwr_timeout)
  );

endmodule
