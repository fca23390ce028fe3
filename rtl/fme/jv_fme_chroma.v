// Chroma interpolation of one 8x8 block

module jv_fme_chroma (
    input wire clk,
    input wire ten_bit,

    // An 11x11 window from one sample left of and above the block, sample (y, x) at bits 10*(11*y+x)
    input wire [1209:0] window,
    input wire [   2:0] frac_x,
    input wire [   2:0] frac_y,

    // Five cycles later: the weighted prediction, sample (y, x) at bits 10*(8*y+x)
    output wire [639:0] pred
);

  localparam integer SW = 10;
  localparam integer HW = 16;

  reg [11*11*SW-1:0] window_reg;
  reg [31:0] h_taps_reg;
  reg [31:0] v_taps_r1;
  reg [31:0] v_taps_r2;
  reg [3:0] ten_bit_pipe;
  reg [11*8*HW-1:0] h_reg;
  reg [8*8*24-1:0] vsum_reg;
  reg [8*8*17-1:0] v_reg;
  wire [8*8*SW-1:0] pred_weighted;

  // Filter taps 0 to 3 of an eighth fraction
  function [31:0] taps;
    input [2:0] frac;
    begin
      case (frac)
        3'd0: taps = {8'sd0, 8'sd0, 8'sd64, 8'sd0};
        3'd1: taps = {-8'sd2, 8'sd10, 8'sd58, -8'sd2};
        3'd2: taps = {-8'sd2, 8'sd16, 8'sd54, -8'sd4};
        3'd3: taps = {-8'sd4, 8'sd28, 8'sd46, -8'sd6};
        3'd4: taps = {-8'sd4, 8'sd36, 8'sd36, -8'sd4};
        3'd5: taps = {-8'sd6, 8'sd46, 8'sd28, -8'sd4};
        3'd6: taps = {-8'sd4, 8'sd54, 8'sd16, -8'sd2};
        default: taps = {-8'sd2, 8'sd58, 8'sd10, -8'sd2};
      endcase
    end
  endfunction

  always @(posedge clk) begin
    window_reg   <= window;
    h_taps_reg   <= taps(frac_x);
    v_taps_r1    <= taps(frac_y);
    v_taps_r2    <= v_taps_r1;
    ten_bit_pipe <= {ten_bit_pipe[2:0], ten_bit};
  end

  // Filter horizontally and shift by the bit depth
  genvar y;
  genvar x;
  genvar t;
  generate
    for (y = 0; y < 11; y = y + 1) begin : g_h_row
      for (x = 0; x < 8; x = x + 1) begin : g_h_column
        wire [4*11-1:0] samples;
        wire signed [17:0] sum;
        for (t = 0; t < 4; t = t + 1) begin : g_tap
          assign samples[11*t+:11] = {1'b0, window_reg[SW*(11*y+x+t)+:SW]};
        end
        jv_fme_chroma_filter #(
            .IN_W (11),
            .OUT_W(18)
        ) u_filter (
            .samples(samples),
            .taps   (h_taps_reg),
            .sum    (sum)
        );
        wire signed [17:0] shifted = ten_bit_pipe[0] ? (sum >>> 2) : sum;
        wire unused_high = &{1'b0, shifted[17:16]};
        always @(posedge clk) begin
          h_reg[HW*(8*y+x)+:HW] <= shifted[HW-1:0];
        end
      end
    end
  endgenerate

  // Filter vertically, round to the bit depth and clip
  generate
    for (y = 0; y < 8; y = y + 1) begin : g_v_row
      for (x = 0; x < 8; x = x + 1) begin : g_v_column
        wire [4*HW-1:0] samples;
        wire [23:0] sum;
        for (t = 0; t < 4; t = t + 1) begin : g_tap
          assign samples[HW*t+:HW] = h_reg[HW*(8*(y+t)+x)+:HW];
        end
        jv_fme_chroma_filter #(
            .IN_W (HW),
            .OUT_W(24)
        ) u_filter (
            .samples(samples),
            .taps   (v_taps_r2),
            .sum    (sum)
        );
        always @(posedge clk) begin
          vsum_reg[24*(8*y+x)+:24] <= sum;
        end

        wire signed [23:0] vshift = $signed(vsum_reg[24*(8*y+x)+:24]) >>> 6;
        wire unused_high = &{1'b0, vshift[23:17]};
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
