// Reference rows of one refinement center

module jv_ime_strip #(
    parameter ROWS  = 64,
    parameter ROW_W = 800
) (
    input  wire                  clk,
    input  wire                  shift,
    input  wire [     ROW_W-1:0] shift_data,
    input  wire                  shift_two,
    input  wire [     ROW_W-1:0] second_data,
    output wire [ROWS*ROW_W-1:0] rows
);

  // Rows move up by one or two and the new rows enter at the bottom, the second one last. Each row is written
  // by its own process to keep every multiplexer one row wide, because Yosys checks a wide one in a time that
  // grows with the square of its width.
  reg [ROWS*ROW_W-1:0] rows_reg;

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire [ROW_W-1:0] one_up;
      wire [ROW_W-1:0] two_up;

      if (row < ROWS - 2) begin : g_inner
        assign one_up = rows_reg[(row+1)*ROW_W+:ROW_W];
        assign two_up = rows_reg[(row+2)*ROW_W+:ROW_W];
      end else if (row == ROWS - 2) begin : g_second_last
        assign one_up = rows_reg[(row+1)*ROW_W+:ROW_W];
        assign two_up = shift_data;
      end else begin : g_last
        assign one_up = shift_data;
        assign two_up = second_data;
      end

      always @(posedge clk) begin
        if (shift_two) begin
          rows_reg[row*ROW_W+:ROW_W] <= two_up;
        end else if (shift) begin
          rows_reg[row*ROW_W+:ROW_W] <= one_up;
        end
      end
    end
  endgenerate

  assign rows = rows_reg;

endmodule
