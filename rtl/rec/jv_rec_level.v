// RECON level writes

`include "jv_defs.vh"

module jv_rec_level (
    input  wire           clk,
    input  wire           rst_n,
    input  wire           flush,

    // Position of each component's TU in flight, in its plane
    input  wire [3*6-1:0] tu_x,
    input  wire [3*6-1:0] tu_y,

    // Quantized beats of engine B, columns of the block
    input  wire           beat_valid,
    input  wire [511:0]   beat_level,
    input  wire [1:0]     beat_size,
    input  wire           beat_last,
    input  wire [1:0]     beat_comp,

    // 4x4 blocks
    input  wire           block_valid,
    input  wire [255:0]   block_level,
    input  wire [1:0]     block_comp,

    // Level store
    output wire           lv_wr_en,
    output wire [1:0]     lv_wr_comp,
    output wire [3:0]     lv_wr_x4,
    output wire [3:0]     lv_wr_y4,
    output wire [255:0]   lv_wr_data,

    output wire [2:0]     written_valid,
    output wire [3:0]     block_count,
    output wire           idle
);

  // Group metadata: component, position, block count and last flag, placed above 2,048 bits of levels
  localparam M_COMP   = 0;
  localparam M_X4     = 2;
  localparam M_Y4     = 6;
  localparam M_BLOCKS = 10;
  localparam M_LAST   = 14;
  localparam META_W   = 15;
  localparam GROUP_W  = 2048 + META_W;

  // Block entry: component, position and 256 bits of levels
  localparam B_COMP  = 0;
  localparam B_X4    = 2;
  localparam B_Y4    = 6;
  localparam B_DATA  = 10;
  localparam BLOCK_W = B_DATA + 256;

  // Gather four columns of the block into 4x4 blocks
  reg  [4:0]        beat_reg;
  reg  [2047:0]     fill_word;
  reg               push_reg;
  reg  [META_W-1:0] push_meta_reg;

  wire [1:0] group_beat = (beat_size == 2'd3) ? beat_reg[1:0] : (beat_size == 2'd2) ? {1'b0, beat_reg[0]} : 2'd0;
  wire [2:0] group_index = (beat_size == 2'd3) ? beat_reg[4:2] : (beat_size == 2'd2) ? beat_reg[3:1] : beat_reg[2:0];
  wire group_done = (beat_size == 2'd3) ? (beat_reg[1:0] == 2'd3) : (beat_size == 2'd2) ? beat_reg[0] : 1'b1;
  wire [3:0] blocks = (beat_size == 2'd3) ? 4'd8 : (beat_size == 2'd2) ? 4'd4 : 4'd2;
  wire [5:0] comp_x = tu_x[6*beat_comp+:6];
  wire [5:0] comp_y = tu_y[6*beat_comp+:6];

  // Lane of each level of the group for the beat size, and whether this beat carries it
  reg [127:0]  fill_enable;
  reg [2047:0] fill_data;
  integer row4;
  integer index;
  integer lane;

  always @(*) begin
    fill_enable = 128'd0;
    fill_data = 2048'd0;
    for (row4 = 0; row4 < 8; row4 = row4 + 1) begin
      for (index = 0; index < 16; index = index + 1) begin
        case (beat_size)
          2'd3: begin
            lane = 4 * row4 + index / 4;
            fill_enable[16*row4+index] = (index[1:0] == group_beat);
          end
          2'd2: begin
            lane = 16 * (index % 2) + 4 * (row4 % 4) + index / 4;
            fill_enable[16*row4+index] = (row4 < 4) && ({1'b0, index[1]} == group_beat);
          end
          default: begin
            lane = 8 * (index % 4) + 4 * (row4 % 2) + index / 4;
            fill_enable[16*row4+index] = (row4 < 2);
          end
        endcase
        fill_data[256*row4+16*index+:16] = beat_level[16*lane+:16];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_reg <= 5'd0;
      push_reg <= 1'b0;
    end else begin
      push_reg <= beat_valid && group_done;
      if (beat_valid) begin
        beat_reg <= beat_last ? 5'd0 : beat_reg + 1'b1;
      end
    end
  end

  genvar level;
  generate
    for (level = 0; level < 128; level = level + 1) begin : g_fill
      always @(posedge clk) begin
        if (beat_valid && fill_enable[level]) begin
          fill_word[16*level+:16] <= fill_data[16*level+:16];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (beat_valid && group_done) begin
      push_meta_reg[M_COMP+:2]   <= beat_comp;
      push_meta_reg[M_X4+:4]     <= comp_x[5:2] + {1'b0, group_index};
      push_meta_reg[M_Y4+:4]     <= comp_y[5:2];
      push_meta_reg[M_BLOCKS+:4] <= blocks;
      push_meta_reg[M_LAST]      <= beat_last;
    end
  end

  // Whole groups queue for the level store
  wire               group_valid;
  wire [GROUP_W-1:0] group_head;
  wire [5:0]         group_count;
  wire               group_full;
  reg  [2:0]         drain_reg;

  wire [3:0] head_blocks = group_head[2048+M_BLOCKS+:4];
  wire group_write = group_valid;
  wire group_end = group_write && ({1'b0, drain_reg} == head_blocks - 4'd1);

  jv_rec_fifo #(
      .WIDTH  (GROUP_W),
      .DEPTH  (8),
      .COUNT_W(6)
  ) u_groups (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push      (push_reg),
      .push_data ({push_meta_reg, fill_word}),
      .pop       (group_end),
      .head_valid(group_valid),
      .head_data (group_head),
      .count     (group_count),
      .full      (group_full)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      drain_reg <= 3'd0;
    end else if (group_write) begin
      drain_reg <= group_end ? 3'd0 : drain_reg + 1'b1;
    end
  end

  // 4x4 blocks take the store when no group is draining
  wire               block_head_valid;
  wire [BLOCK_W-1:0] block_head;
  wire               block_full;
  wire               block_write = block_head_valid && !group_write;
  wire [5:0]         block_x = tu_x[6*block_comp+:6];
  wire [5:0]         block_y = tu_y[6*block_comp+:6];
  wire [BLOCK_W-1:0] block_entry;

  assign block_entry[B_COMP+:2]   = block_comp;
  assign block_entry[B_X4+:4]     = block_x[5:2];
  assign block_entry[B_Y4+:4]     = block_y[5:2];
  assign block_entry[B_DATA+:256] = block_level;

  jv_rec_regfifo #(
      .WIDTH(BLOCK_W),
      .DEPTH(8)
  ) u_blocks (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push      (block_valid),
      .push_data (block_entry),
      .pop       (block_write),
      .head_valid(block_head_valid),
      .head_data (block_head),
      .count     (block_count),
      .full      (block_full)
  );

  // Drive the level store port
  wire [1:0] head_comp = group_write ? group_head[2048+M_COMP+:2] : block_head[B_COMP+:2];

  assign lv_wr_en      = group_write || block_write;
  assign lv_wr_comp    = head_comp;
  assign lv_wr_x4      = group_write ? group_head[2048+M_X4+:4] : block_head[B_X4+:4];
  assign lv_wr_y4      = group_write ? group_head[2048+M_Y4+:4] + {1'b0, drain_reg} : block_head[B_Y4+:4];
  assign lv_wr_data    = group_write ? group_head[256*drain_reg+:256] : block_head[B_DATA+:256];
  assign written_valid = {3{(group_end && group_head[2048+M_LAST]) || block_write}}
                         & {head_comp == 2'd2, head_comp == 2'd1, head_comp == 2'd0};
  assign idle          = !push_reg && !group_valid && !block_head_valid;

  wire unused_ok = &{1'b0, group_count, group_full, block_full, comp_x[1:0], comp_y[1:0], block_x[1:0], block_y[1:0]};

endmodule
