// SCO loop trace, bound into erd_trk and printed with +SCO_TRACE
module erd_tb_sco_trace
  import erd_pkg::*;
  import erd_trk_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_fit_new,
    input logic signed [ALPHA_W-1:0] i_fit_alpha,
    input logic        [BIN_W:0]     i_period,
    input logic                      i_hold,
    input logic                      i_cfo_fire,
    input sym_tag_t                  i_cpe_tag,
    input logic                      i_sco_take,
    input logic                      i_gear,
    input logic                      i_fit_drive,
    input logic                      i_batch_valid,
    input logic signed [RATIO_W-1:0] i_batch_est,
    input logic                      i_update,
    input logic                      i_update_batch,
    input logic signed [RATIO_W-1:0] i_ratio,
    input logic                      i_cfo_valid,
    input logic signed [       23:0] i_cfo_err,
    input logic                      i_done,
    input sym_tag_t                  i_done_tag,
    input logic                      i_delay_valid,
    input logic signed [DELAY_W-1:0] i_delay,
    input sym_tag_t                  i_delay_tag
);

  bit enabled;

  initial enabled = $test$plusargs("SCO_TRACE");

  function automatic real to_ppm(logic signed [RATIO_W-1:0] word);
    return real'(word) / (2.0 ** 30) * 1e6;
  endfunction

  always @(posedge i_clk) begin
    if (enabled && i_rst_n) begin
      if (i_fit_new) begin
        $display("SCO_TRACE fit drift %.1f ppm", real'(i_fit_alpha) / (2.0 ** 21) / (4.0 * real'(i_period)) * 1e6);
      end
      if (i_cfo_fire) begin
        $display("SCO_TRACE symbol %0d gear %0d fit_drive %0d take %0d hold %0d ratio %.2f ppm", i_cpe_tag.index,
                 i_gear, i_fit_drive, i_sco_take, i_hold, to_ppm(i_ratio));
      end
      if (i_cfo_valid) begin
        $display("SCO_TRACE CFO error %.4f carriers", real'(i_cfo_err) * real'(fft_n(i_cpe_tag.mode)) / (2.0 ** 32));
      end
      if (i_done) begin
        $display("SCO_TRACE symbol %0d through the fit", i_done_tag.index);
      end
      if (i_delay_valid && i_delay_tag.kind == KIND_DATA) begin
        $display("SCO_TRACE symbol %0d delay %.2f samples", i_delay_tag.index, real'(i_delay) / 2.0 ** DELAY_FRAC);
      end
      if (i_batch_valid) begin
        $display("SCO_TRACE batch estimate %.2f ppm", to_ppm(i_batch_est));
      end
      if (i_update && i_update_batch) begin
        $display("SCO_TRACE update from the batch, ratio was %.2f ppm", to_ppm(i_ratio));
      end
      if (i_update && !i_update_batch) begin
        $display("SCO_TRACE update from the fit, ratio was %.2f ppm", to_ppm(i_ratio));
      end
    end
  end

endmodule

bind erd_trk erd_tb_sco_trace u_sco_trace (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_fit_new     (fit_new_r),
    .i_fit_alpha   (fit_alpha_r),
    .i_period      (jump_period_r),
    .i_hold        (symbol_skip),
    .i_cfo_fire    (cfo_fire),
    .i_cpe_tag     (cpe_tag_r),
    .i_sco_take    (sco_take),
    .i_gear        (gear_r),
    .i_fit_drive   (fit_drive_r),
    .i_batch_valid (o_sco_valid),
    .i_batch_est   (o_sco_est),
    .i_update      (sco_update),
    .i_update_batch(sco_req_batch_r),
    .i_ratio       (o_ratio_adj),
    .i_cfo_valid   (cfo_valid_r),
    .i_cfo_err     (cfo_err_r),
    .i_done        (done_valid && done_ready),
    .i_done_tag    (done_job.tag),
    .i_delay_valid (i_delay_valid),
    .i_delay       (i_delay),
    .i_delay_tag   (i_delay_tag)
);
