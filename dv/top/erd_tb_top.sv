// Top-level testbench of erd_top

module erd_tb_top
  import erd_pkg::*;
  import erd_tb_pkg::*;
#(
    parameter int unsigned NMAX = 2048
);
  localparam int unsigned HALF_PERIOD_PS = 1562;

  logic clk = 1'b0;
  always #(HALF_PERIOD_PS) clk = ~clk;

  erd_tb_if tb_if (.clk(clk));

  // The timing trials build this bench around the smaller erd_acq_path
`ifndef ERD_TB_DUT
  `define ERD_TB_DUT erd_top
`endif
  // The netlist is flattened for one NMAX and has no parameter left
`ifdef ERD_TB_GATE
  `ERD_TB_DUT dut (
`else
  `ERD_TB_DUT #(
      .NMAX(NMAX)
  ) dut (
`endif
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

  // Cycle count and watchdog
  longint unsigned max_cycles = 4_000_000;

  always @(posedge clk) begin
    erd_tb_pkg::cycle <= erd_tb_pkg::cycle + 1;
    if (erd_tb_pkg::cycle == max_cycles) begin
      tb_error($sformatf("watchdog: %0d cycles", max_cycles));
      finish_test("watchdog expired");
    end
  end

  `include "dv/top/erd_tb_port_checks.svh"

  // Environment
  string test_name;
  string case_dir;
  bit finished;
  erd_case stimulus;
  erd_apb apb;
  erd_firmware firmware;
  erd_power_model power;
  erd_input_driver driver;
  erd_out_monitor monitor;
  erd_ref_model model;
  erd_scoreboard scoreboard;
  string failures[$];
  string figures[$];

  `include "dv/top/erd_tb_cover.svh"

  `include "dv/top/erd_tb_env.svh"

  // Test sequences
  `include "dv/top/erd_tb_seq_rx.svh"
  `include "dv/top/erd_tb_seq_commit.svh"
  `include "dv/top/erd_tb_seq_power.svh"
  `include "dv/top/erd_tb_seq_detect.svh"
  `include "dv/top/erd_tb_seq_regs.svh"
  `include "dv/top/erd_tb_scan.svh"
  `include "dv/top/erd_tb_reconfig.svh"
  `include "dv/top/erd_tb_race.svh"
  `include "dv/top/erd_tb_sco_start.svh"
  `include "dv/top/erd_tb_sco_window.svh"
  `include "dv/top/erd_tb_seq_events.svh"
  `include "dv/top/erd_tb_seq_start.svh"
  `include "dv/top/erd_tb_pwr_sync.svh"
  `include "dv/top/erd_tb_seq_overlap.svh"
  `include "dv/top/erd_tb_seq_warm_step.svh"
  `include "dv/top/erd_tb_seq_steps_wake.svh"
  `include "dv/top/erd_tb_seq_noise_step.svh"
  `include "dv/top/erd_tb_seq_step_starts.svh"

  // Main sequence
  initial begin
    tb_if.rst_n = 1'b0;
    tb_if.s_tvalid = 1'b0;
    tb_if.s_tdata = '0;
    tb_if.m_tready = 1'b0;
    tb_if.pwr_ack = {PWR_GROUPS{PWR_OFF}};
    tb_if.retune_ack = 1'b0;
    apb = new(tb_if);
    apb.idle();
    void'($urandom(plusarg_int("SEED", 1)));
    max_cycles = longint'(plusarg_int("MAX_KCYCLES", 4000)) * 1000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cold";
    if (!$value$plusargs("CASE=%s", case_dir)) case_dir = "";

    firmware = new(apb);
    power = new(tb_if);
    monitor = new(tb_if);
    start_power_model();
    if (case_dir != "") begin
      stimulus = new(case_dir);
      stimulus.genie_optional = test_name == "acq_trial";
      if (!stimulus.load()) finish_test({"cannot load case ", case_dir});
    end else begin
      stimulus = new("");
    end
    driver = new(tb_if, stimulus);
    driver.spacing = plusarg_int("SPACING", 8);
    driver.extra = plusarg_int("SPACING_EXTRA", 0);
    driver.period_ps = 2 * HALF_PERIOD_PS;
    model = new(stimulus, firmware);
    scoreboard = new(model);
    fork
      monitor.run();
      score_forever();
    join_none

    cycles(4);
    apply_reset(20);
    cycles(2);
    tb_note($sformatf("test %s, case %s, NMAX %0d", test_name, case_dir, NMAX));
`ifdef ERD_TB_GATE
    if (test_name inside {"commit_boundary", "sleep_race", "park_race", "restore_race", "commit_race",
                          "int_fail", "restart_race_sample", "sleep_race_sample"})
      finish_test({"test ", test_name, " reads RTL signals, which the gate build lacks"});
`endif
    case (test_name)
      "cold": test_cold();
      "track": test_track();
      "acq_trial": test_acq_trial();
      "reset_traffic": test_reset_traffic();
      "commit_sweep": test_commit_sweep();
      "mode_change": test_mode_change();
      "commit_no_timing": test_commit_no_timing();
      "commit_pending": test_commit_pending();
      "regs": test_regs();
      "sco": test_sco();
      "sco_start": test_sco_start();
      "sco_pull_in": test_sco_pull_in();
      "sco_keep": test_sco_keep();
      "sco_mer": test_sco_mer();
      "sleep": test_sleep();
      "sleep_out": test_sleep_out();
      "sleep_race": test_sleep_race();
      "park_race": test_control_race("park");
      "restore_race": test_control_race("restore");
      "commit_race": test_control_race("commit");
      "restart_race_sample": test_race_sample("restart");
      "sleep_race_sample": test_race_sample("sleep");
      "power": test_power();
      "blind": test_blind();
      "auto_change": test_auto_change();
      "scan": test_scan();
      "scan_timeout": test_scan_timeout();
      "scan_refuse": test_scan_refuse();
      "scan_park_early": test_scan_park_early();
      "scan_park_disable": test_scan_park_disable();
      "scan_sleep": test_scan_sleep();
      "scan_sleep_restore": test_scan_sleep_restore();
      "bandwidth": test_bandwidth();
      "commit_boundary": test_commit_boundary();
      "restart_map": test_restart(1);
      "restart_pilot": test_restart(0);
      "commit_nogap": test_commit_nogap();
      "drift": test_drift();
      "delay_step": test_delay_step();
      "delay_step_sco": test_delay_step_sco();
      "int_fail": test_int_fail();
      "reset_values": test_reset_values();
      "silence": test_silence();
      "sco_start_no_loss": test_sco_start_no_loss();
      "blind_settings": test_blind_settings();
      "sleep_sync": test_sleep_sync();
      "sleep_verify": test_sleep_verify();
      "restart_sweep": test_restart_sweep();
      "scan_restore_pull": test_scan_restore_pull();
      "sleep_sink_gap": test_sleep_sink_gap();
      "warm_step": test_warm_step();
      "steps_wake": test_steps_wake();
      "noise_step": test_noise_step();
      "warm_noise_step": test_warm_noise_step();
      "hold_step": test_hold_step();
      "restore_step": test_restore_step();
      default: finish_test({"unknown test ", test_name});
    endcase
    check_csi_shape();
    cover_events();
    finish_test("");
  end
endmodule
