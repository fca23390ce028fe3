// Reference rows of one refinement center

module jv_ime_strip #(
    parameter ROWS  = 64,
    parameter ROW_W = 800
) (
    input  wire                  clk,
    input  wire                  shift,
    input  wire [     ROW_W-1:0] shift_data,
    output wire [ROWS*ROW_W-1:0] rows
);

  // Rows move up by one and the new row enters at the bottom
  reg [ROWS*ROW_W-1:0] rows_reg;
  always @(posedge clk) begin
    if (shift) begin
      rows_reg <= {shift_data, rows_reg[ROWS*ROW_W-1:ROW_W]};
    end
  end

  assign rows = rows_reg;

endmodule
