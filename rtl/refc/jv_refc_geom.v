// Window column geometry

`include "jv_defs.vh"

module jv_refc_geom (
    input  wire [`JV_CTU_ROW_W-1:0] row,
    input  wire [`JV_CTU_COL_W-1:0] col,
    input  wire [    `JV_DIM_W-1:0] width,
    input  wire [    `JV_DIM_W-1:0] height,
    input  wire                     ten_bit,
    output wire [    `JV_DIM_W-1:0] luma_first_y,
    output wire [              7:0] luma_rows,
    output wire [              7:0] luma_first_k,
    output wire [              7:0] luma_last_k,
    output wire [    `JV_DIM_W-1:0] chroma_first_y,
    output wire [              7:0] chroma_rows,
    output wire [              7:0] chroma_first_k,
    output wire [              7:0] chroma_last_k,
    output wire [              6:0] inside_width,
    output wire [              2:0] beats
);

  localparam DW = `JV_DIM_W;

  wire        top = row == {`JV_CTU_ROW_W{1'b0}};
  wire [DW:0] luma_y0 = {1'b0, row, 6'd0};
  wire [DW:0] chroma_y0 = {2'b0, row, 5'd0};

  // Clip the luma rows to the picture
  wire [DW:0] luma_window_last = luma_y0 + 13'd114;
  wire [DW:0] luma_picture_last = {1'b0, height} - 13'd1;
  wire [DW:0] luma_last_y = (luma_window_last < luma_picture_last) ? luma_window_last : luma_picture_last;
  wire [DW:0] luma_start = top ? {(DW + 1) {1'b0}} : luma_y0 - 13'd51;
  wire [DW:0] luma_count = luma_last_y - luma_start + 13'd1;

  // Clip the chroma rows to the picture
  wire [DW:0] chroma_window_last = chroma_y0 + 13'd56;
  wire [DW:0] chroma_picture_last = {2'b0, height[DW-1:1]} - 13'd1;
  wire [DW:0] chroma_last_y = (chroma_window_last < chroma_picture_last) ? chroma_window_last : chroma_picture_last;
  wire [DW:0] chroma_start = top ? {(DW + 1) {1'b0}} : chroma_y0 - 13'd25;
  wire [DW:0] chroma_count = chroma_last_y - chroma_start + 13'd1;

  // Measure the column width inside the picture
  wire [DW:0] columns_left = {1'b0, width} - {1'b0, col, 6'd0};
  wire [ 6:0] inside_count = (columns_left >= 13'd64) ? 7'd64 : columns_left[6:0];
  wire [ 6:0] inside_round = inside_count + (ten_bit ? 7'd15 : 7'd31);

  wire        unused_bits = &{1'b0, luma_count[DW:8], chroma_count[DW:8], inside_round[3:0]};

  assign luma_first_y   = luma_start[DW-1:0];
  assign luma_rows      = luma_count[7:0];
  assign luma_first_k   = top ? 8'd51 : 8'd0;
  assign luma_last_k    = luma_first_k + luma_count[7:0] - 8'd1;
  assign chroma_first_y = chroma_start[DW-1:0];
  assign chroma_rows    = chroma_count[7:0];
  assign chroma_first_k = top ? 8'd25 : 8'd0;
  assign chroma_last_k  = chroma_first_k + chroma_count[7:0] - 8'd1;
  assign inside_width   = inside_count;
  assign beats          = ten_bit ? inside_round[6:4] : {1'b0, inside_round[6:5]};

endmodule
