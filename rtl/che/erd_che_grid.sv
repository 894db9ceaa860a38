// Pilot grid and symbol table. Symbol l puts its pilots on positions
// p = k / SP_SHIFT with p mod 4 = l mod 4, into bank l[2], so a bank and a residue
// class together name exactly one of the last eight symbols. A stored value
// is therefore valid when its symbol's table slot is, and a clear only has to
// drop the eight slot flags.
module erd_che_grid
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192,
    localparam int unsigned GRID_DEPTH = NMAX / 2 + NMAX / 4 + NMAX / 16 + NMAX / 32,
    localparam int unsigned GRID_AW = $clog2(GRID_DEPTH),
    localparam int unsigned SLOTS = 8,
    localparam int unsigned SLOT_IDX_W = 8,
    localparam int unsigned WINDOW_W = 16
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_clear,
    // Scattered pilots
    input  logic                                      i_sp_valid,
    input  car_beat_t                                 i_sp,
    // Only the index, mode, shift and exponent of the tag are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  sym_tag_t                                  i_sp_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [        2:0]                 i_sp_shift,
    input  logic                                      i_cpe_valid,
    input  logic signed [ANGLE_W-1:0]                 i_cpe,
    // Grid read, both banks at one position
    input  logic        [        1:0]                 i_rd_en,
    input  logic        [GRID_AW-1:0]                 i_rd_addr,
    output cplx_t       [        1:0]                 o_rd_data,
    // Symbol table
    output logic        [  SLOTS-1:0]                 o_slot_valid,
    output logic        [  SLOTS-1:0][SLOT_IDX_W-1:0] o_slot_index,
    output logic signed [  SLOTS-1:0][     EXP_W-1:0] o_slot_exponent,
    output logic        [  SLOTS-1:0][  WINDOW_W-1:0] o_slot_window,
    output logic        [  SLOTS-1:0][   ANGLE_W-1:0] o_slot_phase,
    output logic                                      o_busy
);

  // Symbol table
  logic [   SLOTS-1:0]                 slot_valid_r;
  logic [   SLOTS-1:0][SLOT_IDX_W-1:0] slot_index_r;
  logic [   SLOTS-1:0][     EXP_W-1:0] slot_exponent_r;
  logic [   SLOTS-1:0][  WINDOW_W-1:0] slot_window_r;
  logic [   SLOTS-1:0][   ANGLE_W-1:0] slot_phase_r;
  logic [WINDOW_W-1:0]                 window_acc_r;
  logic [ ANGLE_W-1:0]                 phase_acc_r;
  logic [         2:0]                 last_slot_r;
  logic                                in_symbol_r;

  logic [         2:0]                 first_slot;
  logic [WINDOW_W-1:0]                 first_window;

  assign first_slot   = i_sp_tag.index[2:0];
  assign first_window = window_acc_r + WINDOW_W'(i_sp_tag.shift);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      slot_valid_r <= '0;
      window_acc_r <= '0;
      phase_acc_r  <= '0;
      last_slot_r  <= '0;
      in_symbol_r  <= 1'b0;
    end else begin
      if (i_sp_valid && i_sp.first) begin
        slot_valid_r[first_slot] <= 1'b1;
        window_acc_r             <= first_window;
        last_slot_r              <= first_slot;
      end
      if (i_sp_valid) begin
        in_symbol_r <= !i_sp.last;
      end
      if (i_cpe_valid) begin
        phase_acc_r <= phase_acc_r + i_cpe;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sp_valid && i_sp.first) begin
      slot_index_r[first_slot]    <= i_sp_tag.index[SLOT_IDX_W-1:0];
      slot_exponent_r[first_slot] <= i_sp_tag.exponent;
      slot_window_r[first_slot]   <= first_window;
      slot_phase_r[first_slot]    <= phase_acc_r;
    end
    if (i_cpe_valid) begin
      slot_phase_r[last_slot_r] <= phase_acc_r + i_cpe;
    end
  end

  assign o_slot_valid    = slot_valid_r;
  assign o_slot_index    = slot_index_r;
  assign o_slot_exponent = slot_exponent_r;
  assign o_slot_window   = slot_window_r;
  assign o_slot_phase    = slot_phase_r;
  assign o_busy          = in_symbol_r;

  // Position counter, so that no division by the shift is needed
  logic  [GRID_AW-1:0] position_r;
  logic  [GRID_AW-1:0] position;
  logic                bank_r;
  logic                bank;
  mode_e               mode_r;
  mode_e               mode;

  assign position = i_sp.first ? GRID_AW'(i_sp_tag.index[1:0]) : position_r;
  assign bank     = i_sp.first ? i_sp_tag.index[2] : bank_r;
  assign mode     = i_sp.first ? i_sp_tag.mode : mode_r;

  always_ff @(posedge i_clk) begin
    if (i_sp_valid) begin
      position_r <= position + GRID_AW'(4);
      bank_r     <= bank;
      mode_r     <= mode;
    end
  end

  // Grid banks
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic write;

    assign write = i_sp_valid && (bank == 1'(b));

    erd_ram_sp #(
        .WIDTH($bits(cplx_t)),
        .DEPTH(GRID_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   ((write || i_rd_en[b]) && i_rst_n),
        .i_we   (write),
        .i_addr (write ? position : i_rd_addr),
        .i_wdata(i_sp.value),
        .o_rdata(o_rd_data[b])
    );
  end

`ifndef SYNTHESIS
  logic [BIN_W+1:0] expected_carrier;
  logic [      2:0] shift_r;
  logic [      2:0] shift;

  assign shift = i_sp.first ? i_sp_shift : shift_r;
  assign expected_carrier = (BIN_W + 2)'(position) * (BIN_W + 2)'(shift);

  always_ff @(posedge i_clk) begin
    if (i_sp_valid) begin
      shift_r <= shift;
    end
  end

  a_pilot_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sp_valid |-> shift >= 3'd1 && shift <= 3'd4)
  else $error("erd_che: pilot shift %0d", shift);

  a_pilot_carrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sp_valid |-> expected_carrier == (BIN_W + 2)'(i_sp.carrier))
  else
    $error("erd_che: pilot on carrier %0d where %0d was expected", i_sp.carrier, expected_carrier);

  a_pilot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sp_valid |-> 32'(i_sp.carrier) < carriers(
      mode
  ))
  else $error("erd_che: pilot carrier %0d beyond the band", i_sp.carrier);

  a_pilot_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sp_valid |-> i_sp.first == !in_symbol_r)
  else $error("erd_che: pilot first flag out of order");

  // Every position of the class must be written, or a slot flag would
  // cover stale values
  a_pilot_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sp_valid && i_sp.last |-> 32'(i_sp.carrier) + 4 * 32'(shift) >= carriers(
      mode
  ))
  else $error("erd_che: pilot symbol ends early at carrier %0d", i_sp.carrier);

  a_pilot_exponent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sp_valid && i_sp.first |-> i_sp.exponent == i_sp_tag.exponent)
  else $error("erd_che: pilot exponent differs from the symbol exponent");

  a_cpe_outside_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpe_valid |-> !in_symbol_r && !i_sp_valid)
  else $error("erd_che: common phase inside a pilot symbol");

  a_read_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sp_valid |-> i_rd_en == '0)
  else $error("erd_che: pilot write during an estimate");
`endif

endmodule
