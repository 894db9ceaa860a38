// Fit histogram of an SCO batch and its median bin. The drift of every fit
// of the batch is scaled to an error in 8 ppm bins from -256 ppm and counted.
// At the batch end one bin a clock is scanned, and the median is the first
// bin whose cumulative count reaches half the fits.
module erd_trk_sco_hist
  import erd_pkg::*;
  import erd_trk_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_clear,
    input  logic                            i_restart,
    // Fits of the batch
    input  logic                            i_take,
    input  logic signed [      ALPHA_W-1:0] i_alpha,
    input  mode_e                           i_mode,
    input  logic        [GUARD_SCALE_W-1:0] i_scale,
    // Median scan
    input  logic                            i_idle,
    input  logic                            i_scan,
    output logic                            o_scan_last,
    output logic        [              5:0] o_median
);

  localparam int unsigned BINS = 64;
  localparam int unsigned BIN_COUNT_W = 8;
  // 2**27 / 8 ppm, exactly
  localparam logic [13:0] BIN_SCALE = 14'd15625;

  // Fit histogram of the batch, 8 ppm bins from -256 ppm
  logic [BINS-1:0][BIN_COUNT_W-1:0] bin_r;
  logic [BIN_COUNT_W-1:0] fits_r;
  logic f1_valid_r;
  logic f2_valid_r;
  logic f3_valid_r;
  logic signed [15:0] f1_drift_r;
  logic [GUARD_SCALE_W-1:0] f1_scale_r;
  logic f2b_valid_r;
  logic signed [32:0] f2_prod_r;
  logic signed [23:0] f2_err_r;
  logic [5:0] f3_bin_r;
  logic signed [ALPHA_W-1:0] drift_shifted;
  logic signed [15:0] drift_sat;
  logic signed [ALPHA_W-1:0] drift_max;
  logic signed [38:0] bin_prod;
  logic signed [11:0] bin_raw;

  assign drift_max = ALPHA_W'(2 ** 15 - 1);
  assign drift_shifted = i_alpha >>> (9 + int'(i_mode));

  always_comb begin
    if (drift_shifted > drift_max) begin
      drift_sat = 16'sd32767;
    end else if (drift_shifted < -drift_max) begin
      drift_sat = -16'sd32767;
    end else begin
      drift_sat = drift_shifted[15:0];
    end
  end

  assign bin_prod = 39'(f2_err_r) * $signed({1'b0, BIN_SCALE});
  assign bin_raw  = 12'(bin_prod >>> 27) + 12'sd32;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      f1_valid_r  <= 1'b0;
      f2_valid_r  <= 1'b0;
      f2b_valid_r <= 1'b0;
      f3_valid_r  <= 1'b0;
    end else begin
      f1_valid_r  <= i_take;
      f2_valid_r  <= f1_valid_r;
      f2b_valid_r <= f2_valid_r;
      f3_valid_r  <= f2b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      f1_drift_r <= drift_sat;
      f1_scale_r <= i_scale;
    end
    if (f1_valid_r) begin
      f2_prod_r <= $signed({1'b0, f1_scale_r}) * 33'(f1_drift_r);
    end
    if (f2_valid_r) begin
      f2_err_r <= 24'((f2_prod_r + 33'sd1024) >>> 11);
    end
    if (f2b_valid_r) begin
      if (bin_raw < 12'sd0) begin
        f3_bin_r <= '0;
      end else if (bin_raw > 12'sd63) begin
        f3_bin_r <= 6'd63;
      end else begin
        f3_bin_r <= bin_raw[5:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      bin_r  <= '0;
      fits_r <= '0;
    end else if (f3_valid_r) begin
      bin_r[f3_bin_r] <= bin_r[f3_bin_r] + 1'b1;
      fits_r <= fits_r + 1'b1;
    end
  end

  // Median bin: the first whose cumulative count reaches half the fits
  logic [5:0] scan_r;
  logic [BIN_COUNT_W:0] cum_r;
  logic [BIN_COUNT_W:0] cum_next;
  logic median_found_r;
  logic [5:0] median_r;

  assign cum_next = cum_r + (BIN_COUNT_W + 1)'(bin_r[scan_r]);

  always_ff @(posedge i_clk) begin
    if (!i_scan) begin
      scan_r <= '0;
      cum_r <= '0;
      median_found_r <= 1'b0;
      if (i_idle) begin
        median_r <= 6'd32;
      end
    end else if (scan_r != 6'd63 || !median_found_r) begin
      if (scan_r != 6'd63) begin
        scan_r <= scan_r + 1'b1;
      end
      cum_r <= cum_next;
      if (!median_found_r && {cum_next, 1'b0} >= (BIN_COUNT_W + 2)'(fits_r)) begin
        median_found_r <= 1'b1;
        median_r <= scan_r;
      end
    end
  end

  assign o_scan_last = scan_r == 6'd63;
  assign o_median = median_r;

`ifndef SYNTHESIS
  a_fit_count_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) f3_valid_r |-> fits_r != '1)
  else $error("erd_trk_sco_hist: fit count wraps");
`endif

endmodule
