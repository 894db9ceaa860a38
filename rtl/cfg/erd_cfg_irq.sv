// Interrupt status and mask, and the saturating event counters
module erd_cfg_irq
  import erd_pkg::*;
#(
    parameter int unsigned IRQ_W = EVENTS + 1
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  event_t                           i_event,
    input  logic                             i_restart,
    input  logic                             i_commit_take,
    input  logic                             i_status_wr_en,
    input  logic                             i_mask_wr_en,
    input  logic                             i_count_wr_en,
    input  logic   [       3:0]              i_count_index,
    input  logic   [ IRQ_W-1:0]              i_wdata,
    output logic   [ IRQ_W-1:0]              o_status,
    output logic   [ IRQ_W-1:0]              o_mask,
    output logic   [EVENTS-1:0][COUNT_W-1:0] o_count,
    output logic                             o_irq
);

  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_mask_r;
  logic irq_r;
  logic [EVENTS-1:0][COUNT_W-1:0] count_r;

  event_t event_in;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  // The top level also feeds o_restart back as an event, and both arrive in
  // the same cycle, so the restart is counted once.
  always_comb begin
    event_in = i_event;
    event_in.restart = i_event.restart || i_restart;
  end

  assign irq_set   = {i_commit_take, event_in};
  assign irq_clear = i_status_wr_en ? i_wdata : '0;

  // Status and mask
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      irq_r <= |(irq_status_r & irq_mask_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_mask_r <= '0;
    end else if (i_mask_wr_en) begin
      irq_mask_r <= i_wdata;
    end
  end

  // Event counters
  for (genvar e = 0; e < EVENTS; e++) begin : g_count
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[e] <= '0;
      end else if (i_count_wr_en && 32'(i_count_index) == e) begin
        count_r[e] <= COUNT_W'(event_in[e]);
      end else if (event_in[e] && count_r[e] != '1) begin
        count_r[e] <= count_r[e] + 1'b1;
      end
    end
  end

  // Outputs
  assign o_status = irq_status_r;
  assign o_mask = irq_mask_r;
  assign o_count = count_r;
  assign o_irq = irq_r;

`ifndef SYNTHESIS
  // Sticky status bits, an event wins over its own clear
  a_irq_set_sticks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |irq_set |=> ($past(
      irq_set
  ) & irq_status_r) == $past(
      irq_set
  ))
  else $error("erd_cfg_irq: event bit lost in IRQ_STATUS");

  a_commit_done_bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_take |=> irq_status_r[EVENTS])
  else $error("erd_cfg_irq: commit taken without COMMIT_DONE");
`endif

endmodule
