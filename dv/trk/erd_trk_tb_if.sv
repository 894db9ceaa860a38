// Signals of erd_trk as the testbench drives and samples them
interface erd_trk_tb_if (
    input logic clk
);
  import erd_pkg::*;

  logic                      rst_n;
  cfg_bank_t   [        1:0] bank;
  logic                      clear;
  logic                      loop_reset;
  logic                      sco_forget;
  logic                      track_en;
  logic                      lock;
  logic                      lock_miss;

  logic                      sp_valid;
  car_beat_t                 sp;
  sym_tag_t                  sp_tag;
  logic                      cpe_valid;
  logic signed [ANGLE_W-1:0] cpe;
  sym_tag_t                  cpe_tag;
  logic                      delay_valid;
  logic signed [DELAY_W-1:0] delay;
  sym_tag_t                  delay_tag;

  logic signed [PHASE_W-1:0] freq_trk;
  logic signed [RATIO_W-1:0] ratio_adj;
  logic                      slip_req_valid;
  logic signed [ SLIP_W-1:0] slip_req_count;
  logic                      drift;
  logic                      fit_valid;
  logic signed [ANGLE_W-1:0] fit_a;
  logic signed [       31:0] fit_b;
  logic                      sco_valid;
  logic signed [RATIO_W-1:0] sco_est;
  trk_status_t               status;

  // Testbench marker: the driver has finished one symbol or control step
  logic                      step_end;

  // Pulses and word changes since the last step end, read by the monitor
  int                        fit_a_q        [$];
  int                        fit_b_q        [$];
  int                        sco_q          [$];
  int                        slip_q         [$];
  int                        drifts;
  int                        freq_changes;
  int                        ratio_changes;
  longint                    freq_max_abs;
  longint                    ratio_max_abs;
  logic signed [PHASE_W-1:0] freq_last;
  logic signed [RATIO_W-1:0] ratio_last;
  logic                      step_done;
  longint                    cycle;
  longint                    last_input;
  longint                    last_output;

  initial begin
    drifts = 0;
    freq_changes = 0;
    ratio_changes = 0;
    freq_max_abs = 0;
    ratio_max_abs = 0;
    freq_last = '0;
    ratio_last = '0;
    step_done = 1'b0;
    cycle = 0;
    last_input = 0;
    last_output = 0;
  end

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (sp_valid || cpe_valid || delay_valid) last_input = cycle;
      if (fit_valid || sco_valid || slip_req_valid || drift || freq_trk != freq_last ||
          ratio_adj != ratio_last)
        last_output = cycle;
      if (fit_valid) begin
        fit_a_q.push_back(int'(fit_a));
        fit_b_q.push_back(int'(fit_b));
      end
      if (sco_valid) sco_q.push_back(int'(sco_est));
      if (slip_req_valid) slip_q.push_back(int'(slip_req_count));
      if (drift) drifts++;
      if (freq_trk != freq_last) freq_changes++;
      if (ratio_adj != ratio_last) ratio_changes++;
      freq_last  = freq_trk;
      ratio_last = ratio_adj;
      if ((freq_trk < 0 ? -longint'(freq_trk) : longint'(freq_trk)) > freq_max_abs)
        freq_max_abs = freq_trk < 0 ? -longint'(freq_trk) : longint'(freq_trk);
      if ((ratio_adj < 0 ? -longint'(ratio_adj) : longint'(ratio_adj)) > ratio_max_abs)
        ratio_max_abs = ratio_adj < 0 ? -longint'(ratio_adj) : longint'(ratio_adj);
      if (step_end) step_done = !step_done;
    end
  end
endinterface
