// Unit testbench of erd_che: runs a command file and dumps every estimate for the model
module tb_che #(
    parameter int unsigned NMAX = 2048
);
  import erd_pkg::*;

  localparam int unsigned WATCHDOG = 2_000_000;

  // The pilot shift is a plusarg, so that one build serves every shift
  int unsigned        sp_shift = 3;

  logic               clk = 1'b0;
  logic               rst_n;
  cfg_bank_t   [ 1:0] bank;
  logic               clear;
  logic               sp_valid;
  car_beat_t          sp;
  sym_tag_t           sp_tag;
  logic               cpe_valid;
  logic signed [15:0] cpe;
  logic               est_start;
  sym_tag_t           est_tag;
  logic               h_valid;
  logic               h_ready;
  car_beat_t          h;
  logic        [ 2:0] coef_shift;
  logic        [ 1:0] coef_set;
  logic        [ 1:0] coef_phase;
  logic        [ 2:0] coef_tap;
  logic signed [15:0] coef;
  logic               delay_valid;
  logic signed [15:0] delay;
  sym_tag_t           delay_tag;

  always #1 clk = ~clk;

  erd_che #(
      .NMAX(NMAX)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_bank       (bank),
      .i_clear      (clear),
      .i_sp_valid   (sp_valid),
      .i_sp         (sp),
      .i_sp_tag     (sp_tag),
      .i_cpe_valid  (cpe_valid),
      .i_cpe        (cpe),
      .i_est_start  (est_start),
      .i_est_tag    (est_tag),
      .o_h_valid    (h_valid),
      .i_h_ready    (h_ready),
      .o_h          (h),
      .o_delay_valid(delay_valid),
      .o_delay      (delay),
      .o_delay_tag  (delay_tag),
      .o_coef_shift (coef_shift),
      .o_coef_set   (coef_set),
      .o_coef_phase (coef_phase),
      .o_coef_tap   (coef_tap),
      .i_coef       (coef)
  );

  // Coefficient RAM as erd_cfg presents it
  logic signed [15:0] coef_table[4][4][8];

  always_ff @(posedge clk) coef <= coef_table[coef_set][coef_phase][coef_tap];

  a_coef_shift :
  assert property (@(posedge clk) disable iff (!rst_n) h_valid |-> coef_shift == 3'(sp_shift))
  else $error("tb_che: coefficient shift %0d", coef_shift);

  // Bank 0 takes another interpolator set on an F line
  logic [1:0] bank0_set = 2'd1;

  always_comb begin
    bank = '0;
    bank[0].fir_set = bank0_set;
    bank[1].fir_set = 2'd2;
    for (int b = 0; b < 2; b++) begin
      bank[b].sp_shift   = 5'(sp_shift);
      bank[b].sp_spacing = 5'(4 * sp_shift);
    end
  end

  // Fixed-seed xorshift for gaps and ready
  function automatic logic [31:0] mix(logic [31:0] state);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    return state ^ (state << 5);
  endfunction

  logic [31:0] ready_random_r = 32'h1357_9BDF;

  always_ff @(posedge clk) ready_random_r <= mix(ready_random_r);

  assign h_ready = ready_random_r[1:0] != 2'd0;

  int cycle = 0;
  int out_file;
  int delay_file;
  int beats_out = 0;
  int delays_out = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG) begin
      $fclose(out_file);
      $fclose(delay_file);
      $fatal(1, "tb_che: watchdog after %0d clocks", cycle);
    end
    if (h_valid && h_ready) begin
      $fwrite(out_file, "%0d %0d %0d %0d %0d %0d\n", int'(h.value.re), int'(h.value.im),
              int'(h.exponent), int'(h.carrier), h.first, h.last);
      beats_out <= beats_out + 1;
    end
    if (rst_n && delay_valid) begin
      $fwrite(delay_file, "%0d %0d %0d\n", int'(delay_tag.index), int'(delay),
              int'(delay_tag.kind));
      delays_out <= delays_out + 1;
    end
  end

  // Stimulus changes on the falling edge, away from the design's sampling
  task automatic idle(int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  initial begin
    int file;
    int coef_file;
    int count;
    string command;
    int index;
    int shift;
    int exponent;
    int mode;
    int pilots;
    int value_re;
    int value_im;
    int value;
    int request_bank;
    int guard = 0;
    logic [31:0] gap_random;

    void'($value$plusargs("SP_SHIFT=%d", sp_shift));

    rst_n = 1'b0;
    clear = 1'b0;
    sp_valid = 1'b0;
    sp = '0;
    sp_tag = '0;
    cpe_valid = 1'b0;
    cpe = '0;
    est_start = 1'b0;
    est_tag = '0;
    gap_random = 32'h2468_ACE1;

    coef_file = $fopen("che_coef.txt", "r");
    file = $fopen("che_stim.txt", "r");
    out_file = $fopen("che_out.txt", "w");
    delay_file = $fopen("che_delay.txt", "w");
    if (coef_file == 0 || file == 0 || delay_file == 0) $fatal(1, "tb_che: missing input files");
    for (int s = 0; s < 4; s++) begin
      for (int p = 0; p < 4; p++) begin
        for (int t = 0; t < 8; t++) begin
          count = $fscanf(coef_file, "%d", value);
          coef_table[s][p][t] = 16'(value);
        end
      end
    end
    $fclose(coef_file);

    idle(5);
    rst_n = 1'b1;
    idle(3);

    forever begin
      count = $fscanf(file, "%s", command);
      if (count != 1 || command == "X") break;
      case (command)
        "C": begin
          clear = 1'b1;
          idle(1);
          clear = 1'b0;
          idle(2);
        end
        "P": begin
          count = $fscanf(file, "%d %d %d %d %d", index, shift, exponent, mode, pilots);
          for (int i = 0; i < pilots; i++) begin
            count = $fscanf(file, "%d %d", value_re, value_im);
            // Random gaps between pilots, as pass 1 leaves them
            gap_random = mix(gap_random);
            if (gap_random[2:0] == 3'd0) idle(int'(gap_random[5:3]));
            sp_valid = 1'b1;
            sp.value.re = 16'(value_re);
            sp.value.im = 16'(value_im);
            sp.exponent = 6'(exponent);
            sp.carrier = 13'(sp_shift * (index % 4) + 4 * sp_shift * i);
            sp.first = i == 0;
            sp.last = i == pilots - 1;
            sp_tag = '0;
            if (i == 0) begin
              sp_tag.index = 20'(index);
              sp_tag.shift = 8'(shift);
              sp_tag.exponent = 6'(exponent);
              sp_tag.mode = mode_e'(mode);
              sp_tag.guard = guard_e'(guard);
            end else begin
              sp_tag.mode = mode_e'(mode);
            end
            idle(1);
            sp_valid = 1'b0;
          end
          idle(4);
        end
        "G": begin
          count = $fscanf(file, "%d", guard);
        end
        "F": begin
          count = $fscanf(file, "%d", value);
          bank0_set = 2'(value);
        end
        "W": begin
          count = $fscanf(file, "%d", value);
          idle(value);
        end
        "E": begin
          count = $fscanf(file, "%d", value);
          cpe_valid = 1'b1;
          cpe = 16'(value);
          idle(1);
          cpe_valid = 1'b0;
          idle(2);
        end
        "R": begin
          count = $fscanf(file, "%d %d %d", index, request_bank, mode);
          est_start = 1'b1;
          est_tag = '0;
          est_tag.index = 20'(index);
          est_tag.bank = request_bank != 0;
          est_tag.mode = mode_e'(mode);
          est_tag.guard = guard_e'(guard);
          idle(1);
          est_start = 1'b0;
          est_tag   = '0;
          @(posedge clk iff (h_valid && h_ready && h.last));
          idle(3);
        end
        // Request with a clear the given number of clocks after its start,
        // as a flush during pass 2 gives
        "Q": begin
          count = $fscanf(file, "%d %d %d %d", index, request_bank, mode, value);
          est_start = 1'b1;
          est_tag = '0;
          est_tag.index = 20'(index);
          est_tag.bank = request_bank != 0;
          est_tag.mode = mode_e'(mode);
          est_tag.guard = guard_e'(guard);
          idle(1);
          est_start = 1'b0;
          est_tag   = '0;
          idle(value - 1);
          clear = 1'b1;
          idle(1);
          clear = 1'b0;
          @(posedge clk iff (h_valid && h_ready && h.last));
          idle(3);
        end
        default: $fatal(1, "tb_che: unknown command %s", command);
      endcase
    end
    $fclose(file);
    idle(40);
    $fclose(out_file);
    $fclose(delay_file);
    $display("tb_che: %0d beats and %0d delays in %0d clocks", beats_out, delays_out, cycle);
    $finish;
  end

endmodule
