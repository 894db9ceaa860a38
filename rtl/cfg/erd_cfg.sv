module erd_cfg
  import erd_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // APB4
    input  logic                         i_psel,
    input  logic                         i_penable,
    input  logic                         i_pwrite,
    input  logic        [    APB_AW-1:0] i_paddr,
    input  logic        [    APB_DW-1:0] i_pwdata,
    input  logic        [           3:0] i_pstrb,
    output logic        [    APB_DW-1:0] o_prdata,
    output logic                         o_pready,
    output logic                         o_pslverr,
    output logic                         o_irq,
    // Banks
    output cfg_bank_t   [           1:0] o_bank,
    output cfg_sel_t                     o_sel,
    output logic                         o_enable,
    output logic                         o_restart,
    input  logic                         i_boundary,
    input  logic                         i_timing_valid,
    input  hold_t                        i_hold,
    // Carrier-map RAM
    input  logic                         i_map_rd_en,
    input  logic                         i_map_rd_bank,
    input  logic        [    MAP_AW-1:0] i_map_rd_addr,
    output logic        [     BIN_W-1:0] o_map_rd_data,
    // Interpolator coefficients
    input  logic        [           1:0] i_coef_set,
    input  logic        [           1:0] i_coef_phase,
    input  logic        [           2:0] i_coef_tap,
    output logic signed [    COEF_W-1:0] o_coef,
    // Status and events
    input  acq_status_t                  i_acq_status,
    input  logic                         i_pwr_ready,
    input  event_t                       i_event
);
endmodule
