// Unit testbench of erd_cpc: plays a stimulus file and logs every estimate
module tb_erd_cpc;
  import erd_pkg::*;

  parameter int unsigned NMAX = 8192;
  localparam int unsigned POS_W = $clog2(NMAX + NMAX / 4);
  localparam int unsigned METRIC_W = 17 + $clog2(NMAX / 4);
  localparam int unsigned SWITCH_GAP = 12;

  logic clk;
  logic rst_n;
  logic run;
  mode_e mode;
  guard_e guard;
  logic [7:0] rho;
  logic [3:0] l_fine;
  logic [3:0] l_det;
  logic auto_mode;
  logic detect_valid;
  mode_e detect_mode;
  guard_e detect_guard;
  logic mon_valid;
  mode_e mon_mode;
  guard_e mon_guard;
  logic valid;
  cplx_t data;
  logic [POS_W-1:0] pos;
  logic coarse_valid;
  logic [POS_W-1:0] coarse_pos;
  logic fine_valid;
  logic [POS_W-1:0] fine_pos;
  logic cfo_start;
  logic cfo_abort;
  logic theta_load;
  logic [POS_W-1:0] theta_new;
  logic cfo_valid;
  logic signed [ANGLE_W-1:0] cfo_angle;
  logic metric_valid;
  logic [POS_W-1:0] metric_pos;
  logic signed [METRIC_W-1:0] metric;

  erd_cpc #(
      .NMAX(NMAX)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_run         (run),
      .i_mode        (mode),
      .i_guard       (guard),
      .i_rho         (rho),
      .i_l_fine      (l_fine),
      .i_l_det       (l_det),
      .i_auto        (auto_mode),
      .i_valid       (valid),
      .i_data        (data),
      .i_pos         (pos),
      .o_coarse_valid(coarse_valid),
      .o_coarse_pos  (coarse_pos),
      .o_fine_valid  (fine_valid),
      .o_fine_pos    (fine_pos),
      .i_cfo_start   (cfo_start),
      .i_cfo_abort   (cfo_abort),
      .i_theta_load  (theta_load),
      .i_theta       (theta_new),
      .o_cfo_valid   (cfo_valid),
      .o_cfo_angle   (cfo_angle),
      .o_detect_valid(detect_valid),
      .o_detect_mode (detect_mode),
      .o_detect_guard(detect_guard),
      .o_mon_valid   (mon_valid),
      .o_mon_mode    (mon_mode),
      .o_mon_guard   (mon_guard),
      .o_metric_valid(metric_valid),
      .o_metric_pos  (metric_pos),
      .o_metric      (metric)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Stimulus
  cplx_t samples[$];
  int out_fd;
  int fed;
  int unsigned period;
  int base;
  logic fine_seen;
  logic angle_seen;
  logic detected;
  logic switch_pending;
  logic [15:0] lfsr;
  int unsigned watchdog_clocks;
  int switch_arg;
  int abort_once;
  int lfine_later;
  int since_start;
  int theta_seen;
  int theta_shift;
  logic theta_passed;

  initial begin
    string stim_path;
    string out_path;
    int fd;
    int mode_arg;
    int guard_arg;
    int rho_arg;
    int lfine_arg;
    int re;
    int im;
    int arm_delay;
    int auto_arg;
    int ldet_arg;
    int run_all;

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("out=%s", out_path)) begin
      $fatal(1, "tb_erd_cpc: +stim= and +out= are required");
    end
    if (!$value$plusargs("mode=%d", mode_arg)) mode_arg = 0;
    if (!$value$plusargs("guard=%d", guard_arg)) guard_arg = 0;
    if (!$value$plusargs("rho=%d", rho_arg)) rho_arg = 230;
    if (!$value$plusargs("lfine=%d", lfine_arg)) lfine_arg = 4;
    if (!$value$plusargs("arm=%d", arm_delay)) arm_delay = 300;
    if (!$value$plusargs("auto=%d", auto_arg)) auto_arg = 0;
    if (!$value$plusargs("ldet=%d", ldet_arg)) ldet_arg = 4;
    if (!$value$plusargs("switch=%d", switch_arg)) switch_arg = 0;
    if (!$value$plusargs("run_all=%d", run_all)) run_all = 0;
    if (!$value$plusargs("watchdog=%d", watchdog_clocks)) watchdog_clocks = 2_000_000;
    // Abort the first estimate halfway through its guard window and ask again
    if (!$value$plusargs("abort=%d", abort_once)) abort_once = 0;
    // L_FINE written 200 samples after the last request, which must not change its passes
    if (!$value$plusargs("lfine_later=%d", lfine_later)) lfine_later = -1;
    // Fine position moved by this many samples before the request, as a restored one may be
    if (!$value$plusargs("theta_shift=%d", theta_shift)) theta_shift = 0;

    fd = $fopen(stim_path, "r");
    if (fd == 0) $fatal(1, "tb_erd_cpc: cannot open %s", stim_path);
    while ($fscanf(
        fd, "%h %h", re, im
    ) == 2) begin
      cplx_t sample;
      sample.re = 16'(re);
      sample.im = 16'(im);
      samples.push_back(sample);
    end
    $fclose(fd);
    out_fd = $fopen(out_path, "w");
    if (out_fd == 0) $fatal(1, "tb_erd_cpc: cannot open %s", out_path);

    mode = mode_e'(mode_arg);
    guard = guard_e'(guard_arg);
    rho = 8'(rho_arg);
    l_fine = 4'(lfine_arg);
    l_det = 4'(ldet_arg);
    auto_mode = auto_arg != 0;
    base = 0;
    switch_pending = 1'b0;
    period = fft_n(mode) + guard_len(mode, guard);
    rst_n = 1'b0;
    run = 1'b0;
    valid = 1'b0;
    data = '0;
    pos = '0;
    cfo_start = 1'b0;
    cfo_abort = 1'b0;
    theta_load = 1'b0;
    theta_new = '0;
    since_start = -1;
    fed = 0;
    lfsr = 16'hACE1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    run <= 1'b1;
    @(posedge clk);

    // One sample every 8 to 15 clocks; the estimate is asked for a while after fine timing.
    // In blind mode the estimate waits for the switch to the detected pair, which
    // is made between two samples and restarts the position count.
    while (fed < samples.size() && (run_all != 0 || !angle_seen)) begin
      if (switch_pending) begin
        repeat (SWITCH_GAP) @(posedge clk);
        mode  <= detect_mode;
        guard <= detect_guard;
        period = fft_n(detect_mode) + guard_len(detect_mode, detect_guard);
        base = fed;
        fine_seen = 1'b0;
        switch_pending = 1'b0;
        $fdisplay(out_fd, "W %0d", fed);
        repeat (SWITCH_GAP) @(posedge clk);
      end
      valid <= 1'b1;
      data  <= samples[fed];
      pos   <= POS_W'((fed - base) % period);
      @(posedge clk);
      valid <= 1'b0;
      fed++;
      lfsr = {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
      repeat (7 + int'(lfsr[2:0])) @(posedge clk);
      if (fine_seen && arm_delay >= 0 && (!auto_mode || (detected && switch_arg != 0 && !switch_pending))) begin
        if (arm_delay == 0 && theta_shift != 0) begin
          theta_seen = (theta_seen + theta_shift + int'(period)) % int'(period);
          theta_load <= 1'b1;
          theta_new  <= POS_W'(theta_seen);
          $fdisplay(out_fd, "T %0d", theta_seen);
          @(posedge clk);
          theta_load <= 1'b0;
        end
        if (arm_delay == 0) begin
          cfo_start <= 1'b1;
          $fdisplay(out_fd, "S %0d", fed);
          @(posedge clk);
          cfo_start <= 1'b0;
          since_start = 0;
          theta_passed = 1'b0;
        end
        arm_delay--;
      end else if (since_start >= 0) begin
        since_start++;
        if (int'(pos) == theta_seen) theta_passed = 1'b1;
        if (abort_once != 0 && theta_passed &&
            int'(pos) == (theta_seen + int'(period) - int'(guard_len(mode, guard)) / 2) % int'(period)) begin
          cfo_abort <= 1'b1;
          $fdisplay(out_fd, "X %0d", fed);
          @(posedge clk);
          cfo_abort <= 1'b0;
          abort_once = 0;
          since_start = -1;
          arm_delay = 300;
        end else if (since_start == 200 && lfine_later >= 0 && abort_once == 0) begin
          l_fine <= 4'(lfine_later);
        end
      end
    end
    repeat (40) @(posedge clk);
    if (angle_seen || run_all != 0) $fdisplay(out_fd, "DONE");
    else $fdisplay(out_fd, "EXHAUSTED");
    $fclose(out_fd);
    $finish;
  end

  // Estimates
  int unsigned stamp;

  initial begin
    fine_seen  = 1'b0;
    angle_seen = 1'b0;
    detected   = 1'b0;
    stamp      = 0;
  end

  always @(posedge clk) begin
    if (rst_n && run) begin
      // The rho terms and the low-pass stream are internal, so they are read by hierarchy
      if (metric_valid) $fdisplay(out_fd, "M %0d %0d %0d %0d", metric_pos, metric, u_dut.term_r, stamp);
      if (u_dut.lp_metric_valid)
        $fdisplay(out_fd, "P %0d %0d %0d %0d", u_dut.lp_metric_pos, u_dut.lp_metric, u_dut.lp_term, stamp);
      if (coarse_valid) $fdisplay(out_fd, "C %0d %0d", coarse_pos, stamp);
      if (fine_valid) begin
        $fdisplay(out_fd, "F %0d %0d", fine_pos, stamp);
        theta_seen = int'(fine_pos);
        fine_seen = 1'b1;
      end
      if (cfo_valid) begin
        $fdisplay(out_fd, "A %0d", cfo_angle);
        angle_seen = 1'b1;
      end
      if (detect_valid) begin
        $fdisplay(out_fd, "D %0d %0d %0d", fed, detect_mode, detect_guard);
        detected = 1'b1;
        if (switch_arg != 0 && (detect_mode != mode || detect_guard != guard))
          switch_pending = 1'b1;
      end
      if (mon_valid) $fdisplay(out_fd, "N %0d %0d %0d", fed, mon_mode, mon_guard);
    end
    stamp++;
  end

  // Watchdog
  int unsigned clocks;
  initial clocks = 0;
  always @(posedge clk) begin
    clocks++;
    if (clocks > watchdog_clocks && watchdog_clocks != 0) begin
      $fdisplay(out_fd, "WATCHDOG");
      $fclose(out_fd);
      $fatal(1, "tb_erd_cpc: watchdog after %0d clocks", stamp);
    end
  end

endmodule
