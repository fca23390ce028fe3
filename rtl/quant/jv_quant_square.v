// Square of a quantization error
module jv_quant_square (
    input  wire [16:0] s_error,
    output reg  [31:0] m_square
);

  // Square the one's complement magnitude m and add 2m + 1 for a negative input. Each cross
  // product appears once at twice its weight, which halves the partial products of a multiplier.
  reg [15:0] magnitude;
  reg [31:0] product_row;
  integer i;

  always @(*) begin
    magnitude = s_error[15:0] ^ {16{s_error[16]}};
    m_square  = {32{1'b0}};
    for (i = 0; i < 16; i = i + 1) begin
      m_square[2*i] = magnitude[i];
    end
    for (i = 1; i < 16; i = i + 1) begin
      product_row = {16'd0, magnitude & ((16'd1 << i) - 16'd1) & {16{magnitude[i]}}} << (i + 1);
      m_square = m_square + product_row;
    end
    m_square = m_square + ({15'd0, magnitude, 1'b1} & {32{s_error[16]}});
  end

endmodule
