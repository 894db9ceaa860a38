// Read-ahead FIFO over the continual-pilot list of the carrier map. It keeps
// up to four positions ready, so the carrier walk can take one every clock
// even when pilots sit on neighbouring carriers.
module erd_plt_cplist
  import erd_pkg::*;
#(
    parameter int unsigned LIST_W = 9
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // List of the symbol
    input  logic              i_load,
    input  logic [MAP_AW-1:0] i_base,
    input  logic [LIST_W-1:0] i_count,
    input  logic              i_run,
    input  logic              i_pop,
    // Carrier-map RAM, one clock read latency
    output logic              o_map_rd_en,
    output logic [MAP_AW-1:0] o_map_rd_addr,
    input  logic [ BIN_W-1:0] i_map_rd_data,
    // Head of the list
    output logic              o_have,
    output logic              o_pending,
    output logic [ BIN_W-1:0] o_head
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [BIN_W-1:0] data_r[DEPTH];
  logic [PTR_W-1:0] wr_r;
  logic [PTR_W-1:0] rd_r;
  logic [PTR_W:0] count_r;
  logic inflight_r;
  logic [LIST_W-1:0] to_read_r;
  logic [LIST_W-1:0] to_pop_r;
  logic [MAP_AW-1:0] addr_r;
  logic issue;

  // Room is counted with the read still in flight
  assign issue = i_run && to_read_r != '0 && (count_r + (PTR_W + 1)'(inflight_r)) < (PTR_W + 1)'(DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r <= '0;
      rd_r <= '0;
      count_r <= '0;
      inflight_r <= 1'b0;
      to_read_r <= '0;
      to_pop_r <= '0;
    end else if (i_load) begin
      wr_r <= '0;
      rd_r <= '0;
      count_r <= '0;
      inflight_r <= 1'b0;
      to_read_r <= i_count;
      to_pop_r <= i_count;
    end else begin
      inflight_r <= issue;
      if (issue) begin
        to_read_r <= to_read_r - 1'b1;
      end
      if (inflight_r) begin
        wr_r <= wr_r + 1'b1;
      end
      if (i_pop) begin
        rd_r <= rd_r + 1'b1;
        to_pop_r <= to_pop_r - 1'b1;
      end
      count_r <= count_r + (PTR_W + 1)'(inflight_r) - (PTR_W + 1)'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      addr_r <= i_base;
    end else if (issue) begin
      addr_r <= addr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (inflight_r) begin
      data_r[wr_r] <= i_map_rd_data;
    end
  end

  assign o_map_rd_en = issue;
  assign o_map_rd_addr = addr_r;
  assign o_have = count_r != '0;
  assign o_pending = to_pop_r != '0;
  assign o_head = data_r[rd_r];

`ifndef SYNTHESIS
  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (PTR_W + 1)'(DEPTH))
  else $error("erd_plt_cplist: read-ahead overflow");

  a_pop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_have && o_pending)
  else $error("erd_plt_cplist: pop of an empty list");
`endif

endmodule
