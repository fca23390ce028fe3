// Butterfly block
module jv_xfm_b #(
    parameter POINTS = 32,
    parameter MERGE  = 0,
    parameter W_IN   = 16,
    parameter W_OUT  = 17
) (
    input  wire                    enable,
    input  wire [ POINTS*W_IN-1:0] in_data,
    output wire [POINTS*W_OUT-1:0] out_data
);

  localparam HALF = POINTS / 2;

  genvar i;

  // Sign-extend every point to the output width
  wire [POINTS*W_OUT-1:0] wide;

  for (i = 0; i < POINTS; i = i + 1) begin : g_extend
    if (W_OUT > W_IN) begin : g_grow
      assign wide[i*W_OUT+:W_OUT] = {{(W_OUT - W_IN) {in_data[i*W_IN+W_IN-1]}}, in_data[i*W_IN+:W_IN]};
    end else begin : g_same
      assign wide[i*W_OUT+:W_OUT] = in_data[i*W_IN+:W_OUT];
    end
  end

  for (i = 0; i < HALF; i = i + 1) begin : g_pair
    // Pair mirrored points to split (B_N), or the even and odd halves to merge
    localparam LOW = i;
    localparam HIGH = MERGE ? HALF + i : POINTS - 1 - i;
    localparam SUM_LANE = i;
    localparam DIFFERENCE_LANE = MERGE ? POINTS - 1 - i : HALF + i;

    wire signed [W_OUT-1:0] low = wide[LOW*W_OUT+:W_OUT];
    wire signed [W_OUT-1:0] high = wide[HIGH*W_OUT+:W_OUT];
    wire signed [W_OUT-1:0] sum = low + high;
    wire signed [W_OUT-1:0] difference = low - high;

    assign out_data[SUM_LANE*W_OUT+:W_OUT] = enable ? sum : wide[SUM_LANE*W_OUT+:W_OUT];
    assign out_data[DIFFERENCE_LANE*W_OUT+:W_OUT] = enable ? difference : wide[DIFFERENCE_LANE*W_OUT+:W_OUT];
  end

endmodule
