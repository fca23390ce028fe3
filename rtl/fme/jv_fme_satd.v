// Residual and 8x8 Hadamard SATD

module jv_fme_satd (
    input wire clk,

    // Source and prediction, sample (y, x) at bits 10*(8*y+x)
    input wire [639:0] source,
    input wire [639:0] pred,

    // Six cycles later: SATD8 of the residual
    output wire [20:0] satd
);

  localparam integer SW = 10;

  reg [64*11-1:0] residual_reg;
  reg [64*14-1:0] rows_reg;
  reg [64*17-1:0] columns_reg;
  reg [32*18-1:0] pairs_reg;
  reg [ 4*21-1:0] eights_reg;
  reg [     20:0] satd_reg;

  // Form the residual
  genvar n;
  genvar j;
  generate
    for (n = 0; n < 64; n = n + 1) begin : g_residual
      always @(posedge clk) begin
        residual_reg[11*n+:11] <= {1'b0, source[SW*n+:SW]} - {1'b0, pred[SW*n+:SW]};
      end
    end
  endgenerate

  // Transform the rows, then the columns
  generate
    for (n = 0; n < 8; n = n + 1) begin : g_line
      reg signed [13:0] row_in [0:7];
      reg signed [13:0] row_a  [0:7];
      reg signed [13:0] row_b  [0:7];
      reg signed [13:0] row_c  [0:7];
      reg signed [16:0] col_in [0:7];
      reg signed [16:0] col_a  [0:7];
      reg signed [16:0] col_b  [0:7];
      reg signed [16:0] col_c  [0:7];
      integer k;
      always @(*) begin
        for (k = 0; k < 8; k = k + 1) begin
          row_in[k] = {{3{residual_reg[11*(8*n+k)+10]}}, residual_reg[11*(8*n+k)+:11]};
          col_in[k] = {{3{rows_reg[14*(8*k+n)+13]}}, rows_reg[14*(8*k+n)+:14]};
        end
        for (k = 0; k < 4; k = k + 1) begin
          row_a[k]   = row_in[k] + row_in[k+4];
          row_a[k+4] = row_in[k] - row_in[k+4];
          col_a[k]   = col_in[k] + col_in[k+4];
          col_a[k+4] = col_in[k] - col_in[k+4];
        end
        for (k = 0; k < 8; k = k + 1) begin
          if ((k & 2) == 0) begin
            row_b[k] = row_a[k] + row_a[k+2];
            col_b[k] = col_a[k] + col_a[k+2];
          end else begin
            row_b[k] = row_a[k-2] - row_a[k];
            col_b[k] = col_a[k-2] - col_a[k];
          end
        end
        for (k = 0; k < 8; k = k + 1) begin
          if ((k & 1) == 0) begin
            row_c[k] = row_b[k] + row_b[k+1];
            col_c[k] = col_b[k] + col_b[k+1];
          end else begin
            row_c[k] = row_b[k-1] - row_b[k];
            col_c[k] = col_b[k-1] - col_b[k];
          end
        end
      end
      for (j = 0; j < 8; j = j + 1) begin : g_out
        always @(posedge clk) begin
          rows_reg[14*(8*n+j)+:14]    <= row_c[j];
          columns_reg[17*(8*j+n)+:17] <= col_c[j];
        end
      end
    end
  endgenerate

  // Sum the magnitudes
  generate
    for (n = 0; n < 32; n = n + 1) begin : g_pair
      wire signed [16:0] a = columns_reg[17*(2*n)+:17];
      wire signed [16:0] b = columns_reg[17*(2*n+1)+:17];
      wire [16:0] abs_a = a[16] ? -a : a;
      wire [16:0] abs_b = b[16] ? -b : b;
      always @(posedge clk) begin
        pairs_reg[18*n+:18] <= {1'b0, abs_a} + {1'b0, abs_b};
      end
    end
    for (n = 0; n < 4; n = n + 1) begin : g_eight
      wire [20:0] sum = {3'd0, pairs_reg[18*(8*n)+:18]} + {3'd0, pairs_reg[18*(8*n+1)+:18]}
          + {3'd0, pairs_reg[18*(8*n+2)+:18]} + {3'd0, pairs_reg[18*(8*n+3)+:18]}
          + {3'd0, pairs_reg[18*(8*n+4)+:18]} + {3'd0, pairs_reg[18*(8*n+5)+:18]}
          + {3'd0, pairs_reg[18*(8*n+6)+:18]} + {3'd0, pairs_reg[18*(8*n+7)+:18]};
      always @(posedge clk) begin
        eights_reg[21*n+:21] <= sum;
      end
    end
  endgenerate

  wire [22:0] total = {2'd0, eights_reg[0+:21]} + {2'd0, eights_reg[21+:21]} + {2'd0, eights_reg[42+:21]}
      + {2'd0, eights_reg[63+:21]} + 23'd2;
  wire unused_round = &{1'b0, total[1:0]};
  always @(posedge clk) begin
    satd_reg <= total[22:2];
  end

  assign satd = satd_reg;

endmodule
