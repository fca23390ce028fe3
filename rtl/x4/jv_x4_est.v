// Rate and distortion of a 4x4 block
`include "jv_defs.vh"

module jv_x4_est (
    input  wire                         clk,
    input  wire [    16*`JV_COEF_W-1:0] s_level,
    input  wire [16*(`JV_COEF_W+1)-1:0] s_error,
    input  wire                         s_ten_bit,
    output reg  [       `JV_RATE_W-1:0] m_rate,
    output reg  [       `JV_DIST_W-1:0] m_dist,
    output reg                          m_nonzero
);

  localparam COEF_W = `JV_COEF_W;
  localparam ERROR_W = COEF_W + 1;
  localparam SQUARE_W = 2 * COEF_W;
  localparam COST_W = 6;
  localparam SUM_W = COST_W + 4;
  localparam DIST_SUM_W = SQUARE_W + 4;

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

  // Level costs, a cycle after the levels
  reg  [16*COST_W-1:0] cost_reg;
  reg                  cost_nonzero_reg;
  wire [         15:0] lane_nonzero;

  genvar lane;
  generate
    for (lane = 0; lane < 16; lane = lane + 1) begin : g_cost
      wire signed [COEF_W-1:0] level = s_level[COEF_W*lane+:COEF_W];
      wire [COEF_W-1:0] magnitude = level[COEF_W-1] ? -level : level;

      assign lane_nonzero[lane] = (level != 0);

      always @(posedge clk) begin
        cost_reg[COST_W*lane+:COST_W] <= lane_nonzero[lane] ?
            {bit_length(magnitude), 1'b1} : {COST_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    cost_nonzero_reg <= |lane_nonzero;
  end

  // Sum the costs
  reg [SUM_W-1:0] cost_sum;
  integer k;

  always @(*) begin
    cost_sum = {SUM_W{1'b0}};
    for (k = 0; k < 16; k = k + 1) begin
      cost_sum = cost_sum + {{(SUM_W - COST_W) {1'b0}}, cost_reg[COST_W*k+:COST_W]};
    end
  end

  reg [     SUM_W-1:0] cost_sum_reg;
  reg                  sum_nonzero_reg;
  reg [`JV_RATE_W-1:0] rate_reg;
  reg                  rate_nonzero_reg;

  always @(posedge clk) begin
    cost_sum_reg <= cost_sum;
    sum_nonzero_reg <= cost_nonzero_reg;
    rate_reg <= sum_nonzero_reg ? {{(`JV_RATE_W - SUM_W) {1'b0}}, cost_sum_reg} + 16'd4 : 16'd1;
    rate_nonzero_reg <= sum_nonzero_reg;
    m_rate <= rate_reg;
    m_nonzero <= rate_nonzero_reg;
  end

  // Square the errors
  reg [ 16*ERROR_W-1:0] error_reg;
  reg [16*SQUARE_W-1:0] square_reg;
  reg                   error_ten_bit_reg;
  reg                   square_ten_bit_reg;

  always @(posedge clk) begin
    error_reg          <= s_error;
    error_ten_bit_reg  <= s_ten_bit;
    square_ten_bit_reg <= error_ten_bit_reg;
  end

  generate
    for (lane = 0; lane < 16; lane = lane + 1) begin : g_square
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

  // Sum and scale the squares. Sixteen squares below 2^32 stay below 2^30 after the shift of at
  // least 6, so the distortion never saturates.
  reg [DIST_SUM_W-1:0] square_sum;

  always @(*) begin
    square_sum = {DIST_SUM_W{1'b0}};
    for (k = 0; k < 16; k = k + 1) begin
      square_sum = square_sum + {{(DIST_SUM_W - SQUARE_W){1'b0}}, square_reg[SQUARE_W*k+:SQUARE_W]};
    end
  end

  always @(posedge clk) begin
    m_dist <= square_ten_bit_reg ? {2'd0, square_sum[DIST_SUM_W-1:6]}
                                  : {6'd0, square_sum[DIST_SUM_W-1:10]};
  end

endmodule
