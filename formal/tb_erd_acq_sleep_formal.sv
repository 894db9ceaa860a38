// Random surroundings for the sleep sequencing properties, with sleep
// requests placed at every position of the symbol period
module tb_erd_acq_sleep_formal;
  import erd_pkg::*;

  localparam int unsigned CYCLES = 400_000;
  localparam int unsigned FFT_SIZE = 4;
  localparam int unsigned GUARD_SIZE = 2;
  localparam int unsigned PERIOD = FFT_SIZE + GUARD_SIZE;
  localparam int unsigned TICK_GAP = 2;
  localparam int unsigned DRAIN_MAX = 4;
  localparam int unsigned PWR_MAX = 4;
  localparam int unsigned IDLE_MAX = 4;
  localparam int unsigned POS_W = $clog2(FFT_SIZE + FFT_SIZE / 4);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b0;
  logic sleep = 1'b0;
  logic restart = 1'b0;
  logic fft_overrun = 1'b0;
  logic auto_mode = 1'b0;
  mode_e mode = MODE_2K;
  guard_e guard = GUARD_1_4;
  logic valid = 1'b0;
  logic in_valid = 1'b0;
  logic vtick = 1'b0;
  logic rate_set = 1'b0;
  logic dropout = 1'b0;
  logic [POS_W-1:0] theta = '0;
  logic [POS_W-1:0] rebase_pos = '0;
  logic [POS_W-1:0] jump_pos = '0;
  logic jump_back = 1'b0;
  logic coarse_valid = 1'b0;
  logic fine_valid = 1'b0;
  logic cfo_valid = 1'b0;
  logic detect_valid = 1'b0;
  logic round_valid = 1'b0;
  logic round_differs = 1'b0;
  logic int_done = 1'b0;
  logic int_ok = 1'b0;
  logic phase_done = 1'b0;
  logic [1:0] phase = '0;
  logic lock_valid = 1'b0;
  logic [31:0] lock_corr = '0;
  logic verify_done = 1'b0;
  logic verify_pass = 1'b0;
  logic drain_done = 1'b0;
  logic fft_idle = 1'b0;
  logic pwr_down = 1'b0;
  logic pwr_ready = 1'b0;
  logic slip_req_valid = 1'b0;
  logic signed [SLIP_W-1:0] slip_req_count = '0;
  logic drift = 1'b0;
  acq_state_e state;
  logic asleep;
  logic win_start;
  logic win_valid;
  logic boundary;
  logic drain;
  logic pwr_sleep;

  always #5 clk = ~clk;

  erd_acq_sleep_formal #(
      .FFT_SIZE  (FFT_SIZE),
      .GUARD_SIZE(GUARD_SIZE),
      .TICK_GAP  (TICK_GAP),
      .DRAIN_MAX (DRAIN_MAX),
      .PWR_MAX   (PWR_MAX),
      .IDLE_MAX  (IDLE_MAX)
  ) u_wrap (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_enable        (enable),
      .i_sleep         (sleep),
      .i_restart       (restart),
      .i_fft_overrun   (fft_overrun),
      .i_auto_mode     (auto_mode),
      .i_mon_periods   (4'd2),
      .i_n_loss        (4'd2),
      .i_lock_frac     (8'd128),
      .i_mode          (mode),
      .i_guard         (guard),
      .i_valid         (valid),
      .i_in_valid      (in_valid),
      .i_vtick         (vtick),
      .i_rate_set      (rate_set),
      .i_dropout       (dropout),
      .i_theta         (theta),
      .i_rebase_pos    (rebase_pos),
      .i_jump_pos      (jump_pos),
      .i_jump_back     (jump_back),
      .i_coarse_valid  (coarse_valid),
      .i_fine_valid    (fine_valid),
      .i_cfo_valid     (cfo_valid),
      .i_frac_step     (32'sd1000),
      .i_detect_valid  (detect_valid),
      .i_round_valid   (round_valid),
      .i_round_differs (round_differs),
      .i_int_done      (int_done),
      .i_int_ok        (int_ok),
      .i_int_offset    (7'sd3),
      .i_phase_done    (phase_done),
      .i_phase         (phase),
      .i_lock_valid    (lock_valid),
      .i_lock_corr     (lock_corr),
      .i_verify_done   (verify_done),
      .i_verify_pass   (verify_pass),
      .i_fft_idle      (fft_idle),
      .i_drain_done    (drain_done),
      .i_pwr_down      (pwr_down),
      .i_pwr_ready     (pwr_ready),
      .i_slip_req_valid(slip_req_valid),
      .i_slip_req_count(slip_req_count),
      .i_slip_busy     (1'b0),
      .i_drift         (drift),
      .o_state         (state),
      .o_asleep        (asleep),
      .o_win_start     (win_start),
      .o_win_valid     (win_valid),
      .o_boundary      (boundary),
      .o_drain         (drain),
      .o_pwr_sleep     (pwr_sleep)
  );

  function automatic logic chance(int unsigned one_in);
    return $urandom_range(0, one_in - 1) == 0;
  endfunction

  // Sleep requests. Each one is written a random number of clocks after a
  // boundary, so the writes land anywhere in the period, and is held until
  // the block is asleep and a little longer. Without boundaries the request
  // goes out after a while anyway, which gives cold sleeps, and now and then
  // a request follows the wake closely.
  int unsigned cycle = 0;
  int unsigned idle_clocks = 0;
  int unsigned offset = 0;
  int unsigned count = 0;
  int unsigned hold_clocks = 0;
  bit armed = 1'b0;
  bit counting = 1'b0;
  bit anywhere = 1'b0;
  bit kick = 1'b0;
  int unsigned rewake = 0;
  int unsigned sleeps = 0;
  int unsigned warm_sleeps = 0;
  int unsigned cold_sleeps = 0;
  int unsigned plan_pending = 0;
  int unsigned boundary_clock = 0;
  int unsigned wake_sleeps = 0;
  int unsigned windows = 0;
  bit offset_seen[2*TICK_GAP*PERIOD];
  bit tracking;
  bit silent = 1'b0;
  int unsigned dropped_sleeps = 0;

  assign tracking = state == ACQ_TRACK || state == ACQ_LOCKED;

  always @(negedge clk) begin
    cycle <= cycle + 1;
    rst_n <= cycle > 4 && !(cycle % 50_000 < 3);
    enable <= cycle > 8 && !(chance(20_000) && enable) || (!enable && chance(200));

    // Samples, with a tick at least every TICK_GAP clocks. A silent input
    // sends none and holds the dropout verdict instead.
    valid <= !silent && (chance(2) || 32'(u_wrap.u_props.tick_wait_r) >= TICK_GAP - 1);
    vtick <= chance(2) || 32'(u_wrap.u_props.tick_wait_r) >= TICK_GAP - 1;
    in_valid <= !silent && chance(2);
    rate_set <= chance(30);
    dropout <= silent || chance(3000);
    rebase_pos <= POS_W'($urandom_range(0, PERIOD - 1));
    jump_pos <= POS_W'($urandom_range(0, PERIOD - 1));
    jump_back <= chance(2);
    if (cycle % 50_000 == 0) begin
      theta <= POS_W'($urandom_range(0, PERIOD - 1));
      auto_mode <= chance(2);
    end

    // Acquisition answers, taken only in the step that waits for them
    coarse_valid <= chance(20);
    fine_valid <= chance(20);
    cfo_valid <= chance(20);
    detect_valid <= chance(20);
    round_valid <= chance(40);
    round_differs <= chance(8);
    mode <= mode_e'($urandom_range(0, 1));
    guard <= guard_e'($urandom_range(0, 3));
    int_done <= chance(15);
    int_ok <= !chance(6);
    phase_done <= chance(15);
    phase <= 2'($urandom);
    lock_valid <= chance(8) && u_wrap.u_props.reports_owed_r != 0;
    lock_corr <= chance(10) ? 32'd0 : 32'd5;
    verify_done <= chance(20);
    verify_pass <= !chance(5);
    slip_req_valid <= chance(100);
    slip_req_count <= SLIP_W'($signed($urandom_range(0, 4)) - 2);
    drift <= chance(5000);
    restart <= chance(8000) || kick;
    fft_overrun <= chance(20_000);

    // FFT, drain and power answers within their limits
    fft_idle <= chance(3) || 32'(u_wrap.u_props.idle_wait_r) >= IDLE_MAX - 2;
    drain_done <= u_wrap.u_props.draining_r && (chance(
        3
    ) || 32'(u_wrap.u_props.drain_wait_r) >= DRAIN_MAX - 2);
    if (pwr_sleep && (chance(2) || 32'(u_wrap.u_props.pwr_wait_r) >= PWR_MAX - 2)) begin
      pwr_down  <= 1'b1;
      pwr_ready <= 1'b0;
    end else if (!pwr_sleep && (chance(2) || 32'(u_wrap.u_props.pwr_wait_r) >= PWR_MAX - 2)) begin
      pwr_down  <= 1'b0;
      pwr_ready <= 1'b1;
    end else if (pwr_sleep != u_wrap.u_props.pwr_sleep_r) begin
      pwr_ready <= 1'b0;
    end

    // Sleep requests. Some of those written while tracking stop the input
    // in the same clock, until the block is asleep.
    kick <= 1'b0;
    if (!rst_n || asleep || !sleep) begin
      silent <= 1'b0;
    end
    if (!rst_n) begin
      sleep <= 1'b0;
      armed <= 1'b0;
      counting <= 1'b0;
      idle_clocks <= 0;
    end else if (!sleep && rewake != 0) begin
      rewake <= rewake - 1;
      if (rewake == 1) begin
        sleep <= 1'b1;
        hold_clocks <= $urandom_range(0, 40);
        sleeps <= sleeps + 1;
        if (state == ACQ_SLEEP) wake_sleeps <= wake_sleeps + 1;
      end
    end else if (!sleep && !armed) begin
      idle_clocks <= idle_clocks + 1;
      if (idle_clocks > (chance(8) ? 1 : 200 + $urandom_range(0, 400))) begin
        armed <= 1'b1;
        counting <= 1'b0;
        anywhere <= chance(3);
        kick <= chance(3);
        offset <= $urandom_range(0, 2 * TICK_GAP * PERIOD - 1);
        idle_clocks <= 0;
      end
    end else if (!sleep) begin
      idle_clocks <= idle_clocks + 1;
      if (boundary && tracking && !counting) begin
        counting <= 1'b1;
        count <= 0;
      end else if (counting) begin
        count <= count + 1;
      end
      if ((boundary && tracking && !counting && offset == 0) || (counting && count + 1 == offset)
          || (anywhere && idle_clocks + 1 >= offset / 8) || idle_clocks > 3000) begin
        sleep <= 1'b1;
        armed <= 1'b0;
        hold_clocks <= chance(4) ? 0 : $urandom_range(0, 40);
        sleeps <= sleeps + 1;
        if (tracking && !anywhere && idle_clocks <= 3000) begin
          silent <= chance(6);
          offset_seen[offset] = 1'b1;
          if (u_wrap.u_seq.ctl_r.win_plan) plan_pending <= plan_pending + 1;
          if (offset == 0) boundary_clock <= boundary_clock + 1;
        end
        if (state == ACQ_SLEEP) wake_sleeps <= wake_sleeps + 1;
        idle_clocks <= 0;
      end
    end else if (asleep) begin
      if (hold_clocks == 0) begin
        sleep  <= 1'b0;
        rewake <= chance(5) ? $urandom_range(1, 4) : 0;
      end else begin
        hold_clocks <= hold_clocks - 1;
      end
    end
    if (u_wrap.u_seq.pulse_r.sleep_start) begin
      if (u_wrap.u_seq.ctl_r.sleep_warm) begin
        warm_sleeps <= warm_sleeps + 1;
      end else begin
        cold_sleeps <= cold_sleeps + 1;
      end
    end
    if (win_start) windows <= windows + 1;
    if (u_wrap.u_sleep.o_dropped) dropped_sleeps <= dropped_sleeps + 1;
  end

  initial begin
    int offsets;
    void'($urandom(11));
    wait (cycle == CYCLES);
    offsets = 0;
    foreach (offset_seen[i]) offsets += int'(offset_seen[i]);
    $display("%0d sleeps, %0d warm, %0d cold, %0d while a window was planned", sleeps, warm_sleeps,
             cold_sleeps, plan_pending);
    $display("%0d in the clock of a boundary, %0d during a wake, %0d of %0d offsets, %0d windows",
             boundary_clock, wake_sleeps, offsets, 2 * TICK_GAP * PERIOD, windows);
    $display("%0d warm sleeps ended by a dropout in the wait", dropped_sleeps);
    if (warm_sleeps > 200 && cold_sleeps > 50 && plan_pending > 50 && boundary_clock > 5
        && wake_sleeps > 5 && offsets == 2 * TICK_GAP * PERIOD && windows > 1000
        && dropped_sleeps > 20) begin
      $display("RESULT PASS");
    end else begin
      $display("RESULT FAIL too few sleeps of some kind, offsets or windows");
    end
    $finish;
  end

endmodule
