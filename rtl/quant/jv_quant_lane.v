// Quantization lane
`include "jv_defs.vh"

module jv_quant_lane (
    input  wire                         clk,
    input  wire                         s_inverse,
    input  wire signed [`JV_COEF_W-1:0] s_value,
    input  wire        [          14:0] s_factor,
    input  wire        [          26:0] a_offset_pos,
    input  wire        [          26:0] a_offset_neg,
    input  wire        [           4:0] a_shift,
    output wire signed [          30:0] m_product,
    output reg signed  [`JV_COEF_W-1:0] m_result
);

  reg signed [30:0] product_reg;
  reg negative_reg;
  reg inverse_reg;

  // Multiply
  wire signed [30:0] product = s_value * $signed({1'b0, s_factor});

  always @(posedge clk) begin
    product_reg  <= product;
    negative_reg <= s_value[`JV_COEF_W-1];
    inverse_reg  <= s_inverse;
  end

  assign m_product = product_reg;

  // Add the offset of the sign, shift and clip
  wire [26:0] offset = (negative_reg && !inverse_reg) ? a_offset_neg : a_offset_pos;
  wire signed [31:0] sum = {product_reg[30], product_reg} + $signed({5'd0, offset});
  wire signed [31:0] shifted = sum >>> a_shift;
  wire overflow = (shifted[31:15] != {17{shifted[31]}});

  always @(*) begin
    if (overflow) begin
      m_result = shifted[31] ? 16'sh8000 : 16'sh7fff;
    end else begin
      m_result = shifted[15:0];
    end
  end

endmodule
