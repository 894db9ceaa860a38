// Correlator of the synchronizer, with the restart of its running sums after
// a wake from power-off and the fine position it needs after a restart or a
// context restore. Monitor and detection rounds are compared here with the
// mode and guard in use.
module erd_acq_corr
  import erd_pkg::*;
  import erd_acq_pkg::*;
#(
    parameter int unsigned NMAX = 8192,
    localparam int unsigned POS_W = $clog2(NMAX + NMAX / 4),
    localparam int unsigned METRIC_W = 17 + $clog2(NMAX / 4)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_run,
    input  logic                       i_timing_valid,
    input  logic                       i_verifying,
    // Sleep and restore
    input  logic                       i_sleep_start,
    input  logic                       i_pwr_off,
    input  logic                       i_woken,
    input  logic                       i_restore_load,
    // Settings
    input  mode_e                      i_mode,
    input  guard_e                     i_guard,
    input  logic        [         7:0] i_rho,
    input  logic        [         3:0] i_l_fine,
    input  logic        [         3:0] i_l_det,
    input  logic                       i_auto,
    // Samples
    input  logic                       i_sample,
    input  cplx_t                      i_data,
    input  logic        [   POS_W-1:0] i_pos,
    input  logic        [   POS_W-1:0] i_theta,
    input  logic                       i_cfo_start,
    input  logic                       i_cfo_abort,
    // Results
    output logic                       o_coarse_valid,
    output logic                       o_fine_valid,
    output logic        [   POS_W-1:0] o_fine_pos,
    output logic                       o_theta_valid,
    output logic                       o_cfo_valid,
    output logic signed [ ANGLE_W-1:0] o_cfo_angle,
    output logic                       o_detect_valid,
    output mode_e                      o_detect_mode,
    output guard_e                     o_detect_guard,
    output logic                       o_round_valid,
    output logic                       o_round_differs,
    output logic                       o_metric_valid,
    output logic        [   POS_W-1:0] o_metric_pos,
    output logic signed [METRIC_W-1:0] o_metric
);

  // After a wake from power-off the lag lines hold no valid samples, so the
  // correlator's running sums restart with one clock of i_run low. Its fine
  // position goes with them, so we load ours back one clock after the
  // restart or a context restore, once the correlator runs in the known mode.
  logic pwr_off_r;
  logic refill_r;
  logic cpc_run;
  logic [1:0] cpc_run_r;
  logic [1:0] restore_load_r;
  logic theta_load;
  logic theta_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pwr_off_r <= 1'b0;
      refill_r  <= 1'b0;
    end else begin
      if (i_sleep_start) begin
        pwr_off_r <= i_pwr_off;
      end
      refill_r <= i_woken && pwr_off_r;
    end
  end

  assign cpc_run = i_run && !refill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpc_run_r      <= '0;
      restore_load_r <= '0;
    end else begin
      cpc_run_r      <= {cpc_run_r[0], cpc_run};
      restore_load_r <= {restore_load_r[0], i_restore_load};
    end
  end

  assign theta_load = cpc_run && i_timing_valid && ((cpc_run_r == 2'b01) || restore_load_r[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !cpc_run) begin
      theta_valid_r <= 1'b0;
    end else if (o_fine_valid || theta_load) begin
      theta_valid_r <= 1'b1;
    end
  end

  // The coarse position serves only the correlator's own fine search
  /* verilator lint_off UNUSEDSIGNAL */
  logic [POS_W-1:0] coarse_pos;
  /* verilator lint_on UNUSEDSIGNAL */
  logic mon_valid;
  mode_e mon_mode;
  guard_e mon_guard;

  // Warm verify estimates the frequency over a single period
  erd_cpc #(
      .NMAX(NMAX)
  ) u_cpc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_run         (cpc_run),
      .i_mode        (i_mode),
      .i_guard       (i_guard),
      .i_rho         (i_rho),
      .i_l_fine      (i_verifying ? 4'd1 : i_l_fine),
      .i_l_det       (i_l_det),
      .i_auto        (i_auto),
      .i_valid       (i_sample),
      .i_data        (i_data),
      .i_pos         (i_pos),
      .o_coarse_valid(o_coarse_valid),
      .o_coarse_pos  (coarse_pos),
      .o_fine_valid  (o_fine_valid),
      .o_fine_pos    (o_fine_pos),
      .i_cfo_start   (i_cfo_start),
      .i_cfo_abort   (i_cfo_abort),
      .i_theta_load  (theta_load),
      .i_theta       (i_theta),
      .o_cfo_valid   (o_cfo_valid),
      .o_cfo_angle   (o_cfo_angle),
      .o_detect_valid(o_detect_valid),
      .o_detect_mode (o_detect_mode),
      .o_detect_guard(o_detect_guard),
      .o_mon_valid   (mon_valid),
      .o_mon_mode    (mon_mode),
      .o_mon_guard   (mon_guard),
      .o_metric_valid(o_metric_valid),
      .o_metric_pos  (o_metric_pos),
      .o_metric      (o_metric)
  );

  // Monitor rounds: the first after a restart comes as a detection
  assign o_round_valid = mon_valid || o_detect_valid;
  assign o_round_differs = mon_valid ? (fit_mode(
      mon_mode, NMAX
  ) != i_mode || mon_guard != i_guard) : (fit_mode(
      o_detect_mode, NMAX
  ) != i_mode || o_detect_guard != i_guard);
  assign o_theta_valid = theta_valid_r;

endmodule
