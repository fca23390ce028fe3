// Four-point DST block
module jv_xfm_dst #(
    parameter W_IN  = 20,
    parameter W_MUL = 23,
    parameter W_OUT = 28
) (
    input  wire               clk,
    input  wire [ 4*W_IN-1:0] x,
    input  wire [4*W_MUL-1:0] x3,
    input  wire [4*W_MUL-1:0] x5,
    input  wire [4*W_MUL-1:0] x9,
    output wire [4*W_OUT-1:0] y
);

  genvar i;

  wire signed [W_OUT-1:0] p29[0:3];
  wire signed [W_OUT-1:0] p55[0:3];
  wire signed [W_OUT-1:0] p74[0:3];
  wire signed [W_OUT-1:0] p84[0:3];

  // Multiply by 29, 55, 74 and 84
  for (i = 0; i < 4; i = i + 1) begin : g_input
    wire signed [W_OUT-1:0] v1 = {{(W_OUT - W_IN) {x[i*W_IN+W_IN-1]}}, x[i*W_IN+:W_IN]};
    wire signed [W_OUT-1:0] v3 = {{(W_OUT - W_MUL) {x3[i*W_MUL+W_MUL-1]}}, x3[i*W_MUL+:W_MUL]};
    wire signed [W_OUT-1:0] v5 = {{(W_OUT - W_MUL) {x5[i*W_MUL+W_MUL-1]}}, x5[i*W_MUL+:W_MUL]};
    wire signed [W_OUT-1:0] v9 = {{(W_OUT - W_MUL) {x9[i*W_MUL+W_MUL-1]}}, x9[i*W_MUL+:W_MUL]};

    assign p29[i] = (v1 <<< 5) - v3;
    assign p55[i] = (v1 <<< 6) - v9;
    assign p74[i] = (v9 <<< 3) + (v1 <<< 1);
    assign p84[i] = (v5 <<< 4) + (v1 <<< 2);
  end

  // The third input needs 74x alone
  wire unused_ok = &{1'b0, p29[2], p55[2], p84[2]};

  // Pair the terms of [29 55 74 84; 74 74 0 -74; 84 -29 -74 55; 55 -84 74 -29]
  reg signed [W_OUT-1:0] pair_reg[0:7];

  always @(posedge clk) begin
    pair_reg[0] <= p29[0] + p55[1];
    pair_reg[1] <= p74[2] + p84[3];
    pair_reg[2] <= p74[0] + p74[1];
    pair_reg[3] <= p74[3];
    pair_reg[4] <= p84[0] - p29[1];
    pair_reg[5] <= p55[3] - p74[2];
    pair_reg[6] <= p55[0] - p84[1];
    pair_reg[7] <= p74[2] - p29[3];
  end

  assign y[0*W_OUT+:W_OUT] = pair_reg[0] + pair_reg[1];
  assign y[1*W_OUT+:W_OUT] = pair_reg[2] - pair_reg[3];
  assign y[2*W_OUT+:W_OUT] = pair_reg[4] + pair_reg[5];
  assign y[3*W_OUT+:W_OUT] = pair_reg[6] + pair_reg[7];

endmodule
