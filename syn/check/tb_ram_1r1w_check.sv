// Random traffic on one erd_ram_1r1w, checked against a plain array
module tb_ram_1r1w_check #(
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

  logic             we;
  logic [   AW-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic             re;
  logic [   AW-1:0] raddr;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] model            [DEPTH];
  logic [WIDTH-1:0] expected_r;
  logic             expected_valid_r;

  erd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom(), $urandom()});
  endfunction

  // Reference array
  always @(posedge i_clk) begin
    if (we) begin
      model[waddr] <= wdata;
    end
    if (re) begin
      expected_r <= model[raddr];
      expected_valid_r <= 1'b1;
    end
  end

  // Fill every word, then random reads and writes on both ports. A read
  // never hits the word written in the same cycle, as the wrapper requires.
  initial begin
    void'($urandom(SEED));
    o_done = 1'b0;
    o_errors = 0;
    o_reads = 0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    expected_valid_r = 1'b0;

    for (int unsigned a = 0; a < DEPTH; a++) begin
      @(negedge i_clk);
      we = 1'b1;
      waddr = AW'(a);
      wdata = random_word();
    end

    for (int unsigned n = 0; n < OPS; n++) begin
      @(negedge i_clk);
      if (expected_valid_r) begin
        o_reads++;
        if (rdata !== expected_r) begin
          o_errors++;
          if (o_errors <= 5) begin
            $display("erd_ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected_r);
          end
        end
      end
      we = ($urandom() % 2) != 0;
      re = ($urandom() % 2) != 0;
      waddr = AW'($urandom() % DEPTH);
      raddr = AW'($urandom() % DEPTH);
      if (we && re && raddr == waddr) begin
        raddr = AW'((32'(raddr) + 1) % DEPTH);
      end
      wdata = random_word();
    end

    @(negedge i_clk);
    we = 1'b0;
    re = 1'b0;
    o_done = 1'b1;
  end

endmodule
