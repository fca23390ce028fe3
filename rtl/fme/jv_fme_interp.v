// Luma interpolation of one 8x8 block

module jv_fme_interp (
    input wire clk,
    input wire ten_bit,

    // A 16x16 tile, sample (y, x) at bits 10*(16*y+x), and the window offset and fraction
    input wire [2559:0] tile,
    input wire          offset_x,
    input wire          offset_y,
    input wire [   1:0] frac_x,
    input wire [   1:0] frac_y,

    // Six cycles later: the weighted prediction, sample (y, x) at bits 10*(8*y+x)
    output wire [639:0] pred
);

  localparam integer SW = 10;
  localparam integer HW = 16;

  reg  [15*15*SW-1:0] window_reg;
  reg  [         3:0] ten_bit_pipe;
  reg  [ 15*8*18-1:0] hpart0_reg;
  reg  [ 15*8*18-1:0] hpart1_reg;
  reg  [ 15*8*HW-1:0] h_reg;
  reg  [  8*8*26-1:0] vpart0_reg;
  reg  [  8*8*26-1:0] vpart1_reg;
  reg  [  8*8*17-1:0] v_reg;
  wire  [   8*8*SW-1:0] pred_weighted;

  reg [1:0] frac_x_reg;
  reg [1:0] frac_y_r1;
  reg [1:0] frac_y_r2;
  reg [1:0] frac_y_r3;

  // Select the 15x15 window
  genvar y;
  genvar x;
  genvar t;
  generate
    for (y = 0; y < 15; y = y + 1) begin : g_window_row
      for (x = 0; x < 15; x = x + 1) begin : g_window_column
        wire [SW-1:0] s00 = tile[SW*(16*y+x)+:SW];
        wire [SW-1:0] s01 = tile[SW*(16*y+x+1)+:SW];
        wire [SW-1:0] s10 = tile[SW*(16*(y+1)+x)+:SW];
        wire [SW-1:0] s11 = tile[SW*(16*(y+1)+x+1)+:SW];
        always @(posedge clk) begin
          case ({
            offset_y, offset_x
          })
            2'b00:   window_reg[SW*(15*y+x)+:SW] <= s00;
            2'b01:   window_reg[SW*(15*y+x)+:SW] <= s01;
            2'b10:   window_reg[SW*(15*y+x)+:SW] <= s10;
            default: window_reg[SW*(15*y+x)+:SW] <= s11;
          endcase
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    frac_x_reg   <= frac_x;
    frac_y_r1    <= frac_y;
    frac_y_r2    <= frac_y_r1;
    frac_y_r3    <= frac_y_r2;
    ten_bit_pipe <= {ten_bit_pipe[2:0], ten_bit};
  end

  // Filter horizontally, two halves of four taps
  generate
    for (y = 0; y < 15; y = y + 1) begin : g_h_row
      for (x = 0; x < 8; x = x + 1) begin : g_h_column
        wire [8*11-1:0] taps_in;
        wire [17:0] sum0;
        wire [17:0] sum1;
        for (t = 0; t < 8; t = t + 1) begin : g_tap
          assign taps_in[11*t+:11] = {1'b0, window_reg[SW*(15*y+x+t)+:SW]};
        end
        jv_fme_filter #(
            .IN_W (11),
            .OUT_W(18)
        ) u_filter (
            .samples (taps_in),
            .frac    (frac_x_reg),
            .sum_low (sum0),
            .sum_high(sum1)
        );
        always @(posedge clk) begin
          hpart0_reg[18*(8*y+x)+:18] <= sum0;
          hpart1_reg[18*(8*y+x)+:18] <= sum1;
        end

        // Shift by the bit depth, which keeps the intermediate in 16 bits
        wire signed [18:0] hsum = $signed(hpart0_reg[18*(8*y+x)+:18])
            + $signed(hpart1_reg[18*(8*y+x)+:18]);
        wire signed [18:0] hshift = ten_bit_pipe[1] ? (hsum >>> 2) : hsum;
        wire unused_high = &{1'b0, hshift[18:16]};
        always @(posedge clk) begin
          h_reg[HW*(8*y+x)+:HW] <= hshift[HW-1:0];
        end
      end
    end
  endgenerate

  // Filter vertically
  generate
    for (y = 0; y < 8; y = y + 1) begin : g_v_row
      for (x = 0; x < 8; x = x + 1) begin : g_v_column
        wire [8*HW-1:0] taps_in;
        wire [25:0] sum0;
        wire [25:0] sum1;
        for (t = 0; t < 8; t = t + 1) begin : g_tap
          assign taps_in[HW*t+:HW] = h_reg[HW*(8*(y+t)+x)+:HW];
        end
        jv_fme_filter #(
            .IN_W (HW),
            .OUT_W(26)
        ) u_filter (
            .samples (taps_in),
            .frac    (frac_y_r3),
            .sum_low (sum0),
            .sum_high(sum1)
        );
        always @(posedge clk) begin
          vpart0_reg[26*(8*y+x)+:26] <= sum0;
          vpart1_reg[26*(8*y+x)+:26] <= sum1;
        end

        wire signed [26:0] vsum = $signed(vpart0_reg[26*(8*y+x)+:26])
            + $signed(vpart1_reg[26*(8*y+x)+:26]);
        wire signed [26:0] vshift = vsum >>> 6;
        wire unused_high = &{1'b0, vshift[26:17]};
        always @(posedge clk) begin
          v_reg[17*(8*y+x)+:17] <= vshift[16:0];
        end

        // Apply the default weighted prediction
        jv_fme_weight u_weight (
            .clk    (clk),
            .ten_bit(ten_bit_pipe[3]),
            .value  ($signed(v_reg[17*(8*y+x)+:17])),
            .pred   (pred_weighted[SW*(8*y+x)+:SW])
        );
      end
    end
  endgenerate

  assign pred = pred_weighted;

endmodule
