// Single-port RAM wrapper, one clock read latency
module erd_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 1024,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  // Platform macros, footprint in units of 0.1 um
  localparam int unsigned KINDS = 9;
  localparam int unsigned KIND_DEPTH[KINDS] = '{2048, 256, 256, 256, 128, 64, 64, 64, 64};
  localparam int unsigned KIND_WIDTH[KINDS] = '{39, 256, 34, 32, 64, 256, 28, 25, 21};
  localparam int unsigned KIND_X[KINDS] = '{203, 332, 89, 84, 167, 332, 146, 131, 55};
  localparam int unsigned KIND_Y[KINDS] = '{1666, 840, 420, 420, 216, 468, 60, 60, 112};

  // Every macro is costed with the 2 um placement halo on each side, which
  // stops the choice drifting to dozens of tiny macros for large arrays.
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

  // Arrays over 4096 bits go to platform macros in the synthesis build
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
    logic [   PAD_W-1:0] rdata_row  [ROWS];
    logic [MACRO_AW-1:0] macro_addr;
    logic [   ROW_W-1:0] row;
    logic                read;
    logic [   ROW_W-1:0] row_r;
    logic                read_r;
    logic [   WIDTH-1:0] hold_r;

    // Address split
    assign wdata_pad  = PAD_W'(i_wdata);
    assign macro_addr = MACRO_AW'(i_addr);
    assign row        = ROW_W'(i_addr >> MACRO_AW);
    assign read       = i_en && !i_we;

    // Macro array
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic enable;

      assign enable = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (KIND)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          2: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          5: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          6: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          default:
          begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        endcase
      end
    end

    // Read select
    always_ff @(posedge i_clk) begin
      read_r <= read;
      if (read) begin
        row_r <= row;
      end
    end

    // The macro Liberty does not say what rd_out shows after a write or while
    // ce_in is low, so we keep the last read word here as the flops would.
    always_ff @(posedge i_clk) begin
      hold_r <= o_rdata;
    end

    assign o_rdata = read_r ? rdata_row[row_r][WIDTH-1:0] : hold_r;

  end else begin : g_flop

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          o_rdata <= mem[i_addr];
        end
      end
    end

  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> 32'(i_addr) < DEPTH)
  else $error("erd_ram_sp: address %0d out of range", i_addr);
`endif

endmodule
