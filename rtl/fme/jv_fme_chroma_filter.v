// Four-tap chroma filter of one sample

module jv_fme_chroma_filter #(
    parameter IN_W  = 11,
    parameter OUT_W = 18
) (
    // Four signed samples, tap t at bits IN_W*t, and the signed taps, tap t at bits 8*t
    input wire [4*IN_W-1:0] samples,
    input wire [      31:0] taps,

    // Sum of the four products, wrapped to OUT_W bits
    output wire [OUT_W-1:0] sum
);

  localparam integer TAP_W = 8;

  // Extend samples and taps to the sum width
  wire signed [OUT_W-1:0] s0 = {{(OUT_W - IN_W) {samples[IN_W-1]}}, samples[0+:IN_W]};
  wire signed [OUT_W-1:0] s1 = {{(OUT_W - IN_W) {samples[2*IN_W-1]}}, samples[IN_W+:IN_W]};
  wire signed [OUT_W-1:0] s2 = {{(OUT_W - IN_W) {samples[3*IN_W-1]}}, samples[2*IN_W+:IN_W]};
  wire signed [OUT_W-1:0] s3 = {{(OUT_W - IN_W) {samples[4*IN_W-1]}}, samples[3*IN_W+:IN_W]};
  wire signed [OUT_W-1:0] c0 = {{(OUT_W - TAP_W) {taps[TAP_W-1]}}, taps[0+:TAP_W]};
  wire signed [OUT_W-1:0] c1 = {{(OUT_W - TAP_W) {taps[2*TAP_W-1]}}, taps[TAP_W+:TAP_W]};
  wire signed [OUT_W-1:0] c2 = {{(OUT_W - TAP_W) {taps[3*TAP_W-1]}}, taps[2*TAP_W+:TAP_W]};
  wire signed [OUT_W-1:0] c3 = {{(OUT_W - TAP_W) {taps[4*TAP_W-1]}}, taps[3*TAP_W+:TAP_W]};

  // Multiply and add
  assign sum = s0 * c0 + s1 * c1 + s2 * c2 + s3 * c3;

endmodule
