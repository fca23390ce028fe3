// RECON motion interpolation datapath

`include "jv_defs.vh"

module jv_rec_mc_filter (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   flush,
    input  wire                   ten_bit,

    // Row-pair word of the window, with the fields of its read
    input  wire                   in_valid,
    input  wire [2*192*10-1:0]    in_data,
    input  wire                   in_chroma,
    input  wire [6:0]             in_offset,
    input  wire [2:0]             in_frac_x,
    input  wire [2:0]             in_frac_y,
    input  wire                   in_odd,
    input  wire                   in_emit,
    input  wire [3:0]             in_pair,
    input  wire                   in_bank,
    input  wire                   in_last,

    // Two predicted rows of 32 lanes (chroma: Cb in lanes 0 to 15, Cr in 16 to 31)
    output reg                    out_valid,
    output reg  [3:0]             out_pair,
    output reg                    out_bank,
    output reg                    out_last,
    output reg  [2*32*10-1:0]     out_rows
);

  localparam SELECT = 40;
  localparam ROW_BITS = 192 * 10;

  // Filter taps of ITU-T H.265 clauses 8.5.3.3.3.2 and 8.5.3.3.3.3
  function automatic signed [7:0] luma_tap;
    input [1:0] frac;
    input [2:0] k;
    reg [63:0] row;
    begin
      case (frac)
        2'd0: row = {8'sd0, 8'sd0, 8'sd0, 8'sd0, 8'sd64, 8'sd0, 8'sd0, 8'sd0};
        2'd1: row = {8'sd0, 8'sd1, -8'sd5, 8'sd17, 8'sd58, -8'sd10, 8'sd4, -8'sd1};
        2'd2: row = {-8'sd1, 8'sd4, -8'sd11, 8'sd40, 8'sd40, -8'sd11, 8'sd4, -8'sd1};
        default: row = {-8'sd1, 8'sd4, -8'sd10, 8'sd58, 8'sd17, -8'sd5, 8'sd1, 8'sd0};
      endcase
      luma_tap = row[8*k+:8];
    end
  endfunction

  function automatic signed [7:0] chroma_tap;
    input [2:0] frac;
    input [1:0] k;
    reg [31:0] row;
    begin
      case (frac)
        3'd0: row = {8'sd0, 8'sd0, 8'sd64, 8'sd0};
        3'd1: row = {-8'sd2, 8'sd10, 8'sd58, -8'sd2};
        3'd2: row = {-8'sd2, 8'sd16, 8'sd54, -8'sd4};
        3'd3: row = {-8'sd4, 8'sd28, 8'sd46, -8'sd6};
        3'd4: row = {-8'sd4, 8'sd36, 8'sd36, -8'sd4};
        3'd5: row = {-8'sd6, 8'sd46, 8'sd28, -8'sd4};
        3'd6: row = {-8'sd4, 8'sd54, 8'sd16, -8'sd2};
        default: row = {-8'sd2, 8'sd58, 8'sd10, -8'sd2};
      endcase
      chroma_tap = row[8*k+:8];
    end
  endfunction

  // Vertical weight of window row t (0 to 8) for the upper output row
  function automatic signed [7:0] vertical_tap;
    input chroma;
    input odd;
    input [2:0] frac;
    input [3:0] t;
    reg [3:0] k;
    begin
      vertical_tap = 8'sd0;
      if (chroma) begin
        k = t - 4'd4 - {3'd0, odd};
        if (t >= 4'd4 + {3'd0, odd} && k < 4'd4) vertical_tap = chroma_tap(frac, k[1:0]);
      end else begin
        k = t - {3'd0, odd};
        if (t >= {3'd0, odd} && k < 4'd8) vertical_tap = luma_tap(frac[1:0], k[2:0]);
      end
    end
  endfunction

  // Pick 40 samples of each row from the first sample of the footprint
  reg [SELECT*10-1:0] select_reg [0:1];
  reg       s1_valid_reg;
  reg       s1_chroma_reg;
  reg [2:0] s1_frac_x_reg;
  reg [2:0] s1_frac_y_reg;
  reg       s1_odd_reg;
  reg       s1_emit_reg;
  reg [3:0] s1_pair_reg;
  reg       s1_bank_reg;
  reg       s1_last_reg;

  // Shift a row right by the offset, one offset bit a step
  function [SELECT*10-1:0] footprint;
    input [ROW_BITS-1:0] samples;
    input [6:0] offset;
    reg [ROW_BITS-1:0] shifted;
    integer step;
    begin
      shifted = samples;
      for (step = 0; step < 7; step = step + 1) begin
        if (offset[step]) shifted = shifted >> (10 << step);
      end
      footprint = shifted[SELECT*10-1:0];
    end
  endfunction

  always @(posedge clk) begin
    if (in_valid) begin
      select_reg[0] <= footprint(in_data[0+:ROW_BITS], in_offset);
      select_reg[1] <= footprint(in_data[ROW_BITS+:ROW_BITS], in_offset);
    end
    s1_chroma_reg <= in_chroma;
    s1_frac_x_reg <= in_frac_x;
    s1_frac_y_reg <= in_frac_y;
    s1_odd_reg    <= in_odd;
    s1_emit_reg   <= in_emit;
    s1_pair_reg   <= in_pair;
    s1_bank_reg   <= in_bank;
  end

  // Find the horizontal taps once for every lane
  reg [8*8-1:0] luma_taps;
  reg [4*8-1:0] chroma_taps;
  integer k;

  always @(*) begin
    for (k = 0; k < 8; k = k + 1) begin
      luma_taps[8*k+:8] = luma_tap(s1_frac_x_reg[1:0], k[2:0]);
    end
    for (k = 0; k < 4; k = k + 1) begin
      chroma_taps[8*k+:8] = chroma_tap(s1_frac_x_reg, k[1:0]);
    end
  end

  // Shift of the last ten intermediate rows, row t lane l at bits 16 * (32 * t + l)
  localparam WINDOW_ROW = 32 * 16;
  reg [10*WINDOW_ROW-1:0] window_reg;
  reg        s2_valid_reg;
  reg        s2_chroma_reg;
  reg [2:0]  s2_frac_y_reg;
  reg        s2_odd_reg;
  reg        s2_emit_reg;
  reg [3:0]  s2_pair_reg;
  reg        s2_bank_reg;
  reg        s2_last_reg;

  // Find the nine vertical weights once for every lane
  reg [9*8-1:0] weights;
  integer t;

  always @(*) begin
    for (t = 0; t < 9; t = t + 1) begin
      weights[8*t+:8] = vertical_tap(s2_chroma_reg, s2_odd_reg, s2_frac_y_reg, t[3:0]);
    end
  end

  // Registered sums of the vertical filter
  reg signed [24:0] vertical_reg [0:1][0:31];
  reg               s3_valid_reg;
  reg [3:0]         s3_pair_reg;
  reg               s3_bank_reg;
  reg               s3_last_reg;

  // Filter every lane in both passes
  wire [2*WINDOW_ROW-1:0] scaled_rows;
  wire [2*32*25-1:0]      vertical_sums;
  wire [2*32*10-1:0]      clipped;

  genvar lane;
  genvar row;
  genvar tap;

  generate
    for (lane = 0; lane < 32; lane = lane + 1) begin : g_lane
      wire [2*8*10-1:0] luma_samples;
      wire [2*4*10-1:0] chroma_samples;
      wire [10*16-1:0]  column;
      wire [2*16-1:0]   intermediate;
      wire [2*25-1:0]   vertical_sum;
      wire [2*10-1:0]   predicted;

      // Route the lane's samples, Cb and Cr interleaved in chroma rows
      for (row = 0; row < 2; row = row + 1) begin : g_row
        for (tap = 0; tap < 8; tap = tap + 1) begin : g_luma
          assign luma_samples[10*(8*row+tap)+:10] = select_reg[row][10*(lane+tap)+:10];
        end
        for (tap = 0; tap < 4; tap = tap + 1) begin : g_chroma
          assign chroma_samples[10*(4*row+tap)+:10] = select_reg[row][10*(2*((lane%16)+tap)+lane/16)+:10];
        end
      end

      for (row = 0; row < 10; row = row + 1) begin : g_column
        assign column[16*row+:16] = window_reg[16*(32*row+lane)+:16];
      end

      jv_rec_mc_lane u_lane (
          .ten_bit       (ten_bit),
          .chroma        (s1_chroma_reg),
          .luma_taps     (luma_taps),
          .chroma_taps   (chroma_taps),
          .luma_samples  (luma_samples),
          .chroma_samples(chroma_samples),
          .intermediate  (intermediate),
          .weights       (weights),
          .column        (column),
          .vertical_sum  (vertical_sum),
          .vertical      ({vertical_reg[1][lane], vertical_reg[0][lane]}),
          .predicted     (predicted)
      );

      assign scaled_rows[16*lane+:16]            = intermediate[0+:16];
      assign scaled_rows[WINDOW_ROW+16*lane+:16] = intermediate[16+:16];
      assign vertical_sums[25*lane+:25]          = vertical_sum[0+:25];
      assign vertical_sums[25*(32+lane)+:25]     = vertical_sum[25+:25];
      assign clipped[10*lane+:10]                = predicted[0+:10];
      assign clipped[320+10*lane+:10]            = predicted[10+:10];
    end
  endgenerate

  // Shift both filtered rows into the window
  always @(posedge clk) begin
    if (s1_valid_reg) begin
      window_reg <= {scaled_rows, window_reg[10*WINDOW_ROW-1:2*WINDOW_ROW]};
    end
    s2_chroma_reg <= s1_chroma_reg;
    s2_frac_y_reg <= s1_frac_y_reg;
    s2_odd_reg    <= s1_odd_reg;
    s2_emit_reg   <= s1_emit_reg;
    s2_pair_reg   <= s1_pair_reg;
    s2_bank_reg   <= s1_bank_reg;
  end

  // Keep two output rows of sums
  integer index;

  always @(posedge clk) begin
    if (s2_valid_reg && s2_emit_reg) begin
      for (index = 0; index < 32; index = index + 1) begin
        vertical_reg[0][index] <= vertical_sums[25*index+:25];
        vertical_reg[1][index] <= vertical_sums[25*(32+index)+:25];
      end
    end
    s3_pair_reg <= s2_pair_reg;
    s3_bank_reg <= s2_bank_reg;
  end

  // Register the clipped rows
  always @(posedge clk) begin
    if (s3_valid_reg) begin
      out_rows <= clipped;
    end
    out_pair <= s3_pair_reg;
    out_bank <= s3_bank_reg;
  end

  // Advance the valid flags
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      out_valid    <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg && s2_emit_reg;
      out_valid    <= s3_valid_reg;
    end
  end

  // Advance the last flags
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_last_reg <= 1'b0;
      s2_last_reg <= 1'b0;
      s3_last_reg <= 1'b0;
      out_last    <= 1'b0;
    end else begin
      s1_last_reg <= in_last;
      s2_last_reg <= s1_last_reg;
      s3_last_reg <= s2_last_reg;
      out_last    <= s3_last_reg;
    end
  end

endmodule
