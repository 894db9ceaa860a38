// erd_out netlist against its RTL, cycle by cycle, under random traffic
module erd_out_lockstep_tb
  import erd_pkg::*;
;

  localparam int unsigned NMAX = 2048;
  localparam int unsigned OUT_FREE_W = $clog2(NMAX + 2) + 1;
  localparam int unsigned CARRIERS = carriers(MODE_2K);
  localparam int unsigned CYCLES = 400_000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic     rst_n;
  logic     flush;
  logic     sym_start;
  logic     valid;
  logic     tready;
  eq_beat_t beat;
  sym_tag_t tag;

  typedef struct packed {
    logic                  tvalid;
    logic                  ev_drop;
    logic [OUT_FREE_W-1:0] free;
    hold_t                 hold;
  } control_t;

  typedef struct packed {
    logic [AXIS_OUT_W-1:0] tdata;
    logic                  tuser;
    logic                  tlast;
  } word_t;

  control_t rtl_control;
  control_t gate_control;
  word_t    rtl_word;
  word_t    gate_word;

  erd_out #(
      .NMAX(NMAX)
  ) u_rtl (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_flush    (flush),
      .i_purge    (1'b0),
      .i_sym_start(sym_start),
      .i_valid    (valid),
      .i_beat     (beat),
      .i_tag      (tag),
      .o_tvalid   (rtl_control.tvalid),
      .i_tready   (tready),
      .o_tdata    (rtl_word.tdata),
      .o_tuser    (rtl_word.tuser),
      .o_tlast    (rtl_word.tlast),
      .o_ev_drop  (rtl_control.ev_drop),
      .o_free     (rtl_control.free),
      .o_hold     (rtl_control.hold)
  );

  erd_out_gate u_gate (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_flush    (flush),
      .i_purge    (1'b0),
      .i_sym_start(sym_start),
      .i_valid    (valid),
      .i_beat     (beat),
      .i_tag      (tag),
      .o_tvalid   (gate_control.tvalid),
      .i_tready   (tready),
      .o_tdata    (gate_word.tdata),
      .o_tuser    (gate_word.tuser),
      .o_tlast    (gate_word.tlast),
      .o_ev_drop  (gate_control.ev_drop),
      .o_free     (gate_control.free),
      .o_hold     (gate_control.hold)
  );

  // Compare between edges
  int unsigned checked = 0;
  int unsigned beats = 0;
  int unsigned drops = 0;
  int unsigned mismatches = 0;
  bit checking = 1'b0;

  always @(negedge clk) begin
    if (checking) begin
      checked++;
      beats += int'(rtl_control.tvalid && tready);
      drops += int'(rtl_control.ev_drop);
      if (gate_control !== rtl_control || (rtl_control.tvalid && gate_word !== rtl_word)) begin
        mismatches++;
        if (mismatches <= 10)
          $display("ERROR: clock %0d, RTL %h %h, netlist %h %h", checked, rtl_control, rtl_word,
                   gate_control, gate_word);
      end
    end
  end

  // Whole 2K symbols in carrier order with random gaps and a rare flush. The sink stops for
  // 5000 of every 25000 clocks, which fills the buffer and drops symbols.
  int unsigned carrier = 0;
  sym_tag_t next_tag;

  initial begin
    rst_n = 1'b0;
    flush = 1'b0;
    sym_start = 1'b0;
    valid = 1'b0;
    tready = 1'b1;
    beat = '0;
    tag = '0;
    next_tag = '0;
    next_tag.mode = MODE_2K;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    checking = 1'b1;

    for (int unsigned step = 0; step < CYCLES; step++) begin
      @(posedge clk);
      tready <= step % 25_000 >= 5_000 && ($urandom % 5) != 0;
      flush <= ($urandom % 40_000) == 0;
      tag <= next_tag;
      if (($urandom % 3) != 0) begin
        eq_beat_t next_beat = eq_beat_t'({$urandom, $urandom});
        next_beat.carrier = BIN_W'(carrier);
        next_beat.first = carrier == 0;
        next_beat.last = carrier == CARRIERS - 1;
        beat <= next_beat;
        valid <= 1'b1;
        sym_start <= carrier == 0;
        carrier++;
        if (carrier == CARRIERS) begin
          carrier = 0;
          next_tag = sym_tag_t'({$urandom, $urandom});
          next_tag.mode = MODE_2K;
        end
      end else begin
        beat <= eq_beat_t'({$urandom, $urandom});
        valid <= 1'b0;
        sym_start <= 1'b0;
      end
    end

    $display("FIGURE %0d clocks, %0d beats out, %0d drops, %0d mismatches", checked, beats, drops,
             mismatches);
    if (mismatches == 0 && beats > CARRIERS && drops > 0)
      $display("PASS erd_out netlist equal to the RTL on every clock");
    else $display("FAIL erd_out netlist against the RTL");
    $finish;
  end

endmodule
