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

    initial begin
      tb_if.s_tvalid = 1'b0;
      tb_if.s_tdata = '0;
      tb_if.m_tready = 1'b0;
      tb_if.pwr_ack = '0;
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
  real predicted[string];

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

  task automatic test_mrc();
    int min_symbols = plusarg_int("MIN_SYMBOLS", 10);
    real margin = plusarg_real("MER_MARGIN", 1.0);
    real gain_floor = plusarg_real("MRC_GAIN_DB", 6.0);
    longint unsigned period;
    string line;

    bring_up();
    period = longint'(branches[0].stimulus.param["fft_size"] + branches[0].stimulus.param["guard_length"]) *
        2 * air.spacing;
    tb_note($sformatf("all branches enabled, air clock starts, symbol period %0d clocks", period));
    fork
      air.run();
    join_none
    cycles(2);
    while (air.running) @(posedge clk);

    // Wait for every branch to stay quiet for two symbol periods
    begin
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
    end

    // Per-branch figures from the branch scoreboards
    foreach (branches[b]) begin
      erd_scoreboard board = branches[b].scoreboard;
      tb_note($sformatf("branch %0d: %s", b, board.mer_summary()));
      expect_that(
          board.checked >= min_symbols, $sformatf(
          "branch %0d: %0d symbols out, at least %0d expected", b, board.checked, min_symbols));
      expect_that(board.drop_flags == 0, $sformatf("branch %0d: %0d drop flags", b, board.drop_flags
                  ));
      if (board.checked > 0)
        expect_that(board.csi_ratio_low >= 0.5 && board.csi_ratio_high <= 2.0, $sformatf(
                    "branch %0d: CSI %.2f..%.2f times the true-channel model",
                    b,
                    board.csi_ratio_low,
                    board.csi_ratio_high
                    ));
    end

    combiner.period_cycles = period;
    combiner.run();
    figures.push_back($sformatf(
                      "combined MER %.2f dB, model %.2f dB, best branch %.2f dB over %0d symbols",
                      combiner.output_mer.db_value(),
                      combiner.model_mer.db_value(),
                      combiner.best_branch_db(),
                      combiner.combined
                      ));
    line = "branches";
    foreach (branches[b])
      line = {
        line,
        $sformatf(
            " %0d: %.2f dB (genie %.2f dB)",
            b,
            combiner.branch_design[b].db_value(),
            combiner.branch_model[b].db_value()
        )
      };
    figures.push_back(line);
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

    // Checks on the combined stream
    expect_that(combiner.combined >= min_symbols, $sformatf(
                "%0d symbols combined from all branches, at least %0d expected",
                combiner.combined,
                min_symbols
                ));
    if (combiner.combined > 0) begin
      expect_that(combiner.output_mer.db_value() >= combiner.model_mer.db_value() - margin,
                  $sformatf(
                  "combined MER %.2f dB is more than %.1f dB below the model (%.2f dB)",
                  combiner.output_mer.db_value(),
                  margin,
                  combiner.model_mer.db_value()
                  ));
      expect_that(combiner.output_mer.db_value() >= combiner.best_branch_db() + gain_floor,
                  $sformatf(
                  "combined MER %.2f dB is less than %.1f dB above the best branch (%.2f dB)",
                  combiner.output_mer.db_value(),
                  gain_floor,
                  combiner.best_branch_db()
                  ));
      foreach (branches[b]) begin
        expect_that(
            combiner.branch_design[b].db_value() >= combiner.branch_model[b].db_value() - margin,
            $sformatf(
            "branch %0d: MER %.2f dB is more than %.1f dB below its genie (%.2f dB)",
            b,
            combiner.branch_design[b].db_value(),
            margin,
            combiner.branch_model[b].db_value()
            ));
      end
    end
    expect_that(combiner.misaligned == 0, $sformatf(
                "%0d keys carry different transmitted symbols", combiner.misaligned));
    expect_that(combiner.csi_failures == 0, $sformatf(
                "%0d branch symbols with a mean CSI off the model", combiner.csi_failures));
  endtask

  // Main sequence
  initial begin
    string case_dir;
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
    foreach (branches[b]) begin
      branches[b] = new(b, branch_vif[b], $sformatf("%s/branch%0d", case_dir, b));
      if (!branches[b].load()) finish_test($sformatf("cannot load branch %0d", b));
      air.tuners.push_back(branches[b].tuner);
      combiner.branches[b] = branches[b];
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
    test_mrc();
    finish_test("");
  end
endmodule
