// erd_sbm_pwr with its handshake properties
module erd_sbm_pwr_formal
  import erd_pkg::*;
#(
    parameter int unsigned PWR_TIMEOUT_CLKS = 4096,
    parameter int unsigned OUT_WAIT_CLKS    = 1 << 17
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_sleep,
    input  logic                       i_off,
    input  logic                       i_out_empty,
    input  logic                       i_out_taken,
    output logic [PWR_GROUPS-1:0][1:0] o_pwr_req,
    input  logic [PWR_GROUPS-1:0][1:0] i_pwr_ack,
    output logic                       o_pwr_ready,
    output logic                       o_pwr_down,
    output logic                       o_sbm_on,
    output logic                       o_out_purge,
    output logic                       o_out_held,
    output logic                       o_ev_pwr_timeout
);

  erd_sbm_pwr #(
      .PWR_TIMEOUT_CLKS(PWR_TIMEOUT_CLKS),
      .OUT_WAIT_CLKS   (OUT_WAIT_CLKS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sleep         (i_sleep),
      .i_off           (i_off),
      .i_out_empty     (i_out_empty),
      .i_out_taken     (i_out_taken),
      .o_pwr_req       (o_pwr_req),
      .i_pwr_ack       (i_pwr_ack),
      .o_pwr_ready     (o_pwr_ready),
      .o_pwr_down      (o_pwr_down),
      .o_sbm_on        (o_sbm_on),
      .o_out_purge     (o_out_purge),
      .o_out_held      (o_out_held),
      .o_ev_pwr_timeout(o_ev_pwr_timeout)
  );

  erd_sbm_pwr_props #(
      .OUT_WAIT_CLKS(OUT_WAIT_CLKS)
  ) u_props (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sleep         (i_sleep),
      .i_off           (i_off),
      .i_out_empty     (i_out_empty),
      .i_out_taken     (i_out_taken),
      .i_pwr_req       (o_pwr_req),
      .i_pwr_ack       (i_pwr_ack),
      .i_pwr_ready     (o_pwr_ready),
      .i_pwr_down      (o_pwr_down),
      .i_out_purge     (o_out_purge),
      .i_out_held      (o_out_held),
      .i_ev_pwr_timeout(o_ev_pwr_timeout)
  );

`ifdef FORMAL
  // Induction strengthening, tying the model to the registers it mirrors
  a_model_sync :
  assert property (@(posedge i_clk) !u_props.started_r || u_props.ack_seen == u_dut.ack_sync);

  a_model_ack_last :
  assert property (@(posedge i_clk)
      !(u_props.after_run && i_rst_n) || u_props.ack_r == u_dut.ack_last_r);

  a_timer_range :
  assert property (@(posedge i_clk) !u_props.started_r || 32'(u_dut.timer_r) <= PWR_TIMEOUT_CLKS);

  a_out_wait_range :
  assert property (@(posedge i_clk)
      !u_props.started_r || 32'(u_dut.out_wait_r) <= 32'(u_props.idle_r));

  a_model_expired :
  assert property (@(posedge i_clk) !u_props.started_r || u_props.expired == u_dut.out_expired_r);

  a_group_range :
  assert property (@(posedge i_clk) !u_props.started_r || 32'(u_dut.group_r) < PWR_GROUPS);

  a_event_saturates :
  assert property (@(posedge i_clk)
      !(u_props.started_r && o_ev_pwr_timeout) || 32'(u_dut.timer_r) == PWR_TIMEOUT_CLKS);

  a_model_timed_out :
  assert property (@(posedge i_clk)
      !(u_props.after_run && i_rst_n && u_props.timed_out_r && !u_props.wait_moved_r)
      || 32'(u_dut.timer_r) == PWR_TIMEOUT_CLKS
      || (u_dut.timer_r == '0 && o_pwr_req != u_props.req_r));
`endif

endmodule
