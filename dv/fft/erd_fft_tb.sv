// Testbench top of erd_fft

module erd_fft_tb;
  import erd_pkg::*;
  import erd_fft_tb_pkg::*;

  parameter int unsigned NMAX = 8192;

  logic clk = 1'b0;
  always #1.5625ns clk = ~clk;

  erd_fft_if bus (.i_clk(clk));

  erd_fft #(
      .NMAX(NMAX)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (bus.i_rst_n),
      .i_flush      (bus.i_flush),
      .i_abort      (bus.i_abort),
      .i_in_valid   (bus.i_in_valid),
      .i_in_first   (bus.i_in_first),
      .i_in_data    (bus.i_in_data),
      .i_in_tag     (bus.i_in_tag),
      .o_overrun    (bus.o_overrun),
      .o_done       (bus.o_done),
      .o_done_buf   (bus.o_done_buf),
      .o_done_tag   (bus.o_done_tag),
      .i_rd_en      (bus.i_rd_en),
      .i_rd_buf     (bus.i_rd_buf),
      .i_rd_bin     (bus.i_rd_bin),
      .o_rd_valid   (bus.o_rd_valid),
      .o_rd_data    (bus.o_rd_data),
      .i_release    (bus.i_release),
      .i_release_buf(bus.i_release_buf),
      .o_hold       (bus.o_hold),
      .o_idle       (bus.o_idle)
  );

  initial begin
    fft_env env;
    env = new(bus, NMAX);
    env.run();
    $finish;
  end

endmodule
