  // Register map sequence, included in erd_tb_top

  // Register reset values
  typedef struct {
    logic [APB_AW-1:0] address;
    logic [31:0] value;
  } reset_value_t;

  task automatic check_reset_values(bit full);
    reset_value_t table_values[$];
    logic [31:0] data;
    table_values.push_back('{REG_ID, ERD_ID});
    table_values.push_back('{REG_CTRL, 32'h0});
    table_values.push_back('{REG_COMMIT, 32'h0});
    table_values.push_back('{REG_IRQ_STATUS, 32'h0});
    table_values.push_back('{REG_IRQ_MASK, 32'h0});
    table_values.push_back('{REG_MODE, 32'h0});
    table_values.push_back('{REG_PILOT, 32'h0000_030C});
    table_values.push_back('{REG_BOOST, 32'h0000_5555});
    table_values.push_back('{REG_PRBS, 32'h07FF_0005});
    table_values.push_back('{REG_CP_COUNT, 32'h0});
    table_values.push_back('{REG_CPC, 32'h0000_4E64});
    table_values.push_back('{REG_ACQ, 32'h0000_4804});
    table_values.push_back('{REG_DC, 32'h0000_000F});
    table_values.push_back('{REG_CSI, 32'h0000_0040});
    table_values.push_back('{REG_CHE, 32'h0});
    table_values.push_back('{REG_TRK, 32'h0110_1E01});
    table_values.push_back('{REG_RATIO, 32'h4000_0000});
    table_values.push_back('{REG_RATIO + 12'h4, 32'h4000_0000});
    table_values.push_back('{REG_RATIO + 12'h8, 32'h4000_0000});
    table_values.push_back('{REG_RECIP, 32'h4000_0000});
    table_values.push_back('{REG_RECIP + 12'h4, 32'h4000_0000});
    table_values.push_back('{REG_RECIP + 12'h8, 32'h4000_0000});
    table_values.push_back('{REG_CFO_EST, 32'h0});
    table_values.push_back('{REG_TIMING_EST, 32'h0});
    table_values.push_back('{REG_INT_EST, 32'h0});
    table_values.push_back('{REG_SCO_EST, 32'h0});
    table_values.push_back('{REG_DELAY_EST, 32'h0});
    table_values.push_back('{REG_DETECT, 32'h0});
    table_values.push_back('{REG_SCO_BATCH, 32'h0});
    table_values.push_back('{REG_SCAN, 32'h0});
    for (int mode = 0; mode < 3; mode++)
      for (int i = 0; i < 4; i++)
        table_values.push_back(
            '{REG_GAIN + 12'(4 * (4 * mode + i)),
            i == 2 ? 32'h0000_C000 : i == 3 ? 32'h0000_8000 : 32'h0800_1000 << mode});
    for (int mode = 0; mode < 3; mode++)
      table_values.push_back('{REG_SCO_GAIN_STEADY + 12'(4 * mode), 32'h0000_4000});
    for (int i = 0; i < EVENTS; i++) table_values.push_back('{REG_COUNT + 12'(4 * i), 32'h0});
    if (full) begin
      for (int set = 0; set < FIR_SETS; set++)
      for (int phase = 0; phase < FIR_PHASES; phase++)
      for (int tap = 0; tap < FIR_TAPS; tap++) begin
        logic [31:0] value = 0;
        if (set == 0) value = 32'(erd_firmware::linear_coefficient(3, phase, tap));
        table_values.push_back('{REG_FIR + 12'(4 * (32 * set + 8 * phase + tap)), value});
      end
    end
    foreach (table_values[i]) begin
      read_register(table_values[i].address, data);
      expect_that(data == table_values[i].value, $sformatf(
                  "reset value of 0x%03h: 0x%08h, expected 0x%08h",
                  table_values[i].address,
                  data,
                  table_values[i].value
                  ));
    end
    read_register(REG_STATUS, data);
    expect_that(data[23:16] == 0 && data[7] == 0 && data[5:2] == 0 && data[1:0] == 0, $sformatf(
                "STATUS after reset 0x%08h", data));
  endtask

  // Refused accesses: PSLVERR and no effect
  task automatic expect_refused(logic [APB_AW-1:0] address, logic [31:0] value, string what,
                                logic [3:0] strobe = 4'hF);
    logic [31:0] old_value;
    logic [31:0] after;
    logic [31:0] unused;
    bit error;
    bit read_error;
    apb.read(address, old_value, read_error);
    apb.access(1'b1, address, value, strobe, unused, error);
    apb.read(address, after, read_error);
    expect_that(error, $sformatf("%s: write of 0x%08h to 0x%03h accepted", what, value, address));
    expect_that(after == old_value, $sformatf("%s: 0x%03h changed to 0x%08h", what, address, after
                ));
  endtask

  task automatic expect_accepted(logic [APB_AW-1:0] address, logic [31:0] value, string what);
    logic [31:0] data;
    bit error;
    apb.write(address, value, error);
    expect_that(!error, $sformatf("%s: write of 0x%08h to 0x%03h refused", what, value, address));
    apb.read(address, data, error);
    expect_that(!error && data == value, $sformatf(
                "%s: 0x%03h reads 0x%08h after writing 0x%08h", what, address, data, value));
  endtask

  localparam int TRK_CORNERS[4][2] = '{'{1, 2}, '{1, 32}, '{4, 32}, '{64, 2}};

  task automatic test_regs();
    logic [APB_AW-1:0] unmapped[$] = '{
        12'h044,
        12'h048,
        12'h04C,
        12'h05C,
        12'h06C,
        12'h070,
        12'h07C,
        12'h0BC,
        12'h0FC,
        12'h180,
        12'h1FC,
        12'h3FC,
        12'h600,
        12'h7FC
    };
    logic [31:0] data;
    logic [31:0] status;
    bit error;

    check_reset_values(1);

    // Unmapped addresses, both directions
    foreach (unmapped[i]) begin
      apb.read(unmapped[i], data, error);
      expect_that(error, $sformatf("read of unmapped 0x%03h accepted", unmapped[i]));
      apb.write(unmapped[i], 32'hFFFF_FFFF, error);
      expect_that(error, $sformatf("write of unmapped 0x%03h accepted", unmapped[i]));
    end

    // Read-only registers
    expect_refused(REG_ID, 32'h0, "ID is read-only");
    expect_refused(REG_STATUS, 32'hFFFF_FFFF, "STATUS is read-only");
    expect_refused(REG_CFO_EST, 32'h1234, "CFO_EST is read-only");
    expect_refused(REG_TIMING_EST, 32'h1234, "TIMING_EST is read-only");
    expect_refused(REG_INT_EST, 32'h12, "INT_EST is read-only");
    expect_refused(REG_SCO_EST, 32'h1234, "SCO_EST is read-only");
    expect_refused(REG_DELAY_EST, 32'h1234, "DELAY_EST is read-only");
    expect_refused(REG_DETECT, 32'h3F, "DETECT is read-only");

    // SCO batch counters: write clears, no batch has run yet
    apb.read(REG_SCO_BATCH, data, error);
    expect_that(!error && data == '0, $sformatf("SCO_BATCH reads 0x%08h with error %0d before tracking", data, error));
    apb.write(REG_SCO_BATCH, 32'hFFFF_FFFF, error);
    expect_that(!error, "SCO_BATCH write refused");
    apb.access(1'b1, REG_SCO_BATCH, 32'h0, 4'h3, data, error);
    expect_that(error, "SCO_BATCH write with PSTRB 0x3 accepted");

    // Partial strobes
    expect_refused(REG_CSI, 32'h11, "PSTRB 0x1", 4'h1);
    expect_refused(REG_IRQ_MASK, 32'hFFF, "PSTRB 0x3", 4'h3);
    expect_refused(REG_CTRL, 32'h1, "PSTRB 0x0", 4'h0);

    // Refused values
    expect_refused(REG_MODE, 32'h3, "MODE 3");
    expect_refused(REG_MODE, 32'h30, "BW 3");
    expect_refused(REG_PILOT, 32'h0000_000C, "SP_SHIFT 0");
    expect_refused(REG_PILOT, 32'h0000_030B, "SP_SPACING != 4*SP_SHIFT");
    expect_refused(REG_BOOST, 32'h0, "BOOST 0");
    expect_refused(REG_PRBS, 32'h0000_0005, "PRBS seed 0");
    expect_refused(REG_CP_COUNT, 32'h41, "N2K 65");
    expect_refused(REG_CP_COUNT, 32'h8100, "N4K 129");
    expect_refused(REG_CP_COUNT, 32'h0101_0000, "N8K 257");
    expect_refused(REG_CPC, 32'h0000_4E60, "L_FINE 0");
    expect_refused(REG_CPC, 32'h0000_0E64, "L_DET 0");
    expect_refused(REG_ACQ, 32'h0000_4800, "N_LOSS 0");
    expect_refused(REG_ACQ, 32'h0000_0804, "MON_PERIODS 0");
    expect_refused(REG_TRK, 32'h0000_0200, "TRK F 0");
    expect_refused(REG_TRK, 32'h0000_0241, "TRK F 65");
    expect_refused(REG_TRK, 32'h0000_0101, "TRK M 1");
    expect_refused(REG_TRK, 32'h0000_2101, "TRK M 33");
    expect_refused(REG_TRK, 32'h0000_0309, "TRK F 9 M 3");
    expect_refused(REG_TRK, 32'h0000_0104, "TRK F 4 M 1");
    expect_refused(REG_RATIO, 32'h0, "RATIO 0");
    expect_refused(REG_RECIP + 12'h8, 32'h0, "RECIP 0");

    // Legal edges
    expect_accepted(REG_TRK, 32'h0000_0240, "TRK F 64 M 2");
    expect_refused(REG_TRK, 32'h0000_2008, "TRK F 8 M 32");
    expect_refused(REG_TRK, 32'h0000_0305, "TRK F 5 M 3");
    expect_accepted(REG_TRK, 32'h0000_0205, "TRK F 5 M 2");
    expect_accepted(REG_TRK, 32'h0000_2004, "TRK F 4 M 32");
    expect_accepted(REG_TRK, 32'h0000_0201, "TRK F 1 M 2");
    expect_accepted(REG_TRK, 32'h0000_1E01, "TRK GEAR 0");
    expect_accepted(REG_TRK, 32'h00FF_1E01, "TRK GEAR 255");
    expect_accepted(REG_TRK, 32'h0010_1E01, "TRK SEED 0");
    expect_accepted(REG_TRK, 32'h0110_1E01, "TRK default");
    expect_accepted(REG_ACQ, 32'h0000_F804, "ACQ MON_PERIODS 15");
    expect_accepted(REG_ACQ, 32'h0000_4804, "ACQ default");
    expect_accepted(REG_CP_COUNT, 32'h0100_8040, "CP_COUNT maxima");
    expect_accepted(REG_PILOT, 32'h0000_0104, "PILOT 4/1");
    expect_accepted(REG_PILOT, 32'h0000_030C, "PILOT default");
    expect_accepted(REG_MODE, 32'h0000_0029, "MODE 4K, 1/8, 7 MHz");
    expect_accepted(REG_MODE, 32'h0000_0040, "MODE AUTO");
    expect_accepted(REG_MODE, 32'h0000_0000, "MODE default");
    expect_accepted(REG_IRQ_MASK, 32'h0000_1FFF, "IRQ_MASK all 13 bits");
    expect_accepted(REG_IRQ_MASK, 32'h0000_0000, "IRQ_MASK clear");
    expect_accepted(REG_CTRL, 32'h0000_0006, "CTRL SLEEP and PWR_OFF");
    expect_accepted(REG_CTRL, 32'h0000_0000, "CTRL clear");

    // Interpolator sets: set 0 is selected by both banks, set 1 is free
    expect_refused(REG_FIR + 12'h00C, 32'h1000, "FIR set in use");
    expect_accepted(REG_FIR + 12'(4 * 32 + 4 * 3), 32'h0000_4000, "FIR set 1");
    expect_accepted(REG_FIR + 12'(4 * 32 + 4 * 7), 32'h0000_C000, "FIR set 1 negative");

    // Map window addresses the idle map bank
    expect_accepted(REG_MAP + 12'h004, 32'h0000_0123, "MAP entry 1");
    expect_accepted(REG_MAP + 12'h7FC, 32'h0000_1AA0, "MAP entry 511");

    // Counters: write clears, no error
    apb.write(REG_COUNT, 32'h1234, error);
    expect_that(!error, "write to COUNT_0 refused");

    // Restart commit: map written, so the map bank flips
    firmware.set_mode(0, 1, 0);
    apb.write_ok(REG_IRQ_MASK, 32'h1000);
    firmware.commit();
    firmware.read_status(status);
    expect_that(status[23:16] == 1 && status[3] == 1 && status[4] == 1, $sformatf(
                "STATUS after the first commit 0x%08h", status));
    read_register(REG_COUNT + 12'(4 * 6), data);
    expect_that(data == 1, $sformatf("RESTART count %0d after a restart commit", data));
    read_register(REG_IRQ_STATUS, data);
    expect_that(data == 32'h1000 || data == 32'h1040, $sformatf(
                "IRQ_STATUS 0x%04h after a restart commit, COMMIT_DONE is bit 12", data));
    cycles(3);
    expect_that(tb_if.irq === 1'b1, "o_irq low with COMMIT_DONE set and unmasked");
    apb.write_ok(REG_IRQ_STATUS, 32'h1000);
    read_register(REG_IRQ_STATUS, data);
    expect_that(data[12] == 1'b0, "COMMIT_DONE not cleared by writing 1");
    cycles(3);
    expect_that(tb_if.irq === 1'b0, "o_irq still high after the clear");

    // Gain-only commit: no restart, map bank stays
    firmware.set_csi_gain('h30);
    firmware.commit();
    firmware.read_status(status);
    expect_that(status[23:16] == 2 && status[3] == 0 && status[4] == 1, $sformatf(
                "STATUS after a gain-only commit 0x%08h", status));
    read_register(REG_COUNT + 12'(4 * 6), data);
    expect_that(data == 1, $sformatf("RESTART count %0d after a gain-only commit", data));
    apb.write(REG_COUNT + 12'(4 * 6), 32'h0, error);
    read_register(REG_COUNT + 12'(4 * 6), data);
    expect_that(!error && data == 0, "RESTART count not cleared by a write");

    // Set 1 is now free in both banks; after selecting it, it is in use
    apb.write_ok(REG_CHE, 32'h1);
    firmware.commit();
    expect_refused(REG_FIR + 12'(4 * 32), 32'h0000_0100, "FIR set 1 in use");
    expect_accepted(REG_FIR + 12'(4 * 64), 32'h0000_0100, "FIR set 2");

    // Every pilot pattern PILOT accepts and the corners of F and M, each committed while idle
    for (int shift = 1; shift <= 4; shift++) begin
      firmware.set_pilots(4 * shift, shift, 'h5555);
      firmware.commit();
      read_register(REG_PILOT, data);
      expect_that(data == 32'(4 * shift | (shift << 8)), $sformatf(
                  "PILOT reads 0x%08h after committing spacing %0d", data, 4 * shift));
    end
    firmware.set_pilots(12, 3, 'h5555);
    foreach (TRK_CORNERS[i]) begin
      firmware.set_trk(TRK_CORNERS[i][0], TRK_CORNERS[i][1]);
      firmware.commit();
    end
    firmware.set_trk(1, 30);
    firmware.commit();
    figures.push_back($sformatf("register map checked, %0d failures", failures.size()));
  endtask
