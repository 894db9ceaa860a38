// Double-banked carrier-map RAM. APB writes and reads go to the idle bank, the
// units read either bank. Each bank has one read port, and a unit read wins it
// when both want the same bank in one cycle, so the APB read is retried.
module erd_cfg_map
  import erd_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    // APB side
    input  logic              i_apb_bank,
    input  logic [MAP_AW-1:0] i_apb_addr,
    input  logic              i_apb_wr_en,
    input  logic [ BIN_W-1:0] i_apb_wdata,
    input  logic              i_apb_rd_req,
    output logic              o_apb_rd_grant,
    output logic [ BIN_W-1:0] o_apb_rdata,
    // Unit read port
    input  logic              i_rd_en,
    input  logic              i_rd_bank,
    input  logic [MAP_AW-1:0] i_rd_addr,
    output logic [ BIN_W-1:0] o_rd_data
);

  logic [1:0] read_en;
  logic [1:0] write_en;
  logic [1:0][MAP_AW-1:0] read_addr;
  logic [1:0][BIN_W-1:0] read_data;
  logic unit_bank_r;
  logic apb_bank_r;

  assign o_apb_rd_grant = i_apb_rd_req && !(i_rd_en && i_rd_bank == i_apb_bank);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      read_en[b]   = 1'b0;
      read_addr[b] = i_apb_addr;
      write_en[b]  = i_apb_wr_en && i_apb_bank == 1'(b);
      if (i_rd_en && i_rd_bank == 1'(b)) begin
        read_en[b]   = 1'b1;
        read_addr[b] = i_rd_addr;
      end else if (o_apb_rd_grant && i_apb_bank == 1'(b)) begin
        read_en[b] = 1'b1;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    erd_ram_1r1w #(
        .WIDTH(BIN_W),
        .DEPTH(MAP_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (write_en[b]),
        .i_waddr(i_apb_addr),
        .i_wdata(i_apb_wdata),
        .i_re   (read_en[b]),
        .i_raddr(read_addr[b]),
        .o_rdata(read_data[b])
    );
  end

  // Output bank of each reader
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unit_bank_r <= 1'b0;
      apb_bank_r  <= 1'b0;
    end else begin
      if (i_rd_en) begin
        unit_bank_r <= i_rd_bank;
      end
      if (o_apb_rd_grant) begin
        apb_bank_r <= i_apb_bank;
      end
    end
  end

  assign o_rd_data   = read_data[unit_bank_r];
  assign o_apb_rdata = read_data[apb_bank_r];

`ifndef SYNTHESIS
  a_apb_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_apb_wr_en && i_apb_rd_req))
  else $error("erd_cfg_map: APB read and write in one cycle");
`endif

endmodule
