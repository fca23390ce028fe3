// RECON interpolation lane

module jv_rec_mc_lane (
    input  wire                ten_bit,

    // Horizontal pass of both rows, row r sample k at bits 10 * (8 * r + k) (chroma: 4 * r + k)
    input  wire                chroma,
    input  wire [8*8-1:0]      luma_taps,
    input  wire [4*8-1:0]      chroma_taps,
    input  wire [2*8*10-1:0]   luma_samples,
    input  wire [2*4*10-1:0]   chroma_samples,
    output reg  [2*16-1:0]     intermediate,

    // Vertical pass of both output rows over the lane's ten window rows
    input  wire [9*8-1:0]      weights,
    input  wire [10*16-1:0]    column,
    output reg  [2*25-1:0]     vertical_sum,

    // Rounding and clipping of the registered sums
    input  wire [2*25-1:0]     vertical,
    output reg  [2*10-1:0]     predicted
);

  integer row;
  integer k;
  integer t;

  // Filter both rows across
  reg signed [19:0] horizontal;
  reg signed [19:0] product;
  reg        [ 9:0] sample;

  always @(*) begin
    for (row = 0; row < 2; row = row + 1) begin
      horizontal = 20'sd0;
      for (k = 0; k < 8; k = k + 1) begin
        if (chroma) begin
          sample  = chroma_samples[10*(4*row+(k%4))+:10];
          product = (k < 4) ? $signed(chroma_taps[8*(k%4)+:8]) * $signed({10'd0, sample}) : 20'sd0;
        end else begin
          sample  = luma_samples[10*(8*row+k)+:10];
          product = $signed(luma_taps[8*k+:8]) * $signed({10'd0, sample});
        end
        horizontal = horizontal + product;
      end

      // Drop the extra bits of 10-bit samples, so the intermediate fits 16 bits
      intermediate[16*row+:16] = ten_bit ? horizontal[17:2] : horizontal[15:0];
    end
  end

  // Filter two output rows down
  reg signed [24:0] upper;
  reg signed [24:0] lower;
  reg signed [ 7:0] weight;

  always @(*) begin
    upper = 25'sd0;
    lower = 25'sd0;
    for (t = 0; t < 9; t = t + 1) begin
      weight = weights[8*t+:8];
      upper  = upper + weight * $signed(column[16*t+:16]);
      lower  = lower + weight * $signed(column[16*(t+1)+:16]);
    end
    vertical_sum = {lower, upper};
  end

  // Round once for the second shift and the default weighted prediction
  wire        [ 9:0] maximum = ten_bit ? 10'd1023 : 10'd255;
  reg signed  [24:0] sum;
  reg signed  [24:0] rounded;

  always @(*) begin
    for (row = 0; row < 2; row = row + 1) begin
      sum = vertical[25*row+:25];
      rounded = ten_bit ? ((sum + 25'sd512) >>> 10) : ((sum + 25'sd2048) >>> 12);
      if (rounded < 25'sd0) begin
        predicted[10*row+:10] = 10'd0;
      end else if (rounded > $signed({15'd0, maximum})) begin
        predicted[10*row+:10] = maximum;
      end else begin
        predicted[10*row+:10] = rounded[9:0];
      end
    end
  end

endmodule
