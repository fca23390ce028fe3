// Four-point DCT and DST kernel
module jv_x4_kernel #(
    parameter IN_W = 16,
    parameter OUT_W = 25,
    parameter INVERSE = 0
) (
    input  wire               s_dst,
    input  wire [ 4*IN_W-1:0] s_x,
    input  wire [4*OUT_W-1:0] s_bias,
    output wire [4*OUT_W-1:0] m_y
);

  // Sign-extend the inputs to the output width
  wire signed [OUT_W-1:0] x0 = {{(OUT_W - IN_W) {s_x[IN_W-1]}}, s_x[IN_W-1:0]};
  wire signed [OUT_W-1:0] x1 = {{(OUT_W - IN_W) {s_x[2*IN_W-1]}}, s_x[2*IN_W-1:IN_W]};
  wire signed [OUT_W-1:0] x2 = {{(OUT_W - IN_W) {s_x[3*IN_W-1]}}, s_x[3*IN_W-1:2*IN_W]};
  wire signed [OUT_W-1:0] x3 = {{(OUT_W - IN_W) {s_x[4*IN_W-1]}}, s_x[4*IN_W-1:3*IN_W]};
  wire signed [OUT_W-1:0] b0 = s_bias[OUT_W-1:0];
  wire signed [OUT_W-1:0] b1 = s_bias[2*OUT_W-1:OUT_W];
  wire signed [OUT_W-1:0] b2 = s_bias[3*OUT_W-1:2*OUT_W];
  wire signed [OUT_W-1:0] b3 = s_bias[4*OUT_W-1:3*OUT_W];

  // Shift-add constant multipliers
  function signed [OUT_W-1:0] times29;
    input signed [OUT_W-1:0] x;
    times29 = (x <<< 5) - (x <<< 1) - x;
  endfunction

  function signed [OUT_W-1:0] times36;
    input signed [OUT_W-1:0] x;
    times36 = (x <<< 5) + (x <<< 2);
  endfunction

  function signed [OUT_W-1:0] times55;
    input signed [OUT_W-1:0] x;
    times55 = (x <<< 6) - (x <<< 3) - x;
  endfunction

  function signed [OUT_W-1:0] times64;
    input signed [OUT_W-1:0] x;
    times64 = x <<< 6;
  endfunction

  function signed [OUT_W-1:0] times74;
    input signed [OUT_W-1:0] x;
    times74 = (x <<< 6) + (x <<< 3) + (x <<< 1);
  endfunction

  function signed [OUT_W-1:0] times83;
    input signed [OUT_W-1:0] x;
    times83 = (x <<< 6) + (x <<< 4) + (x <<< 1) + x;
  endfunction

  function signed [OUT_W-1:0] times84;
    input signed [OUT_W-1:0] x;
    times84 = (x <<< 6) + (x <<< 4) + (x <<< 2);
  endfunction

  wire signed [OUT_W-1:0] dct0;
  wire signed [OUT_W-1:0] dct1;
  wire signed [OUT_W-1:0] dct2;
  wire signed [OUT_W-1:0] dct3;
  wire signed [OUT_W-1:0] dst0;
  wire signed [OUT_W-1:0] dst1;
  wire signed [OUT_W-1:0] dst2;
  wire signed [OUT_W-1:0] dst3;

  generate
    if (INVERSE == 0) begin : g_forward
      // Forward DCT butterfly
      wire signed [OUT_W-1:0] even0 = x0 + x3;
      wire signed [OUT_W-1:0] even1 = x1 + x2;
      wire signed [OUT_W-1:0] odd0 = x0 - x3;
      wire signed [OUT_W-1:0] odd1 = x1 - x2;

      assign dct0 = times64(even0) + times64(even1) + b0;
      assign dct2 = times64(even0) - times64(even1) + b2;
      assign dct1 = times83(odd0) + times36(odd1) + b1;
      assign dct3 = times36(odd0) - times83(odd1) + b3;

      // Forward DST
      wire signed [OUT_W-1:0] sum13 = x1 + x3;
      wire signed [OUT_W-1:0] diff01 = x0 - x1;
      wire signed [OUT_W-1:0] mix = x0 + x1 - x3;

      assign dst0 = times29(even0) + times55(sum13) + times74(x2) + b0;
      assign dst1 = times74(mix) + b1;
      assign dst2 = times29(diff01) + times55(even0) - times74(x2) + b2;
      assign dst3 = times55(diff01) - times29(sum13) + times74(x2) + b3;
    end else begin : g_inverse
      // Inverse DCT butterfly
      wire signed [OUT_W-1:0] odd0 = times83(x1) + times36(x3);
      wire signed [OUT_W-1:0] odd1 = times36(x1) - times83(x3);
      wire signed [OUT_W-1:0] even0 = times64(x0) + times64(x2);
      wire signed [OUT_W-1:0] even1 = times64(x0) - times64(x2);

      assign dct0 = even0 + odd0 + b0;
      assign dct1 = even1 + odd1 + b1;
      assign dct2 = even1 - odd1 + b2;
      assign dct3 = even0 - odd0 + b3;

      // Inverse DST
      wire signed [OUT_W-1:0] sum02 = x0 + x2;
      wire signed [OUT_W-1:0] sum23 = x2 + x3;
      wire signed [OUT_W-1:0] diff03 = x0 - x3;
      wire signed [OUT_W-1:0] mix = x0 - x2 + x3;

      assign dst0 = times29(sum02) + times55(sum23) + times74(x1) + b0;
      assign dst1 = times55(diff03) - times29(sum23) + times74(x1) + b1;
      assign dst2 = times74(mix) + b2;
      assign dst3 = times55(sum02) + times29(diff03) - times74(x1) + b3;
    end
  endgenerate

  // Select the transform
  assign m_y = s_dst ? {dst3, dst2, dst1, dst0} : {dct3, dct2, dct1, dct0};

endmodule
