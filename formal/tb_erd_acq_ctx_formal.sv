// Tuner with slow, late and missing acknowledges for the scan restore properties
module tb_erd_acq_ctx_formal;
  import erd_pkg::*;

  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned TIMEOUT_CLKS = 64;
  localparam int unsigned RESET_EVERY = 5_000;

  logic clk = 1'b0;
  logic rst_n;
  logic park;
  logic restore;
  logic slot;
  logic stop;
  logic tracking;
  logic parked;
  logic boundary;
  logic dropout;
  logic fft_idle;
  logic drain_done;
  logic retune_ack;
  logic sco_batch;
  logic data_held;
  logic retune_req;
  logic restore_load;
  logic timer_load;
  logic ev_timeout;

  always #5 clk = ~clk;

  erd_acq_ctx_formal #(
      .TIMEOUT_CLKS(TIMEOUT_CLKS)
  ) u_wrap (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_park             (park),
      .i_restore          (restore),
      .i_slot             (slot),
      .i_stop             (stop),
      .i_tracking         (tracking),
      .i_parked           (parked),
      .i_boundary         (boundary),
      .i_dropout          (dropout),
      .i_fft_idle         (fft_idle),
      .i_drain_done       (drain_done),
      .i_retune_ack       (retune_ack),
      .i_sco_batch        (sco_batch),
      .i_data_held        (data_held),
      .i_freq_acq         (32'sd1000),
      .i_pos              (12'd5),
      .i_clocks8          (24'd200_000),
      .i_index            (20'd7),
      .o_retune_req       (retune_req),
      .o_restore_load     (restore_load),
      .o_timer_load       (timer_load),
      .o_ev_retune_timeout(ev_timeout)
  );

  // The tuner follows the request after a random delay, sometimes past the
  // timeout, and now and then never answers. The branch stops being parked
  // now and then, as a sleep in the tuner wait does, and the input stops
  // during some park waits. The FFT is busy for a few clocks at a time, and
  // the branch is stopped now and then, in every state of the unit.
  int unsigned cycle;
  int unsigned delay;
  int unsigned loads;
  int unsigned timeouts;
  int unsigned abandoned;
  int unsigned dropped;
  int unsigned settle_waits;
  int unsigned stopped;
  int unsigned stopped_requests;
  int unsigned held_loads;

  always @(posedge clk) begin
    cycle      <= cycle + 1;
    rst_n      <= (cycle % RESET_EVERY) > 3;
    park       <= $urandom_range(0, 199) == 0;
    restore    <= $urandom_range(0, 99) == 0;
    slot       <= 1'($urandom);
    tracking   <= $urandom_range(0, 3) != 0;
    parked     <= $urandom_range(0, 7) != 0;
    boundary   <= $urandom_range(0, 15) == 0;
    dropout    <= $urandom_range(0, 63) == 0;
    fft_idle   <= $urandom_range(0, 7) == 0;
    stop       <= $urandom_range(0, 299) == 0;
    drain_done <= $urandom_range(0, 31) == 0;
    sco_batch  <= 1'($urandom);
    data_held  <= 1'($urandom);
    if (restore_load && u_wrap.load_data_held) held_loads <= held_loads + 1;
    if (restore_load) loads <= loads + 1;
    if (ev_timeout) timeouts <= timeouts + 1;
    if (rst_n && u_wrap.u_dut.abandon) abandoned <= abandoned + 1;
    if (rst_n && u_wrap.u_dut.o_dropped) dropped <= dropped + 1;
    if (rst_n && u_wrap.u_dut.state_r == 3'd2 && !fft_idle) settle_waits <= settle_waits + 1;
    if (rst_n && u_wrap.u_dut.park_stop) stopped <= stopped + 1;
    if (rst_n && stop && retune_req) stopped_requests <= stopped_requests + 1;
    if (retune_ack != retune_req) begin
      if (delay == 0) begin
        retune_ack <= retune_req;
        delay <= ($urandom_range(0, 4) == 0) ? $urandom_range(50, 150) : $urandom_range(0, 30);
      end else begin
        delay <= delay - 1;
      end
    end
  end

  initial begin
    void'($urandom(11));
    cycle = 0;
    delay = 0;
    loads = 0;
    timeouts = 0;
    abandoned = 0;
    dropped = 0;
    settle_waits = 0;
    stopped = 0;
    stopped_requests = 0;
    held_loads = 0;
    rst_n = 1'b0;
    retune_ack = 1'b0;
    wait (cycle == CYCLES);
    $display(
        "restores %0d (%0d held) timeouts %0d abandoned restores %0d parks without input %0d FFT waits %0d stopped parks %0d stops with the request up %0d",
        loads, held_loads, timeouts, abandoned, dropped, settle_waits, stopped, stopped_requests);
    if (loads > 20 && held_loads > 5 && loads - held_loads > 5 && timeouts > 20 && abandoned > 5
        && dropped > 5 && settle_waits > 20 && stopped > 5 && stopped_requests > 5) begin
      $display("RESULT PASS");
    end else begin
      $display(
          "RESULT FAIL too few restores, held or not, timeouts, abandoned restores, parks without input, FFT waits or stops");
    end
    $finish;
  end

endmodule
