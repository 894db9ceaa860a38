// Random APB, hold, boundary and event traffic for the erd_cfg properties
module tb_erd_cfg_formal;
  import erd_pkg::*;

  localparam int unsigned CYCLES = 40_000;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_AW-1:0] paddr;
  logic [APB_DW-1:0] pwdata;
  logic [3:0] pstrb;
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
  event_t events;
  logic boundary;
  logic timing_valid;
  hold_t hold;
  logic [BIN_W-1:0] map_rd_data;
  logic signed [COEF_W-1:0] coef;

  always #5 clk = ~clk;

  erd_cfg_formal u_wrap (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .i_pstrb       (pstrb),
      .o_prdata      (prdata),
      .o_pready      (pready),
      .o_pslverr     (pslverr),
      .o_irq         (irq),
      .o_bank        (bank),
      .o_sel         (sel),
      .o_enable      (enable),
      .o_restart     (restart),
      .o_sleep       (sleep),
      .o_pwr_off     (pwr_off),
      .i_boundary    (boundary),
      .i_timing_valid(timing_valid),
      .i_hold        (hold),
      .i_map_rd_en   (1'b0),
      .i_map_rd_bank (1'b0),
      .i_map_rd_addr ('0),
      .o_map_rd_data (map_rd_data),
      .i_coef_set    (2'd0),
      .i_coef_phase  (2'd0),
      .i_coef_tap    (3'd0),
      .o_coef        (coef),
      .i_acq_status  ('0),
      .i_trk_status  ('0),
      .i_pwr_ready   (1'b1),
      .i_event       (events)
  );

  // Shadow registers that accept any nonzero value
  function automatic logic [APB_AW-1:0] shadow_address(int unsigned pick);
    case (pick % 6)
      0: return REG_BOOST;
      1: return REG_CSI;
      2: return REG_DC;
      3: return REG_RATIO + 12'(4 * (pick % 3));
      4: return REG_GAIN + 12'(4 * (pick % 12));
      default: return REG_CHE;
    endcase
  endfunction

  int unsigned commits;
  int unsigned refusals;
  int unsigned map_writes;
  int unsigned irq_clears;
  int unsigned cycle;

  // Commits and refused writes seen on the ports
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && sel.epoch != u_wrap.u_props.sel_r.epoch && u_wrap.u_props.run_r) begin
      commits <= commits + 1;
    end
    if (psel && penable && pready && pwrite && pslverr && u_wrap.u_props.pending_r) begin
      refusals <= refusals + 1;
    end
    if (psel && penable && pready && pwrite && !pslverr && paddr[11]) begin
      map_writes <= map_writes + 1;
    end
    if (psel && penable && pready && pwrite && paddr == REG_IRQ_STATUS && (pwdata[12:0] & 13'(
        events)) != '0) begin
      irq_clears <= irq_clears + 1;
    end
    if (cycle > WATCHDOG_CYCLES) begin
      $display("RESULT FAIL watchdog");
      $finish;
    end
  end

  // Boundaries, timing and holds change on their own
  always @(posedge clk) begin
    boundary <= $urandom_range(0, 7) == 0;
    if ($urandom_range(0, 499) == 0) begin
      timing_valid <= !timing_valid;
    end
    if ($urandom_range(0, 15) == 0) begin
      hold <= hold_t'($urandom);
    end
    events <= ($urandom_range(0, 3) == 0) ? event_t'($urandom & $urandom) : '0;
  end

  // Registers of the interrupt, counter and control rules, and read-only ones
  function automatic logic [APB_AW-1:0] other_address(int unsigned pick);
    case (pick % 8)
      0: return REG_IRQ_STATUS;
      1: return REG_IRQ_MASK;
      2: return REG_CTRL;
      3: return REG_COUNT + 12'(4 * (pick % EVENTS));
      4: return REG_SCO_EST + 12'(4 * (pick % 3));
      5: return REG_ID;
      6: return REG_CFO_EST + 12'(4 * (pick % 3));
      default: return REG_STATUS;
    endcase
  endfunction

  // Stimulus moves on the falling edge with blocking assignments, clear of
  // the sampling edge
  task automatic apb_access(logic write, logic [APB_AW-1:0] address, logic [APB_DW-1:0] data);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = ($urandom_range(0, 31) == 0) ? 4'h7 : 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    while (!pready) begin
      @(negedge clk);
    end
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // Resets in mid-traffic only with +resets
  logic mid_resets;

  initial begin
    void'($urandom(11));
    mid_resets = $test$plusargs("resets");
    commits = 0;
    refusals = 0;
    map_writes = 0;
    irq_clears = 0;
    cycle = 0;
    events = '0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    boundary = 1'b0;
    timing_valid = 1'b1;
    hold = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (cycle < CYCLES) begin
      int unsigned pick;
      pick = $urandom_range(0, 99);
      if (pick < 25) begin
        apb_access(1'b1, REG_COMMIT, 32'h1);
      end else if (pick < 50) begin
        apb_access(1'b1, shadow_address($urandom), $urandom_range(1, 255));
      end else if (pick < 65) begin
        apb_access(1'b1, REG_MAP + 12'(4 * $urandom_range(0, 511)), $urandom);
      end else if (pick < 75) begin
        apb_access(1'b1, other_address($urandom), $urandom);
      end else if (pick < 85) begin
        apb_access(1'b0, other_address($urandom), '0);
      end else if (pick < 98 || !mid_resets) begin
        apb_access(1'b0, REG_STATUS, '0);
      end else begin
        rst_n = 1'b0;
        repeat ($urandom_range(1, 3)) @(negedge clk);
        rst_n = 1'b1;
      end
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end

    $display("commits %0d refused %0d map_writes %0d irq_clears %0d", commits, refusals,
             map_writes, irq_clears);
    if (commits > 100 && refusals > 10 && map_writes > 10 && irq_clears > 10) begin
      $display("RESULT PASS");
    end else begin
      $display("RESULT FAIL too few commits, refusals, map writes or clears meeting events");
    end
    $finish;
  end

endmodule
