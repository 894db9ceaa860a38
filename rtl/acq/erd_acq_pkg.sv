// Types shared by the sequencer submodules
package erd_acq_pkg;

  import erd_pkg::*;

  // The largest mode that a build of NMAX points holds
  function automatic mode_e fit_mode(mode_e mode, int unsigned nmax);
    if (fft_n(mode) <= nmax) begin
      return mode;
    end
    return (nmax >= 4096) ? MODE_4K : MODE_2K;
  endfunction

  // STEP_WAIT of ACQ_VERIFY waits for the predicted boundary of a restore
  typedef enum logic [1:0] {
    STEP_A,
    STEP_B,
    STEP_WAIT
  } step_e;

  // Sequencer registers
  typedef struct packed {
    acq_state_e                  state;
    step_e                       step;
    logic                        launch;
    logic                        relaunch;
    logic                        run;
    logic                        timing_valid;
    logic                        setup;
    logic                        lock;
    logic                        track_en;
    logic                        gap;
    logic                        detected;
    logic                        warm_check;
    logic                        warm_failed;
    logic                        sleep_warm;
    logic                        wake_cold;
    logic                        resume;
    logic signed [PHASE_W-1:0]   freq;
    logic signed [PHASE_W-1:0]   freq_delta;
    logic                        freq_pending;
    logic                        int_ok;
    logic                        int_retry;
    logic [1:0]                  int_fails;
    logic signed [INT_OFS_W-1:0] int_offset;
    logic [2:0]                  wait_count;
    logic [SYM_IDX_W-1:0]        index;
    logic [1:0]                  index_shift;
    logic                        win_plan;
    sym_kind_e                   kind;
    logic signed [3:0]           shift;
    logic                        restart_drain;
  } seq_ctl_t;

  // One-clock commands of the sequencer
  typedef struct packed {
    logic flush;
    logic est_clear;
    logic cfo_start;
    logic verify_start;
    logic verify_abort;
    logic coast_start;
    logic measure_restart;
    logic sleep_start;
    logic drain_start;
    logic drain_abort;
  } seq_pulse_t;

endpackage
