// erd_cfg with its commit properties
module erd_cfg_formal
  import erd_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_psel,
    input  logic                     i_penable,
    input  logic                     i_pwrite,
    input  logic        [APB_AW-1:0] i_paddr,
    input  logic        [APB_DW-1:0] i_pwdata,
    input  logic        [       3:0] i_pstrb,
    output logic        [APB_DW-1:0] o_prdata,
    output logic                     o_pready,
    output logic                     o_pslverr,
    output logic                     o_irq,
    output cfg_bank_t   [       1:0] o_bank,
    output cfg_sel_t                 o_sel,
    output logic                     o_enable,
    output logic                     o_restart,
    output logic                     o_sleep,
    output logic                     o_pwr_off,
    input  logic                     i_boundary,
    input  logic                     i_timing_valid,
    input  hold_t                    i_hold,
    input  logic                     i_map_rd_en,
    input  logic                     i_map_rd_bank,
    input  logic        [MAP_AW-1:0] i_map_rd_addr,
    output logic        [ BIN_W-1:0] o_map_rd_data,
    input  logic        [       1:0] i_coef_set,
    input  logic        [       1:0] i_coef_phase,
    input  logic        [       2:0] i_coef_tap,
    output logic signed [COEF_W-1:0] o_coef,
    input  acq_status_t              i_acq_status,
    input  trk_status_t              i_trk_status,
    input  logic                     i_pwr_ready,
    input  event_t                   i_event
);

  erd_cfg u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .o_prdata      (o_prdata),
      .o_pready      (o_pready),
      .o_pslverr     (o_pslverr),
      .o_irq         (o_irq),
      .o_bank        (o_bank),
      .o_sel         (o_sel),
      .o_enable      (o_enable),
      .o_restart     (o_restart),
      .o_sleep       (o_sleep),
      .o_pwr_off     (o_pwr_off),
      .i_boundary    (i_boundary),
      .i_timing_valid(i_timing_valid),
      .i_hold        (i_hold),
      .i_map_rd_en   (i_map_rd_en),
      .i_map_rd_bank (i_map_rd_bank),
      .i_map_rd_addr (i_map_rd_addr),
      .o_map_rd_data (o_map_rd_data),
      .i_coef_shift  (3'd3),
      .i_coef_set    (i_coef_set),
      .i_coef_phase  (i_coef_phase),
      .i_coef_tap    (i_coef_tap),
      .o_coef        (o_coef),
      .i_acq_status  (i_acq_status),
      .i_trk_status  (i_trk_status),
      .i_pwr_ready   (i_pwr_ready),
      .i_out_held    (1'b0),
      .i_event       (i_event)
  );

  erd_cfg_props u_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .i_prdata      (o_prdata),
      .i_pready      (o_pready),
      .i_pslverr     (o_pslverr),
      .i_irq         (o_irq),
      .i_bank        (o_bank),
      .i_sel         (o_sel),
      .i_enable      (o_enable),
      .i_restart     (o_restart),
      .i_sleep       (o_sleep),
      .i_pwr_off     (o_pwr_off),
      .i_boundary    (i_boundary),
      .i_timing_valid(i_timing_valid),
      .i_hold        (i_hold),
      .i_event       (i_event)
  );

`ifdef FORMAL
  // Induction strengthening, tying the model to the registers it mirrors
  a_model_pending :
  assert property (@(posedge i_clk) !i_rst_n || u_props.pending_r == u_dut.pending_r);

  a_model_map_dirty :
  assert property (@(posedge i_clk) !i_rst_n || u_props.map_dirty_r == u_dut.u_commit.map_dirty_r);

  a_model_irq_status :
  assert property (@(posedge i_clk) !i_rst_n || u_props.irq_status_r == u_dut.irq_status_r);

  a_model_irq_mask :
  assert property (@(posedge i_clk) !i_rst_n || u_props.irq_mask_r == u_dut.irq_mask_r);

  a_model_count :
  assert property (@(posedge i_clk) !i_rst_n || u_props.count_r == u_dut.count_r);
`endif

endmodule
