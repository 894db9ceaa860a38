// Commit atomicity, interrupts, counters and control of erd_cfg, checked from
// its ports against a model of the register rules. Assertions come once in the
// single-expression form that Yosys reads and once as concurrent SVA for Verilator.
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
    input logic      [APB_DW-1:0] i_prdata,
    input logic                   i_pready,
    input logic                   i_pslverr,
    input logic                   i_irq,
    input cfg_bank_t [       1:0] i_bank,
    input cfg_sel_t               i_sel,
    input logic                   i_enable,
    input logic                   i_restart,
    input logic                   i_sleep,
    input logic                   i_pwr_off,
    input logic                   i_boundary,
    input logic                   i_timing_valid,
    input hold_t                  i_hold,
    input event_t                 i_event
);

  localparam int unsigned IRQ_W = EVENTS + 1;

  // APB decode
  logic transfer;
  logic write;
  logic commit_request;
  logic shadow_address;
  logic map_address;
  logic map_written;
  logic accepted;
  logic read_ok;
  logic read_only_address;
  logic count_address;
  logic [3:0] count_index;

  assign transfer = i_psel && i_penable && i_pready;
  assign accepted = write && !i_pslverr;
  assign read_ok = transfer && !i_pwrite && !i_pslverr;
  assign read_only_address = i_paddr == REG_ID || i_paddr == REG_STATUS ||
      i_paddr == REG_CFO_EST || i_paddr == REG_TIMING_EST || i_paddr == REG_INT_EST ||
      i_paddr == REG_SCO_EST || i_paddr == REG_DELAY_EST || i_paddr == REG_DETECT;
  assign count_index = i_paddr[5:2];
  assign count_address = i_paddr[11:6] == REG_COUNT[11:6] && i_paddr[1:0] == 2'b00 &&
      32'(count_index) < EVENTS;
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

  // Interrupt, counter and control rules. The restart event also arrives from
  // the block's own o_restart, in the same clock as a commit's restart would.
  event_t events;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_mask_r;
  logic irq_r;
  logic [2:0] ctrl_r;
  logic [EVENTS-1:0][COUNT_W-1:0] count_r;

  always_comb begin
    events = i_event;
    events.restart = i_event.restart || i_restart;
  end

  assign irq_set   = {commit_due, events};
  assign irq_clear = (accepted && i_paddr == REG_IRQ_STATUS) ? i_pwdata[IRQ_W-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_mask_r   <= '0;
      irq_r        <= 1'b0;
      ctrl_r       <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      irq_r        <= |(irq_status_r & irq_mask_r);
      if (accepted && i_paddr == REG_IRQ_MASK) begin
        irq_mask_r <= i_pwdata[IRQ_W-1:0];
      end
      if (accepted && i_paddr == REG_CTRL) begin
        ctrl_r <= i_pwdata[2:0];
      end
    end
  end

  for (genvar e = 0; e < EVENTS; e++) begin : g_count
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[e] <= '0;
      end else if (accepted && count_address && 32'(count_index) == e) begin
        count_r[e] <= COUNT_W'(events[e]);
      end else if (events[e] && count_r[e] != '1) begin
        count_r[e] <= count_r[e] + 1'b1;
      end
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

  a_read_only_refuses :
  assert property (@(posedge i_clk) !(i_rst_n && write && read_only_address) || i_pslverr);

  a_irq_status_read :
  assert property (@(posedge i_clk)
      !(i_rst_n && read_ok && i_paddr == REG_IRQ_STATUS) || i_prdata == APB_DW'(irq_status_r));

  a_irq_mask_read :
  assert property (@(posedge i_clk)
      !(i_rst_n && read_ok && i_paddr == REG_IRQ_MASK) || i_prdata == APB_DW'(irq_mask_r));

  a_count_read :
  assert property (@(posedge i_clk)
      !(i_rst_n && read_ok && count_address) || i_prdata == APB_DW'(count_r[count_index]));

  a_count_write_clears :
  assert property (@(posedge i_clk) !(i_rst_n && write && count_address) || !i_pslverr ||
      i_pstrb != 4'hF);

  a_irq_out :
  assert property (@(posedge i_clk) !started_r || i_irq == irq_r);

  a_ctrl_out :
  assert property (@(posedge i_clk) !started_r || {i_pwr_off, i_sleep, i_enable} == ctrl_r);

  a_ctrl_read :
  assert property (@(posedge i_clk)
      !(i_rst_n && read_ok && i_paddr == REG_CTRL) || i_prdata == APB_DW'(ctrl_r));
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

  a_read_only_refuses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write && read_only_address |-> i_pslverr)
  else $error("erd_cfg_props: write to a read-only register accepted");

  a_irq_status_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_ok && i_paddr == REG_IRQ_STATUS |-> i_prdata == APB_DW'(irq_status_r))
  else $error("erd_cfg_props: IRQ_STATUS read 0x%0h, model 0x%0h", i_prdata, irq_status_r);

  a_irq_mask_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_ok && i_paddr == REG_IRQ_MASK |-> i_prdata == APB_DW'(irq_mask_r))
  else $error("erd_cfg_props: IRQ_MASK read 0x%0h, model 0x%0h", i_prdata, irq_mask_r);

  a_count_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_ok && count_address |-> i_prdata == APB_DW'(count_r[count_index]))
  else
    $error(
        "erd_cfg_props: COUNT %0d read %0d, model %0d", count_index, i_prdata, count_r[count_index]
    );

  a_count_write_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write && count_address && i_pstrb == 4'hF |-> !i_pslverr)
  else $error("erd_cfg_props: COUNT write refused");

  a_irq_out :
  assert property (@(posedge i_clk) started_r |-> i_irq == irq_r)
  else $error("erd_cfg_props: o_irq %0d, model %0d", i_irq, irq_r);

  a_ctrl_out :
  assert property (@(posedge i_clk) started_r |-> {i_pwr_off, i_sleep, i_enable} == ctrl_r)
  else $error("erd_cfg_props: CTRL outputs differ from the last accepted write");

  a_ctrl_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_ok && i_paddr == REG_CTRL |-> i_prdata == APB_DW'(ctrl_r))
  else $error("erd_cfg_props: CTRL read 0x%0h, model 0x%0h", i_prdata, ctrl_r);
`endif

endmodule
