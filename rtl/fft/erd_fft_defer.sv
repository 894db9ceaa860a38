// Sample FIFO of a window that waits for a free FFT buffer
module erd_fft_defer #(
    parameter int unsigned WIDTH = 48,
    parameter int unsigned DEPTH = 512,
    localparam int unsigned AW = $clog2(DEPTH),
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop_en,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data
);

  logic [AW-1:0] wr_ptr_r;
  logic [AW-1:0] rd_ptr_r;
  logic [CW-1:0] count_r;
  logic pop;

  assign pop = i_pop_en && count_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      o_valid  <= 1'b0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      count_r <= count_r + CW'(i_push) - CW'(pop);
      o_valid <= pop;
    end
  end

  erd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_push),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_data),
      .i_re   (pop),
      .i_raddr(rd_ptr_r),
      .o_rdata(o_data)
  );

`ifndef SYNTHESIS
  if (DEPTH != (1 << AW)) begin : g_depth_check
    $error("erd_fft_defer: DEPTH must be a power of two");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_push |-> 32'(count_r) < DEPTH)
  else $error("erd_fft_defer: sample FIFO overflow");
`endif

endmodule
