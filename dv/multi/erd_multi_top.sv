// Four erd_top branches on one transmission, combined by CSI

module erd_multi_top
  import erd_pkg::*;
  import erd_tb_pkg::*;
  import erd_multi_pkg::*;
#(
    parameter int unsigned NMAX = 2048
);
  localparam int unsigned HALF_PERIOD_PS = 1562;

  logic clk = 1'b0;
  always #(HALF_PERIOD_PS) clk = ~clk;

  logic rst_n;
  virtual erd_tb_if branch_vif[BRANCHES];

  for (genvar b = 0; b < BRANCHES; b++) begin : g_branch
    erd_tb_if tb_if (.clk(clk));

    assign tb_if.rst_n = rst_n;

    erd_top #(
        .NMAX(NMAX)
    ) dut (
        .i_clk          (clk),
        .i_rst_n        (tb_if.rst_n),
        .i_s_axis_tvalid(tb_if.s_tvalid),
        .i_s_axis_tdata (tb_if.s_tdata),
        .i_psel         (tb_if.psel),
        .i_penable      (tb_if.penable),
        .i_pwrite       (tb_if.pwrite),
        .i_paddr        (tb_if.paddr),
        .i_pwdata       (tb_if.pwdata),
        .i_pstrb        (tb_if.pstrb),
        .i_pprot        (tb_if.pprot),
        .o_prdata       (tb_if.prdata),
        .o_pready       (tb_if.pready),
        .o_pslverr      (tb_if.pslverr),
        .o_irq          (tb_if.irq),
        .o_m_axis_tvalid(tb_if.m_tvalid),
        .i_m_axis_tready(tb_if.m_tready),
        .o_m_axis_tdata (tb_if.m_tdata),
        .o_m_axis_tuser (tb_if.m_tuser),
        .o_m_axis_tlast (tb_if.m_tlast),
        .o_pwr_req      (tb_if.pwr_req),
        .i_pwr_ack      (tb_if.pwr_ack),
        .o_retune_req   (tb_if.retune_req),
        .i_retune_ack   (tb_if.retune_ack)
    );

    erd_multi_checks #(.BRANCH(b)) checks (.tb_if(tb_if));

    // Accepted output beats, for comparing runs
    int dump_file = 0;
    initial begin
      string prefix;
      if ($value$plusargs("DUMP=%s", prefix)) begin
        dump_file = $fopen($sformatf("%s_branch%0d.txt", prefix, b), "w");
        if (dump_file == 0) $display("ERROR cannot write %s_branch%0d.txt", prefix, b);
      end
    end

    always @(posedge clk) begin
      if (dump_file != 0 && tb_if.m_tvalid === 1'b1 && tb_if.m_tready === 1'b1)
        $fwrite(
            dump_file,
            "%0d %012h %0d %0d\n",
            erd_tb_pkg::cycle,
            tb_if.m_tdata,
            tb_if.m_tuser,
            tb_if.m_tlast
        );
    end

    final if (dump_file != 0) $fclose(dump_file);

    initial begin
      tb_if.s_tvalid = 1'b0;
      tb_if.s_tdata = '0;
      tb_if.m_tready = 1'b0;
      tb_if.pwr_ack = {PWR_GROUPS{PWR_OFF}};
      tb_if.retune_ack = 1'b0;
      branch_vif[b] = tb_if;
    end
  end

  // Cycle count and watchdog
  longint unsigned max_cycles = 4_000_000;
  bit finished;
  string failures[$];
  string figures[$];

  always @(posedge clk) begin
    erd_tb_pkg::cycle <= erd_tb_pkg::cycle + 1;
    if (erd_tb_pkg::cycle == max_cycles) begin
      tb_error($sformatf("watchdog: %0d cycles", max_cycles));
      finish_test("watchdog expired");
    end
  end

  function automatic int plusarg_int(string name, int default_value);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  function automatic real plusarg_real(string name, real default_value);
    real value;
    if ($value$plusargs({name, "=%f"}, value)) return value;
    return default_value;
  endfunction

  function automatic void expect_that(bit condition, string what);
    if (!condition) begin
      failures.push_back(what);
      tb_error(what);
    end
  endfunction

  function automatic void finish_test(string reason);
    if (finished) return;
    finished = 1;
    foreach (figures[i]) $display("FIGURE %s", figures[i]);
    if (error_count == 0 && failures.size() == 0 && reason == "")
      $display("RESULT PASS %s", figures.size() > 0 ? figures[0] : "multi");
    else if (reason != "") $display("RESULT FAIL %s", reason);
    else if (failures.size() > 0) $display("RESULT FAIL %s", failures[0]);
    else $display("RESULT FAIL %0d checker errors", error_count);
    $finish;
  endfunction

  task automatic cycles(longint unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Environment
  erd_branch branches[BRANCHES];
  erd_air air;
  erd_mrc_combiner combiner;
  erd_mrc_combiner scan_combiner;
  real predicted[string];
  longint unsigned period;

  function automatic bit load_predictions(string path);
    int fd = $fopen(path, "r");
    string key;
    real value;
    if (fd == 0) return 0;
    while ($fscanf(fd, "%s %f\n", key, value) == 2) predicted[key] = value;
    $fclose(fd);
    return predicted.exists("mrc_theory_db");
  endfunction

  // Firmware of every branch in parallel, each on its own bus
  task automatic bring_up();
    int done = 0;
    foreach (branches[b]) begin
      automatic erd_branch branch = branches[b];
      fork
        begin
          branch.firmware.configure(branch.stimulus);
          branch.firmware.commit();
          branch.firmware.enable();
          done++;
        end
      join_none
    end
    while (done < BRANCHES) @(posedge clk);
  endtask

  task automatic start_air();
    period = longint'(branches[0].stimulus.param["fft_size"] + branches[0].stimulus.param["guard_length"]) *
        2 * air.spacing;
    tb_note($sformatf("all branches enabled, air clock starts, symbol period %0d clocks", period));
    fork
      air.run();
    join_none
    cycles(2);
  endtask

  // Wait for every branch to stay quiet for two symbol periods
  task automatic wait_quiet();
    longint unsigned quiet_from = cycle;
    longint unsigned ended = cycle;
    int unsigned beats = 0;
    while (cycle - quiet_from < 2 * period && cycle - ended < 8 * period) begin
      int unsigned now = 0;
      foreach (branches[b]) now += branches[b].monitor.beats;
      if (now != beats) begin
        beats = now;
        quiet_from = cycle;
      end
      @(posedge clk);
    end
  endtask

  task automatic read_register(erd_branch branch, logic [APB_AW-1:0] address,
                               output logic [31:0] data);
    branch.apb.read_ok(address, data);
  endtask

  // Per-branch figures from the branch scoreboards
  function automatic void check_branch(int b, int min_symbols);
    erd_scoreboard board = branches[b].scoreboard;
    tb_note($sformatf("branch %0d: %s", b, board.mer_summary()));
    expect_that(board.checked >= min_symbols, $sformatf(
                "branch %0d: %0d symbols out, at least %0d expected", b, board.checked, min_symbols
                ));
    expect_that(board.drop_flags == 0, $sformatf("branch %0d: %0d drop flags", b, board.drop_flags
                ));
    expect_that(branches[b].needless_gaps == 0, $sformatf(
                "branch %0d: %0d GAP flags on an index right after the previous one",
                b,
                branches[b].needless_gaps
                ));
    if (board.checked > 0)
      expect_that(board.csi_ratio_low >= 0.5 && board.csi_ratio_high <= 2.0, $sformatf(
                  "branch %0d: CSI %.2f..%.2f times the true-channel model",
                  b,
                  board.csi_ratio_low,
                  board.csi_ratio_high
                  ));
  endfunction

  // Combined MER against the model, and against the best branch when gain_floor is given
  function automatic void check_combiner(erd_mrc_combiner unit, string name, int min_symbols,
                                         real margin, real gain_floor, bit check_gain);
    expect_that(unit.combined >= min_symbols, $sformatf(
                "%s: %0d symbols combined, at least %0d expected", name, unit.combined, min_symbols
                ));
    if (unit.combined > 0) begin
      expect_that(unit.output_mer.db_value() >= unit.model_mer.db_value() - margin, $sformatf(
                  "%s: combined MER %.2f dB is more than %.1f dB below the model (%.2f dB)",
                  name,
                  unit.output_mer.db_value(),
                  margin,
                  unit.model_mer.db_value()
                  ));
      if (check_gain)
        expect_that(unit.output_mer.db_value() >= unit.best_branch_db() + gain_floor, $sformatf(
                    "%s: combined MER %.2f dB is less than %.1f dB above the best branch (%.2f dB)",
                    name,
                    unit.output_mer.db_value(),
                    gain_floor,
                    unit.best_branch_db()
                    ));
      foreach (branches[b]) begin
        if (!unit.used[b]) continue;
        expect_that(unit.branch_design[b].db_value() >= unit.branch_model[b].db_value() - margin,
                    $sformatf(
                    "%s: branch %0d MER %.2f dB is more than %.1f dB below its genie (%.2f dB)",
                    name,
                    b,
                    unit.branch_design[b].db_value(),
                    margin,
                    unit.branch_model[b].db_value()
                    ));
      end
    end
    expect_that(unit.misaligned == 0, $sformatf(
                "%s: %0d keys carry different transmitted symbols", name, unit.misaligned));
    expect_that(unit.csi_failures == 0, $sformatf(
                "%s: %0d branch symbols with a mean CSI off the model", name, unit.csi_failures));
  endfunction

  // Figure line of a combiner
  function automatic string mer_line(erd_mrc_combiner unit, string label, string tail);
    return $sformatf(
        "%s %.2f dB, model %.2f dB, best branch %.2f dB over %0d symbols%s",
        label,
        unit.output_mer.db_value(),
        unit.model_mer.db_value(),
        unit.best_branch_db(),
        unit.combined,
        tail
    );
  endfunction

  function automatic string branch_line(erd_mrc_combiner unit);
    string line = "branches";
    foreach (branches[b]) begin
      if (!unit.used[b]) continue;
      line = {
        line,
        $sformatf(
            " %0d: %.2f dB (genie %.2f dB)",
            b,
            unit.branch_design[b].db_value(),
            unit.branch_model[b].db_value()
        )
      };
    end
    return line;
  endfunction

  task automatic test_mrc();
    int min_symbols = plusarg_int("MIN_SYMBOLS", 10);
    real margin = plusarg_real("MER_MARGIN", 1.0);
    real gain_floor = plusarg_real("MRC_GAIN_DB", 6.0);
    string line;

    bring_up();
    start_air();
    while (air.running) @(posedge clk);
    wait_quiet();
    foreach (branches[b]) check_branch(b, min_symbols);

    combiner.period_cycles = period;
    combiner.run();
    figures.push_back(mer_line(combiner, "combined MER", ""));
    figures.push_back(branch_line(combiner));
    figures.push_back($sformatf(
                      "true-channel MRC %.2f dB, theory %.2f dB, NumPy genie MRC %.2f dB",
                      combiner.ideal_mer.db_value(),
                      predicted["mrc_theory_db"],
                      predicted["genie_mrc_db"]
                      ));
    line = "index offsets";
    foreach (combiner.offsets[b]) begin
      foreach (combiner.offsets[b][r]) line = {line, $sformatf(" %0d", combiner.offsets[b][r])};
    end
    figures.push_back($sformatf(
                      "%s, model CSI %.3f..%.3f of the read mean",
                      line,
                      combiner.csi_ratio_low,
                      combiner.csi_ratio_high
                      ));
    check_combiner(combiner, "all branches", min_symbols, margin, gain_floor, 1);
  endtask

  // Offsets, timing and mode of the scanned channel, read while the branch is parked
  task automatic check_scan_estimates(erd_branch branch, int slot);
    erd_case second = branch.scan_case;
    real size = second.param["fft_size"];
    real symbol_period = size + second.param["guard_length"];
    real truth_carriers = second.param["cfo_carriers"];
    real tolerance = plusarg_real("CFO_TOLERANCE", 0.05);
    real carriers_read;
    real truth;
    real error;
    int integer_offset;
    logic [31:0] data;

    read_register(branch, REG_CFO_EST, data);
    carriers_read = real'($signed(data)) / (2.0 ** 32) * size;
    read_register(branch, REG_INT_EST, data);
    integer_offset = int'($signed(data[INT_OFS_W-1:0]));
    figures.push_back($sformatf(
                      "scan channel: CFO_EST %.4f carriers, INT_EST %0d, true %.4f carriers",
                      carriers_read,
                      integer_offset,
                      truth_carriers
                      ));
    expect_that(
        carriers_read - truth_carriers < tolerance && truth_carriers - carriers_read < tolerance,
        $sformatf("scan channel: CFO_EST %.4f carriers, true %.4f", carriers_read, truth_carriers));
    expect_that(integer_offset == $rtoi($floor(truth_carriers + 0.5)), $sformatf(
                "scan channel: INT_EST %0d for %.4f carriers", integer_offset, truth_carriers));

    // The count restarts with the cold start, so front-end sample 0 is the first of the new
    // channel, and a guard at front-end sample 2B reads B + 11
    read_register(branch, REG_TIMING_EST, data);
    truth = second.symbols[0].boundary - real'(branch.tuner.first_slot[0]) / 2.0 + 11.0;
    truth = truth - symbol_period * $floor(truth / symbol_period);
    error = real'(data[13:0]) - truth;
    error = error - symbol_period * $floor(error / symbol_period + 0.5);
    figures.push_back($sformatf(
                      "scan channel: TIMING_EST %0d, true %.1f (first sample at slot %0d), error %.1f",
                      data[13:0],
                      truth,
                      branch.tuner.first_slot[0],
                      error
                      ));
    expect_that(
        error > -1.0 && error < 1.0, $sformatf(
        "scan channel: TIMING_EST %0d is %.1f samples from the true %.1f", data[13:0], error, truth
        ));

    read_register(branch, REG_DETECT, data);
    expect_that(
        int'(data[1:0]) == int'(second.param["mode"]) &&
                    int'(data[3:2]) == int'(second.param["guard"]),
        $sformatf("scan channel: DETECT mode %0d guard %0d", data[1:0], data[3:2]));
    read_register(branch, REG_SCO_EST, data);
    figures.push_back(
        $sformatf("scan channel: SCO_EST %.2f ppm, true 0", real'($signed(data)) / (2.0 ** 30) * 1e6
        ));
    read_register(branch, REG_SCAN, data);
    figures.push_back($sformatf("SCAN 0x%02h while parked", data[7:0]));
    expect_that(data[1+slot] && int'(data[4]) == slot, $sformatf(
                "SCAN reads 0x%02h while slot %0d is parked", data[7:0], slot));
  endtask

  // Once the tuner has moved, ACQ_STATE follows the scanned channel's cold acquisition and
  // SCAN shows the parked slot
  function automatic bit parked_state_ok(logic [31:0] status, logic [31:0] scan_status, int slot);
    return int'(status[11:8]) >= ACQ_DETECT && int'(status[11:8]) <= ACQ_LOCKED
        && scan_status[1+slot] == 1'b1;
  endfunction

  // Park, acquire the second channel cold, restore
  task automatic run_scan(erd_branch branch, int slot);
    int lock_periods = plusarg_int("SCAN_LOCK_PERIODS", 16);
    int hold_periods = plusarg_int("SCAN_HOLD_PERIODS", 6);
    int refusals = 0;
    int wrong_state = 0;
    int state_reads[int];
    logic [31:0] last_status = '1;
    string line;
    int live_before;
    int offset_before;
    int last_index;
    longint unsigned parked_at;
    longint unsigned moved;
    longint unsigned locked_at;
    longint unsigned back;
    logic [31:0] status;
    logic [31:0] scan_status;
    bit error;

    // Park, retried while the block has no measured symbol rate yet. The scan channel's guard
    // starts on an even count, so TIMING_EST has a whole-sample truth.
    branch.tuner.target = 1;
    branch.tuner.switch_parity = $rtoi(2.0 * branch.scan_case.symbols[0].boundary + 0.5) % 2;
    do begin
      branch.apb.write(REG_SCAN, 32'(1 | (slot << 4)), error);
      if (error) begin
        refusals++;
        cycles(period / 4);
      end
    end while (error && refusals < 40);
    expect_that(!error, $sformatf("SCAN.PARK refused %0d times", refusals));
    if (error) return;
    parked_at = cycle;
    offset_before = branch.model.index_offset;
    tb_note($sformatf("branch %0d parks into slot %0d after %0d refusals", branch.id, slot, refusals
            ));

    // Drain and retune
    while (branch.tuner.moved_cycle.size() < 1 && cycle - parked_at < 16 * period) @(posedge clk);
    expect_that(branch.tuner.moved_cycle.size() >= 1, "no retune after the park");
    if (branch.tuner.moved_cycle.size() < 1) return;
    moved = branch.tuner.moved_cycle[0];
    branch.scan_from = moved + period;

    // Cold acquisition on the second channel
    do begin
      cycles(2048);
      branch.firmware.read_status(status);
      read_register(branch, REG_SCAN, scan_status);
      if (!parked_state_ok(status, scan_status, slot)) wrong_state++;
      state_reads[int'(status[11:8])]++;
      if (status[11:0] != last_status[11:0])
        tb_note($sformatf("branch %0d: STATUS 0x%08h while parked", branch.id, status));
      last_status = status;
    end while (!status[0] && cycle - moved < lock_periods * period);
    expect_that(status[0] == 1'b1, $sformatf(
                "no LOCK on the scan channel within %0d symbol periods", lock_periods));
    // Without LOCK the state tells how the scanned channel got stuck, not a state fault
    if (status[0])
      expect_that(status[11:8] == ACQ_LOCKED, $sformatf(
                  "ACQ_STATE %0d with LOCK on the scan channel", status[11:8]));
    else
      figures.push_back($sformatf("scan channel without LOCK in ACQ_STATE %0d", status[11:8]));
    locked_at = cycle;
    if (status[0])
      figures.push_back($sformatf(
                      "scan channel locked %.2f symbol periods after the tuner moved, %0d refusals of PARK",
                      real'(locked_at - moved) / real'(period),
                      refusals
                      ));
    check_scan_estimates(branch, slot);

    // Stay a while, so any output of the scanned channel is seen
    while (cycle - locked_at < hold_periods * period) begin
      cycles(2048);
      branch.firmware.read_status(status);
      read_register(branch, REG_SCAN, scan_status);
      if (!parked_state_ok(status, scan_status, slot)) wrong_state++;
      state_reads[int'(status[11:8])]++;
      if (status[11:0] != last_status[11:0])
        tb_note($sformatf("branch %0d: STATUS 0x%08h while parked", branch.id, status));
      last_status = status;
    end
    line = "ACQ_STATE while parked:";
    foreach (state_reads[state])
      line = {line, $sformatf(" %0d (%0d reads)", state, state_reads[state])};
    figures.push_back(line);
    expect_that(wrong_state == 0, $sformatf(
                "%0d reads while parked without the slot valid or with ACQ_STATE outside 1 to 8",
                wrong_state
                ));

    // Restore
    live_before = branch.symbols.size();
    last_index = live_before > 0 ? branch.symbols[live_before-1].index : 0;
    branch.tuner.target = 0;
    branch.tuner.switch_parity = -1;
    branch.apb.write(REG_SCAN, 32'(2 | (slot << 4)), error);
    branch.scan_to = cycle;
    if (error) begin
      logic [31:0] scan_status;
      read_register(branch, REG_SCAN, scan_status);
      read_register(branch, REG_STATUS, status);
      expect_that(0, $sformatf(
                  "SCAN.RESTORE refused, SCAN 0x%02h, STATUS 0x%08h", scan_status[7:0], status));
      return;
    end
    while (branch.tuner.moved_cycle.size() < 2 && cycle - branch.scan_to < 16 * period)
      @(posedge clk);
    expect_that(branch.tuner.moved_cycle.size() >= 2, "no retune after the restore");
    if (branch.tuner.moved_cycle.size() < 2) return;
    back = branch.tuner.moved_cycle[1];

    // First symbol of the restored service
    while (branch.symbols.size() == live_before && cycle - back < 10 * period) @(posedge clk);
    expect_that(branch.symbols.size() > live_before, "no symbol within 10 periods of the restore");
    if (branch.symbols.size() == live_before) return;
    begin
      erd_symbol first = branch.symbols[live_before];
      int sent = branch.tx_index[live_before];
      int position = branch.stimulus.find(sent);
      real window = 0;
      if (position >= 0) begin
        real guard_samples = branch.stimulus.param["guard_length"];
        real early = guard_samples / 8.0 < 8.0 ? 8.0 : guard_samples / 8.0;
        window = (2.0 * (branch.stimulus.symbols[position].useful - early) -
                  real'(branch.tuner.first_slot[1])) / (2.0 * (branch.stimulus.param["fft_size"] +
                  guard_samples));
      end
      figures.push_back($sformatf(
                        "first symbol after the restore: index %0d, %0d on from %0d, GAP %0d, DROP %0d, sent %0d, expected %0d, window %.2f periods after the tuner came back",
                        first.index,
                        first.index - last_index,
                        last_index,
                        first.gap,
                        first.drop,
                        sent,
                        first.index + offset_before,
                        window
                        ));
      expect_that(first.gap && !first.drop, $sformatf(
                  "first symbol after the restore has GAP %0d DROP %0d", first.gap, first.drop));
      expect_that(sent == first.index + offset_before, $sformatf(
                  "first symbol after the restore carries index %0d but is transmitted symbol %0d, index offset %0d before the park",
                  first.index,
                  sent,
                  offset_before
                  ));
      expect_that(position >= 0 && window <= plusarg_real("RESTORE_LIMIT", 4.0), $sformatf(
                  "first data window %.2f symbol periods after the tuner came back", window));
    end
    check_restored(branch);
  endtask

  // Registers of every branch once the stream has ended
  task automatic check_final_registers(int scan_branch, bit scanning);
    foreach (branches[b]) begin
      erd_branch branch = branches[b];
      logic [31:0] data;
      int retune_timeouts;
      int warm_fails;
      read_register(branch, REG_COUNT + 12'(4 * 10), data);
      retune_timeouts = int'(data[15:0]);
      read_register(branch, REG_COUNT + 12'(4 * 11), data);
      warm_fails = int'(data[15:0]);
      expect_that(retune_timeouts == 0 && warm_fails == 0, $sformatf(
                  "branch %0d: RETUNE_TIMEOUT %0d, WARM_FAIL %0d", b, retune_timeouts, warm_fails));
      expect_that(branch.tuner.retunes == (scanning && b == scan_branch ? 2 : 0), $sformatf(
                  "branch %0d: %0d retunes", b, branch.tuner.retunes));
      if (b != scan_branch) begin
        read_register(branch, REG_SCAN, data);
        expect_that(data == 0, $sformatf("branch %0d: SCAN reads 0x%08h", b, data));
      end
    end
  endtask

  // The restored context is the live channel's, integer offset included
  task automatic check_restored(erd_branch branch);
    logic [31:0] data;
    real carriers_read;
    real truth_carriers = branch.stimulus.param["cfo_carriers"];
    int integer_offset;
    read_register(branch, REG_STATUS, data);
    expect_that(data[11:8] == ACQ_TRACK || data[11:8] == ACQ_LOCKED, $sformatf(
                "branch %0d: STATUS 0x%08h after the restore", branch.id, data));
    read_register(branch, REG_CFO_EST, data);
    carriers_read = real'($signed(data)) / (2.0 ** 32) * branch.stimulus.param["fft_size"];
    read_register(branch, REG_INT_EST, data);
    integer_offset = int'($signed(data[INT_OFS_W-1:0]));
    figures.push_back($sformatf(
                      "after the restore: CFO_EST %.4f carriers, INT_EST %0d, true %.4f carriers",
                      carriers_read,
                      integer_offset,
                      truth_carriers
                      ));
    expect_that(integer_offset == $rtoi($floor(truth_carriers + 0.5)), $sformatf(
                "branch %0d: INT_EST %0d after the restore", branch.id, integer_offset));
    expect_that(carriers_read - truth_carriers < 0.05 && truth_carriers - carriers_read < 0.05,
                $sformatf(
                "branch %0d: CFO_EST %.4f carriers after the restore", branch.id, carriers_read));
  endtask

  // Background scan on one branch while the others run on. With +SCAN=0 the same run goes
  // without the scan, as the reference for the other branches' output beats.
  task automatic test_scan();
    int scan_branch = plusarg_int("SCAN_BRANCH", 1);
    bit scanning = plusarg_int("SCAN", 1) != 0;
    int slot = plusarg_int("SCAN_SLOT", 1);
    int park_after = plusarg_int("PARK_AFTER", 8);
    int min_symbols = plusarg_int("MIN_SYMBOLS", 10);
    int min_scan_symbols = plusarg_int("MIN_SCAN_SYMBOLS", 4);
    real margin = plusarg_real("MER_MARGIN", 1.0);
    real gain_floor = plusarg_real("MRC_GAIN_DB", 6.0);
    erd_branch branch = branches[scan_branch];

    bring_up();
    start_air();
    while (branch.symbols.size() < park_after && air.running) @(posedge clk);
    expect_that(branch.symbols.size() >= park_after, $sformatf(
                "branch %0d delivered %0d symbols before the park, %0d expected",
                scan_branch,
                branch.symbols.size(),
                park_after
                ));
    if (scanning && branch.symbols.size() >= park_after) run_scan(branch, slot);
    while (air.running) @(posedge clk);
    wait_quiet();
    foreach (branches[b]) check_branch(b, min_symbols);
    expect_that(
        branch.scoreboard.gap_flags == (scanning ? 2 : 1), $sformatf(
        "branch %0d: %0d GAP flags on the live channel", scan_branch, branch.scoreboard.gap_flags));

    // Scanned channel, if the branch delivered any of it
    if (scanning) begin
      figures.push_back($sformatf(
                        "scan channel output: %0d symbols, %s",
                        branch.scan_symbols.size(),
                        branch.scan_board.mer_summary()
                        ));
      if (branch.scan_board.checked > 0) begin
        expect_that(branch.scan_board.mer_db() >= branch.scan_board.genie_mer_db() - margin,
                    $sformatf(
                    "scan channel: MER %.2f dB is more than %.1f dB below its genie (%.2f dB)",
                    branch.scan_board.mer_db(),
                    margin,
                    branch.scan_board.genie_mer_db()
                    ));
        expect_that(branch.scan_board.drop_flags == 0, "scan channel: DROP flags");
      end
    end

    // All four where all deliver, the other three during the scan
    combiner.period_cycles = period;
    combiner.run();
    figures.push_back(mer_line(combiner, "combined MER", " of all four"));
    figures.push_back(branch_line(combiner));
    check_combiner(combiner, "all branches", min_symbols, margin, gain_floor, 1);
    if (scanning) begin
      scan_combiner.period_cycles = period;
      scan_combiner.used[scan_branch] = 0;
      scan_combiner.run();
      figures.push_back(mer_line(scan_combiner, "during the scan: MRC of the other three", ""));
      check_combiner(scan_combiner, "during the scan", min_scan_symbols, margin, 0.0, 0);
    end
    check_final_registers(scan_branch, scanning);
  endtask

  // Main sequence
  initial begin
    string case_dir;
    string test_name;
    rst_n = 1'b0;
    #1;
    void'($urandom(plusarg_int("SEED", 1)));
    max_cycles = longint'(plusarg_int("MAX_KCYCLES", 4000)) * 1000;
    if (!$value$plusargs("CASE=%s", case_dir)) finish_test("no +CASE");
    if (!load_predictions({case_dir, "/multi.txt"}))
      finish_test({"cannot read ", case_dir, "/multi.txt"});

    air = new();
    air.clock_vif = branch_vif[0];
    air.spacing = plusarg_int("SPACING", 8);
    combiner = new();
    scan_combiner = new();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "mrc";
    foreach (branches[b]) begin
      branches[b] = new(b, branch_vif[b], $sformatf("%s/branch%0d", case_dir, b));
      if (!branches[b].load()) finish_test($sformatf("cannot load branch %0d", b));
      if (test_name == "scan" && b == plusarg_int("SCAN_BRANCH", 1)) begin
        if (!branches[b].load_scan({case_dir, "/scan"}))
          finish_test("cannot load the scan channel");
        branches[b].tuner.rise_clocks = plusarg_int("RETUNE_RISE", 3000);
        branches[b].tuner.fall_clocks = plusarg_int("RETUNE_FALL", 200);
      end
      air.tuners.push_back(branches[b].tuner);
      combiner.branches[b] = branches[b];
      scan_combiner.branches[b] = branches[b];
      branches[b].apb.idle();
      branches[b].power.run();
      begin
        automatic erd_branch branch = branches[b];
        fork
          branch.monitor.run();
          branch.score_forever();
          branch.tuner.follow();
        join_none
      end
    end
    air.limit = branches[0].stimulus.samples.size();
    foreach (branches[b]) begin
      if (branches[b].stimulus.samples.size() != air.limit)
        finish_test($sformatf(
                    "branch %0d stream has %0d samples, branch 0 %0d",
                    b,
                    branches[b].stimulus.samples.size(),
                    air.limit
                    ));
    end

    cycles(4);
    rst_n <= 1'b0;
    cycles(20);
    rst_n <= 1'b1;
    cycles(2);
    tb_note($sformatf("case %s, %0d branches, NMAX %0d", case_dir, BRANCHES, NMAX));
    if (test_name == "scan") test_scan();
    else if (test_name == "mrc") test_mrc();
    else finish_test({"unknown test ", test_name});
    finish_test("");
  end
endmodule
