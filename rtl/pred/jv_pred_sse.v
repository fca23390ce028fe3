// Squared error of one 8x8 block

module jv_pred_sse (
    input wire clk,

    // Source and prediction, sample (y, x) at bits 10*(8*y+x), and the samples that count
    input wire [639:0] source,
    input wire [639:0] pred,
    input wire [ 63:0] mask,

    // Six cycles later: the sum of squared differences
    output wire [25:0] sse
);

  localparam integer SW = 10;

  reg [64*11-1:0] difference_reg;
  reg [64*20-1:0] square_reg;
  reg [16*22-1:0] four_reg;
  reg [ 4*24-1:0] sixteen_reg;
  reg [     25:0] sum_reg;
  reg [     25:0] delay_reg;

  // Subtract and square
  genvar n;
  generate
    for (n = 0; n < 64; n = n + 1) begin : g_sample
      wire signed [10:0] difference = $signed({1'b0, source[SW*n+:SW]}) - $signed({1'b0, pred[SW*n+:SW]});
      wire [10:0] magnitude = difference[10] ? -difference : difference;
      always @(posedge clk) begin
        difference_reg[11*n+:11] <= mask[n] ? magnitude : 11'd0;
        square_reg[20*n+:20] <= difference_reg[11*n+:10] * difference_reg[11*n+:10];
      end
      wire unused_top = &{1'b0, difference_reg[11*n+10]};
    end

    // Add in groups of four, three times
    for (n = 0; n < 16; n = n + 1) begin : g_four
      always @(posedge clk) begin
        four_reg[22*n+:22] <= {2'd0, square_reg[20*(4*n)+:20]} + {2'd0, square_reg[20*(4*n+1)+:20]}
            + {2'd0, square_reg[20*(4*n+2)+:20]} + {2'd0, square_reg[20*(4*n+3)+:20]};
      end
    end
    for (n = 0; n < 4; n = n + 1) begin : g_sixteen
      always @(posedge clk) begin
        sixteen_reg[24*n+:24] <= {2'd0, four_reg[22*(4*n)+:22]} + {2'd0, four_reg[22*(4*n+1)+:22]}
            + {2'd0, four_reg[22*(4*n+2)+:22]} + {2'd0, four_reg[22*(4*n+3)+:22]};
      end
    end
  endgenerate

  // Delay to the SATD latency
  always @(posedge clk) begin
    sum_reg <= {2'd0, sixteen_reg[0+:24]} + {2'd0, sixteen_reg[24+:24]} + {2'd0, sixteen_reg[48+:24]}
        + {2'd0, sixteen_reg[72+:24]};
    delay_reg <= sum_reg;
  end

  assign sse = delay_reg;

endmodule
