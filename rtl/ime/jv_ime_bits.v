// Vector bit term of the motion search

module jv_ime_bits #(
    parameter SHIFT = 16
) (
    input  wire        clk,
    input  wire [22:0] lambda,
    input  wire [11:0] diff_x,
    input  wire [11:0] diff_y,
    output wire [13:0] term
);

  localparam integer PRODUCT_W = 29;
  localparam integer SUM_W = SHIFT + 14;
  localparam [SUM_W-1:0] ROUND = {{(SUM_W - 1) {1'b0}}, 1'b1} << (SHIFT - 1);

  // Bits of one component, one bin per bit
  function [4:0] component_bits;
    input [11:0] value;
    reg [11:0] magnitude;
    reg [11:0] code;
    reg [3:0] length;
    integer bit_index;
    begin
      magnitude = value[11] ? (~value + 12'd1) : value;
      code = ((magnitude - 12'd2) >> 1) + 12'd1;
      length = 4'd0;
      for (bit_index = 0; bit_index < 11; bit_index = bit_index + 1) begin
        if (code[bit_index]) begin
          length = bit_index[3:0] + 4'd1;
        end
      end
      if (magnitude == 12'd0) begin
        component_bits = 5'd1;
      end else if (magnitude == 12'd1) begin
        component_bits = 5'd3;
      end else begin
        component_bits = 5'd3 + {length, 1'b0};
      end
    end
  endfunction

  reg [11:0] diff_x_reg;
  reg [11:0] diff_y_reg;
  reg [22:0] lambda_in_reg;
  reg [5:0] rate_reg;
  reg [22:0] lambda_reg;

  // Register the differences, which arrive at the end of an add
  always @(posedge clk) begin
    diff_x_reg <= diff_x;
    diff_y_reg <= diff_y;
    lambda_in_reg <= lambda;
  end
  reg [PRODUCT_W-1:0] product_reg;
  reg [13:0] term_reg;

  // Count the bins
  always @(posedge clk) begin
    rate_reg   <= {1'b0, component_bits(diff_x_reg)} + {1'b0, component_bits(diff_y_reg)};
    lambda_reg <= lambda_in_reg;
  end

  // Weigh them
  always @(posedge clk) begin
    product_reg <= lambda_reg * rate_reg;
  end

  // Round to the distortion scale
  wire [SUM_W-1:0] rounded = {{(SUM_W - PRODUCT_W) {1'b0}}, product_reg} + ROUND;
  always @(posedge clk) begin
    term_reg <= rounded[SHIFT+:14];
  end

  assign term = term_reg;

  wire unused_ok = &{1'b0, rounded[SHIFT-1:0]};

endmodule
