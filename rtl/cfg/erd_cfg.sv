// APB front of the register file. We decode the address, refuse bad writes
// with PSLVERR and assemble the read data here. The shadow registers, the
// committed banks with their commit rule and the interrupt and counter logic
// sit in their own submodules, as do the carrier map and the coefficient RAM.
module erd_cfg
  import erd_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // APB4
    input  logic                     i_psel,
    input  logic                     i_penable,
    input  logic                     i_pwrite,
    input  logic        [APB_AW-1:0] i_paddr,
    input  logic        [APB_DW-1:0] i_pwdata,
    input  logic        [       3:0] i_pstrb,
    output logic        [APB_DW-1:0] o_prdata,
    output logic                     o_pready,
    output logic                     o_pslverr,
    output logic                     o_irq,
    // Banks
    output cfg_bank_t   [       1:0] o_bank,
    output cfg_sel_t                 o_sel,
    output logic                     o_enable,
    output logic                     o_restart,
    output logic                     o_sleep,
    output logic                     o_pwr_off,
    input  logic                     i_boundary,
    input  logic                     i_timing_valid,
    input  hold_t                    i_hold,
    // Carrier-map RAM
    input  logic                     i_map_rd_en,
    input  logic                     i_map_rd_bank,
    input  logic        [MAP_AW-1:0] i_map_rd_addr,
    output logic        [ BIN_W-1:0] o_map_rd_data,
    // Interpolator coefficients
    input  logic        [       2:0] i_coef_shift,
    input  logic        [       1:0] i_coef_set,
    input  logic        [       1:0] i_coef_phase,
    input  logic        [       2:0] i_coef_tap,
    output logic signed [COEF_W-1:0] o_coef,
    // Status and events
    input  acq_status_t              i_acq_status,
    input  trk_status_t              i_trk_status,
    input  logic                     i_pwr_ready,
    input  logic                     i_out_held,
    input  event_t                   i_event,
    // Scan contexts
    output logic                     o_scan_park,
    output logic                     o_scan_restore,
    output logic                     o_scan_slot,
    input  logic                     i_scan_ready,
    input  logic                     i_scan_busy,
    input  logic        [       1:0] i_scan_valid,
    input  logic                     i_scan_last_slot
);

  // Scan command and status
  localparam int unsigned SCAN_PARK = 0;
  localparam int unsigned SCAN_RESTORE = 1;
  localparam int unsigned SCAN_SLOT = 4;

  localparam int unsigned IRQ_W = EVENTS + 1;
  localparam int unsigned COEF_WORDS = FIR_SETS * FIR_PHASES * FIR_TAPS;
  localparam int unsigned COEF_WORD_W = $clog2(COEF_WORDS);
  localparam int unsigned SET_WORDS = FIR_PHASES * FIR_TAPS;
  localparam int unsigned GAIN_REGS = 12;

  // Interpolator set of a coefficient word
  function automatic logic [1:0] coef_set_of(logic [COEF_WORD_W-1:0] word);
    if (32'(word) >= 3 * SET_WORDS) return 2'd3;
    if (32'(word) >= 2 * SET_WORDS) return 2'd2;
    if (32'(word) >= SET_WORDS) return 2'd1;
    return 2'd0;
  endfunction

  // State
  cfg_bank_t shadow;
  cfg_bank_t [1:0] bank_r;
  cfg_sel_t sel_r;
  logic enable_r;
  logic sleep_r;
  logic pwr_off_r;
  logic pending_r;
  logic restart_r;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_mask_r;
  logic irq_r;
  logic [EVENTS-1:0][COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] sco_rejects_r;
  logic [COUNT_W-1:0] sco_updates_r;
  logic map_data_ok_r;

  // Address decode
  logic aligned;
  logic is_id;
  logic is_ctrl;
  logic is_commit;
  logic is_status;
  logic is_irq_status;
  logic is_irq_mask;
  logic is_shadow;
  logic is_count;
  logic is_estimate;
  logic is_fir;
  logic is_map;
  logic is_scan;
  logic is_sco_batch;
  logic mapped;
  logic read_only;
  logic [3:0] count_index;
  logic [COEF_WORD_W-1:0] coef_word;
  logic [MAP_AW-1:0] map_addr;

  assign aligned = i_paddr[1:0] == 2'b00;
  assign is_id = i_paddr == REG_ID;
  assign is_ctrl = i_paddr == REG_CTRL;
  assign is_commit = i_paddr == REG_COMMIT;
  assign is_status = i_paddr == REG_STATUS;
  assign is_irq_status = i_paddr == REG_IRQ_STATUS;
  assign is_irq_mask = i_paddr == REG_IRQ_MASK;
  assign is_estimate = i_paddr == REG_CFO_EST || i_paddr == REG_TIMING_EST ||
      i_paddr == REG_INT_EST || i_paddr == REG_SCO_EST || i_paddr == REG_DELAY_EST ||
      i_paddr == REG_DETECT;
  assign count_index = i_paddr[5:2];
  assign is_count = aligned && i_paddr[11:6] == REG_COUNT[11:6] && 32'(count_index) < EVENTS;
  assign coef_word = i_paddr[COEF_WORD_W+1:2];
  assign is_fir = aligned && i_paddr[11:10] == REG_FIR[11:10] && i_paddr[9:COEF_WORD_W+2] == '0 &&
      32'(coef_word) < COEF_WORDS;
  assign map_addr = i_paddr[MAP_AW+1:2];
  assign is_map = aligned && i_paddr[11] == REG_MAP[11];
  assign is_scan = i_paddr == REG_SCAN;
  assign is_sco_batch = i_paddr == REG_SCO_BATCH;

  always_comb begin
    is_shadow = 1'b0;
    if (aligned) begin
      case (i_paddr[11:4])
        8'h01, 8'h02, 8'h03: is_shadow = i_paddr >= REG_MODE && i_paddr <= REG_CHE;
        8'h04: is_shadow = i_paddr == REG_TRK;
        8'h05, 8'h06: is_shadow = i_paddr[3:2] != 2'b11;
        8'h08, 8'h09, 8'h0A: is_shadow = 32'(i_paddr[5:2]) < GAIN_REGS;
        8'h0B: is_shadow = i_paddr[3:2] != 2'b11;
        default: is_shadow = 1'b0;
      endcase
    end
  end

  assign read_only = is_id || is_status || is_estimate;
  assign mapped = is_id || is_ctrl || is_commit || is_status || is_irq_status || is_irq_mask ||
      is_shadow || is_count || is_estimate || is_fir || is_map || is_scan || is_sco_batch;

  // Access phases
  logic access;
  logic map_read;
  logic map_rd_grant;
  logic transfer;
  logic map_busy;
  logic coef_in_use;
  logic sleeping;
  logic scan_refused;
  logic shadow_refused;
  logic error;
  logic write_ok;
  logic [BIN_W-1:0] map_rdata;
  logic [COEF_W-1:0] coef_rdata;

  assign access = i_psel && i_penable;
  assign map_read = i_psel && !i_pwrite && is_map;
  assign o_pready = i_rst_n && !(map_read && !map_data_ok_r);
  assign transfer = access && o_pready;
  assign map_busy = i_hold.map_bank[!sel_r.map_bank];

  assign coef_in_use = coef_set_of(
      coef_word
  ) == bank_r[0].fir_set || coef_set_of(
      coef_word
  ) == bank_r[1].fir_set;

  // Park only while tracking and idle, restore only of a parked slot and
  // never from the request to sleep until the wake has ended
  assign sleeping = sleep_r || i_acq_status.state == ACQ_SLEEP;
  assign scan_refused = (i_pwdata[SCAN_PARK] && i_pwdata[SCAN_RESTORE])
      || (i_pwdata[SCAN_PARK] && !i_scan_ready)
      || (i_pwdata[SCAN_RESTORE] && (i_scan_busy || !i_scan_valid[i_pwdata[SCAN_SLOT]] || sleeping));

  always_comb begin
    error = 1'b0;
    if (!mapped) begin
      error = 1'b1;
    end else if (i_pwrite) begin
      if (i_pstrb != 4'hF || read_only) begin
        error = 1'b1;
      end else if (is_shadow) begin
        error = pending_r || shadow_refused;
      end else if (is_map) begin
        error = pending_r || map_busy;
      end else if (is_fir) begin
        error = coef_in_use;
      end else if (is_scan) begin
        error = scan_refused;
      end
    end
  end

  assign write_ok  = transfer && i_pwrite && !error;
  assign o_pslverr = transfer && error;

  // Commit
  logic commit_take;
  logic map_flip;

  erd_cfg_commit u_commit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_shadow      (shadow),
      .i_commit_write(write_ok && is_commit && i_pwdata[0]),
      .i_map_write   (write_ok && is_map),
      .i_boundary    (i_boundary),
      .i_timing_valid(i_timing_valid),
      .i_bank_held   (i_hold.bank),
      .o_bank        (bank_r),
      .o_sel         (sel_r),
      .o_pending     (pending_r),
      .o_restart     (restart_r),
      .o_commit_take (commit_take),
      .o_map_flip    (map_flip)
  );

  // Shadow and control registers
  logic [APB_DW-1:0] shadow_rdata;

  erd_cfg_shadow u_shadow (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_addr   (i_paddr),
      .i_wdata  (i_pwdata),
      .i_wr_en  (write_ok && is_shadow),
      .o_refused(shadow_refused),
      .o_rdata  (shadow_rdata),
      .o_shadow (shadow)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r  <= 1'b0;
      sleep_r   <= 1'b0;
      pwr_off_r <= 1'b0;
    end else if (write_ok && is_ctrl) begin
      enable_r  <= i_pwdata[0];
      sleep_r   <= i_pwdata[1];
      pwr_off_r <= i_pwdata[2];
    end
  end

  // Events, interrupts and counters
  erd_cfg_irq #(
      .IRQ_W(IRQ_W)
  ) u_irq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_event       (i_event),
      .i_restart     (restart_r),
      .i_commit_take (commit_take),
      .i_status_wr_en(write_ok && is_irq_status),
      .i_mask_wr_en  (write_ok && is_irq_mask),
      .i_count_wr_en (write_ok && is_count),
      .i_count_index (count_index),
      .i_wdata       (i_pwdata[IRQ_W-1:0]),
      .o_status      (irq_status_r),
      .o_mask        (irq_mask_r),
      .o_count       (count_r),
      .o_irq         (irq_r)
  );

  // SCO batch counters, saturating. A write clears both, and a pulse in the
  // same clock counts as the first.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sco_rejects_r <= '0;
      sco_updates_r <= '0;
    end else if (write_ok && is_sco_batch) begin
      sco_rejects_r <= COUNT_W'(i_trk_status.sco_reject);
      sco_updates_r <= COUNT_W'(i_trk_status.sco_update);
    end else begin
      if (i_trk_status.sco_reject && sco_rejects_r != '1) begin
        sco_rejects_r <= sco_rejects_r + 1'b1;
      end
      if (i_trk_status.sco_update && sco_updates_r != '1) begin
        sco_updates_r <= sco_updates_r + 1'b1;
      end
    end
  end

  // Carrier map
  // APB accesses go to the bank that is idle after this clock, so that a read
  // started in a commit clock that flips the map bank still returns the idle
  // bank of its access phase.
  logic apb_map_bank;

  assign apb_map_bank = !(sel_r.map_bank ^ map_flip);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_data_ok_r <= 1'b0;
    end else if (!i_psel || transfer) begin
      map_data_ok_r <= 1'b0;
    end else if (map_rd_grant) begin
      map_data_ok_r <= 1'b1;
    end
  end

  erd_cfg_map u_map (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_apb_bank    (apb_map_bank),
      .i_apb_addr    (map_addr),
      .i_apb_wr_en   (write_ok && is_map),
      .i_apb_wdata   (i_pwdata[BIN_W-1:0]),
      .i_apb_rd_req  (i_rst_n && map_read && !map_data_ok_r),
      .o_apb_rd_grant(map_rd_grant),
      .o_apb_rdata   (map_rdata),
      .i_rd_en       (i_map_rd_en),
      .i_rd_bank     (i_map_rd_bank),
      .i_rd_addr     (i_map_rd_addr),
      .o_rd_data     (o_map_rd_data)
  );

  // Coefficients
  erd_cfg_coef u_coef (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wr_en(write_ok && is_fir),
      .i_word (coef_word),
      .i_wdata(i_pwdata[COEF_W-1:0]),
      .o_rdata(coef_rdata),
      .i_shift(i_coef_shift),
      .i_set  (i_coef_set),
      .i_phase(i_coef_phase),
      .i_tap  (i_coef_tap),
      .o_coef (o_coef)
  );

  // Read data
  logic [APB_DW-1:0] status;
  logic [APB_DW-1:0] detect;
  logic [APB_DW-1:0] read_data;

  always_comb begin
    status = '0;
    status[0] = i_acq_status.lock;
    status[1] = i_timing_valid;
    status[2] = pending_r;
    status[3] = sel_r.bank;
    status[4] = sel_r.map_bank;
    status[5] = map_busy;
    status[6] = i_pwr_ready;
    status[7] = i_acq_status.asleep;
    status[11:8] = i_acq_status.state;
    status[12] = i_out_held;
    status[23:16] = sel_r.epoch;
  end

  always_comb begin
    detect = '0;
    detect[1:0] = i_acq_status.mode;
    detect[3:2] = i_acq_status.guard;
    detect[4] = i_trk_status.gear;
    detect[5] = i_acq_status.detected;
    detect[6] = i_trk_status.sco_batch;
    detect[7] = i_trk_status.sco_steady;
  end

  always_comb begin
    read_data = '0;
    if (is_id) begin
      read_data = ERD_ID;
    end else if (is_ctrl) begin
      read_data[2:0] = {pwr_off_r, sleep_r, enable_r};
    end else if (is_status) begin
      read_data = status;
    end else if (is_irq_status) begin
      read_data[IRQ_W-1:0] = irq_status_r;
    end else if (is_irq_mask) begin
      read_data[IRQ_W-1:0] = irq_mask_r;
    end else if (is_shadow) begin
      read_data = shadow_rdata;
    end else if (is_count) begin
      read_data[COUNT_W-1:0] = count_r[count_index];
    end else if (i_paddr == REG_CFO_EST) begin
      read_data = i_acq_status.freq;
    end else if (i_paddr == REG_TIMING_EST) begin
      read_data[BIN_W:0] = i_acq_status.timing;
    end else if (i_paddr == REG_INT_EST) begin
      read_data[INT_OFS_W-1:0] = i_acq_status.int_offset;
    end else if (i_paddr == REG_SCO_EST) begin
      read_data = i_trk_status.ratio_adj;
    end else if (i_paddr == REG_DELAY_EST) begin
      read_data[DELAY_W-1:0] = i_trk_status.delay;
    end else if (i_paddr == REG_DETECT) begin
      read_data = detect;
    end else if (is_sco_batch) begin
      read_data = {sco_updates_r, sco_rejects_r};
    end else if (is_fir) begin
      read_data[COEF_W-1:0] = coef_rdata;
    end else if (is_map) begin
      read_data[BIN_W-1:0] = map_rdata;
    end else if (is_scan) begin
      read_data[0]   = i_scan_busy;
      read_data[2:1] = i_scan_valid;
      read_data[4]   = i_scan_last_slot;
    end
  end

  assign o_prdata = (transfer && !i_pwrite && !error) ? read_data : '0;

  // Scan pulses
  logic scan_park_r;
  logic scan_restore_r;
  logic scan_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_park_r    <= 1'b0;
      scan_restore_r <= 1'b0;
      scan_slot_r    <= 1'b0;
    end else begin
      scan_park_r    <= write_ok && is_scan && i_pwdata[SCAN_PARK];
      scan_restore_r <= write_ok && is_scan && i_pwdata[SCAN_RESTORE];
      if (write_ok && is_scan) begin
        scan_slot_r <= i_pwdata[SCAN_SLOT];
      end
    end
  end

  assign o_scan_park = scan_park_r;
  assign o_scan_restore = scan_restore_r;
  assign o_scan_slot = scan_slot_r;

  // Outputs
  assign o_bank = bank_r;
  assign o_sel = sel_r;
  assign o_enable = enable_r;
  assign o_restart = restart_r;
  assign o_irq = irq_r;
  assign o_sleep = sleep_r;
  assign o_pwr_off = pwr_off_r;

  // STATUS takes TIMING_VALID from i_timing_valid, which also gates the commit
  logic unused_fields;
  assign unused_fields = i_acq_status.timing_valid;

`ifndef SYNTHESIS
  // APB protocol
  a_penable_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $rose(
      i_penable
  ) |-> $past(
      i_psel && !i_penable
  ))
  else $error("erd_cfg: PENABLE without a setup phase");

  a_penable_needs_psel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel)
  else $error("erd_cfg: PENABLE without PSEL");

  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_psel && !i_penable) |=> (i_psel && i_penable))
  else $error("erd_cfg: setup phase not followed by an access phase");

  a_stable_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_psel && !(i_penable && o_pready)) |=>
      $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ))
  else $error("erd_cfg: address or data changed during an access");

  a_map_write_no_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (write_ok && is_map) |-> !map_flip)
  else $error("erd_cfg: map write in a clock that flips the map bank");

  // Hold rule
  a_map_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (write_ok && is_map) |-> !map_busy)
  else $error("erd_cfg: map write into a held bank");

  // Immediate control
  a_ctrl_only_by_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_ok && is_ctrl) |=> $stable(
      {enable_r, sleep_r, pwr_off_r}
  ))
  else $error("erd_cfg: CTRL changed without a write");

  a_scan_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_scan_park && o_scan_restore))
  else $error("erd_cfg: park and restore together");

  a_restore_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (write_ok && is_scan && i_pwdata[SCAN_RESTORE]) |-> !sleeping)
  else $error("erd_cfg: restore accepted while asleep, going to sleep or waking");

  a_park_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (write_ok && is_scan && i_pwdata[SCAN_PARK]) |-> i_scan_ready)
  else $error("erd_cfg: park accepted while the branch cannot park");

  a_read_only_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (transfer && i_pwrite && read_only) |->
      o_pslverr)
  else $error("erd_cfg: write to a read-only register accepted");

  a_unit_reads_live_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_map_rd_en |->
      (i_map_rd_bank == sel_r.map_bank || i_hold.map_bank[i_map_rd_bank]))
  else $error("erd_cfg: unit read of an idle map bank that no symbol holds");
`endif

endmodule
