// Rate and distortion estimates
`include "jv_defs.vh"

module jv_quant_est #(
    parameter USER_W = 8
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_valid,
    input  wire                      s_last,
    input  wire [`JV_XFM_SIZE_W-1:0] s_size,
    input  wire                      s_ten_bit,
    input  wire [        USER_W-1:0] s_user,
    input  wire [`JV_XFM_BEAT_W-1:0] s_level,
    input  wire [`JV_XFM_BEAT_W-1:0] s_dequant,
    input  wire [`JV_XFM_BEAT_W-1:0] s_coeff,
    output reg                       m_valid,
    output reg  [  2*`JV_RATE_W-1:0] m_rate,
    output reg  [  2*`JV_DIST_W-1:0] m_dist,
    output reg  [               1:0] m_nonzero,
    output reg  [        USER_W-1:0] m_user
);

  localparam LANES = `JV_XFM_LANES;
  localparam HALF = LANES / 2;
  localparam COEF_W = `JV_COEF_W;
  localparam SIZE_W = `JV_XFM_SIZE_W;
  localparam RATE_W = `JV_RATE_W;
  localparam DIST_W = `JV_DIST_W;

  // Block attributes that travel with the sums
  localparam ATTR_SIZE = 0;
  localparam ATTR_LAST = ATTR_SIZE + SIZE_W;
  localparam ATTR_TEN_BIT = ATTR_LAST + 1;
  localparam ATTR_USER = ATTR_TEN_BIT + 1;
  localparam ATTR_W = ATTR_USER + USER_W;

  localparam COST_W = 6;
  localparam ERROR_W = COEF_W + 1;
  localparam SQUARE_W = 2 * COEF_W;
  localparam HALF_RATE_W = COST_W + 4;
  localparam HALF_DIST_W = SQUARE_W + 4;
  localparam TOTAL_DIST_W = SQUARE_W + 10;

  function [4:0] bit_length;
    input [COEF_W-1:0] value;
    integer k;
    begin
      bit_length = 5'd0;
      for (k = 0; k < COEF_W; k = k + 1) begin
        if (value[k]) bit_length = k[4:0] + 5'd1;
      end
    end
  endfunction

  // Error and level cost per lane
  reg                      error_valid_reg;
  reg  [       ATTR_W-1:0] error_attr_reg;
  reg  [              1:0] error_nonzero_reg;
  reg  [LANES*ERROR_W-1:0] error_reg;
  reg  [ LANES*COST_W-1:0] cost_reg;

  wire [        LANES-1:0] lane_nonzero;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_error
      wire signed [COEF_W-1:0] level = s_level[COEF_W*lane+:COEF_W];
      wire signed [COEF_W-1:0] coeff = s_coeff[COEF_W*lane+:COEF_W];
      wire signed [COEF_W-1:0] dequant = s_dequant[COEF_W*lane+:COEF_W];
      wire [COEF_W-1:0] magnitude = level[COEF_W-1] ? -level : level;
      wire [4:0] length = bit_length(magnitude);

      assign lane_nonzero[lane] = (level != 0);

      always @(posedge clk) begin
        error_reg[ERROR_W*lane+:ERROR_W] <= {coeff[COEF_W-1], coeff} - {dequant[COEF_W-1], dequant};
        cost_reg[COST_W*lane+:COST_W] <= lane_nonzero[lane] ? {length, 1'b1} : {COST_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      error_valid_reg <= 1'b0;
    end else begin
      error_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    error_attr_reg[ATTR_SIZE+:SIZE_W] <= s_size;
    error_attr_reg[ATTR_LAST]         <= s_last;
    error_attr_reg[ATTR_TEN_BIT]      <= s_ten_bit;
    error_attr_reg[ATTR_USER+:USER_W] <= s_user;
    error_nonzero_reg <= {|lane_nonzero[LANES-1:HALF], |lane_nonzero[HALF-1:0]};
  end

  // Squares and rate sums
  reg                      square_valid_reg;
  reg [        ATTR_W-1:0] square_attr_reg;
  reg [               1:0] square_nonzero_reg;
  reg [LANES*SQUARE_W-1:0] square_reg;
  reg [ 2*HALF_RATE_W-1:0] square_rate_reg;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_square
      wire [SQUARE_W-1:0] square;

      jv_quant_square u_square (
          .s_error (error_reg[ERROR_W*lane+:ERROR_W]),
          .m_square(square)
      );

      always @(posedge clk) begin
        square_reg[SQUARE_W*lane+:SQUARE_W] <= square;
      end
    end
  endgenerate

  function [HALF_RATE_W-1:0] rate_sum;
    input [HALF*COST_W-1:0] costs;
    integer k;
    begin
      rate_sum = {HALF_RATE_W{1'b0}};
      for (k = 0; k < HALF; k = k + 1) begin
        rate_sum = rate_sum + {{(HALF_RATE_W - COST_W) {1'b0}}, costs[COST_W*k+:COST_W]};
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      square_valid_reg <= 1'b0;
    end else begin
      square_valid_reg <= error_valid_reg;
    end
  end

  always @(posedge clk) begin
    square_attr_reg <= error_attr_reg;
    square_nonzero_reg <= error_nonzero_reg;
    square_rate_reg <= {
      rate_sum(cost_reg[LANES*COST_W-1:HALF*COST_W]), rate_sum(cost_reg[HALF*COST_W-1:0])
    };
  end

  // Half sums of the squares
  function [HALF_DIST_W-1:0] dist_sum;
    input [HALF*SQUARE_W-1:0] squares;
    integer k;
    begin
      dist_sum = {HALF_DIST_W{1'b0}};
      for (k = 0; k < HALF; k = k + 1) begin
        dist_sum = dist_sum + {{(HALF_DIST_W - SQUARE_W) {1'b0}}, squares[SQUARE_W*k+:SQUARE_W]};
      end
    end
  endfunction

  reg                     sum_valid_reg;
  reg [       ATTR_W-1:0] sum_attr_reg;
  reg [              1:0] sum_nonzero_reg;
  reg [2*HALF_RATE_W-1:0] sum_rate_reg;
  reg [2*HALF_DIST_W-1:0] sum_dist_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= square_valid_reg;
    end
  end

  always @(posedge clk) begin
    sum_attr_reg <= square_attr_reg;
    sum_nonzero_reg <= square_nonzero_reg;
    sum_rate_reg <= square_rate_reg;
    sum_dist_reg <= {
      dist_sum(square_reg[LANES*SQUARE_W-1:HALF*SQUARE_W]), dist_sum(square_reg[HALF*SQUARE_W-1:0])
    };
  end

  // Accumulate over the block
  wire [SIZE_W-1:0] sum_size = sum_attr_reg[ATTR_SIZE+:SIZE_W];
  wire sum_last = sum_attr_reg[ATTR_LAST];
  wire sum_ten_bit = sum_attr_reg[ATTR_TEN_BIT];
  wire [USER_W-1:0] sum_user = sum_attr_reg[ATTR_USER+:USER_W];
  wire sum_pair = (sum_size == `JV_XFM_SIZE_4);

  wire [HALF_RATE_W-1:0] rate_low = sum_rate_reg[HALF_RATE_W-1:0];
  wire [HALF_RATE_W-1:0] rate_high = sum_rate_reg[2*HALF_RATE_W-1:HALF_RATE_W];
  wire [HALF_DIST_W-1:0] dist_low = sum_dist_reg[HALF_DIST_W-1:0];
  wire [HALF_DIST_W-1:0] dist_high = sum_dist_reg[2*HALF_DIST_W-1:HALF_DIST_W];

  reg first_reg;
  reg [RATE_W-1:0] acc_rate_reg;
  reg [TOTAL_DIST_W-1:0] acc_dist_reg;
  reg acc_nonzero_reg;

  wire [RATE_W-1:0] rate_base = first_reg ? {RATE_W{1'b0}} : acc_rate_reg;
  wire [TOTAL_DIST_W-1:0] dist_base = first_reg ? {TOTAL_DIST_W{1'b0}} : acc_dist_reg;
  wire [RATE_W-1:0] rate_low_wide = {{(RATE_W - HALF_RATE_W) {1'b0}}, rate_low};
  wire [RATE_W-1:0] rate_high_wide = {{(RATE_W - HALF_RATE_W) {1'b0}}, rate_high};
  wire [TOTAL_DIST_W-1:0] dist_low_wide = {{(TOTAL_DIST_W - HALF_DIST_W) {1'b0}}, dist_low};
  wire [TOTAL_DIST_W-1:0] dist_high_wide = {{(TOTAL_DIST_W - HALF_DIST_W) {1'b0}}, dist_high};
  wire [RATE_W-1:0] rate_total = rate_base + rate_low_wide + rate_high_wide;
  wire [TOTAL_DIST_W-1:0] dist_total = dist_base + dist_low_wide + dist_high_wide;
  wire nonzero_total = (acc_nonzero_reg && !first_reg) || (|sum_nonzero_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      first_reg <= 1'b1;
    end else if (sum_valid_reg) begin
      first_reg <= sum_last;
    end
  end

  always @(posedge clk) begin
    if (sum_valid_reg) begin
      acc_rate_reg    <= rate_total;
      acc_dist_reg    <= dist_total;
      acc_nonzero_reg <= nonzero_total;
    end
  end

  // Scale the distortion to pixel units and saturate
  wire [3:0] dist_shift = {((sum_ten_bit ? 3'd3 : 3'd5) - {1'b0, sum_size}), 1'b0};

  function [DIST_W-1:0] dist_scale;
    input [TOTAL_DIST_W-1:0] value;
    input [3:0] shift;
    reg [TOTAL_DIST_W-1:0] shifted;
    begin
      shifted = value >> shift;
      if (|shifted[TOTAL_DIST_W-1:DIST_W]) begin
        dist_scale = {DIST_W{1'b1}};
      end else begin
        dist_scale = shifted[DIST_W-1:0];
      end
    end
  endfunction

  // Rate of one TU from its level cost sum
  wire [RATE_W-1:0] size_bits = {{(RATE_W - 4) {1'b0}}, ({1'b0, sum_size} + 3'd2), 1'b0};
  wire [RATE_W-1:0] pair_rate_low = sum_nonzero_reg[0]
      ? {{(RATE_W - HALF_RATE_W){1'b0}}, rate_low} + 16'd4 : 16'd1;
  wire [RATE_W-1:0] pair_rate_high = sum_nonzero_reg[1]
      ? {{(RATE_W - HALF_RATE_W){1'b0}}, rate_high} + 16'd4 : 16'd1;
  wire [RATE_W-1:0] block_rate = nonzero_total ? rate_total + size_bits : 16'd1;

  // Output the estimates at the last beat
  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= sum_valid_reg && sum_last;
    end
  end

  always @(posedge clk) begin
    if (sum_valid_reg && sum_last) begin
      m_user <= sum_user;
      if (sum_pair) begin
        m_rate <= {pair_rate_high, pair_rate_low};
        m_dist <= {
          dist_scale({{(TOTAL_DIST_W - HALF_DIST_W) {1'b0}}, dist_high}, dist_shift),
          dist_scale({{(TOTAL_DIST_W - HALF_DIST_W) {1'b0}}, dist_low}, dist_shift)
        };
        m_nonzero <= sum_nonzero_reg;
      end else begin
        m_rate    <= {{RATE_W{1'b0}}, block_rate};
        m_dist    <= {{DIST_W{1'b0}}, dist_scale(dist_total, dist_shift)};
        m_nonzero <= {1'b0, nonzero_total};
      end
    end
  end

endmodule
