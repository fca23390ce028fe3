// Residual and Hadamard SATD of an 8x8 block

module jv_ipre_satd (
    input wire clk,

    // Prediction of the four 4x4 tiles (2 * row + column, samples in raster order) and the source
    // block in raster order, ten cycles after issue, with the job kind
    input wire [      1:0] kind,
    input wire [64*10-1:0] pred,
    input wire [64*10-1:0] source,

    // Eight cycles later: SATD8 of the block, SATD4 of its four 4x4 blocks in z-order
    output reg [  21-1:0] satd8,
    output reg [4*17-1:0] satd4
);

  localparam integer SW = 10;
  localparam [1:0] KIND_P4 = 2'd3;

  // Unit 2 * a + b of 16 transformed values: for SATD4 the 4x4 block (row a, column b), for SATD8
  // the Hadamard combination (A, B) of the four 4x4 transforms
  reg [1:0] kind_r[11:13];
  reg [4*16*11-1:0] residual_11;
  reg [4*16*13-1:0] rows_12;
  reg [4*16*15-1:0] columns_13;
  reg [4*16*18-1:0] units_14;

  always @(posedge clk) begin
    kind_r[11] <= kind;
    kind_r[12] <= kind_r[11];
    kind_r[13] <= kind_r[12];
  end

  // Residual
  genvar tile;
  genvar n;
  generate
    for (tile = 0; tile < 4; tile = tile + 1) begin : g_tile
      for (n = 0; n < 16; n = n + 1) begin : g_sample
        localparam integer X = 4 * (tile % 2) + n % 4;
        localparam integer Y = 4 * (tile / 2) + n / 4;
        always @(posedge clk) begin
          residual_11[11*(16*tile+n)+:11] <= {1'b0, source[SW*(8*Y+X)+:SW]}
                                           - {1'b0, pred[SW*(16*tile+n)+:SW]};
        end
      end

      // Butterflies along each row, then along each column
      for (n = 0; n < 4; n = n + 1) begin : g_line
        wire signed [10:0] d0 = residual_11[11*(16*tile+4*n)+:11];
        wire signed [10:0] d1 = residual_11[11*(16*tile+4*n+1)+:11];
        wire signed [10:0] d2 = residual_11[11*(16*tile+4*n+2)+:11];
        wire signed [10:0] d3 = residual_11[11*(16*tile+4*n+3)+:11];
        wire signed [11:0] a0 = d0 + d1;
        wire signed [11:0] a1 = d0 - d1;
        wire signed [11:0] a2 = d2 + d3;
        wire signed [11:0] a3 = d2 - d3;
        always @(posedge clk) begin
          rows_12[13*(16*tile+4*n)+:13]   <= a0 + a2;
          rows_12[13*(16*tile+4*n+1)+:13] <= a1 + a3;
          rows_12[13*(16*tile+4*n+2)+:13] <= a0 - a2;
          rows_12[13*(16*tile+4*n+3)+:13] <= a1 - a3;
        end

        wire signed [12:0] e0 = rows_12[13*(16*tile+n)+:13];
        wire signed [12:0] e1 = rows_12[13*(16*tile+4+n)+:13];
        wire signed [12:0] e2 = rows_12[13*(16*tile+8+n)+:13];
        wire signed [12:0] e3 = rows_12[13*(16*tile+12+n)+:13];
        wire signed [13:0] b0 = e0 + e1;
        wire signed [13:0] b1 = e0 - e1;
        wire signed [13:0] b2 = e2 + e3;
        wire signed [13:0] b3 = e2 - e3;
        always @(posedge clk) begin
          columns_13[15*(16*tile+n)+:15]    <= b0 + b2;
          columns_13[15*(16*tile+4+n)+:15]  <= b1 + b3;
          columns_13[15*(16*tile+8+n)+:15]  <= b0 - b2;
          columns_13[15*(16*tile+12+n)+:15] <= b1 - b3;
        end
      end
    end

    // Combine the four 4x4 transforms into the 8x8 transform, or keep them for SATD4
    for (n = 0; n < 16; n = n + 1) begin : g_value
      wire signed [14:0] t00 = columns_13[15*n+:15];
      wire signed [14:0] t01 = columns_13[15*(16+n)+:15];
      wire signed [14:0] t10 = columns_13[15*(32+n)+:15];
      wire signed [14:0] t11 = columns_13[15*(48+n)+:15];
      wire signed [15:0] s0 = t00 + t01;
      wire signed [15:0] s1 = t00 - t01;
      wire signed [15:0] s2 = t10 + t11;
      wire signed [15:0] s3 = t10 - t11;
      wire signed [16:0] e00 = s0 + s2;
      wire signed [16:0] e01 = s1 + s3;
      wire signed [16:0] e10 = s0 - s2;
      wire signed [16:0] e11 = s1 - s3;
      wire four = kind_r[13] == KIND_P4;
      always @(posedge clk) begin
        units_14[18*n+:18]      <= four ? {{3{t00[14]}}, t00} : {e00[16], e00};
        units_14[18*(16+n)+:18] <= four ? {{3{t01[14]}}, t01} : {e01[16], e01};
        units_14[18*(32+n)+:18] <= four ? {{3{t10[14]}}, t10} : {e10[16], e10};
        units_14[18*(48+n)+:18] <= four ? {{3{t11[14]}}, t11} : {e11[16], e11};
      end
    end
  endgenerate

  // Magnitude sums of every unit
  reg [4*8*18-1:0] pairs_15;
  reg [4*2*20-1:0] quads_16;
  reg [  4*21-1:0] units_17;

  function automatic [16:0] magnitude(input [17:0] value);
    begin
      magnitude = value[17] ? 17'd0 - value[16:0] : value[16:0];
    end
  endfunction

  integer u;
  integer p;
  always @(posedge clk) begin
    for (u = 0; u < 4; u = u + 1) begin
      for (p = 0; p < 8; p = p + 1) begin
        pairs_15[18*(8*u+p)+:18] <= {1'b0, magnitude(units_14[18*(16*u+2*p)+:18])} +
            {1'b0, magnitude(units_14[18*(16*u+2*p+1)+:18])};
      end
      for (p = 0; p < 2; p = p + 1) begin
        quads_16[20*(2*u+p)+:20] <= {2'b00, pairs_15[18*(8*u+4*p)+:18]}
                                  + {2'b00, pairs_15[18*(8*u+4*p+1)+:18]}
                                  + {2'b00, pairs_15[18*(8*u+4*p+2)+:18]}
                                  + {2'b00, pairs_15[18*(8*u+4*p+3)+:18]};
      end
      units_17[21*u+:21] <= {1'b0, quads_16[20*2*u+:20]} + {1'b0, quads_16[20*(2*u+1)+:20]};
    end
  end

  // Round the block sums
  reg [22:0] block_sum;
  reg [20:0] unit_round[0:3];
  always @(*) begin
    block_sum = {2'b00, units_17[20:0]} + {2'b00, units_17[41:21]}
              + {2'b00, units_17[62:42]} + {2'b00, units_17[83:63]} + 23'd2;
    for (u = 0; u < 4; u = u + 1) begin
      unit_round[u] = units_17[21*u+:21] + 21'd1;
    end
  end

  always @(posedge clk) begin
    satd8 <= block_sum[22:2];
    for (u = 0; u < 4; u = u + 1) begin
      satd4[17*u+:17] <= unit_round[u][17:1];
    end
  end

  // The rounding bits, and the top bits of a SATD4 sum, which stays below 2^18
  reg [4*4+2-1:0] dropped;
  always @(*) begin
    dropped[1:0] = block_sum[1:0];
    for (u = 0; u < 4; u = u + 1) begin
      dropped[2+4*u+:4] = {unit_round[u][20:18], unit_round[u][0]};
    end
  end
  wire unused_ok = &{1'b0, dropped};

endmodule
