// Two-point even kernel
module jv_xfm_a #(
    parameter W_IN  = 20,
    parameter W_OUT = 28
) (
    input  wire             clk,
    input  wire [ W_IN-1:0] x0,
    input  wire [ W_IN-1:0] x1,
    input  wire [      5:0] round,
    output wire [W_OUT-1:0] y0,
    output wire [W_OUT-1:0] y1
);

  // The products carry six zero bits from the factor 64, so only the upper part is kept
  localparam W_SUM = W_OUT - 6;

  wire signed [W_SUM-1:0] a = {{(W_SUM - W_IN) {x0[W_IN-1]}}, x0};
  wire signed [W_SUM-1:0] b = {{(W_SUM - W_IN) {x1[W_IN-1]}}, x1};
  wire signed [W_SUM-1:0] offset = {{(W_SUM - 6) {1'b0}}, round};

  // Add and subtract, then add the inverse rounding offset divided by 64
  wire signed [W_SUM-1:0] sum = a + b;
  wire signed [W_SUM-1:0] difference = a - b;

  reg signed  [W_SUM-1:0] sum_reg;
  reg signed  [W_SUM-1:0] difference_reg;

  always @(posedge clk) begin
    sum_reg <= sum + offset;
    difference_reg <= difference + offset;
  end

  assign y0 = {sum_reg, 6'b000000};
  assign y1 = {difference_reg, 6'b000000};

endmodule
