// Sequential Newton-Raphson reciprocal. The input is a normalized unsigned
// fraction d in [0.5, 1) and the result r is 1/d in unsigned Q2.30. We start
// from the line 2.9282 - 2d (relative error under 0.072) and run four steps
// y = y (2 - d y), each made of two 32 x 32 products that one 16 x 16
// multiplier builds over four clocks. The result is within a few LSB.
module erd_recip (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_start,
    input  logic [31:0] i_d,
    output logic        o_busy,
    output logic        o_done,
    output logic [31:0] o_r
);

  localparam int unsigned STEPS = 4;
  localparam logic [31:0] START_LINE = 32'd3144134278;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_DY,
    ST_YE
  } state_e;

  state_e state_r;
  logic [1:0] step_r;
  logic [2:0] count_r;
  logic [31:0] d_r;
  logic [31:0] y_r;
  logic [31:0] e_r;

  // Partial products: issued at counts 0 to 3, summed at counts 1 to 4, and
  // the product is complete at count 5
  logic [31:0] mul_b;
  logic [15:0] limb_a;
  logic [15:0] limb_b;
  logic issue;
  logic part_valid_r;
  logic [1:0] part_pos_r;
  logic [31:0] part_prod_r;
  logic [63:0] acc_r;
  logic product_done;

  assign mul_b = (state_r == ST_DY) ? d_r : e_r;
  assign limb_a = count_r[0] ? y_r[31:16] : y_r[15:0];
  assign limb_b = count_r[1] ? mul_b[31:16] : mul_b[15:0];
  assign issue = state_r != ST_IDLE && count_r < 3'd4;
  assign product_done = state_r != ST_IDLE && count_r == 3'd5;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_valid_r <= 1'b0;
    end else begin
      part_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      part_prod_r <= limb_a * limb_b;
      part_pos_r  <= 2'(count_r[0]) + 2'(count_r[1]);
    end
  end

  // Step results: d y is Q2.62, 2 - d y goes on as Q1.31, y e is Q3.61
  logic [63:0] two_minus;

  assign two_minus = (64'd1 << 63) - acc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      step_r  <= '0;
      count_r <= '0;
      o_done  <= 1'b0;
    end else begin
      o_done <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          count_r <= '0;
          step_r  <= '0;
          if (i_start) begin
            state_r <= ST_DY;
          end
        end
        default: begin
          count_r <= count_r + 3'd1;
          if (product_done) begin
            count_r <= '0;
            if (state_r == ST_DY) begin
              state_r <= ST_YE;
            end else if (step_r == 2'(STEPS - 1)) begin
              state_r <= ST_IDLE;
              o_done  <= 1'b1;
            end else begin
              state_r <= ST_DY;
              step_r  <= step_r + 2'd1;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      d_r   <= i_d;
      y_r   <= START_LINE - {1'b0, i_d[31:1]};
      acc_r <= '0;
    end else if (product_done) begin
      acc_r <= '0;
      if (state_r == ST_DY) begin
        e_r <= two_minus[62:31];
      end else begin
        y_r <= acc_r[62:31];
      end
    end else if (part_valid_r) begin
      acc_r <= acc_r + (64'(part_prod_r) << (16 * part_pos_r));
    end
  end

  logic unused_bits;
  assign unused_bits = ^{two_minus[63], two_minus[30:0]};

  assign o_busy = state_r != ST_IDLE;
  assign o_r = y_r;

`ifndef SYNTHESIS
  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && state_r == ST_IDLE |-> i_d[31])
  else $error("erd_recip: input not normalized");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE)
  else $error("erd_recip: start while busy");

  a_result_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> o_r >= 32'h3FFF_FF00 && o_r <= 32'h8000_0100)
  else $error("erd_recip: result %h outside (1, 2]", o_r);
`endif

endmodule
