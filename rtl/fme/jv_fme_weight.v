// Default weighted sample prediction

module jv_fme_weight (
    input  wire               clk,
    input  wire               ten_bit,
    input  wire signed [16:0] value,
    output reg         [ 9:0] pred
);

  localparam integer SW = 10;

  // Round to the bit depth and clip
  wire signed [17:0] rounded = value + (ten_bit ? 18'sd8 : 18'sd32);
  wire signed [17:0] scaled = ten_bit ? (rounded >>> 4) : (rounded >>> 6);
  wire [SW-1:0] top = ten_bit ? 10'd1023 : 10'd255;

  always @(posedge clk) begin
    if (scaled < 0) begin
      pred <= {SW{1'b0}};
    end else if (scaled > $signed({8'd0, top})) begin
      pred <= top;
    end else begin
      pred <= scaled[SW-1:0];
    end
  end

endmodule
