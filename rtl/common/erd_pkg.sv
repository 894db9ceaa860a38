// Shared types, encodings and register map of the receiver

// Not every build uses every constant of the package.
/* verilator lint_off UNUSEDPARAM */
package erd_pkg;

  // Widths
  localparam int unsigned NMAX_FULL = 8192;
  localparam int unsigned IN_W = 12;
  localparam int unsigned MANT_W = 16;
  localparam int unsigned BIN_W = 13;
  localparam int unsigned SYM_IDX_W = 20;
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned EXP_W = 6;
  localparam int unsigned SHIFT_W = 8;
  localparam int unsigned CSI_W = 8;
  localparam int unsigned OUT_W = 12;
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned RATIO_W = 32;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned BOOST_W = 16;
  localparam int unsigned PRBS_W = 11;
  localparam int unsigned MAP_DEPTH = 512;
  localparam int unsigned MAP_AW = 9;
  localparam int unsigned FIR_SETS = 4;
  localparam int unsigned FIR_PHASES = 4;
  localparam int unsigned FIR_TAPS = 8;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned FFT_BUFS = 3;
  localparam int unsigned FFT_BUF_W = 2;
  localparam int unsigned FFT_RD_PORTS = 2;
  localparam int unsigned FFT_RD_LAT = 4;
  localparam int unsigned PWR_GROUPS = 5;
  localparam int unsigned AXIS_OUT_W = 48;
  localparam int unsigned APB_AW = 12;
  localparam int unsigned APB_DW = 32;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned INT_RANGE = 32;
  localparam int unsigned INT_OFS_W = 7;
  localparam int unsigned DELAY_W = 16;
  localparam int unsigned DELAY_FRAC = 8;
  localparam int unsigned SLIP_W = 4;

  // Clocks without a front-end sample that make an input dropout
  localparam int unsigned DROPOUT_CLKS = 1024;

  // Clocks that the tuner may take for each edge of its acknowledge
  localparam int unsigned RETUNE_TIMEOUT_CLKS = 1 << 18;

  // Output scale: an equalized carrier of value 1.0 leaves as 2**OUT_FRAC
  localparam int unsigned OUT_FRAC = 9;

  // Fixed-point formats
  // angle: ANGLE_W bits, full turn = 2**ANGLE_W
  // frequency word: phase step per 1x sample, full turn = 2**PHASE_W
  // ratio and reciprocal: unsigned Q2.30
  // loop gains: unsigned Q0.16
  // boost: unsigned Q2.14
  localparam logic [RATIO_W-1:0] RATIO_ONE = 32'h4000_0000;
  localparam logic [BOOST_W-1:0] BOOST_4_3 = 16'd21845;

  // Mode, guard and bandwidth
  typedef enum logic [1:0] {
    MODE_2K = 2'd0,
    MODE_4K = 2'd1,
    MODE_8K = 2'd2
  } mode_e;

  typedef enum logic [1:0] {
    GUARD_1_32 = 2'd0,
    GUARD_1_16 = 2'd1,
    GUARD_1_8  = 2'd2,
    GUARD_1_4  = 2'd3
  } guard_e;

  typedef enum logic [1:0] {
    BW_8MHZ = 2'd0,
    BW_7MHZ = 2'd1,
    BW_6MHZ = 2'd2
  } bw_e;

  // What the post-FFT units do with a symbol
  typedef enum logic [2:0] {
    KIND_DATA    = 3'd0,
    KIND_INT_A   = 3'd1,
    KIND_INT_B   = 3'd2,
    KIND_PHASE_A = 3'd3,
    KIND_PHASE_B = 3'd4
  } sym_kind_e;

  // Power states of an SRAM group. On and off are each one bit away from retention and
  // 2'b10 is never driven, so a controller that samples the two bits apart sees only the
  // state a request leaves or the one it enters.
  typedef enum logic [1:0] {
    PWR_OFF = 2'b00,
    PWR_RET = 2'b01,
    PWR_ON  = 2'b11
  } pwr_state_e;

  typedef enum int unsigned {
    PWR_GRP_CPC = 0,
    PWR_GRP_FFT = 1,
    PWR_GRP_EST = 2,
    PWR_GRP_SBM = 3,
    PWR_GRP_OUT = 4
  } pwr_group_e;

  typedef logic signed [MANT_W-1:0] mant_t;

  typedef struct packed {
    mant_t im;
    mant_t re;
  } cplx_t;

  typedef struct packed {
    logic signed [IN_W-1:0] im;
    logic signed [IN_W-1:0] re;
  } cplx_in_t;

  // Symbol tag, formed by erd_acq at the window start and carried to the output
  typedef struct packed {
    logic [SYM_IDX_W-1:0]      index;
    logic [EPOCH_W-1:0]        epoch;
    logic                      bank;
    logic                      map_bank;
    mode_e                     mode;
    guard_e                    guard;
    sym_kind_e                 kind;
    logic signed [SHIFT_W-1:0] shift;
    logic signed [EXP_W-1:0]   exponent;
    logic                      gap;
    logic                      drop;
  } sym_tag_t;

  // One carrier on the way through pass 2, the channel estimator and the
  // equalizer. The value is a mantissa scaled by 2**exponent.
  typedef struct packed {
    cplx_t                   value;
    logic signed [EXP_W-1:0] exponent;
    logic [BIN_W-1:0]        carrier;
    logic                    first;
    logic                    last;
  } car_beat_t;

  // Equalized carrier, as erd_out frames it
  typedef struct packed {
    logic signed [OUT_W-1:0] re;
    logic signed [OUT_W-1:0] im;
    logic [CSI_W-1:0]        csi;
    logic [BIN_W-1:0]        carrier;
    logic                    first;
    logic                    last;
  } eq_beat_t;

  // Committed register bank
  typedef struct packed {
    mode_e                            mode;
    guard_e                           guard;
    bw_e                              bw;
    logic [4:0]                       sp_spacing;
    logic [4:0]                       sp_shift;
    logic [BOOST_W-1:0]               boost;
    logic [PRBS_W-1:0]                prbs_poly;
    logic [PRBS_W-1:0]                prbs_seed;
    logic [6:0]                       cp_count_2k;
    logic [7:0]                       cp_count_4k;
    logic [8:0]                       cp_count_8k;
    logic [3:0]                       l_fine;
    logic [7:0]                       rho;
    logic [3:0]                       l_det;
    logic [3:0]                       n_loss;
    logic [7:0]                       lock_frac;
    logic [3:0]                       mon_periods;
    logic                             auto_mode;
    logic [3:0]                       dc_shift;
    logic [2:0][RATIO_W-1:0]          ratio;
    logic [2:0][RATIO_W-1:0]          recip;
    logic [7:0]                       csi_gain;
    logic [1:0]                       fir_set;
    logic [6:0]                       trk_f;
    logic [5:0]                       trk_m;
    logic [7:0]                       gear_symbols;
    logic                             trk_seed;
    logic [2:0][1:0][1:0][GAIN_W-1:0] kp;
    logic [2:0][1:0][1:0][GAIN_W-1:0] ki;
    logic [2:0][GAIN_W-1:0]           sco_steady_kp;
    logic [2:0][GAIN_W-1:0]           sco_steady_ki;
  } cfg_bank_t;

  // Loop and gear indices of the gain arrays
  localparam int unsigned LOOP_CFO = 0;
  localparam int unsigned LOOP_SCO = 1;

  // Current bank selection, as the next tag takes it
  typedef struct packed {
    logic               bank;
    logic               map_bank;
    logic [EPOCH_W-1:0] epoch;
  } cfg_sel_t;

  // Banks still held by symbols in flight
  typedef struct packed {
    logic [1:0] bank;
    logic [1:0] map_bank;
  } hold_t;

  // Synchronizer state status, reported to erd_cfg
  typedef enum logic [3:0] {
    ACQ_IDLE   = 4'd0,
    ACQ_DETECT = 4'd1,
    ACQ_FINE   = 4'd2,
    ACQ_FRAC   = 4'd3,
    ACQ_INT    = 4'd4,
    ACQ_PHASE  = 4'd5,
    ACQ_FRAC2  = 4'd6,
    ACQ_TRACK  = 4'd7,
    ACQ_LOCKED = 4'd8,
    ACQ_VERIFY = 4'd9,
    ACQ_SLEEP  = 4'd10,
    ACQ_SCAN   = 4'd11
  } acq_state_e;

  typedef struct packed {
    acq_state_e                  state;
    logic                        lock;
    logic                        timing_valid;
    logic [BIN_W:0]              timing;
    logic signed [PHASE_W-1:0]   freq;
    logic signed [INT_OFS_W-1:0] int_offset;
    mode_e                       mode;
    guard_e                      guard;
    logic                        detected;
    logic                        asleep;
  } acq_status_t;

  // Tracking loop status, reported to erd_cfg
  typedef struct packed {
    logic                      sco_batch;
    logic                      sco_steady;
    logic                      sco_update;
    logic                      sco_reject;
    logic                      gear;
    logic signed [RATIO_W-1:0] ratio_adj;
    logic signed [DELAY_W-1:0] delay;
  } trk_status_t;

  // Event pulses, counted and raised as interrupts by erd_cfg
  typedef struct packed {
    logic warm_fail;
    logic retune_timeout;
    logic pwr_timeout;
    logic slip;
    logic int_fail;
    logic restart;
    logic mode_change;
    logic drift;
    logic dropout;
    logic out_drop;
    logic lock_lost;
    logic lock_acquired;
  } event_t;

  localparam int unsigned EVENTS = $bits(event_t);

  // Output beat layout
  localparam int unsigned HDR_INDEX_LSB = 0;
  localparam int unsigned HDR_MODE_LSB = 20;
  localparam int unsigned HDR_GUARD_LSB = 22;
  localparam int unsigned HDR_EPOCH_LSB = 24;
  localparam int unsigned HDR_GAP_BIT = 32;
  localparam int unsigned HDR_DROP_BIT = 33;
  localparam int unsigned CAR_I_LSB = 0;
  localparam int unsigned CAR_Q_LSB = 12;
  localparam int unsigned CAR_CSI_LSB = 24;
  localparam int unsigned CAR_INDEX_LSB = 32;

  // Register map (byte addresses)
  localparam logic [APB_AW-1:0] REG_ID = 12'h000;
  localparam logic [APB_AW-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_AW-1:0] REG_COMMIT = 12'h008;
  localparam logic [APB_AW-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_AW-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [APB_AW-1:0] REG_IRQ_MASK = 12'h014;
  localparam logic [APB_AW-1:0] REG_MODE = 12'h018;
  localparam logic [APB_AW-1:0] REG_PILOT = 12'h01C;
  localparam logic [APB_AW-1:0] REG_BOOST = 12'h020;
  localparam logic [APB_AW-1:0] REG_PRBS = 12'h024;
  localparam logic [APB_AW-1:0] REG_CP_COUNT = 12'h028;
  localparam logic [APB_AW-1:0] REG_CPC = 12'h02C;
  localparam logic [APB_AW-1:0] REG_ACQ = 12'h030;
  localparam logic [APB_AW-1:0] REG_DC = 12'h034;
  localparam logic [APB_AW-1:0] REG_CSI = 12'h038;
  localparam logic [APB_AW-1:0] REG_CHE = 12'h03C;
  localparam logic [APB_AW-1:0] REG_TRK = 12'h040;
  localparam logic [APB_AW-1:0] REG_RATIO = 12'h050;
  localparam logic [APB_AW-1:0] REG_RECIP = 12'h060;
  localparam logic [APB_AW-1:0] REG_GAIN = 12'h080;
  localparam logic [APB_AW-1:0] REG_SCO_GAIN_STEADY = 12'h0B0;
  localparam logic [APB_AW-1:0] REG_COUNT = 12'h0C0;
  localparam logic [APB_AW-1:0] REG_CFO_EST = 12'h0F0;
  localparam logic [APB_AW-1:0] REG_TIMING_EST = 12'h0F4;
  localparam logic [APB_AW-1:0] REG_INT_EST = 12'h0F8;
  localparam logic [APB_AW-1:0] REG_SCO_EST = 12'h100;
  localparam logic [APB_AW-1:0] REG_DELAY_EST = 12'h104;
  localparam logic [APB_AW-1:0] REG_DETECT = 12'h108;
  localparam logic [APB_AW-1:0] REG_SCO_BATCH = 12'h10C;
  localparam logic [APB_AW-1:0] REG_SCAN = 12'h110;
  localparam logic [APB_AW-1:0] REG_FIR = 12'h400;
  localparam logic [APB_AW-1:0] REG_MAP = 12'h800;

  localparam logic [31:0] ERD_ID = 32'h4552_4401;

  // Mode arithmetic
  function automatic int unsigned log2_n(mode_e mode);
    return 11 + int'(mode);
  endfunction

  function automatic int unsigned fft_n(mode_e mode);
    return 1 << log2_n(mode);
  endfunction

  function automatic int unsigned carriers(mode_e mode);
    case (mode)
      MODE_2K: return 1705;
      MODE_4K: return 3409;
      default: return 6817;
    endcase
  endfunction

  function automatic int unsigned centre_carrier(mode_e mode);
    return (carriers(mode) - 1) / 2;
  endfunction

  function automatic int unsigned guard_len(mode_e mode, guard_e guard);
    return fft_n(mode) >> (5 - int'(guard));
  endfunction

  function automatic int unsigned cp_base(mode_e mode);
    case (mode)
      MODE_2K: return 0;
      MODE_4K: return 64;
      default: return 192;
    endcase
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
