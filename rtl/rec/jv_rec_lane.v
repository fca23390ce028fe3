// Intra prediction lane

module jv_rec_lane (
    input  wire [129*10-1:0] refs,
    input  wire [7:0]        tap_a,
    input  wire [7:0]        tap_b,
    input  wire [6:0]        weight_a,
    input  wire [6:0]        weight_b,
    input  wire [5:0]        weight_c,
    input  wire [5:0]        weight_d,
    input  wire [5:0]        round,
    input  wire [2:0]        shift,
    input  wire [9:0]        value_c,
    input  wire [9:0]        value_d,
    input  wire [9:0]        maximum,
    output wire [9:0]        sample
);

  // Select two taps from the reference set
  wire [9:0] a = refs[10*tap_a+:10];
  wire [9:0] b = refs[10*tap_b+:10];

  // Weigh the taps and the block constants
  wire signed [19:0] product_a = $signed(weight_a) * $signed({1'b0, a});
  wire signed [19:0] product_b = $signed(weight_b) * $signed({1'b0, b});
  wire signed [19:0] product_c = $signed({1'b0, weight_c}) * $signed({1'b0, value_c});
  wire signed [19:0] product_d = $signed({1'b0, weight_d}) * $signed({1'b0, value_d});
  wire signed [19:0] total = product_a + product_b + product_c + product_d + $signed({14'd0, round});
  wire signed [19:0] scaled = total >>> shift;

  // Clip to the sample range
  assign sample = scaled[19] ? 10'd0 : (scaled > $signed({10'd0, maximum})) ? maximum : scaled[9:0];

endmodule
