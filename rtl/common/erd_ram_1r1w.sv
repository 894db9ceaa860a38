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

  // Platform register files, footprint in units of 0.1 um
  localparam int unsigned KINDS = 3;
  localparam int unsigned KIND_DEPTH[KINDS] = '{128, 64, 32};
  localparam int unsigned KIND_WIDTH[KINDS] = '{64, 64, 46};
  localparam int unsigned KIND_X[KINDS] = '{84, 84, 61};
  localparam int unsigned KIND_Y[KINDS] = '{336, 280, 168};

  // Costed with the 2 um placement halo, as in erd_ram_sp
  localparam int unsigned HALO = 20;

  function automatic int unsigned macro_kind(int unsigned width, int unsigned depth);
    int unsigned best_cost;
    int unsigned best;
    best_cost = '1;
    best = 0;
    for (int unsigned k = 0; k < KINDS; k++) begin
      int unsigned count;
      int unsigned cost;
      count = ((width + KIND_WIDTH[k] - 1) / KIND_WIDTH[k]) * ((depth + KIND_DEPTH[k] - 1) / KIND_DEPTH[k]);
      cost = count * (KIND_X[k] + 2 * HALO) * (KIND_Y[k] + 2 * HALO);
      if (cost < best_cost) begin
        best_cost = cost;
        best = k;
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = macro_kind(WIDTH, DEPTH);

  // Arrays over 4096 bits go to register-file macros in the synthesis build
`ifdef ERD_MACROS
  localparam bit USE_MACROS = WIDTH * DEPTH > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macro
    localparam int unsigned MACRO_DEPTH = KIND_DEPTH[KIND];
    localparam int unsigned MACRO_WIDTH = KIND_WIDTH[KIND];
    localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

    logic [   PAD_W-1:0] wdata_pad;
    logic [   PAD_W-1:0] rdata_row   [ROWS];
    logic [MACRO_AW-1:0] macro_waddr;
    logic [MACRO_AW-1:0] macro_raddr;
    logic [   ROW_W-1:0] write_row;
    logic [   ROW_W-1:0] read_row;
    logic [   ROW_W-1:0] row_r;
    logic                read_r;
    logic [   WIDTH-1:0] hold_r;

    // Address split
    assign wdata_pad   = PAD_W'(i_wdata);
    assign macro_waddr = MACRO_AW'(i_waddr);
    assign macro_raddr = MACRO_AW'(i_raddr);
    assign write_row   = ROW_W'(i_waddr >> MACRO_AW);
    assign read_row    = ROW_W'(i_raddr >> MACRO_AW);

    // Macro array
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic write;
      logic read;

      assign write = i_we && (write_row == ROW_W'(r));
      assign read  = i_re && (read_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (KIND)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (i_clk),
                .wen_in   (write),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ('1),
                .rclk     (i_clk),
                .ren_in   (read),
                .raddr_in (macro_raddr),
                .rdata_out(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (i_clk),
                .wen_in   (write),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ('1),
                .rclk     (i_clk),
                .ren_in   (read),
                .raddr_in (macro_raddr),
                .rdata_out(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (i_clk),
                .wen_in   (write),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ('1),
                .rclk     (i_clk),
                .ren_in   (read),
                .raddr_in (macro_raddr),
                .rdata_out(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        endcase
      end
    end

    // Read select
    always_ff @(posedge i_clk) begin
      read_r <= i_re;
      if (i_re) begin
        row_r <= read_row;
      end
    end

    // The macro Liberty does not say what rdata_out shows while ren_in is
    // low, so we keep the last read word here as the flops would.
    always_ff @(posedge i_clk) begin
      hold_r <= o_rdata;
    end

    assign o_rdata = read_r ? rdata_row[row_r][WIDTH-1:0] : hold_r;

  end else begin : g_flop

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
