// Random traffic on one erd_ram_sp, checked against a plain array
module tb_ram_sp_check #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned SEED  = 1,
    parameter int unsigned OPS   = 20000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors,
    output int   o_reads
);

  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic             en;
  logic             we;
  logic [   AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model            [DEPTH];
  logic [WIDTH-1:0] expected_r;
  logic             expected_valid_r;

  erd_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom(), $urandom()});
  endfunction

  // Reference array
  always @(posedge i_clk) begin
    if (en && we) begin
      model[addr] <= wdata;
    end
    if (en && !we) begin
      expected_r <= model[addr];
      expected_valid_r <= 1'b1;
    end
  end

  // Fill every word, then mix reads, writes and idle cycles. The read word
  // must also hold through later writes and idle cycles.
  initial begin
    void'($urandom(SEED));
    o_done = 1'b0;
    o_errors = 0;
    o_reads = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    expected_valid_r = 1'b0;

    for (int unsigned a = 0; a < DEPTH; a++) begin
      @(negedge i_clk);
      en = 1'b1;
      we = 1'b1;
      addr = AW'(a);
      wdata = random_word();
    end

    for (int unsigned n = 0; n < OPS; n++) begin
      @(negedge i_clk);
      if (expected_valid_r) begin
        o_reads++;
        if (rdata !== expected_r) begin
          o_errors++;
          if (o_errors <= 5) begin
            $display("erd_ram_sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected_r);
          end
        end
      end
      en = ($urandom() % 4) != 0;
      we = ($urandom() % 2) != 0;
      addr = AW'($urandom() % DEPTH);
      wdata = random_word();
    end

    @(negedge i_clk);
    en = 1'b0;
    o_done = 1'b1;
  end

endmodule
