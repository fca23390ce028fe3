// Neighbor lines inside the CTU

module jv_md_lines (
    input  wire           clk,
    input  wire [7:0]     row_wr_en,
    input  wire [4:0]     row_wr_addr,
    input  wire [79:0]    row_wr_data,
    input  wire [7:0]     column_wr_en,
    input  wire [4:0]     column_wr_addr,
    input  wire [79:0]    column_wr_data,
    input  wire           rd_en,
    input  wire [4:0]     row_rd_addr,
    input  wire [4:0]     column_rd_addr,
    output wire [639:0]   row_rd_data,
    output wire [639:0]   column_rd_data
);

  // Rows 4i + 3 and columns 4j + 3 of every plane, one 80-bit lane per 8-sample group. Luma takes addresses
  // 0 to 15, Cb 16 to 23 and Cr 24 to 31 of lanes 0 to 3
  jv_ram_1r1w #(
      .WIDTH       (640),
      .DEPTH       (32),
      .LANES       (8),
      .ALWAYS_MACRO(1)
  ) u_row (
      .clk  (clk),
      .we   (row_wr_en),
      .waddr(row_wr_addr),
      .wdata({8{row_wr_data}}),
      .re   (rd_en),
      .raddr(row_rd_addr),
      .rdata(row_rd_data)
  );

  jv_ram_1r1w #(
      .WIDTH       (640),
      .DEPTH       (32),
      .LANES       (8),
      .ALWAYS_MACRO(1)
  ) u_column (
      .clk  (clk),
      .we   (column_wr_en),
      .waddr(column_wr_addr),
      .wdata({8{column_wr_data}}),
      .re   (rd_en),
      .raddr(column_rd_addr),
      .rdata(column_rd_data)
  );

endmodule
