// erd_acq_scan with its restore and handshake properties
module erd_acq_ctx_formal
  import erd_pkg::*;
#(
    parameter  int unsigned NMAX         = 2048,
    parameter  int unsigned TIMEOUT_CLKS = 1 << 18,
    localparam int unsigned POS_W        = $clog2(NMAX + NMAX / 4)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_park,
    input  logic                        i_restore,
    input  logic                        i_slot,
    input  logic                        i_stop,
    input  logic                        i_tracking,
    input  logic                        i_parked,
    input  logic                        i_boundary,
    input  logic                        i_dropout,
    input  logic                        i_fft_idle,
    input  logic                        i_drain_done,
    input  logic                        i_retune_ack,
    input  logic                        i_sco_batch,
    input  logic                        i_data_held,
    input  logic signed [  PHASE_W-1:0] i_freq_acq,
    input  logic        [    POS_W-1:0] i_pos,
    input  logic        [         23:0] i_clocks8,
    input  logic        [SYM_IDX_W-1:0] i_index,
    output logic                        o_retune_req,
    output logic                        o_restore_load,
    output logic                        o_timer_load,
    output logic                        o_ev_retune_timeout
);

  logic park_start;
  logic park_drained;
  logic restore_start;
  logic tuner_wait;
  logic busy;
  logic [1:0] valid;
  logic load_sco_batch;
  logic load_data_held;

  erd_acq_scan #(
      .NMAX        (NMAX),
      .TIMEOUT_CLKS(TIMEOUT_CLKS)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_park             (i_park),
      .i_restore          (i_restore),
      .i_slot             (i_slot),
      .i_stop             (i_stop),
      .i_tracking         (i_tracking),
      .i_parked           (i_parked),
      .i_boundary         (i_boundary),
      .o_watch            (),
      .i_dropout          (i_dropout),
      .o_dropped          (),
      .i_fft_idle         (i_fft_idle),
      .o_drain            (),
      .i_drain_done       (i_drain_done),
      .o_retune_req       (o_retune_req),
      .i_retune_ack       (i_retune_ack),
      .i_freq_acq         (i_freq_acq),
      .i_freq_trk         (i_freq_acq),
      .i_ratio_adj        (i_freq_acq),
      .i_gear             (i_slot),
      .i_sco_batch        (i_sco_batch),
      .i_data_held        (i_data_held),
      .i_mode             (MODE_2K),
      .i_guard            (GUARD_1_8),
      .i_theta            (i_pos),
      .i_pos              (i_pos),
      .i_clocks8          (i_clocks8),
      .i_index            (i_index),
      .o_park_start       (park_start),
      .o_park_drained     (park_drained),
      .o_park_stopped     (),
      .o_parking          (),
      .o_scan_cold        (),
      .o_restore_start    (restore_start),
      .o_restore_load     (o_restore_load),
      .o_timer_load       (o_timer_load),
      .o_tuner_wait       (tuner_wait),
      .o_load_freq_acq    (),
      .o_load_freq_trk    (),
      .o_load_ratio_adj   (),
      .o_load_gear        (),
      .o_load_sco_batch   (load_sco_batch),
      .o_load_data_held   (load_data_held),
      .o_load_mode        (),
      .o_load_guard       (),
      .o_load_theta       (),
      .o_load_pos         (),
      .o_load_clocks8     (),
      .o_load_index       (),
      .o_restored         (),
      .o_ready            (),
      .o_busy             (busy),
      .o_valid            (valid),
      .o_last_slot        (),
      .o_ev_retune_timeout(o_ev_retune_timeout)
  );

  erd_acq_ctx_props u_props (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_parked       (i_parked),
      .i_stop         (i_stop),
      .i_park_start   (park_start),
      .i_park_drained (park_drained),
      .i_restore_start(restore_start),
      .i_tuner_wait   (tuner_wait),
      .i_busy         (busy),
      .i_valid        (valid),
      .i_retune_req   (o_retune_req),
      .i_retune_ack   (i_retune_ack),
      .i_restore_load (o_restore_load),
      .i_timer_load   (o_timer_load),
      .i_ev_timeout   (o_ev_retune_timeout),
      .i_slot         (i_slot),
      .i_sco_batch    (i_sco_batch),
      .i_data_held    (i_data_held),
      .i_load_sco_batch(load_sco_batch),
      .i_load_data_held(load_data_held)
  );

`ifdef FORMAL
  // The property module finds the end of a handshake from the ports alone.
  // State 5 is SCN_PARK_DROP and state 7 SCN_RESTORE_DROP.
  a_handshake_over_is_drop :
  assert property (@(posedge i_clk) !u_props.after_run ||
      u_props.handshake_over == (u_dut.state_r == 3'd5 || u_dut.state_r == 3'd7));

  // One timeout per edge of the handshake, as the unit checks it in simulation
  logic req_q;
  logic [2:0] state_q;
  logic raised_r;
  logic moved;

  assign moved = u_dut.req_r != req_q || u_dut.state_r != state_q;

  always_ff @(posedge i_clk) begin
    req_q   <= u_dut.req_r;
    state_q <= u_dut.state_r;
    if (!i_rst_n) begin
      raised_r <= 1'b0;
    end else if (o_ev_retune_timeout) begin
      raised_r <= 1'b1;
    end else if (moved) begin
      raised_r <= 1'b0;
    end
  end

  a_timeout_once :
  assert property (@(posedge i_clk) !u_props.after_run || !o_ev_retune_timeout || !raised_r || moved);
`endif

endmodule
