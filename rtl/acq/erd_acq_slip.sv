// Slip handshake. A request taken while tracking waits for the next boundary
// and goes to the resampler there, and the next request is taken only once
// the resampler is idle again, so one slip at most is in flight.
module erd_acq_slip
  import erd_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_tracking,
    input  logic                     i_boundary,
    input  logic                     i_cancel,
    // Request from the tracking loops
    input  logic                     i_req_valid,
    input  logic signed [SLIP_W-1:0] i_req_count,
    // Resampler
    input  logic                     i_busy,
    output logic                     o_issue,
    output logic signed [       3:0] o_count
);

  localparam int signed SLIP_MAX = 4;

  typedef enum logic [1:0] {
    SLIP_IDLE,
    SLIP_PEND,
    SLIP_SENT,
    SLIP_BUSY
  } slip_state_e;

  slip_state_e state_r;
  logic signed [3:0] count_r;
  logic signed [3:0] clipped;
  logic issue;

  always_comb begin
    if (i_req_count > SLIP_W'(SLIP_MAX)) begin
      clipped = 4'(SLIP_MAX);
    end else if (i_req_count < -SLIP_W'(SLIP_MAX)) begin
      clipped = -4'(SLIP_MAX);
    end else begin
      clipped = 4'(i_req_count);
    end
  end

  assign issue = state_r == SLIP_PEND && i_boundary && i_tracking && !i_busy && !i_cancel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SLIP_IDLE;
      count_r <= '0;
    end else begin
      case (state_r)
        SLIP_IDLE: begin
          if (i_req_valid && i_tracking && i_req_count != '0) begin
            state_r <= SLIP_PEND;
            count_r <= clipped;
          end
        end
        SLIP_PEND: begin
          if (i_cancel) begin
            state_r <= SLIP_IDLE;
          end else if (issue) begin
            state_r <= SLIP_SENT;
          end
        end
        SLIP_SENT: state_r <= SLIP_BUSY;
        default: begin
          if (!i_busy) begin
            state_r <= SLIP_IDLE;
          end
        end
      endcase
    end
  end

  assign o_issue = issue;
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_issue_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_issue |-> state_r == SLIP_PEND && i_boundary && !i_busy)
  else $error("erd_acq_slip: slip away from a pending boundary");

  a_slip_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_issue |-> count_r != 0 && count_r >= -4'(SLIP_MAX) && count_r <= 4'(SLIP_MAX))
  else $error("erd_acq_slip: slip count %0d", count_r);
`endif

endmodule
