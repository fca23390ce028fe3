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

  // Rows move up by one or two and the new rows enter at the bottom, the second one last
  reg [ROWS*ROW_W-1:0] rows_reg;
  always @(posedge clk) begin
    if (shift_two) begin
      rows_reg <= {second_data, shift_data, rows_reg[ROWS*ROW_W-1:2*ROW_W]};
    end else if (shift) begin
      rows_reg <= {shift_data, rows_reg[ROWS*ROW_W-1:ROW_W]};
    end
  end

  assign rows = rows_reg;

endmodule
