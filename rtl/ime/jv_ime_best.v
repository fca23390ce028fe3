// Best position of every refinement partition

`include "jv_defs.vh"

module jv_ime_best (
    input wire clk,
    input wire clear,

    // Partitions pu_inside the picture, in PU order
    input wire [`JV_PU_COUNT-1:0] pu_inside,

    // Position in the last stage of the SAD pipeline
    input wire              valid,
    input wire [       1:0] quarter,
    input wire [       7:0] allowed,
    input wire [       8:0] vector_x,
    input wire [       6:0] vector_y,
    input wire [      13:0] term,
    input wire [16*16-1:0] sad8,
    input wire [  4*18-1:0] sad16,
    input wire [  2*20-1:0] sad32,
    input wire [      21:0] sad64,

    // Integer-motion words in PU order
    output wire [`JV_PU_COUNT*`JV_IMV_W-1:0] words
);

  localparam integer COST_W = 23;
  localparam integer COUNT = `JV_PU_COUNT;

  // ---------------------------------------------------------------------------------------------
  // Costs of the quarter's partitions
  // ---------------------------------------------------------------------------------------------

  reg valid_reg;
  reg [1:0] quarter_reg;
  reg [7:0] allowed_reg;
  reg [8:0] vector_x_reg;
  reg [6:0] vector_y_reg;
  reg [16*COST_W-1:0] cost8_reg;
  reg [4*COST_W-1:0] cost16_reg;
  reg [2*COST_W-1:0] cost32_reg;
  reg [COST_W-1:0] cost64_reg;
  reg [16*16-1:0] sad8_reg;
  reg [4*18-1:0] sad16_reg;
  reg [2*20-1:0] sad32_reg;
  reg [21:0] sad64_reg;

  integer index;
  always @(posedge clk) begin
    for (index = 0; index < 16; index = index + 1) begin
      cost8_reg[index*COST_W+:COST_W] <= {7'd0, sad8[index*16+:16]} + {9'd0, term};
    end
    for (index = 0; index < 4; index = index + 1) begin
      cost16_reg[index*COST_W+:COST_W] <= {5'd0, sad16[index*18+:18]} + {9'd0, term};
    end
    for (index = 0; index < 2; index = index + 1) begin
      cost32_reg[index*COST_W+:COST_W] <= {3'd0, sad32[index*20+:20]} + {9'd0, term};
    end
    cost64_reg <= {1'b0, sad64} + {9'd0, term};
    sad8_reg <= sad8;
    sad16_reg <= sad16;
    sad32_reg <= sad32;
    sad64_reg <= sad64;
    quarter_reg <= quarter;
    allowed_reg <= allowed;
    vector_x_reg <= vector_x;
    vector_y_reg <= vector_y;
  end

  always @(posedge clk) begin
    if (clear) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= valid;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // One comparator per partition, enabled in the quarter that completes it
  // ---------------------------------------------------------------------------------------------

  reg [COUNT-1:0] best_valid_reg;
  reg [COUNT*COST_W-1:0] best_cost_reg;
  reg [COUNT*22-1:0] best_sad_reg;
  reg [COUNT*9-1:0] best_x_reg;
  reg [COUNT*7-1:0] best_y_reg;

  reg [COUNT-1:0] enable;
  reg [COUNT*COST_W-1:0] cost;
  reg [COUNT*22-1:0] sad;
  reg [2:0] block_x;
  reg [2:0] block_y;
  reg [2:0] edge_index;
  integer pu;

  always @(*) begin
    enable = {COUNT{1'b0}};
    cost = {COUNT * COST_W{1'b0}};
    sad = {COUNT * 22{1'b0}};

    // 64x64, complete in the fourth quarter
    enable[0] = quarter_reg == 2'd3 && allowed_reg[7];
    cost[0+:COST_W] = cost64_reg;
    sad[0+:22] = sad64_reg;

    // 32x32, complete in the second quarter of their half
    for (index = 0; index < 4; index = index + 1) begin
      pu = 1 + index;
      edge_index = {index[0], 2'b11};
      enable[pu] = quarter_reg == {index[1], 1'b1} && allowed_reg[edge_index];
      cost[pu*COST_W+:COST_W] = cost32_reg[index[0]*COST_W+:COST_W];
      sad[pu*22+:22] = {2'd0, sad32_reg[index[0]*20+:20]};
    end

    // 16x16, one row of them per quarter
    for (index = 0; index < 16; index = index + 1) begin
      pu = 5 + index;
      block_x = {1'b0, index[2], index[0]};
      block_y = {1'b0, index[3], index[1]};
      edge_index = {block_x[1:0], 1'b1};
      enable[pu] = quarter_reg == block_y[1:0] && allowed_reg[edge_index];
      cost[pu*COST_W+:COST_W] = cost16_reg[block_x[1:0]*COST_W+:COST_W];
      sad[pu*22+:22] = {4'd0, sad16_reg[block_x[1:0]*18+:18]};
    end

    // 8x8, two rows of them per quarter
    for (index = 0; index < 64; index = index + 1) begin
      pu = 21 + index;
      block_x = {index[4], index[2], index[0]};
      block_y = {index[5], index[3], index[1]};
      edge_index = block_x;
      enable[pu] = quarter_reg == block_y[2:1] && allowed_reg[edge_index];
      cost[pu*COST_W+:COST_W] = cost8_reg[{block_y[0], block_x}*COST_W+:COST_W];
      sad[pu*22+:22] = {6'd0, sad8_reg[{block_y[0], block_x}*16+:16]};
    end
  end

  // A later position replaces the best only with a strictly lower cost
  always @(posedge clk) begin
    for (index = 0; index < COUNT; index = index + 1) begin
      if (clear) begin
        best_valid_reg[index] <= 1'b0;
      end else if (valid_reg && enable[index] && pu_inside[index] &&
          (!best_valid_reg[index] || cost[index*COST_W+:COST_W] < best_cost_reg[index*COST_W+:COST_W])) begin
        best_valid_reg[index] <= 1'b1;
        best_cost_reg[index*COST_W+:COST_W] <= cost[index*COST_W+:COST_W];
        best_sad_reg[index*22+:22] <= sad[index*22+:22];
        best_x_reg[index*9+:9] <= vector_x_reg;
        best_y_reg[index*7+:7] <= vector_y_reg;
      end
    end
  end

  // Words of the partitions, zero without a vector
  genvar word;
  generate
    for (word = 0; word < COUNT; word = word + 1) begin : g_word
      assign words[word*`JV_IMV_W+:`JV_IMV_W] = best_valid_reg[word] ?
          {best_sad_reg[word*22+:22], best_y_reg[word*7+:7], best_x_reg[word*9+:9], 1'b1} :
          {`JV_IMV_W{1'b0}};
    end
  endgenerate

endmodule
