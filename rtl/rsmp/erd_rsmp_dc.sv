// DC removal, a first-order high-pass per rail, output scaled by 8
module erd_rsmp_dc
  import erd_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_clear,
    input  logic           i_valid,
    input  cplx_in_t       i_data,
    input  logic     [3:0] i_shift,
    output logic           o_valid,
    output cplx_t          o_data
);

  // The estimate keeps 19 fractional bits so that a pole of 2**-15 still moves
  localparam int unsigned FRAC = 19;
  localparam int unsigned ACC_W = IN_W + FRAC + 1;
  localparam int unsigned DIFF_W = ACC_W + 1;
  localparam int unsigned OUT_SHIFT = FRAC - 3;

  logic valid_r;
  logic signed [1:0][IN_W-1:0] sample;

  assign sample = {i_data.im, i_data.re};

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      valid_r <= 1'b0;
      o_valid <= 1'b0;
    end else begin
      valid_r <= i_valid;
      o_valid <= valid_r;
    end
  end

  for (genvar rail = 0; rail < 2; rail++) begin : g_rail
    logic signed [ ACC_W-1:0] dc_r;
    logic signed [DIFF_W-1:0] diff_r;
    logic signed [DIFF_W-1:0] rounded;
    logic signed [MANT_W-1:0] result_r;

    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        diff_r <= (DIFF_W'($signed(sample[rail])) <<< FRAC) - DIFF_W'(dc_r);
      end
    end

    // Estimate update
    always_ff @(posedge i_clk) begin
      if (i_clear || i_shift == '0) begin
        dc_r <= '0;
      end else if (valid_r) begin
        dc_r <= dc_r + ACC_W'(diff_r >>> i_shift);
      end
    end

    // Output is x - dc with three fractional bits, saturated
    assign rounded = (diff_r + DIFF_W'(1 << (OUT_SHIFT - 1))) >>> OUT_SHIFT;

    always_ff @(posedge i_clk) begin
      if (valid_r) begin
        if (rounded > DIFF_W'(32767)) begin
          result_r <= 16'sh7FFF;
        end else if (rounded < -DIFF_W'(32768)) begin
          result_r <= 16'sh8000;
        end else begin
          result_r <= MANT_W'(rounded);
        end
      end
    end
  end

  assign o_data.re = g_rail[0].result_r;
  assign o_data.im = g_rail[1].result_r;

endmodule
