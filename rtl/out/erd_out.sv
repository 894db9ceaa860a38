module erd_out
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // Equalized carriers
    input  logic                  i_valid,
    input  eq_beat_t              i_beat,
    input  sym_tag_t              i_tag,
    // Output stream
    output logic                  o_tvalid,
    input  logic                  i_tready,
    output logic [AXIS_OUT_W-1:0] o_tdata,
    output logic                  o_tuser,
    output logic                  o_tlast,
    output logic                  o_ev_drop,
    output hold_t                 o_hold
);
endmodule
