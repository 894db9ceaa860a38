  // Port invariants of erd_top, included in erd_tb_top

  wire rst_n = tb_if.rst_n;

  // AXI4-Stream: a presented beat stays, unchanged, until it transfers. Only reset ends it.
  property p_out_stable;
    @(posedge clk) disable iff (!rst_n)
      tb_if.m_tvalid && !tb_if.m_tready |=> tb_if.m_tvalid &&
        $stable(
        tb_if.m_tdata
    ) && $stable(
        tb_if.m_tuser
    ) && $stable(
        tb_if.m_tlast
    );
  endproperty
  a_out_stable :
  assert property (p_out_stable)
  else tb_error("output beat changed or withdrawn before it was accepted");

  // Outputs settle during the first reset cycle, so idle is checked from the second on. On the
  // very first edge $past reads an uninitialized value, so that edge is left out explicitly.
  bit clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  a_reset_idle :
  assert property (@(posedge clk) !rst_n && clocked && $past(
      !rst_n
  ) |-> !tb_if.m_tvalid && !tb_if.irq && !tb_if.pready && tb_if.pwr_req == {PWR_GROUPS{PWR_OFF}}
      && !tb_if.retune_req)
  else tb_error("an output is not idle in reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {tb_if.m_tvalid, tb_if.pready, tb_if.irq, tb_if.pwr_req, tb_if.retune_req}
  ))
  else tb_error("X on a control output");

  bit retune_expected;

  a_no_retune :
  assert property (@(posedge clk) disable iff (!rst_n || retune_expected) !tb_if.retune_req)
  else tb_error("o_retune_req raised");

  a_pready :
  assert property (@(posedge clk) disable iff (!rst_n) tb_if.psel && tb_if.penable |-> tb_if.pready)
  else tb_error("APB wait state");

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
    else tb_error($sformatf("power group %0d request changed before its acknowledge", g));

    a_request_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        tb_if.pwr_req[g] inside {PWR_OFF, PWR_RET, PWR_ON})
    else tb_error($sformatf("power group %0d requests an undefined state", g));
  end
