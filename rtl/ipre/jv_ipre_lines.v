// Outer reference lines of the 16x16 groups

module jv_ipre_lines (
    input wire clk,

    // Landed block, in z-order
    input wire         block_we,
    input wire [  5:0] block_index,
    input wire [639:0] block_data,

    // Landed neighbor group
    input wire        line_we,
    input wire        line_left,
    input wire [ 4:0] line_group,
    input wire [79:0] line_data,

    // Columns x = 16k - 1 (k = 0 to 3, y = 0 to 63), the above line (x = -1 to 127) and
    // the rows y = 16k - 1 (k = 1 to 3, x = 0 to 63)
    output wire [4*64*10-1:0] columns,
    output wire [ 129*10-1:0] above,
    output wire [3*64*10-1:0] rows
);

  localparam integer SW = 10;

  reg [SW-1:0] column_reg[0:255];
  reg [SW-1:0] above_reg[0:128];
  reg [SW-1:0] row_reg[0:191];

  wire [2:0] block_x = {block_index[4], block_index[2], block_index[0]};
  wire [2:0] block_y = {block_index[5], block_index[3], block_index[1]};

  // Keep the right column and bottom row of blocks that end a 16x16 group inside the CTU
  wire keep_column = block_we && block_x[0] && block_x != 3'd7;
  wire keep_row = block_we && block_y[0] && block_y != 3'd7;
  wire [1:0] column_line = block_x[2:1] + 2'd1;
  wire [1:0] row_line = block_y[2:1];

  integer i;
  always @(posedge clk) begin
    for (i = 0; i < 8; i = i + 1) begin
      if (keep_column) begin
        column_reg[64*column_line+8*block_y+i] <= block_data[SW*(8*i+7)+:SW];
      end
      if (keep_row) begin
        row_reg[64*row_line+8*block_x+i] <= block_data[SW*(56+i)+:SW];
      end
      if (line_we && line_left && line_group < 5'd8) begin
        column_reg[8*line_group+i] <= line_data[SW*i+:SW];
      end
      if (line_we && !line_left && 8 * line_group + i < 129) begin
        above_reg[8*line_group+i] <= line_data[SW*i+:SW];
      end
    end
  end

  genvar k;
  generate
    for (k = 0; k < 256; k = k + 1) begin : g_column
      assign columns[SW*k+:SW] = column_reg[k];
    end
    for (k = 0; k < 129; k = k + 1) begin : g_above
      assign above[SW*k+:SW] = above_reg[k];
    end
    for (k = 0; k < 192; k = k + 1) begin : g_row
      assign rows[SW*k+:SW] = row_reg[k];
    end
  endgenerate

endmodule
