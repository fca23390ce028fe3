// Difference array and partition SADs of the refinement

module jv_ime_sad (
    input wire clk,

    // Source luma, one 8x8 block a write
    input wire         source_we,
    input wire [  2:0] source_block_x,
    input wire [  2:0] source_block_y,
    input wire [639:0] source_data,

    // Reference rows of both centers
    input wire [64*800-1:0] strip0_rows,
    input wire [64*800-1:0] strip1_rows,

    // Position issue: center, quarter of the CTU and column offset 0 to 16
    input wire       issue,
    input wire       issue_center,
    input wire [1:0] issue_quarter,
    input wire [4:0] issue_offset,

    // Sums of the quarter six cycles after the issue
    output wire [16*16-1:0] sad8,
    output wire [  4*18-1:0] sad16,
    output wire [  2*20-1:0] sad32,
    output wire [      21:0] sad64
);

  localparam integer SAMPLE_W = 10;
  localparam integer LANES = 16;
  localparam integer WIDE = 68;
  localparam integer STRIP_W = 80;

  integer row;
  integer column;
  integer block;

  // ---------------------------------------------------------------------------------------------
  // Source store, four quarters of 16 rows
  // ---------------------------------------------------------------------------------------------

  reg [64*64*SAMPLE_W-1:0] source_reg;

  genvar block_row;
  genvar block_column;
  genvar line;
  generate
    for (block_row = 0; block_row < 8; block_row = block_row + 1) begin : g_block_row
      for (block_column = 0; block_column < 8; block_column = block_column + 1) begin : g_block_column
        wire hit = source_we && source_block_y == block_row && source_block_x == block_column;
        for (line = 0; line < 8; line = line + 1) begin : g_line
          always @(posedge clk) begin
            if (hit) begin
              source_reg[((8*block_row+line)*64+8*block_column)*SAMPLE_W+:8*SAMPLE_W] <=
                  source_data[8*line*SAMPLE_W+:8*SAMPLE_W];
            end
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Stage 1: quarter rows of the source, and the reference rows at a multiple of four columns
  // ---------------------------------------------------------------------------------------------

  reg [LANES*64*SAMPLE_W-1:0] source_lane_reg;
  reg [LANES*WIDE*SAMPLE_W-1:0] reference_lane_reg;
  reg [1:0] fine_reg;
  reg [1:0] quarter1_reg;
  reg [1:0] quarter2_reg;
  reg [1:0] quarter3_reg;
  reg [1:0] quarter4_reg;
  reg [1:0] quarter5_reg;
  reg [5:1] valid_reg;

  localparam integer QUARTER_BITS = LANES * STRIP_W * SAMPLE_W;
  localparam integer SOURCE_QUARTER_BITS = LANES * 64 * SAMPLE_W;

  // Quarter rows of the chosen center
  reg [QUARTER_BITS-1:0] quarter_rows;
  reg [SOURCE_QUARTER_BITS-1:0] source_rows;
  always @(*) begin
    case ({issue_center, issue_quarter})
      3'd0: quarter_rows = strip0_rows[0*QUARTER_BITS+:QUARTER_BITS];
      3'd1: quarter_rows = strip0_rows[1*QUARTER_BITS+:QUARTER_BITS];
      3'd2: quarter_rows = strip0_rows[2*QUARTER_BITS+:QUARTER_BITS];
      3'd3: quarter_rows = strip0_rows[3*QUARTER_BITS+:QUARTER_BITS];
      3'd4: quarter_rows = strip1_rows[0*QUARTER_BITS+:QUARTER_BITS];
      3'd5: quarter_rows = strip1_rows[1*QUARTER_BITS+:QUARTER_BITS];
      3'd6: quarter_rows = strip1_rows[2*QUARTER_BITS+:QUARTER_BITS];
      default: quarter_rows = strip1_rows[3*QUARTER_BITS+:QUARTER_BITS];
    endcase
    case (issue_quarter)
      2'd0: source_rows = source_reg[0*SOURCE_QUARTER_BITS+:SOURCE_QUARTER_BITS];
      2'd1: source_rows = source_reg[1*SOURCE_QUARTER_BITS+:SOURCE_QUARTER_BITS];
      2'd2: source_rows = source_reg[2*SOURCE_QUARTER_BITS+:SOURCE_QUARTER_BITS];
      default: source_rows = source_reg[3*SOURCE_QUARTER_BITS+:SOURCE_QUARTER_BITS];
    endcase
  end

  // Columns from a multiple of four
  reg [LANES*WIDE*SAMPLE_W-1:0] reference_lane_next;
  always @(*) begin
    for (row = 0; row < LANES; row = row + 1) begin
      case (issue_offset[4:2])
        3'd0: reference_lane_next[row*WIDE*SAMPLE_W+:WIDE*SAMPLE_W] =
            quarter_rows[(row*STRIP_W+0)*SAMPLE_W+:WIDE*SAMPLE_W];
        3'd1: reference_lane_next[row*WIDE*SAMPLE_W+:WIDE*SAMPLE_W] =
            quarter_rows[(row*STRIP_W+4)*SAMPLE_W+:WIDE*SAMPLE_W];
        3'd2: reference_lane_next[row*WIDE*SAMPLE_W+:WIDE*SAMPLE_W] =
            quarter_rows[(row*STRIP_W+8)*SAMPLE_W+:WIDE*SAMPLE_W];
        3'd3: reference_lane_next[row*WIDE*SAMPLE_W+:WIDE*SAMPLE_W] =
            quarter_rows[(row*STRIP_W+12)*SAMPLE_W+:WIDE*SAMPLE_W];

        // Offset 16 needs no finer shift, so the four spare columns are zero
        default: reference_lane_next[row*WIDE*SAMPLE_W+:WIDE*SAMPLE_W] =
            {{(WIDE - 64) * SAMPLE_W{1'b0}}, quarter_rows[(row*STRIP_W+16)*SAMPLE_W+:64*SAMPLE_W]};
      endcase
    end
  end

  always @(posedge clk) begin
    source_lane_reg <= source_rows;
    reference_lane_reg <= reference_lane_next;
    fine_reg <= issue_offset[1:0];
    quarter1_reg <= issue_quarter;
    valid_reg[1] <= issue;
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: absolute differences
  // ---------------------------------------------------------------------------------------------

  reg [LANES*64*SAMPLE_W-1:0] diff_reg;
  reg [LANES*64*SAMPLE_W-1:0] diff_next;
  reg [SAMPLE_W-1:0] source_sample;
  reg [SAMPLE_W-1:0] reference_sample;
  always @(*) begin
    for (row = 0; row < LANES; row = row + 1) begin
      for (column = 0; column < 64; column = column + 1) begin
        source_sample = source_lane_reg[(row*64+column)*SAMPLE_W+:SAMPLE_W];
        case (fine_reg)
          2'd0: reference_sample = reference_lane_reg[(row*WIDE+column+0)*SAMPLE_W+:SAMPLE_W];
          2'd1: reference_sample = reference_lane_reg[(row*WIDE+column+1)*SAMPLE_W+:SAMPLE_W];
          2'd2: reference_sample = reference_lane_reg[(row*WIDE+column+2)*SAMPLE_W+:SAMPLE_W];
          default: reference_sample = reference_lane_reg[(row*WIDE+column+3)*SAMPLE_W+:SAMPLE_W];
        endcase
        if (source_sample >= reference_sample) begin
          diff_next[(row*64+column)*SAMPLE_W+:SAMPLE_W] = source_sample - reference_sample;
        end else begin
          diff_next[(row*64+column)*SAMPLE_W+:SAMPLE_W] = reference_sample - source_sample;
        end
      end
    end
  end

  always @(posedge clk) begin
    diff_reg <= diff_next;
    quarter2_reg <= quarter1_reg;
    valid_reg[2] <= valid_reg[1];
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 3: eight-sample row sums of every block column
  // ---------------------------------------------------------------------------------------------

  reg [LANES*8*13-1:0] row_sum_reg;
  reg [LANES*8*13-1:0] row_sum_next;
  always @(*) begin
    for (row = 0; row < LANES; row = row + 1) begin
      for (block = 0; block < 8; block = block + 1) begin
        row_sum_next[(row*8+block)*13+:13] = 13'd0;
        for (column = 0; column < 8; column = column + 1) begin
          row_sum_next[(row*8+block)*13+:13] = row_sum_next[(row*8+block)*13+:13] +
              {3'd0, diff_reg[(row*64+8*block+column)*SAMPLE_W+:SAMPLE_W]};
        end
      end
    end
  end

  always @(posedge clk) begin
    row_sum_reg <= row_sum_next;
    quarter3_reg <= quarter2_reg;
    valid_reg[3] <= valid_reg[2];
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 4: 8x8 sums, upper half of the lanes in the first eight
  // ---------------------------------------------------------------------------------------------

  reg [16*16-1:0] sad8_reg;
  reg [16*16-1:0] sad8_next;
  integer half;
  always @(*) begin
    for (half = 0; half < 2; half = half + 1) begin
      for (block = 0; block < 8; block = block + 1) begin
        sad8_next[(half*8+block)*16+:16] = 16'd0;
        for (row = 0; row < 8; row = row + 1) begin
          sad8_next[(half*8+block)*16+:16] = sad8_next[(half*8+block)*16+:16] +
              {3'd0, row_sum_reg[((8*half+row)*8+block)*13+:13]};
        end
      end
    end
  end

  always @(posedge clk) begin
    sad8_reg <= sad8_next;
    quarter4_reg <= quarter3_reg;
    valid_reg[4] <= valid_reg[3];
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 5: 16x16 sums, with the 8x8 sums kept alongside
  // ---------------------------------------------------------------------------------------------

  reg [16*16-1:0] sad8_out_reg;
  reg [4*18-1:0] sad16_reg;
  always @(posedge clk) begin
    for (block = 0; block < 4; block = block + 1) begin
      sad16_reg[block*18+:18] <= {2'd0, sad8_reg[(2*block)*16+:16]} +
          {2'd0, sad8_reg[(2*block+1)*16+:16]} + {2'd0, sad8_reg[(8+2*block)*16+:16]} +
          {2'd0, sad8_reg[(8+2*block+1)*16+:16]};
    end
    sad8_out_reg <= sad8_reg;
    quarter5_reg <= quarter4_reg;
    valid_reg[5] <= valid_reg[4];
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 6: 32x32 over two quarters and 64x64 over four
  // ---------------------------------------------------------------------------------------------

  reg [16*16-1:0] sad8_final_reg;
  reg [4*18-1:0] sad16_final_reg;
  reg [2*20-1:0] sad32_acc_reg;
  reg [2*20-1:0] sad32_final_reg;
  reg [21:0] sad64_acc_reg;
  reg [21:0] sad64_final_reg;

  wire [19:0] pair0 = {2'd0, sad16_reg[0+:18]} + {2'd0, sad16_reg[18+:18]};
  wire [19:0] pair1 = {2'd0, sad16_reg[36+:18]} + {2'd0, sad16_reg[54+:18]};
  wire [21:0] quad = {2'd0, pair0} + {2'd0, pair1};
  wire first_half = !quarter5_reg[0];
  wire first_quarter = quarter5_reg == 2'd0;

  always @(posedge clk) begin
    sad8_final_reg <= sad8_out_reg;
    sad16_final_reg <= sad16_reg;
    if (valid_reg[5] && first_half) begin
      sad32_acc_reg <= {pair1, pair0};
    end
    sad32_final_reg <= {sad32_acc_reg[20+:20] + pair1, sad32_acc_reg[0+:20] + pair0};
    if (valid_reg[5]) begin
      sad64_acc_reg <= first_quarter ? quad : sad64_acc_reg + quad;
    end
    sad64_final_reg <= sad64_acc_reg + quad;
  end

  assign sad8  = sad8_final_reg;
  assign sad16 = sad16_final_reg;
  assign sad32 = sad32_final_reg;
  assign sad64 = sad64_final_reg;

endmodule
