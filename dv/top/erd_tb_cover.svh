  // Cover points of the top-level ports, included in erd_tb_top

  covergroup cg_header;
    cp_mode: coverpoint tb_if.m_tdata[HDR_MODE_LSB+:2] {bins mode[] = {0, 1, 2};}
    cp_guard: coverpoint tb_if.m_tdata[HDR_GUARD_LSB+:2];
    cp_gap: coverpoint tb_if.m_tdata[HDR_GAP_BIT];
    cp_drop: coverpoint tb_if.m_tdata[HDR_DROP_BIT];
    cp_phase: coverpoint tb_if.m_tdata[HDR_INDEX_LSB+:2];
    x_mode_guard: cross cp_mode, cp_guard;
  endgroup

  covergroup cg_stream;
    cp_backpressure: coverpoint {
      tb_if.m_tvalid, tb_if.m_tready
    } {
      bins idle = {2'b00};
      bins wait_ready = {2'b10};
      bins ready_early = {2'b01};
      bins transfer = {2'b11};
    }
    cp_irq: coverpoint tb_if.irq;
  endgroup

  covergroup cg_apb;
    cp_write: coverpoint tb_if.pwrite;
    cp_error: coverpoint tb_if.pslverr;
    cp_region: coverpoint tb_if.paddr[11:10] {
      bins control = {0}; bins fir = {1}; bins map = {2, 3};
    }
    x_error: cross cp_write, cp_error, cp_region;
  endgroup

  covergroup cg_power;
    cp_cpc: coverpoint tb_if.pwr_req[PWR_GRP_CPC] {bins state[] = {PWR_OFF, PWR_RET, PWR_ON};}
    cp_fft: coverpoint tb_if.pwr_req[PWR_GRP_FFT] {bins state[] = {PWR_OFF, PWR_RET, PWR_ON};}
    cp_est: coverpoint tb_if.pwr_req[PWR_GRP_EST] {bins state[] = {PWR_OFF, PWR_RET, PWR_ON};}
    cp_sbm: coverpoint tb_if.pwr_req[PWR_GRP_SBM] {bins state[] = {PWR_OFF, PWR_RET, PWR_ON};}
    cp_out: coverpoint tb_if.pwr_req[PWR_GRP_OUT] {bins state[] = {PWR_OFF, PWR_RET, PWR_ON};}
  endgroup

  int unsigned input_gap;
  covergroup cg_input;
    cp_spacing: coverpoint input_gap {
      bins minimum = {8}; bins near = {[9 : 12]}; bins wide = {[13 : $]};
    }
  endgroup

  cg_header header_cover = new();
  cg_stream stream_cover = new();
  cg_apb apb_cover = new();
  cg_power power_cover = new();
  cg_input input_cover = new();

  always @(posedge clk) begin
    if (rst_n) begin
      stream_cover.sample();
      power_cover.sample();
      if (tb_if.m_tvalid && tb_if.m_tready && tb_if.m_tuser) header_cover.sample();
      if (tb_if.psel && tb_if.penable && tb_if.pready) apb_cover.sample();
      if (tb_if.s_tvalid) input_cover.sample();
    end
    input_gap <= tb_if.s_tvalid ? 1 : input_gap + 1;
  end

  // Events, read from the counters and IRQ_STATUS at the end of a test
  int event_number;
  covergroup cg_event;
    cp_event: coverpoint event_number {
      bins lock_acquired = {0};
      bins lock_lost = {1};
      bins out_drop = {2};
      bins dropout = {3};
      bins drift = {4};
      bins mode_change = {5};
      bins restart = {6};
      bins int_fail = {7};
      bins slip = {8};
      bins pwr_timeout = {9};
      bins retune_timeout = {10};
      bins warm_fail = {11};
      bins commit_done = {12};
    }
  endgroup

  // Commits: taken, refused writes while pending, and requests in the boundary clock
  typedef enum int {
    COMMIT_GAIN_ONLY,
    COMMIT_RESTART,
    COMMIT_REFUSED,
    COMMIT_ON_BOUNDARY
  } commit_kind_e;
  commit_kind_e commit_kind;
  covergroup cg_commit;
    cp_kind: coverpoint commit_kind {
      bins gain_only = {COMMIT_GAIN_ONLY};
      bins restart = {COMMIT_RESTART};
      bins refused = {COMMIT_REFUSED};
      bins on_boundary = {COMMIT_ON_BOUNDARY};
    }
  endgroup

  // Configuration brought in by a commit
  int config_bandwidth;
  int config_pilot_shift;
  int config_trk_corner;
  covergroup cg_config;
    cp_bandwidth: coverpoint config_bandwidth {
      bins mhz_8 = {0}; bins mhz_7 = {1}; bins mhz_6 = {2};
    }
    cp_pilot_shift: coverpoint config_pilot_shift {
      bins spacing_4 = {1};
      bins spacing_8 = {2};
      bins spacing_12 = {3};
      bins spacing_16 = {4};
    }
    cp_trk_corner: coverpoint config_trk_corner {
      bins f1_m2 = {0}; bins f1_m32 = {1}; bins f4_m32 = {2}; bins f64_m2 = {3};
    }
  endgroup

  // Breaks of the symbol sequence and their recovery
  typedef enum int {
    BREAK_DROPOUT_ACQUISITION,
    BREAK_DROPOUT_TRACKING,
    BREAK_SLEEP_RETENTION,
    BREAK_SLEEP_OFF,
    BREAK_WARM_SUCCESS,
    BREAK_WARM_FAILURE,
    BREAK_GEAR_UP,
    BREAK_GEAR_DOWN
  } break_kind_e;
  break_kind_e break_kind;
  covergroup cg_break;
    cp_break: coverpoint break_kind {
      bins dropout_acquisition = {BREAK_DROPOUT_ACQUISITION};
      bins dropout_tracking = {BREAK_DROPOUT_TRACKING};
      bins sleep_retention = {BREAK_SLEEP_RETENTION};
      bins sleep_off = {BREAK_SLEEP_OFF};
      bins warm_success = {BREAK_WARM_SUCCESS};
      bins warm_failure = {BREAK_WARM_FAILURE};
      bins gear_up = {BREAK_GEAR_UP};
      bins gear_down = {BREAK_GEAR_DOWN};
    }
  endgroup

  // Background scan outcomes
  typedef enum int {
    SCAN_OUTCOME_RESTORE,
    SCAN_OUTCOME_REFUSAL,
    SCAN_OUTCOME_TIMEOUT,
    SCAN_OUTCOME_LATE_ACK
  } scan_outcome_e;
  scan_outcome_e scan_outcome;
  covergroup cg_scan;
    cp_outcome: coverpoint scan_outcome {
      bins restore = {SCAN_OUTCOME_RESTORE};
      bins refusal = {SCAN_OUTCOME_REFUSAL};
      bins timeout = {SCAN_OUTCOME_TIMEOUT};
      bins late_ack = {SCAN_OUTCOME_LATE_ACK};
    }
  endgroup

  cg_event event_cover = new();
  cg_commit commit_cover = new();
  cg_config config_cover = new();
  cg_break break_cover = new();
  cg_scan scan_cover = new();

  function automatic void cover_commit(commit_kind_e kind);
    commit_kind = kind;
    commit_cover.sample();
  endfunction

  function automatic void cover_break(break_kind_e kind);
    break_kind = kind;
    break_cover.sample();
  endfunction

  function automatic void cover_scan(scan_outcome_e outcome);
    scan_outcome = outcome;
    scan_cover.sample();
  endfunction

  // Commits as the firmware model sees them taken. A reset test replaces the firmware
  // object, so the epoch is followed per object.
  erd_firmware covered_firmware;
  int covered_epoch;
  erd_config taken;

  always @(posedge clk) begin
    if (firmware != null && (firmware != covered_firmware || firmware.epoch != covered_epoch)) begin
      if (firmware == covered_firmware && firmware.committed.exists(firmware.epoch)) begin
        taken = firmware.committed[firmware.epoch];
        cover_commit(taken.restart ? COMMIT_RESTART : COMMIT_GAIN_ONLY);
        config_bandwidth = taken.bw;
        config_pilot_shift = int'(taken.pilot[12:8]);
        config_trk_corner = trk_corner(int'(taken.trk[6:0]), int'(taken.trk[13:8]));
        config_cover.sample();
      end
      covered_firmware = firmware;
      covered_epoch = firmware.epoch;
    end
  end

  function automatic int trk_corner(int f, int m);
    if (f == 1 && m == 2) return 0;
    if (f == 1 && m == 32) return 1;
    if (f == 4 && m == 32) return 2;
    if (f == 64 && m == 2) return 3;
    return 4;
  endfunction

  // COMMIT requests whose access phase falls in the boundary clock
`ifndef ERD_TB_GATE
  always @(posedge clk) begin
    if (rst_n && tb_if.psel && tb_if.penable && tb_if.pwrite && tb_if.paddr == REG_COMMIT &&
        tb_if.pwdata[0] && dut.boundary === 1'b1)
      cover_commit(COMMIT_ON_BOUNDARY);
  end
`endif

  function automatic bit all_power(logic [PWR_GROUPS-1:0][1:0] states, pwr_state_e state);
    for (int g = 0; g < PWR_GROUPS; g++) if (states[g] != state) return 0;
    return 1;
  endfunction

  // Sleep once every group has acknowledged retention or off, counted from all on
  bit powered;
  always @(posedge clk) begin
    if (!rst_n) begin
      powered <= 0;
    end else if (all_power(tb_if.pwr_ack, PWR_ON)) begin
      powered <= 1;
    end else if (powered && all_power(tb_if.pwr_ack, PWR_RET)) begin
      powered <= 0;
      cover_break(BREAK_SLEEP_RETENTION);
    end else if (powered && all_power(tb_if.pwr_ack, PWR_OFF)) begin
      powered <= 0;
      cover_break(BREAK_SLEEP_OFF);
    end
  end

  // Dropouts: a pause of the input while every group is on is taken as one in tracking
  // when symbols have come out, and in acquisition otherwise
  bit input_paused;
  always @(posedge clk) begin
    if (driver != null && scoreboard != null) begin
      if (driver.in_gap && !input_paused && all_power(tb_if.pwr_req, PWR_ON))
        cover_break(scoreboard.checked > 0 ? BREAK_DROPOUT_TRACKING : BREAK_DROPOUT_ACQUISITION);
      input_paused <= driver.in_gap;
    end
  end

  // Gear as seen by any DETECT read
  int gear_seen = -1;
  always @(posedge clk) begin
    if (rst_n && tb_if.psel && tb_if.penable && tb_if.pready && !tb_if.pwrite &&
        tb_if.paddr == REG_DETECT && !tb_if.pslverr) begin
      if (gear_seen == 0 && tb_if.prdata[4]) cover_break(BREAK_GEAR_UP);
      if (gear_seen == 1 && !tb_if.prdata[4]) cover_break(BREAK_GEAR_DOWN);
      gear_seen = int'(tb_if.prdata[4]);
    end
  end

  // Every event counter and IRQ_STATUS bit at the end of a test
  task automatic cover_events();
    logic [31:0] data;
    logic [31:0] sticky;
    apb.read_ok(REG_IRQ_STATUS, sticky);
    for (int i = 0; i <= EVENTS; i++) begin
      data = 0;
      if (i < EVENTS) apb.read_ok(REG_COUNT + 12'(4 * i), data);
      if (data[15:0] != 0 || sticky[i]) begin
        event_number = i;
        event_cover.sample();
      end
    end
  endtask
