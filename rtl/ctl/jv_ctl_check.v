// Frame command check

`include "jv_defs.vh"

module jv_ctl_check (
    input  wire [   `JV_DIM_W-1:0] width,
    input  wire [   `JV_DIM_W-1:0] height,
    input  wire                    inter,
    input  wire                    ten_bit,
    input  wire                    refresh,
    input  wire [             5:0] refresh_column,
    input  wire [             3:0] refresh_width,
    input  wire [    `JV_QP_W-1:0] qp,
    input  wire [             4:0] src_luma_low,
    input  wire [             4:0] src_chroma_low,
    input  wire [             4:0] ref_luma_low,
    input  wire [             4:0] ref_chroma_low,
    input  wire [             4:0] rec_luma_low,
    input  wire [             4:0] rec_chroma_low,
    input  wire [             4:0] side_low,
    input  wire [`JV_STRIDE_W-1:0] src_luma_stride,
    input  wire [`JV_STRIDE_W-1:0] src_chroma_stride,
    input  wire [`JV_STRIDE_W-1:0] ref_luma_stride,
    input  wire [`JV_STRIDE_W-1:0] ref_chroma_stride,
    input  wire [`JV_STRIDE_W-1:0] rec_luma_stride,
    input  wire [`JV_STRIDE_W-1:0] rec_chroma_stride,
    output wire                    valid
);

  localparam [`JV_DIM_W-1:0] DIM_MIN = 12'd16;
  localparam [`JV_DIM_W-1:0] WIDTH_MAX = `JV_MAX_WIDTH;
  localparam [`JV_DIM_W-1:0] HEIGHT_MAX = `JV_MAX_HEIGHT;
  localparam [`JV_QP_W-1:0] QP_MAX = 7'sd51;
  localparam [`JV_QP_W-1:0] QP_MIN_10 = -7'sd12;

  // Check the picture size
  wire width_ok = width[2:0] == 3'd0 && width >= DIM_MIN && width <= WIDTH_MAX;
  wire height_ok = height[2:0] == 3'd0 && height >= DIM_MIN && height <= HEIGHT_MAX;

  // Check the slice QP against the bit depth
  wire qp_positive_ok = !qp[`JV_QP_W-1] && qp <= QP_MAX;
  wire qp_negative_ok = qp[`JV_QP_W-1] && ten_bit && qp >= QP_MIN_10;
  wire qp_ok = qp_positive_ok || qp_negative_ok;

  // Check base alignment and stride size
  wire [`JV_STRIDE_W-1:0] line_bytes = ten_bit ? {3'd0, width, 1'b0} : {4'd0, width};

  function stride_ok;
    input [`JV_STRIDE_W-1:0] stride;
    input [`JV_STRIDE_W-1:0] bytes;
    begin
      stride_ok = stride[4:0] == 5'd0 && stride >= bytes;
    end
  endfunction

  wire planes_ok = src_luma_low == 5'd0 && src_chroma_low == 5'd0 &&
                   rec_luma_low == 5'd0 && rec_chroma_low == 5'd0 && side_low == 5'd0 &&
                   stride_ok(
      src_luma_stride, line_bytes
  ) && stride_ok(
      src_chroma_stride, line_bytes
  ) && stride_ok(
      rec_luma_stride, line_bytes
  ) && stride_ok(
      rec_chroma_stride, line_bytes
  );

  wire reference_ok = !inter || (ref_luma_low == 5'd0 && ref_chroma_low == 5'd0 && stride_ok(
      ref_luma_stride, line_bytes
  ) && stride_ok(
      ref_chroma_stride, line_bytes
  ));

  // Check the refresh column
  wire refresh_ok = !refresh || ({refresh_column, 6'd0} < width && refresh_width != 4'd0);

  assign valid = width_ok && height_ok && qp_ok && planes_ok && reference_ok && refresh_ok;

endmodule
