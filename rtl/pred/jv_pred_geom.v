// Footprint geometry of a request

module jv_pred_geom (
    input wire [ 2:0] x,
    input wire [ 2:0] y,
    input wire [10:0] mvx,
    input wire [ 8:0] mvy,

    // Luma footprint: first word, row parity and first sample of the lane read
    output wire [6:0] luma_word,
    output wire       luma_odd,
    output wire [9:0] luma_x,

    // Chroma footprint, in interleaved CbCr samples
    output wire [6:0] chroma_word,
    output wire       chroma_odd,
    output wire [9:0] chroma_x
);

  localparam signed [9:0] LUMA_TOP = 10'sd48;
  localparam signed [9:0] CHROMA_TOP = 10'sd24;

  wire signed [10:0] mvx_full = $signed(mvx) >>> 2;
  wire signed [ 8:0] mvy_full = $signed(mvy) >>> 2;
  wire signed [10:0] mvx_chroma = $signed(mvx) >>> 3;
  wire signed [ 8:0] mvy_chroma = $signed(mvy) >>> 3;

  // Place the luma footprint three rows above and left of the block
  wire signed [ 9:0] luma_row = $signed({4'd0, y, 3'd0}) + $signed({mvy_full[8], mvy_full}) + LUMA_TOP;
  wire signed [11:0] luma_left = $signed({6'd0, x, 3'd0}) + $signed({mvx_full[10], mvx_full}) - 12'sd3;

  // Place the chroma footprint one row above and one pair left of the block
  wire signed [ 9:0] chroma_row = $signed({5'd0, y, 2'd0}) + $signed({mvy_chroma[8], mvy_chroma}) + CHROMA_TOP;
  wire signed [11:0] chroma_left = $signed({6'd0, x, 3'd0}) + ($signed({mvx_chroma[10], mvx_chroma}) <<< 1) - 12'sd2;

  assign luma_word = luma_row[7:1];
  assign luma_odd = luma_row[0];
  assign luma_x = luma_left[9:0];
  assign chroma_word = chroma_row[7:1];
  assign chroma_odd = chroma_row[0];
  assign chroma_x = chroma_left[9:0];

  wire unused_high = &{1'b0, luma_row[9:8], chroma_row[9:8], luma_left[11:10], chroma_left[11:10]};

endmodule
