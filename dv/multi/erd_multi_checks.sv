// Port rules of one branch as the interface specification states them
module erd_multi_checks
  import erd_pkg::*;
  import erd_tb_pkg::*;
#(
    parameter int BRANCH = 0
) (
    erd_tb_if tb_if
);
  wire clk = tb_if.clk;
  wire rst_n = tb_if.rst_n;

  // The first edge has no past, and the outputs still hold their initial values there
  bit  clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // Output beat held until accepted
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tb_if.m_tvalid && !tb_if.m_tready |=> tb_if.m_tvalid && $stable(
      {tb_if.m_tdata, tb_if.m_tuser, tb_if.m_tlast}
  ))
  else tb_error($sformatf("branch %0d: output beat changed before it was accepted", BRANCH));

  // Outputs idle from the second clock of reset
  a_reset_idle :
  assert property (@(posedge clk) clocked && !rst_n && $past(
      !rst_n
  ) |-> !tb_if.m_tvalid && !tb_if.irq && !tb_if.pready && tb_if.pwr_req == {PWR_GROUPS{PWR_OFF}}
      && !tb_if.retune_req)
  else tb_error($sformatf("branch %0d: an output is not idle in reset", BRANCH));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tb_if.m_tvalid, tb_if.pready, tb_if.irq, tb_if.pwr_req, tb_if.retune_req}
  ))
  else tb_error($sformatf("branch %0d: X on a control output", BRANCH));

  // Only the scanning branch of a scan run may ask for a retune
  bit retune_allowed = 1'b0;
  initial begin
    int scan;
    int scan_branch;
    if (!$value$plusargs("SCAN=%d", scan)) scan = 0;
    if (!$value$plusargs("SCAN_BRANCH=%d", scan_branch)) scan_branch = 1;
    retune_allowed = scan != 0 && scan_branch == BRANCH;
  end

  a_no_retune :
  assert property (@(posedge clk) disable iff (!rst_n) !retune_allowed |-> !tb_if.retune_req)
  else tb_error($sformatf("branch %0d: o_retune_req raised outside a scan", BRANCH));

  // Tuner handshake, four phases. The acknowledge is asynchronous, so the request must have seen
  // it settled for the two clocks of a synchronizer.
  a_retune_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      tb_if.retune_req
  ) |-> !$past(
      tb_if.retune_ack
  ) && !$past(
      tb_if.retune_ack, 2
  ))
  else tb_error($sformatf("branch %0d: retune request rose with the acknowledge high", BRANCH));

  a_retune_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      tb_if.retune_req
  ) |-> $past(
      tb_if.retune_ack
  ) && $past(
      tb_if.retune_ack, 2
  ))
  else tb_error($sformatf("branch %0d: retune request fell before the acknowledge", BRANCH));

  // Tuner model side
  a_ack_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      tb_if.retune_ack
  ) |-> $past(
      tb_if.retune_req
  ))
  else tb_error($sformatf("branch %0d: tuner acknowledged no request", BRANCH));

  a_ack_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      tb_if.retune_ack
  ) |-> !$past(
      tb_if.retune_req
  ))
  else tb_error($sformatf("branch %0d: tuner dropped the acknowledge early", BRANCH));

  a_pready :
  assert property (@(posedge clk) disable iff (!rst_n) tb_if.psel && tb_if.penable |-> tb_if.pready)
  else tb_error($sformatf("branch %0d: APB wait state", BRANCH));

  // Power requests change only once acknowledged, and never ask for an undefined state
  for (genvar g = 0; g < PWR_GROUPS; g++) begin : g_power
    a_request_settled :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && tb_if.pwr_req[g] != $past(
        tb_if.pwr_req[g]
    ) |-> $past(
        tb_if.pwr_ack[g]
    ) == $past(
        tb_if.pwr_req[g]
    ))
    else
      tb_error($sformatf(
               "branch %0d: power group %0d request changed before its acknowledge", BRANCH, g));

    a_request_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        tb_if.pwr_req[g] inside {PWR_OFF, PWR_RET, PWR_ON})
    else tb_error($sformatf("branch %0d: power group %0d requests an undefined state", BRANCH, g));
  end
endmodule
