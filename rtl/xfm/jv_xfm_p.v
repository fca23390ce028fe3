// Coefficient order permutation
`include "jv_defs.vh"

module jv_xfm_p #(
    parameter W        = 16,
    parameter TO_UNITS = 0
) (
    input  wire [ `JV_XFM_SIZE_W-1:0] size,
    input  wire                       dst,
    input  wire [`JV_XFM_LANES*W-1:0] in_data,
    output reg  [`JV_XFM_LANES*W-1:0] out_data
);

  localparam LANES = `JV_XFM_LANES;

  // Find the block lane of coefficient k. Odd k comes from the R block, even k from the half-size vector
  function integer unit_lane(input integer points, input integer k);
    integer size_left;
    integer index;
    integer found;
    begin
      size_left = points;
      index = k;
      found = -1;
      while (found < 0) begin
        if (size_left == 2) found = index;
        else if (index % 2 == 1) found = size_left / 2 + (index - 1) / 2;
        else begin
          index = index / 2;
          size_left = size_left / 2;
        end
      end
      unit_lane = found;
    end
  endfunction

  // Reorder inverse DST lanes as (0, 3, 1, 2), since D transposed is D with inputs and outputs so ordered
  function integer dst_lane(input integer k);
    begin
      case (k)
        1: dst_lane = 3;
        2: dst_lane = 1;
        3: dst_lane = 2;
        default: dst_lane = 0;
      endcase
    end
  endfunction

  genvar lane;

  wire [LANES*W-1:0] order_32;
  wire [LANES*W-1:0] order_16;
  wire [LANES*W-1:0] order_8;
  wire [LANES*W-1:0] order_4;
  wire [LANES*W-1:0] order_dst;

  for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
    localparam BASE_32 = lane - lane % 32;
    localparam BASE_16 = lane - lane % 16;
    localparam BASE_8 = lane - lane % 8;
    localparam BASE_4 = lane - lane % 4;

    if (TO_UNITS) begin : g_scatter
      assign order_32[(BASE_32+unit_lane(32, lane%32))*W+:W] = in_data[lane*W+:W];
      assign order_16[(BASE_16+unit_lane(16, lane%16))*W+:W] = in_data[lane*W+:W];
      assign order_8[(BASE_8+unit_lane(8, lane%8))*W+:W] = in_data[lane*W+:W];
      assign order_4[(BASE_4+unit_lane(4, lane%4))*W+:W] = in_data[lane*W+:W];
    end else begin : g_gather
      assign order_32[lane*W+:W] = in_data[(BASE_32+unit_lane(32, lane%32))*W+:W];
      assign order_16[lane*W+:W] = in_data[(BASE_16+unit_lane(16, lane%16))*W+:W];
      assign order_8[lane*W+:W]  = in_data[(BASE_8+unit_lane(8, lane%8))*W+:W];
      assign order_4[lane*W+:W]  = in_data[(BASE_4+unit_lane(4, lane%4))*W+:W];
    end

    assign order_dst[lane*W+:W] = in_data[(BASE_4+dst_lane(lane%4))*W+:W];
  end

  always @* begin
    if (dst) begin
      out_data = order_dst;
    end else begin
      case (size)
        `JV_XFM_SIZE_32: out_data = order_32;
        `JV_XFM_SIZE_16: out_data = order_16;
        `JV_XFM_SIZE_8: out_data = order_8;
        default: out_data = order_4;
      endcase
    end
  end

endmodule
