// One-read one-write RAM wrapper, one clock read latency
module erd_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 1024,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_we,
    input  logic [   AW-1:0] i_waddr,
    input  logic [WIDTH-1:0] i_wdata,
    input  logic             i_re,
    input  logic [   AW-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem[i_waddr] <= i_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_re) begin
      o_rdata <= mem[i_raddr];
    end
  end

`ifndef SYNTHESIS
  // The register-file macros leave a read of the address being written
  // undefined, so callers must never do it.
  a_no_collision :
  assert property (@(posedge i_clk) !(i_we && i_re && i_waddr == i_raddr))
  else $error("erd_ram_1r1w: read and write of address %0d in one cycle", i_raddr);

  a_addr_range :
  assert property (@(posedge i_clk) (i_we |-> 32'(i_waddr) < DEPTH) and (i_re |-> 32'(i_raddr) < DEPTH))
  else $error("erd_ram_1r1w: address out of range");
`endif

endmodule
