// Unit testbench of erd_eqz: random valid on both inputs, results dumped for the model
module tb_eqz;
  import erd_pkg::*;

  localparam int unsigned MAX_BEATS = 20000;
  localparam int unsigned WATCHDOG = 200000;

  logic            clk = 1'b0;
  logic            rst_n;
  cfg_bank_t [1:0] bank;
  logic            y_valid;
  logic            y_ready;
  car_beat_t       y_beat;
  sym_tag_t        y_tag;
  logic            h_valid;
  logic            h_ready;
  car_beat_t       h_beat;
  logic            out_valid;
  eq_beat_t        out_beat;
  sym_tag_t        out_tag;
  hold_t           hold;

  always #1 clk = ~clk;

  erd_eqz dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_bank   (bank),
      .i_y_valid(y_valid),
      .o_y_ready(y_ready),
      .i_y      (y_beat),
      .i_y_tag  (y_tag),
      .i_h_valid(h_valid),
      .o_h_ready(h_ready),
      .i_h      (h_beat),
      .o_valid  (out_valid),
      .o_beat   (out_beat),
      .o_tag    (out_tag),
      .o_hold   (hold)
  );

  // Stimulus
  int beats;
  int y_re     [MAX_BEATS];
  int y_im     [MAX_BEATS];
  int y_exp    [MAX_BEATS];
  int h_re     [MAX_BEATS];
  int h_im     [MAX_BEATS];
  int h_exp    [MAX_BEATS];
  int carrier  [MAX_BEATS];
  int first    [MAX_BEATS];
  int last     [MAX_BEATS];
  int sym_bank [MAX_BEATS];
  int sym_index[MAX_BEATS];

  initial begin
    int file;
    int count;
    file = $fopen("eqz_stim.txt", "r");
    if (file == 0) $fatal(1, "tb_eqz: no stimulus file");
    count = $fscanf(file, "%d", beats);
    if (beats > MAX_BEATS) $fatal(1, "tb_eqz: too many beats");
    for (int i = 0; i < beats; i++) begin
      count = $fscanf(
          file,
          "%d %d %d %d %d %d %d %d %d %d %d",
          y_re[i],
          y_im[i],
          y_exp[i],
          h_re[i],
          h_im[i],
          h_exp[i],
          carrier[i],
          first[i],
          last[i],
          sym_bank[i],
          sym_index[i]
      );
      if (count != 11) $fatal(1, "tb_eqz: bad stimulus line %0d", i);
    end
    $fclose(file);
  end

  // Fixed-seed xorshift for the valid patterns
  logic [31:0] random_r = 32'h1234_5678;

  function automatic logic [31:0] next_random(logic [31:0] state);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    return state ^ (state << 5);
  endfunction

  always_ff @(posedge clk) random_r <= next_random(random_r);

  always_comb begin
    bank = '0;
    bank[0].boost = 16'd21845;
    bank[0].csi_gain = 8'd40;
    bank[1].boost = 16'd16384;
    bank[1].csi_gain = 8'd200;
  end

  int   y_next = 0;
  int   h_next = 0;
  int   received = 0;
  int   cycle = 0;
  int   out_file;
  logic y_go;
  logic h_go;

  always_comb begin
    y_beat = '0;
    y_tag  = '0;
    h_beat = '0;
    if (y_next < beats) begin
      y_beat.value.re = 16'(y_re[y_next]);
      y_beat.value.im = 16'(y_im[y_next]);
      y_beat.exponent = 6'(y_exp[y_next]);
      y_beat.carrier = 13'(carrier[y_next]);
      y_beat.first = first[y_next] != 0;
      y_beat.last = last[y_next] != 0;
      y_tag.index = 20'(sym_index[y_next]);
      y_tag.bank = sym_bank[y_next] != 0;
      y_tag.map_bank = sym_bank[y_next] == 0;
      y_tag.kind = KIND_DATA;
    end
    if (h_next < beats) begin
      h_beat.value.re = 16'(h_re[h_next]);
      h_beat.value.im = 16'(h_im[h_next]);
      h_beat.exponent = 6'(h_exp[h_next]);
      h_beat.carrier = 13'(carrier[h_next]);
      h_beat.first = first[h_next] != 0;
      h_beat.last = last[h_next] != 0;
    end
  end

  // A valid stays up until it is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      y_go <= 1'b0;
      h_go <= 1'b0;
    end else begin
      if (!y_valid || y_ready) y_go <= random_r[2:0] != 3'd0 && random_r[5:3] != 3'd1;
      if (!h_valid || h_ready) h_go <= random_r[10:8] != 3'd0;
    end
  end

  assign y_valid = y_go && y_next < beats;
  assign h_valid = h_go && h_next < beats;

  initial begin
    out_file = $fopen("eqz_out.txt", "w");
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (y_valid && y_ready) y_next <= y_next + 1;
      if (h_valid && h_ready) h_next <= h_next + 1;
    end
    if (out_valid) begin
      if (!hold.bank[out_tag.bank] || !hold.map_bank[out_tag.map_bank]) begin
        $error("tb_eqz: output symbol %0d not held", out_tag.index);
      end
      $fwrite(out_file, "%0d %0d %0d %0d %0d %0d %0d %0d\n", int'(out_beat.re), int'(out_beat.im),
              int'(out_beat.csi), int'(out_beat.carrier), out_beat.first, out_beat.last,
              int'(out_tag.index), out_tag.bank);
      received <= received + 1;
    end
    if (received == beats && beats > 0 && hold == '0) begin
      $fclose(out_file);
      $display("tb_eqz: %0d beats in %0d clocks", received, cycle);
      $finish;
    end
    if (cycle == WATCHDOG) begin
      $fclose(out_file);
      $fatal(1, "tb_eqz: watchdog after %0d clocks, %0d beats out", cycle, received);
    end
  end

endmodule
