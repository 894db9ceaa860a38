// Power controller model with slow, late and spurious acknowledges, and
// random sleep and wake, for the erd_sbm_pwr handshake properties
module tb_erd_sbm_pwr_formal;
  import erd_pkg::*;

  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned TIMEOUT_CLKS = 64;
  localparam int unsigned OUT_WAIT_CLKS = 48;
  localparam int unsigned RESET_EVERY = 2_000;

  logic clk = 1'b0;
  logic rst_n;
  logic [PWR_GROUPS-1:0][1:0] pwr_req;
  logic [PWR_GROUPS-1:0][1:0] pwr_ack;
  logic pwr_ready;
  logic pwr_down;
  logic sleep;
  logic off;
  logic out_empty;
  logic out_taken;
  logic sbm_on;
  logic out_purge;
  logic out_held;
  logic ev_timeout;

  always #5 clk = ~clk;

  erd_sbm_pwr_formal #(
      .PWR_TIMEOUT_CLKS(TIMEOUT_CLKS),
      .OUT_WAIT_CLKS   (OUT_WAIT_CLKS)
  ) u_wrap (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_sleep         (sleep),
      .i_off           (off),
      .i_out_empty     (out_empty),
      .i_out_taken     (out_taken),
      .o_pwr_req       (pwr_req),
      .i_pwr_ack       (pwr_ack),
      .o_pwr_ready     (pwr_ready),
      .o_pwr_down      (pwr_down),
      .o_sbm_on        (sbm_on),
      .o_out_purge     (out_purge),
      .o_out_held      (out_held),
      .o_ev_pwr_timeout(ev_timeout)
  );

  // Each group follows its request after a random delay, sometimes longer
  // than the timeout, and now and then shows a wrong value for a while
  int unsigned delay[PWR_GROUPS];
  int unsigned cycle;
  int unsigned ready_rises;
  int unsigned timeouts;
  int unsigned glitches;
  int unsigned retention_downs;
  int unsigned off_downs;
  logic ready_r;
  logic down_r;

  always @(posedge clk) begin
    cycle   <= cycle + 1;
    rst_n   <= (cycle % RESET_EVERY) > 3;
    ready_r <= pwr_ready;
    down_r  <= pwr_down;
    if (pwr_ready && !ready_r) begin
      ready_rises <= ready_rises + 1;
    end
    if (pwr_down && !down_r) begin
      if (pwr_req[0] == PWR_OFF) begin
        off_downs <= off_downs + 1;
      end else begin
        retention_downs <= retention_downs + 1;
      end
    end
    // Sleep and wake at random, mostly once the walk has finished and now and
    // then half way through it
    if ($urandom_range(
            0, 599
        ) == 0 || (pwr_ready && !sleep && $urandom_range(
            0, 99
        ) == 0) || (pwr_down && sleep && $urandom_range(
            0, 99
        ) == 0)) begin
      sleep <= !sleep;
      if (!sleep) begin
        off <= 1'($urandom);
      end
    end else if ($urandom_range(0, 2999) == 0) begin
      off <= !off;
    end
    if (ev_timeout) begin
      timeouts <= timeouts + 1;
    end
    for (int group = 0; group < PWR_GROUPS; group++) begin
      if ($urandom_range(0, 999) == 0) begin
        pwr_ack[group] <= 2'($urandom);
        glitches <= glitches + 1;
      end else if (pwr_ack[group] != pwr_req[group]) begin
        if (delay[group] == 0) begin
          pwr_ack[group] <= pwr_req[group];
          delay[group] <= ($urandom_range(
              0, 3
          ) == 0) ? $urandom_range(
              60, 200
          ) : $urandom_range(
              0, 20
          );
        end else begin
          delay[group] <= delay[group] - 1;
        end
      end
    end
  end

  // Output buffer: words arrive while awake, the sink takes one now and then
  // and stalls for longer than the wait at times. A purge leaves either
  // nothing or the rest of a presented symbol.
  int unsigned out_words;
  int unsigned stall_left;
  int unsigned empty_downs;
  int unsigned held_downs;
  int unsigned held_sleeps;
  logic out_on_r;
  logic held_seen;

  always @(posedge clk) begin
    out_taken <= 1'b0;
    if (out_purge) begin
      out_words <= $urandom_range(0, 1) ? 0 : (out_words < 30 ? out_words : $urandom_range(1, 30));
    end else if (!sleep && $urandom_range(0, 99) == 0) begin
      out_words <= out_words + $urandom_range(1, 40);
    end else if (stall_left > 0) begin
      stall_left <= stall_left - 1;
    end else if ($urandom_range(0, 499) == 0) begin
      stall_left <= $urandom_range(60, 120);
    end else if (out_words > 0 && $urandom_range(0, 3) == 0) begin
      out_words <= out_words - 1;
      out_taken <= 1'b1;
    end
    out_empty <= out_words == 0;
    out_on_r  <= rst_n && pwr_req[PWR_GRP_OUT] == PWR_ON;
    if (!rst_n || (out_on_r && pwr_req[PWR_GRP_OUT] != PWR_ON)) begin
      held_seen <= 1'b0;
    end else if (out_held) begin
      held_seen <= 1'b1;
    end
    if (rst_n && out_on_r && pwr_req[PWR_GRP_OUT] != PWR_ON) begin
      if (held_seen) begin
        held_downs <= held_downs + 1;
      end else begin
        empty_downs <= empty_downs + 1;
      end
    end
    if (rst_n && pwr_down && !down_r && out_held) begin
      held_sleeps <= held_sleeps + 1;
    end
  end

  initial begin
    void'($urandom(7));
    out_words = 0;
    stall_left = 0;
    empty_downs = 0;
    held_downs = 0;
    held_sleeps = 0;
    held_seen = 1'b0;
    out_empty = 1'b1;
    out_taken = 1'b0;
    cycle = 0;
    ready_rises = 0;
    timeouts = 0;
    glitches = 0;
    retention_downs = 0;
    off_downs = 0;
    sleep = 1'b0;
    off = 1'b0;
    rst_n = 1'b0;
    pwr_ack = '0;
    for (int group = 0; group < PWR_GROUPS; group++) begin
      delay[group] = 0;
    end
    wait (cycle == CYCLES);
    $display("ready_rises %0d retention_downs %0d off_downs %0d timeouts %0d glitches %0d",
             ready_rises, retention_downs, off_downs, timeouts, glitches);
    $display("output group down %0d times without a hold and %0d after one, %0d sleeps held",
             empty_downs, held_downs, held_sleeps);
    if (ready_rises > 20 && retention_downs > 20 && off_downs > 20 && timeouts > 20
        && glitches > 20 && empty_downs > 20 && held_downs > 5 && held_sleeps > 5) begin
      $display("RESULT PASS");
    end else begin
      $display("RESULT FAIL too few power-ups, sleeps, timeouts, glitches or output waits");
    end
    $finish;
  end

endmodule
