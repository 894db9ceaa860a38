// Port bundle of erd_top as the testbench drives and samples it
interface erd_tb_if
  import erd_pkg::*;
(
    input logic clk
);
  logic                       rst_n;
  logic                       s_tvalid;
  logic [    2*IN_W-1:0]      s_tdata;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic [    APB_AW-1:0]      paddr;
  logic [    APB_DW-1:0]      pwdata;
  logic [           3:0]      pstrb;
  logic [           2:0]      pprot;
  logic [    APB_DW-1:0]      prdata;
  logic                       pready;
  logic                       pslverr;
  logic                       irq;
  logic                       m_tvalid;
  logic                       m_tready;
  logic [AXIS_OUT_W-1:0]      m_tdata;
  logic                       m_tuser;
  logic                       m_tlast;
  logic [PWR_GROUPS-1:0][1:0] pwr_req;
  logic [PWR_GROUPS-1:0][1:0] pwr_ack;
  logic                       retune_req;
  logic                       retune_ack;
endinterface
