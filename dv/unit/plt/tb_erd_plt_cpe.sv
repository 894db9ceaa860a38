// Unit testbench of erd_plt_cpe: lock correlation of repeated pilots against the energy
`timescale 1ns / 1ps

module tb_erd_plt_cpe;
  import erd_pkg::*;

  localparam int unsigned ACC_W = 44;
  localparam int unsigned MAG_W = ACC_W + 2;
  localparam int unsigned SLOT_W = 8;
  localparam int unsigned SUBBANDS = 8;
  localparam int unsigned BAND_W = $clog2(SUBBANDS);
  localparam int unsigned MAX_PILOTS = 177;
  localparam int unsigned DONE_LIMIT = 4000;
  localparam real PI = 3.14159265358979;
  localparam real INV_GAIN = 39797.0 / 65536.0;
  localparam real LOCK_TOP = 4294967295.0;

  // Rotator angle error after 16 stages: 16 table entries rounded to 2**-20 turn and the
  // residue of the last step, atan(2**-15)
  localparam real ANGLE_ERR = 8.0e-5;

  // Residual angle of the magnitude CORDIC, taken as twice its last step
  localparam real MAG_RESIDUE = 6.2e-5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  sym_tag_t tag;
  logic valid = 1'b0;
  cplx_t value;
  logic [SLOT_W-1:0] slot;
  logic [ANGLE_W-1:0] theta;
  logic [BAND_W-1:0] band;
  logic [BAND_W-1:0] band_last;
  logic end_mark = 1'b0;

  logic cordic_ask;
  logic signed [ACC_W-1:0] cordic_ask_re;
  logic signed [ACC_W-1:0] cordic_ask_im;
  logic cordic_valid;
  logic signed [ANGLE_W-1:0] cordic_angle;
  logic [MAG_W-1:0] cordic_mag;

  logic cpe_valid;
  logic signed [ANGLE_W-1:0] cpe;
  logic lock_valid;
  logic [31:0] lock_corr;
  logic [31:0] lock_energy;
  logic slope_valid;
  logic signed [ANGLE_W-1:0] slope;
  logic busy;
  logic done;

  erd_cordic_vec #(
      .IN_W   (ACC_W),
      .ANGLE_W(ANGLE_W),
      .STAGES (16)
  ) u_cordic (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(cordic_ask),
      .i_re   (cordic_ask_re),
      .i_im   (cordic_ask_im),
      .o_valid(cordic_valid),
      .o_angle(cordic_angle),
      .o_mag  (cordic_mag)
  );

  erd_plt_cpe #(
      .ACC_W   (ACC_W),
      .SLOT_W  (SLOT_W),
      .SUBBANDS(SUBBANDS)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (1'b0),
      .i_clear       (1'b0),
      .i_start       (start),
      .i_tag         (tag),
      .i_valid       (valid),
      .i_value       (value),
      .i_slot        (slot),
      .i_theta       (theta),
      .i_band        (band),
      .i_band_last   (band_last),
      .i_end         (end_mark),
      .o_cordic_valid(cordic_ask),
      .o_cordic_re   (cordic_ask_re),
      .o_cordic_im   (cordic_ask_im),
      .i_cordic_valid(cordic_valid),
      .i_cordic_angle(cordic_angle),
      .i_cordic_mag  (cordic_mag),
      .o_cpe_valid   (cpe_valid),
      .o_cpe         (cpe),
      .o_lock_valid  (lock_valid),
      .o_lock_corr   (lock_corr),
      .o_lock_energy (lock_energy),
      .o_slope_valid (slope_valid),
      .o_slope       (slope),
      .o_busy        (busy),
      .o_done        (done)
  );

  always #1.5625 clk = !clk;

  // Verdict
  string result_path;
  int errors = 0;
  int checks = 0;
  int pairs = 0;
  int wrap_pairs = 0;
  int old_wrap_fails = 0;
  int old_margin_fails = 0;
  real worst_share = 0.0;
  real worst_ratio = 0.0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) begin
        $display("tb_erd_plt_cpe: FAIL at %0t: %s", $time, what);
      end
    end
  endtask

  task automatic finish();
    int fd;
    fd = $fopen(result_path, "w");
    if (errors == 0 && checks > 0) begin
      $fdisplay(fd, "PASS");
      $fdisplay(
          fd,
          "%0d checks on %0d pairs: correlation at most %0.6f of the energy and %0.3f of the derived margin over Cauchy-Schwarz; %0d pairs within 1/256 of 2**32, where the old 32-bit margin wraps on %0d; old margin E/256 + 4 exceeded on %0d",
          checks, pairs, worst_ratio, worst_share, wrap_pairs, old_wrap_fails, old_margin_fails);
    end else begin
      $fdisplay(fd, "FAIL");
      $fdisplay(fd, "%0d of %0d checks failed", errors, checks);
    end
    $fclose(fd);
    $display("tb_erd_plt_cpe: %0d checks, %0d errors", checks, errors);
    $finish;
  endtask

  // Lock results of the open symbol
  int lock_count = 0;
  logic [31:0] got_corr;
  logic [31:0] got_energy;

  always @(posedge clk) begin
    if (rst_n && lock_valid) begin
      lock_count <= lock_count + 1;
      got_corr   <= lock_corr;
      got_energy <= lock_energy;
    end
  end

  // Stimulus generator, xorshift32
  int unsigned rng_state = 32'h2545_f491;

  function automatic int unsigned draw();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int clamp16(real v);
    if (v > 32767.0) return 32767;
    if (v < -32768.0) return -32768;
    return $rtoi(v < 0.0 ? v - 0.5 : v + 0.5);
  endfunction

  function automatic int unsigned clamp_shift(int diff);
    if (diff <= 0) return 0;
    if (diff >= int'(MANT_W)) return MANT_W;
    return diff;
  endfunction

  // CORDIC constants from the stage structure: the gain of 16 stages, and the growth that
  // the stages after s give a truncation error made in stage s, summed over s = 1 to 15
  real cordic_gain;
  real growth_sum;

  task automatic cordic_constants();
    cordic_gain = 1.0;
    for (int s = 0; s < 16; s++) begin
      cordic_gain *= $sqrt(1.0 + 2.0 ** (-2.0 * s));
    end
    growth_sum = 0.0;
    for (int s = 1; s < 16; s++) begin
      real grow = 1.0;
      for (int i = s + 1; i < 16; i++) begin
        grow *= $sqrt(1.0 + 2.0 ** (-2.0 * i));
      end
      growth_sum += grow;
    end
  endtask

  // Pilots of the pair: the previous symbol's, the new one's, and the ramp
  int old_re[MAX_PILOTS];
  int old_im[MAX_PILOTS];
  int new_re[MAX_PILOTS];
  int new_im[MAX_PILOTS];
  int ramp[MAX_PILOTS];
  int unsigned next_index = 16;

  task automatic send_symbol(int unsigned index, mode_e mode, int exponent, int count, int bands,
                             bit second);
    int waited = 0;
    @(posedge clk);
    tag <= '0;
    tag.index <= SYM_IDX_W'(index);
    tag.mode <= mode;
    tag.kind <= KIND_DATA;
    tag.exponent <= EXP_W'(exponent);
    band_last <= BAND_W'(bands - 1);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    for (int k = 0; k < count; k++) begin
      valid <= 1'b1;
      value.re <= MANT_W'(second ? new_re[k] : old_re[k]);
      value.im <= MANT_W'(second ? new_im[k] : old_im[k]);
      slot <= SLOT_W'(k);
      theta <= ANGLE_W'(ramp[k]);
      band <= BAND_W'((bands * k) / count);
      @(posedge clk);
    end
    valid <= 1'b0;
    end_mark <= 1'b1;
    @(posedge clk);
    end_mark <= 1'b0;
    while (!done && waited < int'(DONE_LIMIT)) begin
      @(posedge clk);
      waited++;
    end
    check(done, $sformatf("symbol %0d never completed", index));
    @(posedge clk);
  endtask

  // One pair through the unit, checked against its own exact sums
  task automatic run_pair(string name, mode_e mode, int count, int bands, int exp_old, int exp_new);
    int unsigned shift_new;
    int unsigned shift_old;
    longint energy;
    longint energy_half;
    longint energy_out;
    int unsigned lock_shift;
    real scale;
    real product_sum;
    real new_sum;
    real exact;
    real sum_re[SUBBANDS];
    real sum_im[SUBBANDS];
    real rot_err;
    real mag_err;
    real upper;
    real lower;
    real corr;
    longint old_margin;

    shift_new = clamp_shift(exp_old - exp_new);
    shift_old = clamp_shift(exp_new - exp_old);

    // Exact sums on the aligned pilots
    energy = 0;
    product_sum = 0.0;
    new_sum = 0.0;
    for (int b = 0; b < int'(SUBBANDS); b++) begin
      sum_re[b] = 0.0;
      sum_im[b] = 0.0;
    end
    for (int k = 0; k < count; k++) begin
      longint y_re = longint'(new_re[k]) >>> shift_new;
      longint y_im = longint'(new_im[k]) >>> shift_new;
      longint x_re = longint'(old_re[k]) >>> shift_old;
      longint x_im = longint'(old_im[k]) >>> shift_old;
      real angle = 2.0 * PI * real'(ramp[k]) / 65536.0;
      real t_re = real'(x_re) * $cos(angle) - real'(x_im) * $sin(angle);
      real t_im = real'(x_re) * $sin(angle) + real'(x_im) * $cos(angle);
      real y_mag = $sqrt(real'(y_re * y_re + y_im * y_im));
      real x_mag = $sqrt(real'(x_re * x_re + x_im * x_im));
      int b = (bands * k) / count;
      energy += y_re * y_re + y_im * y_im + x_re * x_re + x_im * x_im;
      product_sum += y_mag * x_mag;
      new_sum += y_mag;
      sum_re[b] += real'(y_re) * t_re + real'(y_im) * t_im;
      sum_im[b] += real'(y_im) * t_re - real'(y_re) * t_im;
    end
    exact = 0.0;
    for (int b = 0; b < bands; b++) begin
      exact += $sqrt(sum_re[b] * sum_re[b] + sum_im[b] * sum_im[b]);
    end

    // Halved energy under 2**32
    energy_half = energy >>> 1;
    lock_shift  = 0;
    while ((energy_half >>> lock_shift) >= 64'h1_0000_0000) lock_shift++;
    energy_out = energy_half >>> lock_shift;
    scale = real'(64'd1 << lock_shift);

    // Error budget: rotator floors and rounding per turned pilot, CORDIC floors per sub-band
    rot_err = cordic_gain * INV_GAIN *
        (INV_GAIN * $sqrt(2.0) / 4.0 * growth_sum + $sqrt(2.0) / 2.0);
    mag_err = INV_GAIN * $sqrt(2.0) * growth_sum;
    upper = ((cordic_gain * INV_GAIN) ** 2 * product_sum + rot_err * new_sum + mag_err * real'(bands))
        / scale;
    lower = (((cordic_gain * INV_GAIN) ** 2 * (exact - ANGLE_ERR * product_sum) - rot_err * new_sum
        - mag_err * real'(bands)) * $cos(MAG_RESIDUE)) / scale - 2.0;
    if (upper > LOCK_TOP) upper = LOCK_TOP;
    if (lower > LOCK_TOP) lower = LOCK_TOP;

    // Pair through the unit
    send_symbol(next_index, mode, exp_old, count, bands, 1'b0);
    lock_count = 0;
    send_symbol(next_index + 1, mode, exp_new, count, bands, 1'b1);
    next_index += 4;
    pairs++;

    check(lock_count == 1, $sformatf("%s: %0d lock results for one pair", name, lock_count));
    check(longint'(got_energy) == energy_out, $sformatf(
          "%s: lock energy %0d, expected %0d", name, got_energy, energy_out));
    corr = real'(got_corr);
    check(corr <= upper, $sformatf(
          "%s: lock correlation %0d above the bound %0.1f (Cauchy-Schwarz %0.1f, energy %0d)",
          name,
          got_corr,
          upper,
          product_sum / scale,
          energy_out
          ));
    check(corr >= lower, $sformatf(
          "%s: lock correlation %0d below the bound %0.1f (exact %0.1f)",
          name,
          got_corr,
          lower,
          exact / scale
          ));
    $display("%s: shift %0d, energy %0d, correlation %0d, exact %0.1f, bounds %0.1f to %0.1f",
             name, lock_shift, energy_out, got_corr, exact / scale, lower, upper);

    // Figures, and where the old 32-bit margin stood
    if (energy_out > 0 && corr / real'(energy_out) > worst_ratio) begin
      worst_ratio = corr / real'(energy_out);
    end
    if (upper > product_sum / scale && (corr - product_sum / scale) / (upper - product_sum / scale) > worst_share) begin
      worst_share = (corr - product_sum / scale) / (upper - product_sum / scale);
    end
    old_margin = energy_out + (energy_out >>> 8) + 4;
    if (old_margin >= 64'h1_0000_0000) begin
      wrap_pairs++;
      if (longint'(got_corr) > (old_margin & 64'hFFFF_FFFF)) old_wrap_fails++;
    end
    if (longint'(got_corr) > old_margin) old_margin_fails++;
  endtask

  // Pilot sets
  task automatic fill_random(int count, int amplitude, bit turn);
    for (int k = 0; k < count; k++) begin
      real phase = 2.0 * PI * real'(draw() % 65536) / 65536.0;
      real radius = real'(amplitude) * (0.5 + 0.5 * real'(draw() % 65536) / 65536.0);
      old_re[k] = clamp16(radius * $cos(phase));
      old_im[k] = clamp16(radius * $sin(phase));
      ramp[k]   = turn ? int'(draw() % 65536) : 0;
    end
  endtask

  task automatic fill_ring(int count, real radius);
    for (int k = 0; k < count; k++) begin
      real phase = 2.0 * PI * real'(draw() % 65536) / 65536.0;
      old_re[k] = clamp16(radius * $cos(phase));
      old_im[k] = clamp16(radius * $sin(phase));
      ramp[k]   = 0;
    end
  endtask

  task automatic fill_same(int count, int re, int im);
    for (int k = 0; k < count; k++) begin
      old_re[k] = re;
      old_im[k] = im;
      ramp[k]   = 0;
    end
  endtask

  // The new symbol repeats the old one, turned by the ramp
  task automatic repeat_turned(int count);
    for (int k = 0; k < count; k++) begin
      real angle = 2.0 * PI * real'(ramp[k]) / 65536.0;
      new_re[k] = clamp16(real'(old_re[k]) * $cos(angle) - real'(old_im[k]) * $sin(angle));
      new_im[k] = clamp16(real'(old_re[k]) * $sin(angle) + real'(old_im[k]) * $cos(angle));
    end
  endtask

  // The same values with the new exponent larger (shift > 0) or smaller
  task automatic repeat_scaled(int count, int shift);
    for (int k = 0; k < count; k++) begin
      new_re[k] = shift > 0 ? old_re[k] >>> shift : old_re[k] <<< -shift;
      new_im[k] = shift > 0 ? old_im[k] >>> shift : old_im[k] <<< -shift;
    end
  endtask

  initial begin
    int levels[6] = '{1, 3, 10, 30, 100, 300};
    // Values that the rotator reads high at no turn
    int repeated_re[4] = '{-6, -18, -16, -100};
    int repeated_im[4] = '{5, 8, 37, -4};
    if (!$value$plusargs("result=%s", result_path)) begin
      result_path = "plt_cpe_bound.result";
    end
    cordic_constants();
    tag = '0;
    value = '0;
    slot = '0;
    theta = '0;
    band = '0;
    band_last = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Full scale, shifted under 2**32
    for (int n = 0; n < 3; n++) begin
      fill_random(45, 46000, 1'b0);
      repeat_turned(45);
      run_pair($sformatf("2K full scale %0d", n), MODE_2K, 45, 2, 0, 0);
    end
    fill_random(89, 46000, 1'b1);
    repeat_turned(89);
    run_pair("4K full scale turned", MODE_4K, 89, 4, 3, 3);
    fill_random(177, 46000, 1'b0);
    repeat_turned(177);
    run_pair("8K full scale", MODE_8K, 177, 8, -2, -2);

    // Energy within 1/256 of 2**32 with no shift, as in the Jakes case
    for (int n = 0; n < 4; n++) begin
      fill_ring(45, 9766.0);
      repeat_turned(45);
      run_pair($sformatf("2K energy at the top %0d", n), MODE_2K, 45, 2, 0, 0);
    end

    // Small scale: one repeated value, then random values under a ramp
    foreach (levels[i]) begin
      fill_same(45, levels[i], -(levels[i] / 3) - 1);
      repeat_turned(45);
      run_pair($sformatf("2K small %0d repeated", levels[i]), MODE_2K, 45, 2, 0, 0);
      fill_random(45, levels[i], 1'b1);
      repeat_turned(45);
      run_pair($sformatf("2K small %0d turned", levels[i]), MODE_2K, 45, 2, 0, 0);
    end
    foreach (repeated_re[i]) begin
      fill_same(45, repeated_re[i], repeated_im[i]);
      repeat_turned(45);
      run_pair($sformatf("2K small (%0d, %0d) repeated", repeated_re[i], repeated_im[i]), MODE_2K,
               45, 2, 0, 0);
    end
    fill_same(177, -7, 5);
    repeat_turned(177);
    run_pair("8K small repeated", MODE_8K, 177, 8, 0, 0);

    // Exponent differences on the same values, and beyond the alignment limit
    fill_random(45, 46000, 1'b0);
    repeat_scaled(45, 1);
    run_pair("2K new exponent +1", MODE_2K, 45, 2, 2, 3);
    fill_random(45, 46000, 1'b1);
    repeat_turned(45);
    for (int k = 0; k < 45; k++) begin
      new_re[k] = new_re[k] >>> 4;
      new_im[k] = new_im[k] >>> 4;
    end
    run_pair("2K new exponent +4 turned", MODE_2K, 45, 2, -1, 3);
    fill_random(45, 2800, 1'b0);
    repeat_scaled(45, -3);
    run_pair("2K new exponent -3", MODE_2K, 45, 2, 5, 2);
    fill_random(89, 40, 1'b0);
    repeat_scaled(89, -9);
    run_pair("4K small new exponent -9", MODE_4K, 89, 4, 0, -9);
    fill_random(45, 46000, 1'b0);
    repeat_scaled(45, 12);
    run_pair("2K new exponent +12", MODE_2K, 45, 2, 0, 12);
    fill_random(45, 46000, 1'b0);
    repeat_turned(45);
    run_pair("2K new exponent +20", MODE_2K, 45, 2, -10, 10);
    fill_random(45, 46000, 1'b0);
    repeat_turned(45);
    run_pair("2K new exponent -20", MODE_2K, 45, 2, 10, -10);

    check(wrap_pairs > 0, "no pair with its energy within 1/256 of 2**32");
    repeat (20) @(posedge clk);
    finish();
  end

endmodule
