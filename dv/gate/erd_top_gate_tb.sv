// Reset and register access of the erd_top netlist from an all-X state
`timescale 1ns / 1ps

module erd_top_gate_tb
  import erd_pkg::*;
;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned POWER_CYCLES = 200;
  localparam int unsigned ACK_DELAY = 3;
  localparam logic [APB_DW-1:0] ID_VALUE = 32'h4552_4401;
  localparam logic [APB_AW-1:0] ID_ADDR = 12'h000;
  localparam logic [APB_AW-1:0] CTRL_ADDR = 12'h004;
  localparam logic [APB_AW-1:0] STATUS_ADDR = 12'h00C;
  localparam int unsigned PWR_READY_BIT = 6;

  logic                       clk;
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

  erd_top u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_s_axis_tvalid(s_tvalid),
      .i_s_axis_tdata (s_tdata),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_pprot        (pprot),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .o_irq          (irq),
      .o_m_axis_tvalid(m_tvalid),
      .i_m_axis_tready(m_tready),
      .o_m_axis_tdata (m_tdata),
      .o_m_axis_tuser (m_tuser),
      .o_m_axis_tlast (m_tlast),
      .o_pwr_req      (pwr_req),
      .i_pwr_ack      (pwr_ack),
      .o_retune_req   (retune_req),
      .i_retune_ack   (retune_ack)
  );

  initial begin
    clk = 1'b0;
    forever #1.5625 clk = ~clk;
  end

  // Control outputs, one vector
  wire [$bits(pwr_req)+4:0] control = {pready, pslverr, irq, m_tvalid, retune_req, pwr_req};

  int unsigned errors = 0;
  int unsigned checked_edges = 0;
  int unsigned unknown_edges = 0;
  bit checking = 1'b0;

  always @(negedge clk) begin
    if (checking) begin
      checked_edges++;
      if ($isunknown(control)) begin
        errors++;
        unknown_edges++;
        if (errors <= 10) $display("ERROR: %0t control outputs %b", $time, control);
      end
    end
  end

  // Power controller, acknowledges follow the requests
  logic [ACK_DELAY-1:0][PWR_GROUPS-1:0][1:0] ack_pipe;
  always @(posedge clk) begin
    if (!rst_n) ack_pipe <= {ACK_DELAY{{PWR_GROUPS{PWR_OFF}}}};
    else ack_pipe <= {ack_pipe[ACK_DELAY-2:0], pwr_req};
  end
  assign pwr_ack = ack_pipe[ACK_DELAY-1];

  task automatic apb(input logic write, input logic [APB_AW-1:0] addr,
                     input logic [APB_DW-1:0] wdata, output logic [APB_DW-1:0] rdata,
                     output logic error);
    psel   = 1'b1;
    pwrite = write;
    paddr  = addr;
    pwdata = wdata;
    pstrb  = 4'hF;
    pprot  = 3'b000;
    @(posedge clk);
    #0.5 penable = 1'b1;
    do @(posedge clk); while (pready !== 1'b1);
    rdata = prdata;
    error = pslverr;
    #0.5;
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = 'x;
    pwdata  = 'x;
  endtask

  logic [APB_DW-1:0] rdata;
  logic error;

  initial begin
    rst_n      = 1'b0;
    s_tvalid   = 1'b0;
    s_tdata    = 'x;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = 'x;
    pwdata     = 'x;
    pstrb      = 'x;
    pprot      = 'x;
    m_tready   = 1'b1;
    retune_ack = 1'b0;

    #0.5;
    if (!$isunknown(control)) begin
      $display("ERROR: the netlist did not start from X");
      errors++;
    end

    // Outputs are defined from the first clock edge in reset
    @(posedge clk);
    checking = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Register access in the first clock after reset
    apb(1'b0, ID_ADDR, 'x, rdata, error);
    if (rdata !== ID_VALUE || error !== 1'b0) begin
      $display("ERROR: ID reads %h, error %b", rdata, error);
      errors++;
    end

    // Enable, then wait for every SRAM group to come on
    apb(1'b1, CTRL_ADDR, 32'h1, rdata, error);
    apb(1'b0, CTRL_ADDR, 'x, rdata, error);
    if (rdata !== 32'h1 || error !== 1'b0) begin
      $display("ERROR: CTRL reads %h, error %b", rdata, error);
      errors++;
    end
    repeat (POWER_CYCLES) @(posedge clk);
    apb(1'b0, STATUS_ADDR, 'x, rdata, error);
    if (rdata[PWR_READY_BIT] !== 1'b1 || pwr_req !== {PWR_GROUPS{PWR_ON}}) begin
      $display("ERROR: STATUS reads %h, power requests %b", rdata, pwr_req);
      errors++;
    end

    $display("FIGURE %0d control output bits known at %0d of %0d clocks from the first reset clock",
             $bits(control), checked_edges - unknown_edges, checked_edges);
    if (errors == 0) $display("PASS erd_top gate-level reset, register access and power-up");
    else $display("FAIL erd_top gate-level reset, %0d errors", errors);
    $finish;
  end

endmodule
