// Commit atomicity of erd_cfg, checked from its ports against a model of the
// commit rule. Assertions come once in the single-expression form that Yosys
// reads and once as concurrent SVA for Verilator.
module erd_cfg_props
  import erd_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_psel,
    input logic                   i_penable,
    input logic                   i_pwrite,
    input logic      [APB_AW-1:0] i_paddr,
    input logic      [APB_DW-1:0] i_pwdata,
    input logic      [       3:0] i_pstrb,
    input logic                   i_pready,
    input logic                   i_pslverr,
    input cfg_bank_t [       1:0] i_bank,
    input cfg_sel_t               i_sel,
    input logic                   i_boundary,
    input logic                   i_timing_valid,
    input hold_t                  i_hold
);

  // APB decode
  logic transfer;
  logic write;
  logic commit_request;
  logic shadow_address;
  logic map_address;
  logic map_written;

  assign transfer = i_psel && i_penable && i_pready;
  assign write = transfer && i_pwrite;
  assign commit_request = write && i_paddr == REG_COMMIT && i_pstrb == 4'hF && i_pwdata[0];
  assign map_address = i_paddr[11] && i_paddr[1:0] == 2'b00;
  assign map_written = write && map_address && !i_pslverr;

  always_comb begin
    shadow_address = 1'b0;
    if (i_paddr[1:0] == 2'b00) begin
      shadow_address = (i_paddr >= REG_MODE && i_paddr <= REG_TRK) ||
          (i_paddr >= REG_RATIO && i_paddr <= REG_RATIO + 12'h8) ||
          (i_paddr >= REG_RECIP && i_paddr <= REG_RECIP + 12'h8) ||
          (i_paddr >= REG_GAIN && i_paddr <= REG_GAIN + 12'h2C);
    end
  end

  // Commit rule
  logic pending_r;
  logic map_dirty_r;
  logic commit_due;

  assign commit_due = (pending_r || commit_request) && !i_hold.bank[!i_sel.bank] &&
      (i_boundary || !i_timing_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r   <= 1'b0;
      map_dirty_r <= 1'b0;
    end else if (commit_due) begin
      pending_r   <= 1'b0;
      map_dirty_r <= 1'b0;
    end else begin
      pending_r   <= pending_r || commit_request;
      map_dirty_r <= map_dirty_r || map_written;
    end
  end

  // Previous clock
  logic started_r = 1'b0;
  logic run_r;
  logic due_r;
  logic dirty_r;
  cfg_sel_t sel_r;
  cfg_bank_t [1:0] bank_r;
  hold_t hold_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    run_r     <= i_rst_n;
    due_r     <= commit_due;
    dirty_r   <= map_dirty_r;
    sel_r     <= i_sel;
    bank_r    <= i_bank;
    hold_r    <= i_hold;
  end

  logic after_reset;
  logic after_run;
  cfg_sel_t sel_taken;

  assign after_reset = started_r && !run_r;
  assign after_run   = started_r && run_r;

  always_comb begin
    sel_taken          = sel_r;
    sel_taken.bank     = !sel_r.bank;
    sel_taken.epoch    = sel_r.epoch + 1'b1;
    sel_taken.map_bank = sel_r.map_bank ^ dirty_r;
  end

`ifdef FORMAL
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  a_sel_reset :
  assert property (@(posedge i_clk) !after_reset || i_sel == '0);

  a_sel_only_at_commit :
  assert property (@(posedge i_clk) !(after_run && !due_r) || i_sel == sel_r);

  a_commit_step :
  assert property (@(posedge i_clk) !(after_run && due_r) || i_sel == sel_taken);

  a_bank_0_kept :
  assert property (@(posedge i_clk)
      !(after_run && (!due_r || !sel_r.bank || hold_r.bank[0])) || i_bank[0] == bank_r[0]);

  a_bank_1_kept :
  assert property (@(posedge i_clk)
      !(after_run && (!due_r || sel_r.bank || hold_r.bank[1])) || i_bank[1] == bank_r[1]);

  a_pending_refuses :
  assert property (@(posedge i_clk)
      !(i_rst_n && write && (shadow_address || map_address) && pending_r) || i_pslverr);

  a_map_write_free :
  assert property (@(posedge i_clk) !(i_rst_n && map_written) || !i_hold.map_bank[!i_sel.map_bank]);
`else
  a_sel_reset :
  assert property (@(posedge i_clk) after_reset |-> i_sel == '0)
  else $error("erd_cfg_props: selection not cleared by reset");

  a_sel_only_at_commit :
  assert property (@(posedge i_clk) after_run && !due_r |-> i_sel == sel_r)
  else $error("erd_cfg_props: selection changed without a commit");

  a_commit_step :
  assert property (@(posedge i_clk) after_run && due_r |-> i_sel == sel_taken)
  else $error("erd_cfg_props: commit did not move bank, epoch and map bank together");

  a_bank_0_kept :
  assert property (@(posedge i_clk)
      after_run && (!due_r || !sel_r.bank || hold_r.bank[0]) |-> i_bank[0] == bank_r[0])
  else $error("erd_cfg_props: bank 0 written while active, held or without a commit");

  a_bank_1_kept :
  assert property (@(posedge i_clk)
      after_run && (!due_r || sel_r.bank || hold_r.bank[1]) |-> i_bank[1] == bank_r[1])
  else $error("erd_cfg_props: bank 1 written while active, held or without a commit");

  a_pending_refuses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write && (shadow_address || map_address) && pending_r |-> i_pslverr)
  else $error("erd_cfg_props: shadow or map write accepted while a commit is pending");

  a_map_write_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      map_written |-> !i_hold.map_bank[!i_sel.map_bank])
  else $error("erd_cfg_props: map write into a held bank");
`endif

endmodule
