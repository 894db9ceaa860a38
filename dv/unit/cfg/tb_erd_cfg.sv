// Unit testbench of erd_cfg against a cycle model of the register map
`timescale 1ns / 1ps

module tb_erd_cfg;
  import erd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned DEFAULT_SEED = 20261220;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_AW-1:0] paddr = '0;
  logic [APB_DW-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  cfg_bank_t [1:0] bank;
  cfg_sel_t sel;
  logic enable;
  logic restart;
  logic sleep;
  logic pwr_off;
  logic boundary = 1'b0;
  logic timing_valid = 1'b0;
  hold_t hold = '0;
  logic map_rd_en = 1'b0;
  logic map_rd_bank = 1'b0;
  logic [MAP_AW-1:0] map_rd_addr = '0;
  logic [BIN_W-1:0] map_rd_data;
  logic [2:0] coef_shift = 3'd3;
  logic [1:0] coef_set = '0;
  logic [1:0] coef_phase = '0;
  logic [2:0] coef_tap = '0;
  logic signed [COEF_W-1:0] coef;
  acq_status_t acq_status = '0;
  trk_status_t trk_status = '0;
  logic pwr_ready = 1'b0;
  event_t events = '0;
  logic scan_park;
  logic scan_restore;
  logic scan_slot;
  logic scan_ready = 1'b0;
  logic scan_busy = 1'b0;
  logic [1:0] scan_valid = '0;
  logic scan_last_slot = 1'b0;

  always #5 clk = !clk;

  erd_cfg u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .o_irq           (irq),
      .o_bank          (bank),
      .o_sel           (sel),
      .o_enable        (enable),
      .o_restart       (restart),
      .o_sleep         (sleep),
      .o_pwr_off       (pwr_off),
      .i_boundary      (boundary),
      .i_timing_valid  (timing_valid),
      .i_hold          (hold),
      .i_map_rd_en     (map_rd_en),
      .i_map_rd_bank   (map_rd_bank),
      .i_map_rd_addr   (map_rd_addr),
      .o_map_rd_data   (map_rd_data),
      .i_coef_shift    (coef_shift),
      .i_coef_set      (coef_set),
      .i_coef_phase    (coef_phase),
      .i_coef_tap      (coef_tap),
      .o_coef          (coef),
      .i_acq_status    (acq_status),
      .i_trk_status    (trk_status),
      .i_pwr_ready     (pwr_ready),
      .i_out_held      (1'b0),
      .i_event         (events),
      .o_scan_park     (scan_park),
      .o_scan_restore  (scan_restore),
      .o_scan_slot     (scan_slot),
      .i_scan_ready    (scan_ready),
      .i_scan_busy     (scan_busy),
      .i_scan_valid    (scan_valid),
      .i_scan_last_slot(scan_last_slot)
  );

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Model of the register map
  // ---------------------------------------------------------------------------

  typedef enum int {
    K_NONE,
    K_ID,
    K_CTRL,
    K_COMMIT,
    K_STATUS,
    K_IRQ_STATUS,
    K_IRQ_MASK,
    K_SHADOW,
    K_COUNT,
    K_EST,
    K_FIR,
    K_MAP,
    K_SCAN,
    K_SCO_BATCH
  } kind_e;

  bit [31:0] m_shadow[int];
  bit [31:0] m_bank[2][int];
  bit m_bank_sel;
  bit m_map_sel;
  bit [7:0] m_epoch;
  bit m_pending;
  bit m_dirty;
  bit [2:0] m_ctrl;
  bit m_restart;
  bit [12:0] m_irq_status;
  bit [12:0] m_irq_mask;
  bit m_irq;
  int unsigned m_count[12];
  int unsigned m_sco_rejects;
  int unsigned m_sco_updates;
  bit [15:0] m_fir[128];
  bit m_fir_written[32];

  // Set 0 words not yet written read as linear interpolation for the shift
  function automatic bit [15:0] m_coef(int word, int shift);
    int phase = (word / 8) % 4;
    int tap = word % 8;
    if (word >= 32 || m_fir_written[word]) return m_fir[word];
    if (phase >= shift) return 0;
    if (tap == 3) return 16'(((shift - phase) * 16384 + shift / 2) / shift);
    if (tap == 4 && phase > 0) return 16'((phase * 16384 + shift / 2) / shift);
    return 0;
  endfunction
  bit [12:0] m_map[2][512];
  bit m_map_known[2][512];
  int m_commits;
  int m_restarts;

  // Expected unit-port data for the next cycle
  bit exp_map_valid;
  bit exp_map_known;
  bit [12:0] exp_map;
  bit [15:0] exp_coef;
  bit exp_coef_valid;

  int shadow_addrs[$];

  function automatic bit [31:0] field_mask(int addr);
    if (addr >= 'h50 && addr <= 'h68) return 32'hFFFF_FFFF;
    if (addr >= 'h80 && addr <= 'hAC) return 32'hFFFF_FFFF;
    if (addr >= 'hB0 && addr <= 'hB8) return 32'hFFFF_FFFF;
    case (addr)
      'h18: return 32'h0000_007F;
      'h1C: return 32'h0000_1F1F;
      'h20: return 32'h0000_FFFF;
      'h24: return 32'h07FF_07FF;
      'h28: return 32'h01FF_FF7F;
      'h2C: return 32'h0000_FFFF;
      'h30: return 32'h0000_FFFF;
      'h34: return 32'h0000_000F;
      'h38: return 32'h0000_00FF;
      'h3C: return 32'h0000_0003;
      'h40: return 32'h01FF_3F7F;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit [31:0] shadow_reset(int addr);
    if (addr >= 'h50 && addr <= 'h68) return 32'h4000_0000;
    if (addr >= 'hB0 && addr <= 'hB8) return 32'h0000_4000;
    if (addr >= 'h80 && addr <= 'hAC) begin
      if ((addr & 'hC) == 'h8) return 32'h0000_C000;
      if ((addr & 'hC) == 'hC) return 32'h0000_8000;
      case ((addr - 'h80) / 16)
        0: return 32'h0800_1000;
        1: return 32'h1000_2000;
        default: return 32'h2000_4000;
      endcase
    end
    case (addr)
      'h1C: return 32'h0000_030C;
      'h20: return 32'h0000_5555;
      'h24: return 32'h07FF_0005;
      'h2C: return 32'h0000_4E64;
      'h30: return 32'h0000_4804;
      'h34: return 32'h0000_000F;
      'h38: return 32'h0000_0040;
      'h40: return 32'h0110_1E01;
      default: return 32'h0;
    endcase
  endfunction

  function automatic kind_e kind_of(int addr);
    if (addr[1:0] != 0) return K_NONE;
    if (addr >= 'h800) return K_MAP;
    if (addr >= 'h400 && addr <= 'h5FC) return K_FIR;
    if (addr >= 'hC0 && addr <= 'hEC) return K_COUNT;
    if (addr inside {'hF0, 'hF4, 'hF8, 'h100, 'h104, 'h108}) return K_EST;
    if (addr >= 'h18 && addr <= 'h40) return K_SHADOW;
    if (addr inside {'h50, 'h54, 'h58, 'h60, 'h64, 'h68}) return K_SHADOW;
    if (addr >= 'h80 && addr <= 'hAC) return K_SHADOW;
    if (addr >= 'hB0 && addr <= 'hB8) return K_SHADOW;
    case (addr)
      'h00: return K_ID;
      'h04: return K_CTRL;
      'h08: return K_COMMIT;
      'h0C: return K_STATUS;
      'h10: return K_IRQ_STATUS;
      'h14: return K_IRQ_MASK;
      'h110: return K_SCAN;
      'h10C: return K_SCO_BATCH;
      default: return K_NONE;
    endcase
  endfunction

  function automatic bit is_refused(int addr, bit [31:0] d);
    int f;
    int m;
    if (addr >= 'h50 && addr <= 'h68) return d == 0;
    case (addr)
      'h18: return d[1:0] == 3 || d[5:4] == 3;
      'h1C: return !(d[12:8] >= 1 && d[12:8] <= 4 && int'(d[4:0]) == 4 * int'(d[12:8]));
      'h20: return d[15:0] == 0;
      'h24: return d[26:16] == 0;
      'h28: return d[6:0] > 64 || d[15:8] > 128 || d[24:16] > 256;
      'h2C: return d[3:0] == 0 || d[15:12] == 0;
      'h30: return d[3:0] == 0 || d[15:12] == 0;
      'h40: begin
        f = int'(d[6:0]);
        m = int'(d[13:8]);
        return !(f >= 1 && f <= 64 && m >= 2 && m <= 32 && (f <= 4 || m == 2));
      end
      default: return 1'b0;
    endcase
  endfunction

  function automatic void model_reset();
    foreach (shadow_addrs[i]) begin
      m_shadow[shadow_addrs[i]]  = shadow_reset(shadow_addrs[i]);
      m_bank[0][shadow_addrs[i]] = shadow_reset(shadow_addrs[i]);
      m_bank[1][shadow_addrs[i]] = shadow_reset(shadow_addrs[i]);
    end
    m_bank_sel = 0;
    m_map_sel = 0;
    m_epoch = 0;
    m_pending = 0;
    m_dirty = 0;
    m_ctrl = 0;
    m_restart = 0;
    m_irq_status = 0;
    m_irq_mask = 0;
    m_irq = 0;
    foreach (m_count[i]) m_count[i] = 0;
    m_sco_rejects = 0;
    m_sco_updates = 0;
    foreach (m_fir[i]) m_fir[i] = 0;
    foreach (m_fir_written[i]) m_fir_written[i] = 0;
    exp_map_valid = 0;
    exp_coef_valid = 0;
  endfunction

  function automatic bit restart_differs();
    int restart_addrs[$] = '{
        'h18,
        'h1C,
        'h20,
        'h24,
        'h28,
        'h40,
        'h50,
        'h54,
        'h58,
        'h60,
        'h64,
        'h68
    };
    foreach (restart_addrs[i]) begin
      if (m_shadow[restart_addrs[i]] != m_bank[m_bank_sel][restart_addrs[i]]) return 1;
    end
    return 0;
  endfunction

  function automatic bit [31:0] status_word();
    bit [31:0] w = 0;
    w[0] = acq_status.lock;
    w[1] = timing_valid;
    w[2] = m_pending;
    w[3] = m_bank_sel;
    w[4] = m_map_sel;
    w[5] = hold.map_bank[!m_map_sel];
    w[6] = pwr_ready;
    w[7] = acq_status.asleep;
    w[11:8] = acq_status.state;
    w[23:16] = m_epoch;
    return w;
  endfunction

  // Compares the committed bank outputs with the model's register words
  function automatic void check_bank(int b);
    bit [31:0] w[int];
    cfg_bank_t o = bank[b];
    w = m_bank[b];
    checks++;
    if (o.mode != w['h18][1:0] || o.guard != w['h18][3:2] || o.bw != w['h18][5:4] ||
        o.auto_mode != w['h18][6])
      fail($sformatf("bank %0d MODE fields", b));
    if (o.sp_spacing != w['h1C][4:0] || o.sp_shift != w['h1C][12:8])
      fail($sformatf("bank %0d PILOT fields", b));
    if (o.boost != w['h20][15:0]) fail($sformatf("bank %0d BOOST", b));
    if (o.prbs_poly != w['h24][10:0] || o.prbs_seed != w['h24][26:16])
      fail($sformatf("bank %0d PRBS fields", b));
    if (o.cp_count_2k != w['h28][6:0] || o.cp_count_4k != w['h28][15:8] ||
        o.cp_count_8k != w['h28][24:16])
      fail($sformatf("bank %0d CP_COUNT fields", b));
    if (o.l_fine != w['h2C][3:0] || o.rho != w['h2C][11:4] || o.l_det != w['h2C][15:12])
      fail($sformatf("bank %0d CPC fields", b));
    if (o.n_loss != w['h30][3:0] || o.lock_frac != w['h30][11:4] || o.mon_periods != w['h30][15:12])
      fail($sformatf("bank %0d ACQ fields", b));
    if (o.dc_shift != w['h34][3:0]) fail($sformatf("bank %0d DC", b));
    if (o.csi_gain != w['h38][7:0]) fail($sformatf("bank %0d CSI", b));
    if (o.fir_set != w['h3C][1:0]) fail($sformatf("bank %0d CHE", b));
    if (o.trk_f != w['h40][6:0] || o.trk_m != w['h40][13:8] || o.gear_symbols != w['h40][23:16] ||
        o.trk_seed != w['h40][24])
      fail($sformatf("bank %0d TRK fields", b));
    for (int i = 0; i < 3; i++) begin
      if (o.ratio[i] != w['h50+4*i]) fail($sformatf("bank %0d RATIO %0d", b, i));
      if (o.recip[i] != w['h60+4*i]) fail($sformatf("bank %0d RECIP %0d", b, i));
    end
    for (int m = 0; m < 3; m++)
    for (int l = 0; l < 2; l++)
    for (int g = 0; g < 2; g++) begin
      if (o.kp[m][l][g] != w['h80+4*(4*m+2*l+g)][15:0] ||
          o.ki[m][l][g] != w['h80+4*(4*m+2*l+g)][31:16])
        fail($sformatf("bank %0d GAIN %0d %0d %0d", b, m, l, g));
    end
    for (int m = 0; m < 3; m++) begin
      if (o.sco_steady_kp[m] != w['hB0+4*m][15:0] || o.sco_steady_ki[m] != w['hB0+4*m][31:16])
        fail($sformatf("bank %0d SCO_GAIN_STEADY %0d", b, m));
    end
  endfunction

  // Outputs that the model fixes for the cycle that is ending
  function automatic void check_outputs();
    checks++;
    if (sel.bank != m_bank_sel || sel.map_bank != m_map_sel || sel.epoch != m_epoch)
      fail($sformatf(
           "o_sel %0d/%0d/%0d, model %0d/%0d/%0d",
           sel.bank,
           sel.map_bank,
           sel.epoch,
           m_bank_sel,
           m_map_sel,
           m_epoch
           ));
    if ({pwr_off, sleep, enable} != m_ctrl)
      fail($sformatf("CTRL outputs %b, model %b", {pwr_off, sleep, enable}, m_ctrl));
    if (restart != m_restart) fail($sformatf("o_restart %0d, model %0d", restart, m_restart));
    if (irq != m_irq) fail($sformatf("o_irq %0d, model %0d", irq, m_irq));
    if (exp_map_valid && exp_map_known && map_rd_data != exp_map)
      fail($sformatf("map read %h, model %h", map_rd_data, exp_map));
    if (exp_coef_valid && coef != exp_coef)
      fail($sformatf("coef read %h, model %h", coef, exp_coef));
  endfunction

  // One clock of the model, from the inputs present before the edge
  bit prev_unit_idle_read;
  bit prev_reset;
  bit last_err;
  bit [31:0] last_rdata;
  bit last_done;

  function automatic void model_cycle();
    kind_e k = kind_of(int'(paddr));
    int addr = int'(paddr);
    bit transfer = psel && penable && pready;
    bit err = 0;
    bit [31:0] rdata = 0;
    bit write_ok;
    bit commit_write = 0;
    bit [12:0] irq_clear = 0;
    bit [12:0] ev_bits;
    int count_clear = -1;
    bit take;
    bit [31:0] shadow_next[int];
    bit unit_idle_read = map_rd_en && map_rd_bank == !m_map_sel;
    bit map_write = 0;

    // Wait states only for a map read that meets a unit read of the same bank,
    // or one whose access phase began in reset
    if (psel && penable && !pready) begin
      checks++;
      if (!(k == K_MAP && !pwrite && (unit_idle_read || prev_unit_idle_read || prev_reset)))
        fail($sformatf("unexpected wait state at %h", addr));
    end

    // Unit ports read the state before this edge
    exp_map_valid = map_rd_en;
    exp_map_known = m_map_known[map_rd_bank][map_rd_addr];
    exp_map = m_map[map_rd_bank][map_rd_addr];
    exp_coef_valid = 1;
    exp_coef = m_coef(32 * coef_set + 8 * coef_phase + coef_tap, coef_shift);

    shadow_next = m_shadow;
    if (transfer) begin
      if (k == K_NONE) err = 1;
      else if (pwrite) begin
        if (pstrb != 4'hF) err = 1;
        else if (k inside {K_ID, K_STATUS, K_EST}) err = 1;
        else if (k == K_SHADOW && (m_pending || is_refused(addr, pwdata))) err = 1;
        else if (k == K_MAP && (m_pending || hold.map_bank[!m_map_sel])) err = 1;
        else if (k == K_FIR && ((addr - 'h400) / 4 / 32 == m_bank[0]['h3C][1:0] ||
                                (addr - 'h400) / 4 / 32 == m_bank[1]['h3C][1:0]))
          err = 1;
        else if (k == K_SCAN && ((pwdata[0] && pwdata[1]) || (pwdata[0] && !scan_ready)
                                 || (pwdata[1] && (scan_busy || !scan_valid[pwdata[4]]
                                                   || m_ctrl[1] || acq_status.state == ACQ_SLEEP))))
          err = 1;
      end else begin
        case (k)
          K_ID: rdata = 32'h4552_4401;
          K_CTRL: rdata = {29'b0, m_ctrl};
          K_STATUS: rdata = status_word();
          K_IRQ_STATUS: rdata = {19'b0, m_irq_status};
          K_IRQ_MASK: rdata = {19'b0, m_irq_mask};
          K_SHADOW: rdata = m_shadow[addr];
          K_COUNT: rdata = m_count[(addr-'hC0)/4];
          K_EST: begin
            if (addr == 'hF0) rdata = acq_status.freq;
            else if (addr == 'hF4) rdata = 32'(acq_status.timing);
            else if (addr == 'hF8) rdata = {25'b0, acq_status.int_offset};
            else if (addr == 'h100) rdata = trk_status.ratio_adj;
            else if (addr == 'h104) rdata = {16'b0, trk_status.delay};
            else
              rdata = {
                24'b0,
                trk_status.sco_steady,
                trk_status.sco_batch,
                acq_status.detected,
                trk_status.gear,
                acq_status.guard,
                acq_status.mode
              };
          end
          K_FIR: rdata = {16'b0, m_coef((addr - 'h400) / 4, coef_shift)};
          K_MAP: rdata = {19'b0, m_map[!m_map_sel][(addr-'h800)/4]};
          K_SCAN: rdata = {27'b0, scan_last_slot, 1'b0, scan_valid, scan_busy};
          K_SCO_BATCH: rdata = {m_sco_updates[15:0], m_sco_rejects[15:0]};
          default: rdata = 0;
        endcase
      end
      checks++;
      if (pslverr != err)
        fail($sformatf("PSLVERR %0d, model %0d at %h write %0d", pslverr, err, addr, pwrite));
      if (!pwrite && !err && prdata != rdata &&
          !(k == K_MAP && !m_map_known[!m_map_sel][(addr-'h800)/4]))
        fail($sformatf("read %h = %h, model %h", addr, prdata, rdata));
      last_err   = err;
      last_rdata = prdata;
      last_done  = 1;
      write_ok   = pwrite && !err;
      if (write_ok) begin
        case (k)
          K_CTRL: m_ctrl = pwdata[2:0];
          K_COMMIT: commit_write = pwdata[0];
          K_IRQ_STATUS: irq_clear = pwdata[12:0];
          K_IRQ_MASK: ;
          K_SHADOW: shadow_next[addr] = pwdata & field_mask(addr);
          K_COUNT: count_clear = (addr - 'hC0) / 4;
          K_FIR: begin
            m_fir[(addr-'h400)/4] = pwdata[15:0];
            if ((addr - 'h400) / 4 < 32) m_fir_written[(addr-'h400)/4] = 1;
          end
          K_MAP: map_write = 1;
          default: ;
        endcase
      end
    end

    // Events and interrupts
    ev_bits = {
      1'b0,
      events.warm_fail,
      events.retune_timeout,
      events.pwr_timeout,
      events.slip,
      events.int_fail,
      events.restart,
      events.mode_change,
      events.drift,
      events.dropout,
      events.out_drop,
      events.lock_lost,
      events.lock_acquired
    };
    ev_bits[6] = ev_bits[6] | m_restart;
    take = (m_pending || commit_write) && !hold.bank[!m_bank_sel] && (boundary || !timing_valid);
    ev_bits[12] = take;
    m_irq = |(m_irq_status & m_irq_mask);
    m_irq_status = (m_irq_status & ~irq_clear) | ev_bits;
    for (int i = 0; i < 12; i++) begin
      if (count_clear == i) m_count[i] = ev_bits[i];
      else if (ev_bits[i] && m_count[i] < 16'hFFFF) m_count[i]++;
    end
    if (transfer && pwrite && !err && k == K_SCO_BATCH) begin
      m_sco_rejects = trk_status.sco_reject;
      m_sco_updates = trk_status.sco_update;
    end else begin
      if (trk_status.sco_reject && m_sco_rejects < 16'hFFFF) m_sco_rejects++;
      if (trk_status.sco_update && m_sco_updates < 16'hFFFF) m_sco_updates++;
    end
    if (transfer && pwrite && !err && k == K_IRQ_MASK) m_irq_mask = pwdata[12:0];

    // Commit
    // A map read started in this clock goes to the bank that is idle after it
    prev_unit_idle_read = map_rd_en && map_rd_bank == !(m_map_sel ^ (take && m_dirty));
    prev_reset = 0;
    m_restart = take && (m_dirty || restart_differs());
    if (take) begin
      m_bank[!m_bank_sel] = m_shadow;
      m_bank_sel = !m_bank_sel;
      m_epoch++;
      if (m_dirty) m_map_sel = !m_map_sel;
      m_dirty   = 0;
      m_pending = 0;
      m_commits++;
      if (m_restart) m_restarts++;
    end else begin
      m_pending = m_pending || commit_write;
    end
    if (map_write) begin
      m_map[!m_map_sel][(addr-'h800)/4] = pwdata[12:0];
      m_map_known[!m_map_sel][(addr-'h800)/4] = 1;
      m_dirty = 1;
    end
    m_shadow = shadow_next;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (pready) fail("PREADY high in reset");
      model_reset();
      prev_reset = 1;
    end else begin
      check_outputs();
      check_bank(0);
      check_bank(1);
      model_cycle();
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  // One APB transfer, driven between falling edges. The model checks the
  // response at the completing edge. Boundary and events can be pulsed in the
  // access cycle to hit the simultaneous cases.
  task automatic apb(input bit write, input int addr, input bit [31:0] data = 0,
                     input bit [3:0] strb = 4'hF, input bit boundary_in_access = 0,
                     input event_t events_in_access = '0);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = APB_AW'(addr);
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    last_done = 0;
    @(negedge clk);
    penable = 1;
    if (boundary_in_access) boundary = 1;
    if (events_in_access != '0) events = events_in_access;
    forever begin
      #1;
      if (pready) break;
      @(negedge clk);
    end
    @(negedge clk);
    if (boundary_in_access) boundary = 0;
    if (events_in_access != '0) events = '0;
    psel = 0;
    penable = 0;
    if (!last_done) fail("transfer not seen by the model");
  endtask

  task automatic wr(input int addr, input bit [31:0] data, input bit [3:0] strb = 4'hF);
    apb(1, addr, data, strb);
  endtask

  task automatic rd(input int addr, output bit [31:0] data);
    apb(0, addr);
    data = last_rdata;
  endtask

  task automatic expect_wr(input int addr, input bit [31:0] data, input bit err);
    wr(addr, data);
    checks++;
    if (last_err != err)
      fail($sformatf("write %h = %h: PSLVERR %0d, expected %0d", addr, data, last_err, err));
  endtask

  task automatic expect_rd(input int addr, input bit [31:0] value);
    bit [31:0] d;
    rd(addr, d);
    checks++;
    if (last_err || d != value)
      fail($sformatf("read %h = %h err %0d, expected %h", addr, d, last_err, value));
  endtask

  // Event pulse by its IRQ bit, in the order of the register map
  function automatic event_t event_by_index(int i);
    event_t ev = '0;
    case (i)
      0: ev.lock_acquired = 1;
      1: ev.lock_lost = 1;
      2: ev.out_drop = 1;
      3: ev.dropout = 1;
      4: ev.drift = 1;
      5: ev.mode_change = 1;
      6: ev.restart = 1;
      7: ev.int_fail = 1;
      8: ev.slip = 1;
      9: ev.pwr_timeout = 1;
      10: ev.retune_timeout = 1;
      default: ev.warm_fail = 1;
    endcase
    return ev;
  endfunction

  function automatic bit [31:0] trk_word(int f, int m);
    return {7'd0, 1'b1, 8'd16, 2'b0, 6'(m), 1'b0, 7'(f)};
  endfunction

  task automatic idle(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic pulse_boundary();
    boundary = 1;
    @(negedge clk);
    boundary = 0;
  endtask

  task automatic do_reset();
    rst_n = 0;
    idle(4);
    rst_n = 1;
  endtask

  task automatic expect_epoch(input int epoch, input string what);
    checks++;
    if (sel.epoch != 8'(epoch))
      fail($sformatf("%s: epoch %0d, expected %0d", what, sel.epoch, epoch));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_reset_values();
    bit [31:0] d;
    // Every word address: mapped ones read their reset value, others fail
    for (int a = 0; a < 'h800; a += 4) begin
      rd(a, d);
    end
    expect_rd('h000, 32'h4552_4401);
    expect_rd('h01C, 32'h0000_030C);
    expect_rd('h024, 32'h07FF_0005);
    expect_rd('h004, 32'h0000_0000);
    expect_rd('h018, 32'h0000_0000);
    expect_rd('h030, 32'h0000_4804);
    expect_rd('h040, 32'h0110_1E01);
    expect_rd('h0A4, 32'h2000_4000);
    expect_rd('h0A8, 32'h0000_C000);
    expect_rd('h0AC, 32'h0000_8000);
    expect_rd('h0B0, 32'h0000_4000);
    expect_rd('h0B8, 32'h0000_4000);
    expect_rd('h0EC, 32'h0000_0000);
    expect_rd('h100, 32'h0000_0000);
    expect_rd('h104, 32'h0000_0000);
    expect_rd('h108, 32'h0000_0000);
    expect_rd('h42C, 32'h0000_2AAB);
    expect_rd('h44C, 32'h0000_1555);
    // Unaligned and unmapped
    rd('h002, d);
    if (!last_err) fail("unaligned read accepted");
    rd('h044, d);
    if (!last_err) fail("unmapped read accepted");
    rd('h10C, d);
    if (last_err) fail("SCO_BATCH read refused");
    rd('h10E, d);
    if (!last_err) fail("unaligned SCO_BATCH read accepted");
    rd('h600, d);
    if (!last_err) fail("read past the coefficient store accepted");
  endtask

  task automatic test_errors();
    // Read-only and unmapped
    expect_wr('h000, 32'h1, 1);
    expect_wr('h00C, 32'h1, 1);
    expect_wr('h0F0, 32'h1, 1);
    expect_wr('h0F8, 32'h1, 1);
    expect_wr('h100, 32'h1, 1);
    expect_wr('h104, 32'h1, 1);
    expect_wr('h108, 32'h1, 1);
    expect_wr('h044, 32'h1, 1);
    expect_wr('h0FC, 32'h1, 1);
    expect_wr('h10C, 32'h1, 0);
    expect_wr('h600, 32'h1, 1);
    // PSTRB
    wr('h034, 32'h3, 4'h7);
    if (!last_err) fail("PSTRB 7 accepted");
    wr('h004, 32'h1, 4'h1);
    if (!last_err) fail("PSTRB 1 accepted");
    expect_rd('h034, 32'hF);
    // F and M at the legal edges, the rest of the word at its reset value
    expect_wr('h040, trk_word(0, 2), 1);
    expect_wr('h040, trk_word(65, 2), 1);
    expect_wr('h040, trk_word(127, 2), 1);
    expect_wr('h040, trk_word(1, 1), 1);
    expect_wr('h040, trk_word(1, 0), 1);
    expect_wr('h040, trk_word(1, 33), 1);
    expect_wr('h040, trk_word(1, 63), 1);
    expect_wr('h040, trk_word(9, 3), 1);
    expect_wr('h040, trk_word(64, 32), 1);
    expect_wr('h040, trk_word(4, 1), 1);
    expect_wr('h040, trk_word(64, 2), 0);
    expect_rd('h040, trk_word(64, 2));
    expect_wr('h040, trk_word(8, 32), 1);
    expect_wr('h040, trk_word(5, 3), 1);
    expect_wr('h040, trk_word(4, 32), 0);
    expect_rd('h040, trk_word(4, 32));
    expect_wr('h040, trk_word(1, 30), 0);
    expect_wr('h040, trk_word(63, 2), 0);
    expect_wr('h040, trk_word(9, 2), 0);
    expect_wr('h040, trk_word(8, 3), 1);
    expect_wr('h040, trk_word(8, 2), 0);
    expect_wr('h040, trk_word(5, 2), 0);
    expect_wr('h040, trk_word(1, 2), 0);
    expect_wr('h040, trk_word(1, 32), 0);
    expect_rd('h040, trk_word(1, 32));
    // GEAR takes every value, 0 keeps gear 0
    expect_wr('h040, {8'd0, 8'd0, 2'b0, 6'd30, 1'b0, 7'd1}, 0);
    expect_wr('h040, {8'd0, 8'd255, 2'b0, 6'd30, 1'b0, 7'd1}, 0);
    expect_rd('h040, 32'h00FF_1E01);
    expect_wr('h040, {8'd0, 8'd255, 2'b0, 6'd30, 1'b0, 7'd0}, 1);
    expect_rd('h040, 32'h00FF_1E01);

    // SEED takes either value, the bits above it read zero
    expect_wr('h040, 32'h0110_1E01, 0);
    expect_rd('h040, 32'h0110_1E01);
    expect_wr('h040, 32'hFE10_1E01, 0);
    expect_rd('h040, 32'h0010_1E01);
    expect_wr('h040, 32'h0110_1E01, 0);
    // AUTO on its own and with the mode fields
    expect_wr('h018, 32'h0000_0040, 0);
    expect_rd('h018, 32'h0000_0040);
    expect_wr('h018, 32'h0000_0043, 1);
    expect_wr('h018, 32'h0000_0000, 0);
    expect_wr('h018, 32'h0000_0003, 1);
    expect_wr('h018, 32'h0000_0030, 1);
    expect_wr('h018, 32'h0000_0026, 0);
    expect_wr('h01C, 32'h0000_0000, 1);
    expect_wr('h01C, 32'h0000_0410, 0);
    expect_wr('h01C, 32'h0000_0411, 1);
    expect_wr('h01C, 32'h0000_0514, 1);
    expect_wr('h01C, 32'h0000_0104, 0);
    expect_wr('h020, 32'h0000_0000, 1);
    expect_wr('h024, 32'h0000_0005, 1);
    expect_wr('h028, {7'b0, 9'd256, 8'd128, 1'b0, 7'd64}, 0);
    expect_wr('h028, {7'b0, 9'd257, 8'd128, 1'b0, 7'd64}, 1);
    expect_wr('h028, {7'b0, 9'd256, 8'd129, 1'b0, 7'd64}, 1);
    expect_wr('h028, {7'b0, 9'd256, 8'd128, 1'b0, 7'd65}, 1);
    expect_wr('h02C, 32'h0000_4E60, 1);
    expect_wr('h02C, 32'h0000_0E61, 1);
    expect_wr('h030, 32'h0000_0800, 1);
    expect_wr('h030, 32'h0000_0804, 1);
    expect_wr('h030, 32'h0000_0801, 1);
    expect_rd('h030, 32'h0000_4804);
    expect_wr('h030, 32'h0000_1001, 0);
    expect_wr('h030, 32'h0000_FFFF, 0);
    expect_rd('h030, 32'h0000_FFFF);
    expect_wr('h030, 32'h0000_4804, 0);
    expect_wr('h050, 32'h0000_0000, 1);
    expect_wr('h068, 32'h0000_0000, 1);
    expect_wr('h068, 32'h5555_5555, 0);
    // The committed banks both select set 0 after reset
    expect_wr('h404, 32'h0000_1234, 1);
    expect_wr('h480, 32'h0000_1234, 0);
    expect_rd('h480, 32'h0000_1234);
  endtask

  task automatic test_commits();
    bit [31:0] d;
    int epoch0;
    bit map0;
    int restarts0;
    do_reset();
    timing_valid = 1;
    idle(2);
    epoch0 = int'(sel.epoch);
    restarts0 = m_restarts;

    // Commit waits for a boundary, then applies without a break
    expect_wr('h038, 32'h0000_0077, 0);
    expect_wr('h008, 32'h1, 0);
    idle(5);
    expect_epoch(epoch0, "before the boundary");
    rd('h00C, d);
    if (!d[2]) fail("COMMIT_PENDING not shown");
    expect_wr('h038, 32'h0000_0011, 1);
    pulse_boundary();
    idle(1);
    expect_epoch(epoch0 + 1, "boundary commit");
    if (bank[sel.bank].csi_gain != 8'h77) fail("CSI gain not committed");
    if (m_restarts != restarts0) fail("CSI commit restarted");

    // Request in the boundary cycle itself
    expect_wr('h034, 32'h0000_0005, 0);
    apb(1, 'h008, 32'h1, 4'hF, 1);
    expect_epoch(epoch0 + 2, "boundary-cycle commit");
    if (bank[sel.bank].dc_shift != 4'd5) fail("DC shift not committed");

    // Held idle bank: the commit waits even at boundaries
    hold.bank[!sel.bank] = 1;
    expect_wr('h038, 32'h0000_0022, 0);
    expect_wr('h008, 32'h1, 0);
    pulse_boundary();
    idle(3);
    pulse_boundary();
    expect_epoch(epoch0 + 2, "held bank");
    hold.bank = 0;
    idle(3);
    expect_epoch(epoch0 + 2, "released bank without a boundary");
    pulse_boundary();
    idle(1);
    expect_epoch(epoch0 + 3, "released bank at a boundary");

    // Without timing the commit is taken at once, once the bank is free
    timing_valid = 0;
    hold.bank[!sel.bank] = 1;
    expect_wr('h020, 32'h0000_4000, 0);
    expect_wr('h008, 32'h1, 0);
    idle(4);
    expect_epoch(epoch0 + 3, "held bank without timing");
    hold.bank = 0;
    idle(2);
    expect_epoch(epoch0 + 4, "commit without timing");
    if (m_restarts != restarts0 + 1) fail("boost commit did not restart");

    // Map write then commit flips the map bank; a gain-only commit does not
    map0 = sel.map_bank;
    expect_wr('h800 + 4 * 7, 32'h0000_0123, 0);
    expect_wr('h808, 32'h0000_0456, 0);
    expect_rd('h800 + 4 * 7, 32'h0000_0123);
    expect_wr('h008, 32'h1, 0);
    idle(2);
    if (sel.map_bank == map0 || m_restarts != restarts0 + 2) fail("map commit did not flip");
    expect_wr('h084, 32'h0100_0200, 0);
    expect_wr('h008, 32'h1, 0);
    idle(2);
    if (sel.map_bank == map0 || m_restarts != restarts0 + 2)
      fail("gain commit flipped or restarted");
    map_rd_en   = 1;
    map_rd_bank = sel.map_bank;
    map_rd_addr = 7;
    @(negedge clk);
    map_rd_en = 0;
    #1;
    if (map_rd_data != 13'h123) fail("unit read of the committed map");

    // Writes refused while pending, map refused while its idle bank is held
    timing_valid = 1;
    expect_wr('h008, 32'h1, 0);
    expect_wr('h0A0, 32'h1, 1);
    expect_wr('h800, 32'h1, 1);
    expect_wr('h004, 32'h0, 0);
    pulse_boundary();
    idle(1);
    expect_wr('h808, 32'h0AB, 0);
    hold.map_bank[!sel.map_bank] = 1;
    expect_wr('h800, 32'h1, 1);
    rd('h00C, d);
    if (!d[5]) fail("MAP_BUSY not shown");
    // APB read of the held idle bank while a unit reads it takes a wait state
    map_rd_en   = 1;
    map_rd_bank = !sel.map_bank;
    map_rd_addr = 3;
    fork
      rd('h808, d);
      begin
        idle(2);
        map_rd_en = 0;
      end
    join
    if (d[12:0] != 13'h0AB) fail("map read behind a unit read");
    hold.map_bank = 0;
    expect_wr('h800, 32'h1, 0);

    // Restart commit with a map flip: while the old epoch drains, its banks
    // stay held, so a map write is refused and the next commit waits
    expect_wr('h808, 32'h0000_0321, 0);
    expect_wr('h008, 32'h1, 0);
    restarts0 = m_restarts;
    map0 = sel.map_bank;
    pulse_boundary();
    idle(1);
    if (sel.map_bank == map0 || m_restarts != restarts0 + 1)
      fail("restart commit did not flip the map");
    hold.bank[!sel.bank] = 1;
    hold.map_bank[!sel.map_bank] = 1;
    expect_wr('h800, 32'h1, 1);
    expect_wr('h038, 32'h0000_0044, 0);
    expect_wr('h008, 32'h1, 0);
    epoch0 = int'(sel.epoch);
    pulse_boundary();
    idle(2);
    pulse_boundary();
    expect_epoch(epoch0, "commit during the drain");
    hold.bank = 0;
    hold.map_bank = 0;
    pulse_boundary();
    idle(1);
    expect_epoch(epoch0 + 1, "commit after the drain");
    expect_wr('h800, 32'h1, 0);

    // Coefficient set in use by either bank
    expect_wr('h03C, 32'h2, 0);
    expect_wr('h008, 32'h1, 0);
    pulse_boundary();
    idle(1);
    expect_wr('h400 + 4 * 64, 32'h7, 1);
    expect_wr('h400 + 4 * 32, 32'h7, 0);
    timing_valid = 0;
  endtask

  // Restart rule of the new fields, and the requests that meet at a commit
  task automatic test_new_fields();
    bit [31:0] d;
    int restarts0;
    int epoch0;
    do_reset();
    timing_valid = 1;
    idle(2);

    // AUTO and GEAR restart, MON_PERIODS does not
    restarts0 = m_restarts;
    expect_wr('h018, 32'h0000_0040, 0);
    expect_wr('h008, 32'h1, 0);
    pulse_boundary();
    idle(2);
    if (m_restarts != restarts0 + 1 || !bank[sel.bank].auto_mode) fail("AUTO commit");
    expect_wr('h040, 32'h0020_1E01, 0);
    expect_wr('h008, 32'h1, 0);
    pulse_boundary();
    idle(2);
    if (m_restarts != restarts0 + 2 || bank[sel.bank].gear_symbols != 8'd32) fail("GEAR commit");
    expect_wr('h030, 32'h0000_7804, 0);
    expect_wr('h008, 32'h1, 0);
    pulse_boundary();
    idle(2);
    if (m_restarts != restarts0 + 2 || bank[sel.bank].mon_periods != 4'd7)
      fail("MON_PERIODS commit");

    // STATUS read in the clock the commit is taken returns the state before it
    epoch0 = int'(sel.epoch);
    expect_wr('h008, 32'h1, 0);
    apb(0, 'h00C, 0, 4'hF, 1);
    d = last_rdata;
    checks++;
    if (!d[2] || d[23:16] != 8'(epoch0)) fail($sformatf("STATUS at the commit %h", d));
    expect_epoch(epoch0 + 1, "commit under a STATUS read");
    expect_rd('h00C, status_word());

    // COMMIT_DONE is bit 12 and a commit wins over its own clear
    wr('h010, 32'h1FFF);
    expect_rd('h010, 32'h0);
    expect_wr('h008, 32'h1, 0);
    apb(1, 'h010, 32'h1000, 4'hF, 1);
    expect_rd('h010, 32'h0000_1000);
    wr('h010, 32'h1000);
    expect_rd('h010, 32'h0);
    timing_valid = 0;
  endtask

  // CTRL bits, STATUS.ASLEEP and the read-only estimates
  task automatic test_ctrl_and_estimates();
    expect_wr('h004, 32'h0000_0002, 0);
    checks++;
    if (!sleep || pwr_off || enable) fail("CTRL.SLEEP alone");
    expect_wr('h004, 32'h0000_0007, 0);
    checks++;
    if (!sleep || !pwr_off || !enable) fail("CTRL all set");
    expect_rd('h004, 32'h0000_0007);
    expect_wr('h004, 32'hFFFF_FFF8, 0);
    expect_rd('h004, 32'h0000_0000);
    checks++;
    if (sleep || pwr_off || enable) fail("CTRL cleared");

    acq_status = '0;
    acq_status.asleep = 1;
    acq_status.mode = MODE_8K;
    acq_status.guard = GUARD_1_4;
    acq_status.detected = 1;
    trk_status.gear = 1;
    trk_status.ratio_adj = -32'sd322123;
    trk_status.delay = -16'sd256;
    idle(1);
    expect_rd('h00C, status_word());
    expect_rd('h100, 32'hFFFB_15B5);
    expect_rd('h104, 32'h0000_FF00);
    expect_rd('h108, 32'h0000_003E);
    trk_status.gear = 0;
    acq_status.detected = 0;
    acq_status.mode = MODE_4K;
    acq_status.guard = GUARD_1_16;
    trk_status.delay = 16'sd32767;
    idle(1);
    expect_rd('h104, 32'h0000_7FFF);
    expect_rd('h108, 32'h0000_0005);
    acq_status = '0;
    trk_status = '0;
  endtask

  // SCO_BATCH counters and the SCO bits of DETECT
  task automatic test_sco_batch();
    expect_wr('h10C, 32'h0, 0);
    expect_rd('h10C, 32'h0);
    for (int i = 0; i < 5; i++) begin
      trk_status.sco_reject = 1;
      trk_status.sco_update = i < 3;
      idle(1);
      trk_status.sco_reject = 0;
      trk_status.sco_update = 0;
      idle(2);
    end
    expect_rd('h10C, 32'h0003_0005);

    // Updates saturate at 0xFFFF, rejects keep their count
    trk_status.sco_update = 1;
    idle(70000);
    trk_status.sco_update = 0;
    expect_rd('h10C, 32'hFFFF_0005);

    // A write clears both, and a pulse in the clock of the write counts
    trk_status.sco_reject = 1;
    expect_wr('h10C, 32'h0, 0);
    trk_status.sco_reject = 0;
    idle(1);
    expect_rd('h10C, 32'h0000_0001);
    expect_wr('h10C, 32'hFFFF_FFFF, 0);
    expect_rd('h10C, 32'h0);
    wr('h10C, 32'h0, 4'h3);
    if (!last_err) fail("SCO_BATCH write with PSTRB 3 accepted");

    trk_status.sco_batch = 1;
    idle(1);
    expect_rd('h108, 32'h0000_0040);
    trk_status.sco_steady = 1;
    idle(1);
    expect_rd('h108, 32'h0000_00C0);
    trk_status.sco_batch = 0;
    idle(1);
    expect_rd('h108, 32'h0000_0080);
    trk_status = '0;
  endtask

  // SCAN: refusals against the ready, busy and valid inputs, and the pulses
  int   scan_parks = 0;
  int   scan_restores = 0;
  logic scan_slot_seen;

  // Only after reset, because the pulse flops start random
  always @(posedge clk) begin
    if (rst_n) begin
      if (scan_park) scan_parks++;
      if (scan_restore) scan_restores++;
      if (scan_park || scan_restore) scan_slot_seen = scan_slot;
      if (scan_park && scan_restore) fail("park and restore pulsed together");
    end
  end

  task automatic test_scan();
    expect_rd('h110, 32'h0);
    expect_wr('h110, 32'h1, 1);
    expect_wr('h110, 32'h2, 1);
    expect_wr('h110, 32'h0, 0);
    scan_ready = 1'b1;
    expect_wr('h110, 32'h3, 1);
    expect_wr('h110, 32'h11, 0);
    idle(2);
    if (scan_parks != 1 || scan_slot_seen !== 1'b1) fail("park of slot 1 not pulsed");
    scan_ready = 1'b0;
    scan_busy = 1'b1;
    scan_valid = 2'b10;
    scan_last_slot = 1'b1;
    expect_rd('h110, 32'h15);
    expect_wr('h110, 32'h12, 1);
    scan_busy = 1'b0;
    expect_wr('h110, 32'h2, 1);
    expect_wr('h110, 32'h12, 0);
    idle(2);
    if (scan_restores != 1 || scan_slot_seen !== 1'b1) fail("restore of slot 1 not pulsed");
    if (scan_parks != 1) fail("refused park pulsed");

    // Restore refused from the sleep request until the wake has ended
    expect_wr('h004, 32'h0000_0003, 0);
    expect_wr('h110, 32'h12, 1);
    acq_status.state = ACQ_SLEEP;
    expect_wr('h110, 32'h12, 1);
    expect_wr('h004, 32'h0000_0001, 0);
    expect_wr('h110, 32'h12, 1);
    acq_status.state = ACQ_VERIFY;
    expect_wr('h110, 32'h12, 0);
    idle(2);
    if (scan_restores != 2) fail("restore after the wake not pulsed");
    acq_status = '0;
    expect_wr('h004, 32'h0000_0000, 0);
    scan_valid = 2'b00;
    scan_last_slot = 1'b0;
  endtask

  task automatic test_events();
    bit [31:0] d;
    event_t ev;
    wr('h014, 32'h1FFF);
    events.dropout = 1;
    idle(1);
    events.dropout = 0;
    idle(2);
    if (!irq) fail("irq not raised");
    // Event and W1C of its bit in the same cycle
    ev = '0;
    ev.dropout = 1;
    ev.drift = 1;
    apb(1, 'h010, 32'h1FFF, 4'hF, 0, ev);
    expect_rd('h010, 32'h0000_0018);
    // Event and counter clear in the same cycle
    ev = '0;
    ev.dropout = 1;
    apb(1, 'h0CC, 32'h0, 4'hF, 0, ev);
    expect_rd('h0CC, 32'h1);
    wr('h010, 32'h1FFF);
    // WARM_FAIL is bit 11 and count 11, and the same two cases hold for it
    events.warm_fail = 1;
    idle(1);
    events.warm_fail = 0;
    expect_rd('h010, 32'h0000_0800);
    expect_rd('h0EC, 32'h1);
    wr('h014, 32'h0800);
    idle(2);
    if (!irq) fail("irq not raised by WARM_FAIL");
    wr('h014, 32'h1000);
    idle(2);
    if (irq) fail("irq from WARM_FAIL with its mask bit clear");
    ev = '0;
    ev.warm_fail = 1;
    apb(1, 'h010, 32'h0800, 4'hF, 0, ev);
    expect_rd('h010, 32'h0000_0800);
    wr('h010, 32'h0800);
    expect_rd('h010, 32'h0);
    apb(1, 'h0EC, 32'hFFFF, 4'hF, 0, ev);
    expect_rd('h0EC, 32'h1);
    wr('h0EC, 32'h0);
    expect_rd('h0EC, 32'h0);
    wr('h010, 32'h0800);
    // Every event lands on its own bit and counter
    for (int i = 0; i < 12; i++) begin
      wr('h0C0 + 4 * i, 32'h0);
      events = event_by_index(i);
      idle(1);
      events = '0;
      expect_rd('h010, 32'h1 << i);
      expect_rd('h0C0 + 4 * i, 32'h1);
      wr('h010, 32'h1 << i);
    end
    // Saturation
    events.slip = 1;
    idle(70000);
    events.slip = 0;
    expect_rd('h0E0, 32'hFFFF);
    wr('h0E0, 32'h1234);
    expect_rd('h0E0, 32'h0);
    wr('h010, 32'h1FFF);
    wr('h014, 32'h0);
  endtask

  // Random traffic; the model checks every response and output
  task automatic test_random(int n);
    int addrs[$];
    int a;
    bit [31:0] d;
    for (int i = 0; i < 'h110; i += 4) addrs.push_back(i);
    for (int i = 0; i < 12; i++) addrs.push_back('h400 + 4 * $urandom_range(0, 127));
    for (int i = 0; i < 12; i++) addrs.push_back('h800 + 4 * $urandom_range(0, 15));
    addrs.push_back('h600);
    addrs.push_back('h7FC);
    addrs.push_back('h013);
    for (int i = 0; i < n; i++) begin
      a = addrs[$urandom_range(0, addrs.size()-1)];
      if ($urandom_range(0, 9) < 6) begin
        case ($urandom_range(
            0, 5
        ))
          0: d = $urandom();
          1: d = shadow_reset(a);
          2: d = shadow_reset(a) ^ (32'h1 << $urandom_range(0, 15));
          3: d = {$urandom_range(0, 40), 8'(0), $urandom_range(0, 70)} & 32'hFFFF;
          4: d = 1;
          default: d = 0;
        endcase
        if (a == 'h008 && $urandom_range(0, 3) != 0) d = 1;
        wr(a, d, ($urandom_range(0, 15) == 0) ? 4'h3 : 4'hF);
      end else begin
        rd(a, d);
      end
      if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 3));
    end
  endtask

  // Environment noise during the random phase
  bit env_on = 0;
  int coef_seed = 20261221;

  always @(posedge clk) begin
    if (env_on) begin
      boundary <= ($urandom_range(0, 30) == 0);
      if ($urandom_range(0, 200) == 0) timing_valid <= !timing_valid;
      if ($urandom_range(0, 40) == 0) hold.bank <= 2'($urandom());
      if ($urandom_range(0, 40) == 0) hold.map_bank <= 2'($urandom());
      events <= ($urandom_range(0, 3) == 0) ? event_t'($urandom() & $urandom() & $urandom()) : '0;
      acq_status <= acq_status_t'({$urandom(), $urandom(), $urandom()});
      trk_status <= trk_status_t'({$urandom(), $urandom()});
      pwr_ready <= 1'($urandom());
      // The shift and phase draw from their own seed, so the rest of the
      // environment sees the same random stream as before they were added
      coef_shift <= 3'(1 + ($random(coef_seed) & 3));
      coef_set <= 2'($urandom());
      coef_phase <= 2'($urandom_range(0, 2)) + 2'($random(coef_seed) & 1);
      coef_tap <= 3'($urandom());
      // Unit reads only from banks that are live
      map_rd_addr <= MAP_AW'($urandom_range(0, 15));
      map_rd_en <= ($urandom_range(0, 2) == 0);
      map_rd_bank <= ($urandom_range(0, 1) == 0) ? u_dut.sel_r.map_bank : !u_dut.sel_r.map_bank;
    end
  end

  // A unit read left on would go stale once a pending commit flips the map bank
  task automatic env_stop();
    env_on = 0;
    boundary = 0;
    map_rd_en = 0;
    coef_shift = 3'd3;
    events = '0;
  endtask

  // Keeps the unit read legal: an idle-bank read only while that bank is held
  always @(negedge clk) begin
    if (env_on && map_rd_en && map_rd_bank != sel.map_bank && !hold.map_bank[map_rd_bank])
      map_rd_en <= 0;
  end

  initial begin
    int unsigned seed = DEFAULT_SEED;
    void'($value$plusargs("SEED=%d", seed));
    $display("seed %0d", seed);
    // The simulator gives this process its own generator, which $urandom(seed)
    // leaves alone, so we seed it as well
    void'($urandom(seed));
    process::self().srandom(seed);
    for (int a = 'h18; a <= 'h40; a += 4) shadow_addrs.push_back(a);
    for (int a = 'h50; a <= 'h58; a += 4) shadow_addrs.push_back(a);
    for (int a = 'h60; a <= 'h68; a += 4) shadow_addrs.push_back(a);
    for (int a = 'h80; a <= 'hAC; a += 4) shadow_addrs.push_back(a);
    for (int a = 'hB0; a <= 'hB8; a += 4) shadow_addrs.push_back(a);
    model_reset();
    @(negedge clk);

    // Setup phase in the last reset cycle, access in the first cycle after it
    rst_n = 0;
    idle(3);
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = 'h004;
    pwdata = 1;
    pstrb = 4'hF;
    @(negedge clk);
    rst_n = 1;
    penable = 1;
    last_done = 0;
    @(negedge clk);
    psel = 0;
    penable = 0;
    if (!last_done || last_err) fail("access in the first cycle after reset");
    expect_rd('h004, 32'h1);
    // Setup phase in the first cycle after reset
    rst_n = 0;
    idle(4);
    rst_n = 1;
    wr('h014, 32'h5);
    expect_rd('h014, 32'h5);
    do_reset();

    $display("test: reset values");
    test_reset_values();
    $display("test: errors and refused values");
    test_errors();
    $display("test: commits");
    test_commits();
    $display("test: new fields and commit meetings");
    test_new_fields();
    $display("test: control and estimates");
    test_ctrl_and_estimates();
    $display("test: SCO batch counters");
    test_sco_batch();
    $display("test: scan register");
    test_scan();
    $display("test: events");
    test_events();
    $display("test: random traffic");
    env_on = 1;
    test_random(6000);
    env_stop();
    idle(5);
    $display("test: reset in mid-traffic");
    env_on = 1;
    fork
      test_random(300);
      begin
        idle(400);
        rst_n = 0;
        idle(3);
        rst_n = 1;
      end
    join
    env_stop();
    idle(5);
    test_random(50);

    if (m_commits < 20) fail($sformatf("only %0d commits in the run", m_commits));
    $display("commits %0d, restarts %0d, checks %0d", m_commits, m_restarts, checks);
    if (errors == 0) $display("RESULT PASS");
    else $display("RESULT FAIL %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("RESULT FAIL watchdog");
    $finish;
  end

endmodule
