// Types shared by the tracking submodules
package erd_trk_pkg;

  import erd_pkg::*;

  localparam int unsigned LANES = 2;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned CUM_W = 16;
  localparam int unsigned COUNT_PILOT_W = 10;
  localparam int unsigned BATCH_W = 8;
  localparam int unsigned REF_W = 6;
  localparam int unsigned LAG_W = 6;

  // Unwrapped phase, full turn = 2**16
  localparam int unsigned P_W = 32;
  localparam int unsigned X_W = 14;
  localparam int unsigned S1_W = 24;
  localparam int unsigned S2_W = 36;
  localparam int unsigned SP_W = 44;
  localparam int unsigned SXP_W = 58;

  // Delay of a pair, 1x samples with 21 fraction bits
  localparam int unsigned ALPHA_W = 40;

  // Pilot product of a pair, narrowed for the SCO batch sums
  localparam int unsigned PN_W = 18;

  // N / (N + Ng) in Q0.16
  localparam int unsigned GUARD_SCALE_W = 16;

  function automatic logic [GUARD_SCALE_W-1:0] guard_scale(guard_e guard);
    case (guard)
      GUARD_1_32: return 16'd63550;
      GUARD_1_16: return 16'd61681;
      GUARD_1_8: return 16'd58254;
      default: return 16'd52429;
    endcase
  endfunction

  // One pair of the symbol: its role and its phase sums
  typedef struct packed {
    logic                    active;
    logic                    fit;
    logic                    sco;
    logic [REF_W-1:0]        ref_index;
    logic [LAG_W-1:0]        lag;
    logic signed [SP_W-1:0]  sum_p;
    logic signed [SXP_W-1:0] sum_xp;
  } lane_sums_t;

  // Everything the fit needs of one symbol
  typedef struct packed {
    sym_tag_t                 tag;
    logic [COUNT_PILOT_W-1:0] count;
    logic signed [S1_W-1:0]   sum_x;
    logic [S2_W-1:0]          sum_xx;
    logic                     batch_first;
    logic                     batch_last;
    logic [6:0]               batch_f;
    logic [5:0]               batch_m;
    lane_sums_t [LANES-1:0]   lanes;
  } trk_job_t;

  // Result of one pair
  typedef struct packed {
    logic                      fit;
    logic                      sco;
    logic [REF_W-1:0]          ref_index;
    logic [LAG_W-1:0]          lag;
    logic signed [ANGLE_W-1:0] a;
    logic signed [31:0]        b;
    logic signed [ALPHA_W-1:0] alpha;
  } pair_result_t;

endpackage
