  // SRAM power controller in a clock domain of its own, included in erd_tb_top

  // Each request bit passes its own two-flop synchronizer, and a bit that changes waits one
  // more clock at random, as a metastable first flop can make it. The controller acts on every
  // new value it samples, so a request whose bits move together must only ever show its old
  // or its new state.
  localparam int unsigned POWER_SYNC_PERIOD_PS = 4_700;

  logic [PWR_GROUPS-1:0][1:0] power_sync_first;
  logic [PWR_GROUPS-1:0][1:0] power_sync_second;
  logic [PWR_GROUPS-1:0][1:0] power_sync_seen;
  logic [PWR_GROUPS-1:0][1:0] power_sync_late;
  logic [1:0] power_driven_old[PWR_GROUPS];
  logic [1:0] power_driven_new[PWR_GROUPS];
  logic [1:0] power_ack_value[PWR_GROUPS];
  int power_ack_wait[PWR_GROUPS] = '{default: 0};
  int power_samples[PWR_GROUPS] = '{default: 0};
  int power_entered[PWR_GROUPS][4] = '{default: 0};
  int power_foreign = 0;
  longint power_sync_phase;

  task automatic start_power_sync();
    fork
      power_sync_driven();
      power_sync_clock();
    join_none
  endtask

  // The block's request as driven, per group: the current and the previous state
  task automatic power_sync_driven();
    @(posedge tb_if.rst_n);
    forever begin
      @(tb_if.pwr_req or tb_if.rst_n);
      for (int g = 0; g < PWR_GROUPS; g++) begin
        if (tb_if.rst_n !== 1'b1) begin
          power_driven_old[g] = tb_if.pwr_req[g];
          power_driven_new[g] = tb_if.pwr_req[g];
        end else if (tb_if.pwr_req[g] !== power_driven_new[g]) begin
          power_driven_old[g] = power_driven_new[g];
          power_driven_new[g] = tb_if.pwr_req[g];
        end
      end
    end
  endtask

  function automatic bit power_sync_idle();
    for (int g = 0; g < PWR_GROUPS; g++)
      if (power_sync_first[g] !== tb_if.pwr_req[g] || power_sync_second[g] !== power_sync_first[g] ||
          power_sync_seen[g] !== power_sync_second[g] || power_ack_wait[g] > 0)
        return 0;
    return 1;
  endfunction

  // Controller clock. It sleeps while every synchronizer is settled and resumes on its own
  // next edge after a request changes.
  task automatic power_sync_clock();
    @(posedge tb_if.rst_n);
    foreach (power_driven_new[g]) begin
      power_driven_old[g] = tb_if.pwr_req[g];
      power_driven_new[g] = tb_if.pwr_req[g];
    end
    power_sync_first = tb_if.pwr_req;
    power_sync_second = tb_if.pwr_req;
    power_sync_seen = tb_if.pwr_req;
    power_sync_late = '0;
    power_sync_phase = longint'($time) + longint'(urange(1, POWER_SYNC_PERIOD_PS));
    forever begin
      longint now;
      if (power_sync_idle()) @(tb_if.pwr_req);
      now = longint'($time);
      if (now < power_sync_phase) #(power_sync_phase - now);
      else begin
        longint next = power_sync_phase +
            ((now - power_sync_phase) / POWER_SYNC_PERIOD_PS + 1) * POWER_SYNC_PERIOD_PS;
        #(next - now);
      end
      power_sync_phase = longint'($time);
      power_sync_edge();
    end
  endtask

  function automatic void power_sync_edge();
    logic [PWR_GROUPS-1:0][1:0] seen = power_sync_seen;
    if (tb_if.rst_n !== 1'b1) begin
      power_sync_first = tb_if.pwr_req;
      power_sync_second = tb_if.pwr_req;
      power_sync_seen = tb_if.pwr_req;
      return;
    end
    for (int g = 0; g < PWR_GROUPS; g++) begin
      for (int b = 0; b < 2; b++) begin
        if (power_sync_second[g][b] !== seen[g][b]) begin
          if (power_sync_late[g][b] || urange(0, 1) == 0) begin
            seen[g][b] = power_sync_second[g][b];
            power_sync_late[g][b] = 1'b0;
          end else begin
            power_sync_late[g][b] = 1'b1;
          end
        end
      end

      // A new sampled value: it must be a state the block drove, and the controller moves there
      if (seen[g] !== power_sync_seen[g]) begin
        power_samples[g]++;
        if (seen[g] !== power_driven_old[g] && seen[g] !== power_driven_new[g]) begin
          power_foreign++;
          tb_error($sformatf(
                   "power controller of group %0d sampled %b, while the block drove %b and then %b",
                   g, seen[g], power_driven_old[g], power_driven_new[g]));
        end
        if (seen[g] inside {PWR_OFF, PWR_RET, PWR_ON}) begin
          power_entered[g][seen[g]]++;
          power_ack_value[g] = seen[g];
          power_ack_wait[g] = int'(urange(1, 4));
        end else begin
          power_ack_wait[g] = 0;
        end
      end

      // Acknowledge after a few clocks of the controller
      if (power_ack_wait[g] > 0) begin
        power_ack_wait[g]--;
        if (power_ack_wait[g] == 0) tb_if.pwr_ack[g] = power_ack_value[g];
      end
    end
    power_sync_seen = seen;
    power_sync_second = power_sync_first;
    power_sync_first = tb_if.pwr_req;
  endfunction

  // Retention sleep and wake behind the synchronizing controller. Every group must have been
  // sampled in retention and back on, so the check cannot pass without a sleep.
  task automatic test_sleep_sync();
    test_sleep();
    for (int g = 0; g < PWR_GROUPS; g++) begin
      int retention = power_entered[g][PWR_RET];
      int on = power_entered[g][PWR_ON];
      figures.push_back($sformatf("power group %0d: %0d sampled values, %0d in retention, %0d on",
                                  g, power_samples[g], retention, on));
      expect_that(retention >= 1 && on >= 2, $sformatf(
                  "power group %0d sampled in retention %0d and on %0d times, a sleep and wake expected",
                  g, retention, on));
    end
    expect_that(power_foreign == 0, $sformatf(
                "%0d sampled power requests were neither the old nor the new state", power_foreign));
  endtask
