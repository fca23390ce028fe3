// Two-point odd block
module jv_xfm_r2 #(
    parameter W_IN  = 20,
    parameter W_OUT = 28
) (
    input  wire             clk,
    input  wire [ W_IN-1:0] x0,
    input  wire [ W_IN-1:0] x1,
    output wire [W_OUT-1:0] y0,
    output wire [W_OUT-1:0] y1
);

  wire signed [W_OUT-1:0] a = {{(W_OUT - W_IN) {x0[W_IN-1]}}, x0};
  wire signed [W_OUT-1:0] b = {{(W_OUT - W_IN) {x1[W_IN-1]}}, x1};

  // Form 80x, 3x and 9x
  wire signed [W_OUT-1:0] a80 = (a <<< 6) + (a <<< 4);
  wire signed [W_OUT-1:0] a3 = (a <<< 1) + a;
  wire signed [W_OUT-1:0] a9 = (a <<< 3) + a;
  wire signed [W_OUT-1:0] b80 = (b <<< 6) + (b <<< 4);
  wire signed [W_OUT-1:0] b3 = (b <<< 1) + b;
  wire signed [W_OUT-1:0] b9 = (b <<< 3) + b;

  // Form 83x and 36x
  reg signed  [W_OUT-1:0] a83_reg;
  reg signed  [W_OUT-1:0] a36_reg;
  reg signed  [W_OUT-1:0] b83_reg;
  reg signed  [W_OUT-1:0] b36_reg;

  always @(posedge clk) begin
    a83_reg <= a80 + a3;
    a36_reg <= a9 <<< 2;
    b83_reg <= b80 + b3;
    b36_reg <= b9 <<< 2;
  end

  // Multiply by [83 36; 36 -83]
  assign y0 = a83_reg + b36_reg;
  assign y1 = a36_reg - b83_reg;

endmodule
