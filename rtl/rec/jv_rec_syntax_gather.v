// Group flags of one block in scan order, and its last coded group

module jv_rec_syntax_gather #(
    parameter SIDE = 16
) (
    input  wire [SIDE*SIDE-1:0] flags,
    input  wire [3:0]           x4,
    input  wire [3:0]           y4,
    input  wire [2:0]           log2,
    input  wire [1:0]           scan,
    output reg  [63:0]          order,
    output wire [5:0]           last,
    output wire                 any
);

  localparam [1:0] SCAN_HORIZONTAL = 2'd1;

  // Up-right diagonal scan of an 8x8 grid, {y, x} per index
  function [383:0] diag_table;
    input integer size;
    integer sum, row, column, count;
    begin
      diag_table = 384'd0;
      count = 0;
      for (sum = 0; sum < 2 * size - 1; sum = sum + 1) begin
        for (row = 7; row >= 0; row = row - 1) begin
          column = sum - row;
          if (row <= sum && row < size && column < size) begin
            diag_table[6*count+:6] = {row[2:0], column[2:0]};
            count = count + 1;
          end
        end
      end
    end
  endfunction

  localparam [383:0] DIAG8 = diag_table(8);
  localparam [383:0] DIAG4 = diag_table(4);

  // View the plane as 16x16 blocks
  wire [255:0] plane;

  genvar gy, gx;
  generate
    for (gy = 0; gy < 16; gy = gy + 1) begin : g_row
      for (gx = 0; gx < 16; gx = gx + 1) begin : g_column
        if (gx < SIDE && gy < SIDE) begin : g_flag
          assign plane[16*gy+gx] = flags[SIDE*gy+gx];
        end else begin : g_none
          assign plane[16*gy+gx] = 1'b0;
        end
      end
    end
  endgenerate

  reg [3:0] base_x;
  reg [3:0] base_y;
  reg [3:0] group_x;
  reg [3:0] group_y;
  reg [3:0] pos_x;
  reg [3:0] pos_y;
  integer   i;

  // Pick the block's flags in scan order
  always @(*) begin
    order   = 64'd0;
    base_x  = 4'd0;
    base_y  = 4'd0;
    group_x = 4'd0;
    group_y = 4'd0;
    pos_x   = 4'd0;
    pos_y   = 4'd0;
    case (log2)
      3'd2: begin
        order[0] = plane[{y4, x4}];
      end
      3'd3: begin
        base_x = {x4[3:1], 1'b0};
        base_y = {y4[3:1], 1'b0};
        for (i = 0; i < 4; i = i + 1) begin
          group_x  = (scan == SCAN_HORIZONTAL) ? {3'b000, i[0]} : {3'b000, i[1]};
          group_y  = (scan == SCAN_HORIZONTAL) ? {3'b000, i[1]} : {3'b000, i[0]};
          pos_x    = base_x + group_x;
          pos_y    = base_y + group_y;
          order[i] = plane[{pos_y, pos_x}];
        end
      end
      3'd4: begin
        base_x = {x4[3:2], 2'b00};
        base_y = {y4[3:2], 2'b00};
        for (i = 0; i < 16; i = i + 1) begin
          group_x  = {1'b0, DIAG4[6*i+:3]};
          group_y  = {1'b0, DIAG4[6*i+3+:3]};
          pos_x    = base_x + group_x;
          pos_y    = base_y + group_y;
          order[i] = plane[{pos_y, pos_x}];
        end
      end
      default: begin
        base_x = {x4[3], 3'b000};
        base_y = {y4[3], 3'b000};
        for (i = 0; i < 64; i = i + 1) begin
          group_x  = {1'b0, DIAG8[6*i+:3]};
          group_y  = {1'b0, DIAG8[6*i+3+:3]};
          pos_x    = base_x + group_x;
          pos_y    = base_y + group_y;
          order[i] = plane[{pos_y, pos_x}];
        end
      end
    endcase
  end

  // Find the highest coded group, byte first
  reg [7:0] byte_any;
  reg [2:0] high_byte;
  reg [7:0] selected;
  reg [2:0] high_bit;
  integer   k;

  always @(*) begin
    high_byte = 3'd0;
    high_bit  = 3'd0;
    for (k = 0; k < 8; k = k + 1) begin
      byte_any[k] = |order[8*k+:8];
      if (byte_any[k]) begin
        high_byte = k[2:0];
      end
    end
    selected = order[8*high_byte+:8];
    for (k = 0; k < 8; k = k + 1) begin
      if (selected[k]) begin
        high_bit = k[2:0];
      end
    end
  end

  assign last = {high_byte, high_bit};
  assign any  = |byte_any;

endmodule
