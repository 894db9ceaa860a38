// Macro tiling of the RAM wrappers against plain arrays, for every shape the
// full and 2K-maximum builds use and one shape small enough to stay in flops
module tb_erd_ram_macros;

  localparam int SP_SHAPES = 17;
  localparam int unsigned SP_WIDTH[SP_SHAPES] = '{
      32,
      48,
      16,
      32,
      32,
      48,
      32,
      32,
      30,
      48,
      16,
      32,
      32,
      48,
      32,
      32,
      16
  };
  localparam int unsigned SP_DEPTH[SP_SHAPES] = '{
      8192,
      2048,
      8192,
      2304,
      2048,
      4096,
      3409,
      3408,
      2048,
      512,
      2048,
      576,
      512,
      1024,
      853,
      852,
      64
  };

  localparam int RF_SHAPES = 3;
  localparam int unsigned RF_WIDTH[RF_SHAPES] = '{13, 32, 8};
  localparam int unsigned RF_DEPTH[RF_SHAPES] = '{512, 256, 16};

  localparam int unsigned OPS = 20000;
  localparam longint unsigned WATCHDOG_CYCLES = 64'd200000;

  logic clk = 1'b0;
  logic [SP_SHAPES-1:0] sp_done;
  int sp_errors[SP_SHAPES];
  int sp_reads[SP_SHAPES];
  logic [RF_SHAPES-1:0] rf_done;
  int rf_errors[RF_SHAPES];
  int rf_reads[RF_SHAPES];
  longint unsigned cycles = 0;

  always #1 clk = ~clk;

  for (genvar i = 0; i < SP_SHAPES; i++) begin : g_sp
    tb_ram_sp_check #(
        .WIDTH(SP_WIDTH[i]),
        .DEPTH(SP_DEPTH[i]),
        .SEED (i + 1),
        .OPS  (OPS)
    ) u_check (
        .i_clk   (clk),
        .o_done  (sp_done[i]),
        .o_errors(sp_errors[i]),
        .o_reads (sp_reads[i])
    );
  end

  for (genvar i = 0; i < RF_SHAPES; i++) begin : g_rf
    tb_ram_1r1w_check #(
        .WIDTH(RF_WIDTH[i]),
        .DEPTH(RF_DEPTH[i]),
        .SEED (i + 101),
        .OPS  (OPS)
    ) u_check (
        .i_clk   (clk),
        .o_done  (rf_done[i]),
        .o_errors(rf_errors[i]),
        .o_reads (rf_reads[i])
    );
  end

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  // Verdict
  initial begin
    int failures;
    wait (&sp_done && &rf_done);
    failures = 0;
    for (int i = 0; i < SP_SHAPES; i++) begin
      $display("erd_ram_sp %0dx%0d: %0d reads, %0d errors", SP_DEPTH[i], SP_WIDTH[i], sp_reads[i],
               sp_errors[i]);
      if (sp_errors[i] != 0 || sp_reads[i] < int'(OPS / 4)) failures++;
    end
    for (int i = 0; i < RF_SHAPES; i++) begin
      $display("erd_ram_1r1w %0dx%0d: %0d reads, %0d errors", RF_DEPTH[i], RF_WIDTH[i],
               rf_reads[i], rf_errors[i]);
      if (rf_errors[i] != 0 || rf_reads[i] < int'(OPS / 4)) failures++;
    end
    if (failures == 0) begin
      $display("PASS %0d wrapper shapes match their reference arrays", SP_SHAPES + RF_SHAPES);
    end else begin
      $display("FAIL %0d wrapper shapes differ from their reference arrays", failures);
    end
    $finish;
  end

endmodule
