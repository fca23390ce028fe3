// Allowed test and rate term of one vector

module jv_fme_cost (
    input wire clk,

    // Vector and predictor in quarter samples
    input wire [10:0] mvx,
    input wire [ 8:0] mvy,
    input wire [10:0] pmvx,
    input wire [ 8:0] pmvy,
    input wire [22:0] lambda,

    // PU left edge and size in luma samples, and the clean-area limit
    input wire [11:0] pu_x,
    input wire [ 6:0] pu_size,
    input wire        clean,
    input wire [12:0] clean_x,

    // Three cycles later
    output wire        allowed,
    output wire [12:0] rate
);

  // Bits of one difference component
  function [5:0] mvd_bits;
    input [11:0] magnitude;
    reg [10:0] value;
    integer k;
    reg [3:0] length;
    begin
      value  = magnitude[11:1];
      length = 4'd0;
      for (k = 0; k < 11; k = k + 1) begin
        if (value[k]) begin
          length = k[3:0] + 4'd1;
        end
      end
      if (magnitude == 12'd0) begin
        mvd_bits = 6'd1;
      end else if (magnitude == 12'd1) begin
        mvd_bits = 6'd3;
      end else begin
        mvd_bits = 6'd3 + {1'b0, length, 1'b0};
      end
    end
  endfunction

  // Range and clean-area limits
  wire signed [11:0] dx = $signed({mvx[10], mvx}) - $signed({pmvx[10], pmvx});
  wire signed [9:0] dy = $signed({mvy[8], mvy}) - $signed({pmvy[8], pmvy});
  wire [11:0] abs_dx = dx[11] ? -dx : dx;
  wire [9:0] abs_dy = dy[9] ? -dy : dy;
  wire signed [10:0] mx = $signed(mvx);
  wire signed [8:0] my = $signed(mvy);
  wire in_range = (mx >= -11'sd512) && (mx <= 11'sd512) && (my >= -9'sd192) && (my <= 9'sd192);
  wire signed [14:0] luma_end = $signed({3'd0, pu_x}) + $signed({8'd0, pu_size}) - 15'sd1
      + $signed({{6{mvx[10]}}, mvx[10:2]}) + ((mvx[1:0] != 2'd0) ? 15'sd4 : 15'sd0);
  wire signed [14:0] chroma_end = $signed({4'd0, pu_x[11:1]}) + $signed({9'd0, pu_size[6:1]}) - 15'sd1
      + $signed({{7{mvx[10]}}, mvx[10:3]}) + ((mvx[2:0] != 3'd0) ? 15'sd2 : 15'sd0);
  wire luma_clean = luma_end <= $signed({2'd0, clean_x}) - 15'sd6;
  wire chroma_clean = chroma_end <= $signed({3'd0, clean_x[12:1]}) - 15'sd3;

  reg allowed_r1;
  reg allowed_r2;
  reg allowed_r3;
  reg [11:0] abs_dx_reg;
  reg [9:0] abs_dy_reg;
  reg [6:0] bits_reg;
  reg [12:0] rate_reg;

  // Round the lambda term
  wire [29:0] rate_product = lambda * bits_reg + 30'd32768;
  wire unused_product = &{1'b0, rate_product[29], rate_product[15:0]};

  always @(posedge clk) begin
    allowed_r1 <= in_range && (!clean || (luma_clean && chroma_clean));
    abs_dx_reg <= abs_dx;
    abs_dy_reg <= abs_dy;
    allowed_r2 <= allowed_r1;
    bits_reg   <= {1'b0, mvd_bits(abs_dx_reg)} + {1'b0, mvd_bits({2'd0, abs_dy_reg})};
    allowed_r3 <= allowed_r2;
    rate_reg   <= rate_product[28:16];
  end


  assign allowed = allowed_r3;
  assign rate    = rate_reg;

endmodule
