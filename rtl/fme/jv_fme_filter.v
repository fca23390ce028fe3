// Eight-tap luma filter of one sample

module jv_fme_filter #(
    parameter IN_W  = 11,
    parameter OUT_W = 19
) (
    // Eight signed samples, tap t at bits IN_W*t, and the quarter fraction
    input wire [8*IN_W-1:0] samples,
    input wire [       1:0] frac,

    // Sums of taps 0 to 3 and of taps 4 to 7
    output wire [OUT_W-1:0] sum_low,
    output wire [OUT_W-1:0] sum_high
);

  localparam [1:0] FRAC_0 = 2'd0;
  localparam [1:0] FRAC_1 = 2'd1;
  localparam [1:0] FRAC_2 = 2'd2;

  wire signed [OUT_W-1:0] s0 = {{(OUT_W - IN_W) {samples[IN_W-1]}}, samples[0+:IN_W]};
  wire signed [OUT_W-1:0] s1 = {{(OUT_W - IN_W) {samples[2*IN_W-1]}}, samples[IN_W+:IN_W]};
  wire signed [OUT_W-1:0] s2 = {{(OUT_W - IN_W) {samples[3*IN_W-1]}}, samples[2*IN_W+:IN_W]};
  wire signed [OUT_W-1:0] s3 = {{(OUT_W - IN_W) {samples[4*IN_W-1]}}, samples[3*IN_W+:IN_W]};
  wire signed [OUT_W-1:0] s4 = {{(OUT_W - IN_W) {samples[5*IN_W-1]}}, samples[4*IN_W+:IN_W]};
  wire signed [OUT_W-1:0] s5 = {{(OUT_W - IN_W) {samples[6*IN_W-1]}}, samples[5*IN_W+:IN_W]};
  wire signed [OUT_W-1:0] s6 = {{(OUT_W - IN_W) {samples[7*IN_W-1]}}, samples[6*IN_W+:IN_W]};
  wire signed [OUT_W-1:0] s7 = {{(OUT_W - IN_W) {samples[8*IN_W-1]}}, samples[7*IN_W+:IN_W]};

  // Products by the coefficients of H.265 clause 8.5.3.3.3.2 as shifts and adds
  wire signed [OUT_W-1:0] s2_5 = (s2 <<< 2) + s2;
  wire signed [OUT_W-1:0] s2_10 = (s2 <<< 3) + (s2 <<< 1);
  wire signed [OUT_W-1:0] s2_11 = s2_10 + s2;
  wire signed [OUT_W-1:0] s3_17 = (s3 <<< 4) + s3;
  wire signed [OUT_W-1:0] s3_40 = (s3 <<< 5) + (s3 <<< 3);
  wire signed [OUT_W-1:0] s3_58 = (s3 <<< 6) - (s3 <<< 2) - (s3 <<< 1);
  wire signed [OUT_W-1:0] s4_17 = (s4 <<< 4) + s4;
  wire signed [OUT_W-1:0] s4_40 = (s4 <<< 5) + (s4 <<< 3);
  wire signed [OUT_W-1:0] s4_58 = (s4 <<< 6) - (s4 <<< 2) - (s4 <<< 1);
  wire signed [OUT_W-1:0] s5_5 = (s5 <<< 2) + s5;
  wire signed [OUT_W-1:0] s5_10 = (s5 <<< 3) + (s5 <<< 1);
  wire signed [OUT_W-1:0] s5_11 = s5_10 + s5;

  reg signed [OUT_W-1:0] low;
  reg signed [OUT_W-1:0] high;
  always @(*) begin
    case (frac)
      FRAC_0: begin
        low  = s3 <<< 6;
        high = {OUT_W{1'b0}};
      end
      FRAC_1: begin
        low  = (s1 <<< 2) - s0 - s2_10 + s3_58;
        high = s4_17 - s5_5 + s6;
      end
      FRAC_2: begin
        low  = (s1 <<< 2) - s0 - s2_11 + s3_40;
        high = s4_40 - s5_11 + (s6 <<< 2) - s7;
      end
      default: begin
        low  = s1 - s2_5 + s3_17;
        high = s4_58 - s5_10 + (s6 <<< 2) - s7;
      end
    endcase
  end

  assign sum_low  = low;
  assign sum_high = high;

endmodule
