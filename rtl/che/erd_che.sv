// Channel estimator. Scattered pilots go into a grid of the two latest
// values per position, and a request for symbol d reads the grid once in
// carrier order, interpolates each position in time at d, and interpolates
// in frequency with the polyphase FIR at one carrier per clock. Every value
// is moved into the window and common phase of d on the way, so the
// estimate matches the data symbol that erd_eqz divides by it. The phase
// ramp of the early window start is taken out before the FIR and put back
// after it, because the interpolator would smooth it away.
module erd_che
  import erd_pkg::*;
#(
    parameter int unsigned NMAX = 8192
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  cfg_bank_t   [        1:0] i_bank,
    input  logic                      i_clear,
    // Scattered pilots of each symbol, ascending carrier order
    input  logic                      i_sp_valid,
    input  car_beat_t                 i_sp,
    input  sym_tag_t                  i_sp_tag,
    // Common phase change of each data symbol against the previous one
    input  logic                      i_cpe_valid,
    input  logic signed [ANGLE_W-1:0] i_cpe,
    // Estimate for the symbol that pass 2 is sending
    input  logic                      i_est_start,
    // Only the index, bank, mode and guard of the tag are needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  sym_tag_t                  i_est_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      o_h_valid,
    input  logic                      i_h_ready,
    output car_beat_t                 o_h,
    // Channel delay of each data symbol
    output logic                      o_delay_valid,
    output logic signed [DELAY_W-1:0] o_delay,
    output sym_tag_t                  o_delay_tag,
    // Interpolator coefficients, one clock after the address
    output logic        [        2:0] o_coef_shift,
    output logic        [        1:0] o_coef_set,
    output logic        [        1:0] o_coef_phase,
    output logic        [        2:0] o_coef_tap,
    input  logic signed [ COEF_W-1:0] i_coef
);

  localparam int unsigned GRID_DEPTH = NMAX / 2 + NMAX / 4 + NMAX / 16 + NMAX / 32;
  localparam int unsigned GRID_AW = $clog2(GRID_DEPTH);
  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_IDX_W = 8;
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned COEFS = FIR_PHASES * FIR_TAPS;

  typedef enum logic [1:0] {
    REQ_IDLE,
    REQ_LOAD,
    REQ_RUN
  } req_state_e;

  // Pilot grid and symbol table
  logic        [  SLOTS-1:0]                 slot_valid;
  logic        [  SLOTS-1:0][SLOT_IDX_W-1:0] slot_index;
  logic signed [  SLOTS-1:0][     EXP_W-1:0] slot_exponent;
  logic        [  SLOTS-1:0][  WINDOW_W-1:0] slot_window;
  logic        [  SLOTS-1:0][   ANGLE_W-1:0] slot_phase;
  logic        [        1:0]                 rd_en;
  logic        [GRID_AW-1:0]                 rd_addr;
  cplx_t       [        1:0]                 rd_data;
  logic                                      pilots_busy;
  logic                                      grid_clear;
  logic        [        2:0]                 sp_shift;

  assign sp_shift = i_bank[i_sp_tag.bank].sp_shift[2:0];

  erd_che_grid #(
      .NMAX(NMAX)
  ) u_grid (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (grid_clear),
      .i_sp_valid     (i_sp_valid),
      .i_sp           (i_sp),
      .i_sp_tag       (i_sp_tag),
      .i_sp_shift     (sp_shift),
      .i_cpe_valid    (i_cpe_valid),
      .i_cpe          (i_cpe),
      .i_rd_en        (rd_en),
      .i_rd_addr      (rd_addr),
      .o_rd_data      (rd_data),
      .o_slot_valid   (slot_valid),
      .o_slot_index   (slot_index),
      .o_slot_exponent(slot_exponent),
      .o_slot_window  (slot_window),
      .o_slot_phase   (slot_phase),
      .o_busy         (pilots_busy)
  );

  // Request
  req_state_e                      state_r;
  mode_e                           mode_r;
  guard_e                          guard_r;
  logic        [              1:0] coef_set_r;
  logic        [              2:0] shift_r;
  logic        [      GRID_AW-1:0] last_position_r;
  logic        [        BIN_W-1:0] centre_r;
  logic        [   SLOT_IDX_W-1:0] index_r;
  logic        [     WINDOW_W-1:0] window_r;
  logic        [      ANGLE_W-1:0] phase_r;
  logic signed [        EXP_W-1:0] exponent_r;
  logic                            time_start_r;
  logic                            fir_start_r;
  logic        [$clog2(COEFS)-1:0] coef_count_r;
  logic                            coef_load_r;
  logic        [              1:0] coef_phase_r;
  logic        [              2:0] coef_tap_r;
  logic                            time_busy;
  logic                            fir_busy;
  logic signed [        EXP_W-1:0] exponent_max;
  logic        [              2:0] est_slot;
  logic                            request_end;
  logic                            clear_pending_r;

  assign est_slot = i_est_tag.index[2:0];

  // Last grid position (K - 1) / shift
  function automatic logic [GRID_AW-1:0] last_position(mode_e mode, logic [2:0] shift);
    logic [GRID_AW-1:0] last_2k;
    case (shift)
      3'd1: last_2k = GRID_AW'(1704);
      3'd2: last_2k = GRID_AW'(852);
      3'd4: last_2k = GRID_AW'(426);
      default: last_2k = GRID_AW'(568);
    endcase
    return last_2k << mode;
  endfunction

  // Common exponent of the estimate: the largest one in the table
  always_comb begin
    exponent_max = -EXP_W'(1 << (EXP_W - 1));
    for (int i = 0; i < SLOTS; i++) begin
      if (slot_valid[i] && $signed(slot_exponent[i]) > exponent_max) begin
        exponent_max = slot_exponent[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= REQ_IDLE;
      shift_r      <= 3'd3;
      time_start_r <= 1'b0;
      fir_start_r  <= 1'b0;
      coef_count_r <= '0;
      coef_load_r  <= 1'b0;
    end else begin
      time_start_r <= 1'b0;
      fir_start_r  <= 1'b0;
      coef_load_r  <= 1'b0;
      case (state_r)
        REQ_IDLE: begin
          if (i_est_start) begin
            state_r      <= REQ_LOAD;
            shift_r      <= i_bank[i_est_tag.bank].sp_shift[2:0];
            time_start_r <= 1'b1;
            coef_count_r <= '0;
            coef_load_r  <= 1'b1;
          end
        end
        REQ_LOAD: begin
          if (coef_count_r == ($clog2(COEFS))'(COEFS - 1)) begin
            state_r     <= REQ_RUN;
            fir_start_r <= 1'b1;
          end else begin
            coef_count_r <= coef_count_r + 1'b1;
            coef_load_r  <= 1'b1;
          end
        end
        REQ_RUN: begin
          if (request_end) begin
            state_r <= REQ_IDLE;
          end
        end
        default: state_r <= REQ_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == REQ_IDLE && i_est_start) begin
      mode_r          <= i_est_tag.mode;
      guard_r         <= i_est_tag.guard;
      coef_set_r      <= i_bank[i_est_tag.bank].fir_set;
      index_r         <= i_est_tag.index[SLOT_IDX_W-1:0];
      window_r        <= slot_window[est_slot];
      phase_r         <= slot_phase[est_slot];
      exponent_r      <= exponent_max;
      last_position_r <= last_position(i_est_tag.mode, i_bank[i_est_tag.bank].sp_shift[2:0]);
      case (i_est_tag.mode)
        MODE_2K: centre_r <= BIN_W'(852);
        MODE_4K: centre_r <= BIN_W'(1704);
        default: centre_r <= BIN_W'(3408);
      endcase
    end
  end

  // Clear of the grid. A flush can come while pass 2 still sends the symbol
  // being estimated, so we hold the clear until the request has read the
  // table for the last time.
  assign request_end = state_r == REQ_RUN && !time_start_r && !fir_start_r && !time_busy && !fir_busy;
  assign grid_clear = (i_clear || clear_pending_r) && (state_r == REQ_IDLE || request_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_pending_r <= 1'b0;
    end else if (grid_clear) begin
      clear_pending_r <= 1'b0;
    end else if (i_clear) begin
      clear_pending_r <= 1'b1;
    end
  end

  // Local copy of the coefficient set, loaded for every request
  logic signed [FIR_PHASES-1:0][FIR_TAPS-1:0][COEF_W-1:0] coef_r;

  always_ff @(posedge i_clk) begin
    if (state_r == REQ_IDLE && i_est_start) begin
      coef_phase_r <= '0;
      coef_tap_r   <= '0;
    end else if (coef_load_r) begin
      coef_tap_r <= coef_tap_r + 1'b1;
      if (coef_tap_r == 3'(FIR_TAPS - 1)) begin
        coef_phase_r <= coef_phase_r + 1'b1;
      end
    end
  end

  logic       coef_capture_r;
  logic [1:0] capture_phase_r;
  logic [2:0] capture_tap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coef_capture_r <= 1'b0;
    end else begin
      coef_capture_r <= coef_load_r;
    end
  end

  always_ff @(posedge i_clk) begin
    capture_phase_r <= coef_phase_r;
    capture_tap_r   <= coef_tap_r;
    if (coef_capture_r) begin
      coef_r[capture_phase_r][capture_tap_r] <= i_coef;
    end
  end

  assign o_coef_shift = shift_r;
  assign o_coef_set   = coef_set_r;
  assign o_coef_phase = coef_phase_r;
  assign o_coef_tap   = coef_tap_r;

  // Time interpolation
  logic  pos_valid;
  cplx_t pos;
  logic  pos_pop;

  erd_che_time #(
      .NMAX(NMAX)
  ) u_time (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (time_start_r),
      .i_mode         (mode_r),
      .i_guard        (guard_r),
      .i_shift        (shift_r),
      .i_last_position(last_position_r),
      .i_centre       (centre_r),
      .i_index        (index_r),
      .i_window       (window_r),
      .i_phase        (phase_r),
      .i_exponent     (exponent_r),
      .i_slot_valid   (slot_valid),
      .i_slot_index   (slot_index),
      .i_slot_exponent(slot_exponent),
      .i_slot_window  (slot_window),
      .i_slot_phase   (slot_phase),
      .o_rd_en        (rd_en),
      .o_rd_addr      (rd_addr),
      .i_rd_data      (rd_data),
      .o_pos_valid    (pos_valid),
      .o_pos          (pos),
      .i_pos_pop      (pos_pop),
      .o_busy         (time_busy)
  );

  // Frequency interpolation. The estimate carries one bit of headroom over
  // the table exponent, because a rotation can lift a rail by sqrt(2).
  logic signed [EXP_W-1:0] estimate_exponent;

  assign estimate_exponent = exponent_r + EXP_W'(1);

  erd_che_fir #(
      .NMAX(NMAX)
  ) u_fir (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (fir_start_r),
      .i_shift        (shift_r),
      .i_last_position(last_position_r),
      .i_exponent     (estimate_exponent),
      .i_centre       (centre_r),
      .i_guard        (guard_r),
      .i_coef         (coef_r),
      .i_pos_valid    (pos_valid),
      .i_pos          (pos),
      .o_pos_pop      (pos_pop),
      .o_h_valid      (o_h_valid),
      .i_h_ready      (i_h_ready),
      .o_h            (o_h),
      .o_busy         (fir_busy)
  );

  // Channel delay. With shift 1 we pass the delay unit every third pilot,
  // twelve carriers apart as in the default pattern, because the 1,705
  // pilots of an 8K symbol at spacing 4 would overflow its weights. Every
  // other shift passes all of its pilots.
  logic                  delay_sp_valid;
  car_beat_t             delay_sp;
  logic      [      2:0] delay_shift;
  logic      [      1:0] delay_step_r;
  logic      [      1:0] delay_step;
  logic      [BIN_W+1:0] delay_band_end;

  assign delay_step = i_sp.first ? 2'd0 : delay_step_r;
  assign delay_shift = sp_shift == 3'd1 ? 3'd3 : sp_shift;
  assign delay_band_end = (BIN_W + 2)'(carriers(i_sp_tag.mode));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_step_r <= '0;
    end else if (i_sp_valid) begin
      delay_step_r <= (delay_step == 2'd2) ? 2'd0 : delay_step + 1'b1;
    end
  end

  always_comb begin
    delay_sp = i_sp;
    delay_sp_valid = i_sp_valid;
    if (sp_shift == 3'd1) begin
      delay_sp_valid = i_sp_valid && delay_step == 2'd0;
      delay_sp.last  = (BIN_W + 2)'(i_sp.carrier) + (BIN_W + 2)'(12) >= delay_band_end;
    end
  end

  erd_che_delay u_delay (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_sp_valid   (delay_sp_valid),
      .i_sp         (delay_sp),
      .i_sp_tag     (i_sp_tag),
      .i_shift      (delay_shift),
      .o_delay_valid(o_delay_valid),
      .o_delay      (o_delay),
      .o_delay_tag  (o_delay_tag)
  );

`ifndef SYNTHESIS
  a_request_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_est_start |-> state_r == REQ_IDLE)
  else $error("erd_che: estimate request while one is running");

  a_request_after_pilots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_est_start |-> !pilots_busy && !i_sp_valid && !i_clear)
  else $error("erd_che: estimate request during pilots or a clear");

  a_request_symbol_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_est_start |-> slot_valid[est_slot] && slot_index[est_slot] == i_est_tag.index[SLOT_IDX_W-1:0])
  else $error("erd_che: estimate requested for symbol %0d, which has no pilots", i_est_tag.index);

  a_request_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_est_start |-> fft_n(
      i_est_tag.mode
  ) <= NMAX)
  else $error("erd_che: mode beyond the build");

  a_exponent_headroom :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_est_start |-> exponent_max < EXP_W'((1 << (EXP_W - 1)) - 1))
  else $error("erd_che: pilot exponent leaves no headroom");

  a_no_pilots_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != REQ_IDLE |-> !i_sp_valid && !i_cpe_valid)
  else $error("erd_che: pilots or phase during an estimate");

  a_clear_pending_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_pending_r |-> state_r != REQ_IDLE)
  else $error("erd_che: grid clear held past the end of the estimate");

  a_grid_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grid_clear |-> !time_busy)
  else $error("erd_che: grid cleared while the time interpolator reads it");
`endif

endmodule
