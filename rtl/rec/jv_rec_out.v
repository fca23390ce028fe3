// RECON reconstruction writes

`include "jv_defs.vh"

module jv_rec_out (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  flush,

    // Position of each component's TU in flight, in its plane
    input  wire [3*6-1:0]        tu_x,
    input  wire [3*6-1:0]        tu_y,

    // Reconstructed beats of engine B
    input  wire                  beat_valid,
    input  wire [319:0]          beat_data,
    input  wire [1:0]            beat_comp,
    input  wire [2:0]            beat_log2,
    input  wire [4:0]            beat_index,

    // Reconstructed 4x4 blocks
    input  wire                  block_valid,
    input  wire [159:0]          block_data,
    input  wire [1:0]            block_comp,

    // Recon-out write port
    output wire                  ro_wr_en,
    output wire [1:0]            ro_wr_plane,
    output wire [5:0]            ro_wr_y,
    output wire [1:0]            ro_wr_x16,
    output wire [15:0]           ro_wr_mask,
    output wire [16*10-1:0]      ro_wr_data,

    output wire [2:0]            block_count,
    output wire                  idle
);

  // Queue entries: component, x and y, then the beat's size, index and samples or the block's samples
  localparam E_COMP  = 0;
  localparam E_X     = 2;
  localparam E_Y     = 8;
  localparam E_LOG2  = 14;
  localparam E_BEAT  = 17;
  localparam E_BEAT_DATA  = 22;
  localparam E_BLOCK_DATA = 14;
  localparam BEAT_W  = E_BEAT_DATA + 320;
  localparam BLOCK_W = E_BLOCK_DATA + 160;

  // Queue beats and blocks; beats go first because engine B has no backpressure
  wire               beat_head_valid;
  wire [BEAT_W-1:0]  beat_head;
  wire               block_head_valid;
  wire [BLOCK_W-1:0] block_head;
  reg  [1:0]         beat_part_reg;
  reg  [1:0]         block_part_reg;

  wire [5:0] beat_x = tu_x[6*beat_comp+:6];
  wire [5:0] beat_y = tu_y[6*beat_comp+:6];
  wire [5:0] block_x = tu_x[6*block_comp+:6];
  wire [5:0] block_y = tu_y[6*block_comp+:6];

  wire [1:0]   head_comp = beat_head[E_COMP+:2];
  wire [5:0]   head_x = beat_head[E_X+:6];
  wire [5:0]   head_y = beat_head[E_Y+:6];
  wire [2:0]   head_log2 = beat_head[E_LOG2+:3];
  wire [4:0]   head_beat = beat_head[E_BEAT+:5];
  wire [319:0] head_data = beat_head[E_BEAT_DATA+:320];

  wire [BEAT_W-1:0]  beat_entry;
  wire [BLOCK_W-1:0] block_entry;

  assign beat_entry[E_COMP+:2]        = beat_comp;
  assign beat_entry[E_X+:6]           = beat_x;
  assign beat_entry[E_Y+:6]           = beat_y;
  assign beat_entry[E_LOG2+:3]        = beat_log2;
  assign beat_entry[E_BEAT+:5]        = beat_index;
  assign beat_entry[E_BEAT_DATA+:320] = beat_data;

  assign block_entry[E_COMP+:2]         = block_comp;
  assign block_entry[E_X+:6]            = block_x;
  assign block_entry[E_Y+:6]            = block_y;
  assign block_entry[E_BLOCK_DATA+:160] = block_data;
  wire [1:0]   head_parts = (head_log2 == 3'd3) ? 2'd3 : 2'd1;

  wire [3:0] beat_count;
  wire       beat_full;
  wire       block_full;
  wire unused_flags = &{1'b0, beat_count, beat_full, block_full};

  wire beat_write = beat_head_valid;
  wire beat_end = beat_write && (beat_part_reg == head_parts);
  wire block_write = block_head_valid && !beat_write;
  wire block_end = block_write && (block_part_reg == 2'd3);

  jv_rec_regfifo #(
      .WIDTH(BEAT_W),
      .DEPTH(8)
  ) u_beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push      (beat_valid),
      .push_data (beat_entry),
      .pop       (beat_end),
      .head_valid(beat_head_valid),
      .head_data (beat_head),
      .count     (beat_count),
      .full      (beat_full)
  );

  jv_rec_regfifo #(
      .WIDTH(BLOCK_W),
      .DEPTH(4)
  ) u_blocks (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push      (block_valid),
      .push_data (block_entry),
      .pop       (block_end),
      .head_valid(block_head_valid),
      .head_data (block_head),
      .count     (block_count),
      .full      (block_full)
  );

  // A block write can pause for beats, so each queue keeps its own row count
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_part_reg  <= 2'd0;
      block_part_reg <= 2'd0;
    end else begin
      if (beat_write) begin
        beat_part_reg <= beat_end ? 2'd0 : beat_part_reg + 1'b1;
      end
      if (block_write) begin
        block_part_reg <= block_end ? 2'd0 : block_part_reg + 1'b1;
      end
    end
  end

  // Write one row segment a cycle
  reg [1:0]   plane;
  reg [5:0]   row;
  reg [1:0]   x16;
  reg [15:0]  mask;
  reg [159:0] data;
  integer i;

  always @(*) begin
    plane = 2'd0;
    row   = 6'd0;
    x16   = 2'd0;
    mask  = 16'd0;
    data  = 160'd0;
    if (beat_write) begin
      plane = head_comp;
      case (head_log2)
        3'd5: begin
          row  = head_y + {1'b0, head_beat};
          x16  = head_x[5:4] + {1'b0, beat_part_reg[0]};
          mask = 16'hffff;
          data = head_data[160*beat_part_reg[0]+:160];
        end
        3'd4: begin
          row  = head_y + {head_beat[3:0], 1'b0} + {5'd0, beat_part_reg[0]};
          x16  = head_x[5:4];
          mask = 16'hffff;
          data = head_data[160*beat_part_reg[0]+:160];
        end
        default: begin
          row  = head_y + {1'b0, head_beat[2:0], 2'b00} + {4'd0, beat_part_reg};
          x16  = head_x[5:4];
          mask = head_x[3] ? 16'hff00 : 16'h00ff;
          for (i = 0; i < 8; i = i + 1) begin
            data[10*(8*head_x[3]+i)+:10] = head_data[10*(8*beat_part_reg+i)+:10];
          end
        end
      endcase
    end else if (block_write) begin
      plane = block_head[E_COMP+:2];
      row   = block_head[E_Y+:6] + {4'd0, block_part_reg};
      x16   = block_head[E_X+4+:2];
      mask  = 16'h000f << {block_head[E_X+2+:2], 2'b00};
      for (i = 0; i < 4; i = i + 1) begin
        data[10*(4*block_head[E_X+2+:2]+i)+:10] = block_head[E_BLOCK_DATA+10*(4*block_part_reg+i)+:10];
      end
    end
  end

  assign ro_wr_en    = beat_write || block_write;
  assign ro_wr_plane = plane;
  assign ro_wr_y     = row;
  assign ro_wr_x16   = x16;
  assign ro_wr_mask  = mask;
  assign ro_wr_data  = data;
  assign idle        = !beat_head_valid && !block_head_valid;

  wire unused_bits = &{1'b0, head_x[2:0]};

endmodule
