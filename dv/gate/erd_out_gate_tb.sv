// Reset of the erd_out netlist from an all-X state
`timescale 1ns / 1ps

module erd_out_gate_tb
  import erd_pkg::*;
;

  localparam int unsigned NMAX = 2048;
  localparam int unsigned OUT_FREE_W = $clog2(NMAX + 2) + 1;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 50;
  localparam int unsigned CARRIERS = carriers(MODE_2K);
  localparam int unsigned DRAIN_CYCLES = 4000;

  logic                      clk;
  logic                      rst_n;
  logic                      valid;
  eq_beat_t                  beat;
  sym_tag_t                  tag;
  logic                      tready;
  logic                      tvalid;
  logic     [AXIS_OUT_W-1:0] tdata;
  logic                      tuser;
  logic                      tlast;
  logic                      ev_drop;
  logic     [OUT_FREE_W-1:0] free;
  hold_t                     hold;

  erd_out u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (valid),
      .i_beat   (beat),
      .i_tag    (tag),
      .i_flush  (1'b0),
      .i_purge  (1'b0),
      .i_sym_start(valid && beat.first),
      .o_tvalid (tvalid),
      .i_tready (tready),
      .o_tdata  (tdata),
      .o_tuser  (tuser),
      .o_tlast  (tlast),
      .o_ev_drop(ev_drop),
      .o_free   (free),
      .o_hold   (hold)
  );

  initial begin
    clk = 1'b0;
    forever #1.5625 clk = ~clk;
  end

  // Control outputs, one vector. The AXI4-Stream sideband (tuser, tlast) is
  // part of the buffered word and is only defined while tvalid is high.
  wire [OUT_FREE_W+$bits(hold_t)+1:0] control = {tvalid, ev_drop, free, hold};
  wire [1:0] sideband = {tuser, tlast};

  int unsigned errors = 0;
  int unsigned unknown_at_start;
  int unsigned beats_out = 0;
  int unsigned headers_out = 0;
  int unsigned lasts_out = 0;
  bit checking = 1'b0;

  // Checks on every cycle after reset
  always @(negedge clk) begin
    if (checking) begin
      if (count_unknown(control) != 0 || (tvalid && $isunknown(sideband))) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR: %0t control %b sideband %b", $time, control, sideband);
        end
      end
    end
  end

  // Output beats
  always @(posedge clk) begin
    if (checking && tvalid === 1'b1 && tready === 1'b1) begin
      if (beats_out == 0 && tuser !== 1'b1) begin
        $display("ERROR: first beat is not a header");
        errors++;
      end
      beats_out++;
      headers_out += int'(tuser === 1'b1);
      lasts_out += int'(tlast === 1'b1);
    end
  end

  // Data inputs stay X while nothing is valid, so X data must never reach a
  // control output.
  initial begin
    rst_n  = 1'b0;
    valid  = 1'b0;
    tready = 1'b1;
    beat   = 'x;
    tag    = 'x;

    #0.5;
    unknown_at_start = count_unknown(control);
    $display("control bits unknown before reset takes effect: %0d of %0d", unknown_at_start,
             $bits(control));
    if (unknown_at_start == 0) begin
      $display("ERROR: the netlist did not start from X");
      errors++;
    end

    repeat (RESET_CYCLES) @(posedge clk);
    #0.5;
    rst_n = 1'b1;
    checking = 1'b1;
    repeat (IDLE_CYCLES) @(posedge clk);

    // One 2K symbol, a beat every other clock, with sink stalls
    for (int carrier = 0; carrier < CARRIERS; carrier++) begin
      #0.5;
      valid        = 1'b1;
      tag          = '0;
      tag.index    = 1;
      tag.mode     = MODE_2K;
      beat.re      = OUT_W'(carrier);
      beat.im      = -OUT_W'(carrier);
      beat.csi     = CSI_W'(carrier);
      beat.carrier = BIN_W'(carrier);
      beat.first   = carrier == 0;
      beat.last    = carrier == CARRIERS - 1;
      tready       = (carrier % 7) != 3;
      @(posedge clk);
      #0.5;
      valid = 1'b0;
      beat  = 'x;
      @(posedge clk);
    end
    tag = 'x;
    tready = 1'b1;
    repeat (DRAIN_CYCLES) @(posedge clk);

    if (beats_out != CARRIERS + 1 || headers_out != 1 || lasts_out != 1) begin
      $display("ERROR: %0d beats, %0d headers, %0d last beats out, expected %0d, 1, 1", beats_out,
               headers_out, lasts_out, CARRIERS + 1);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS erd_out gate-level reset and one 2K symbol, %0d beats out", beats_out);
    end else begin
      $display("FAIL erd_out gate-level reset, %0d errors", errors);
    end
    $finish;
  end

  function automatic int unsigned count_unknown(input logic [63:0] value);
    int unsigned count = 0;
    for (int i = 0; i < 64; i++) begin
      if ($isunknown(value[i])) count++;
    end
    return count;
  endfunction

endmodule
