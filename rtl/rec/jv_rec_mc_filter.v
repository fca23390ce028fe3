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
  function signed [7:0] luma_tap;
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

  function signed [7:0] chroma_tap;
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
  function signed [7:0] vertical_tap;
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

  integer row;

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

  // Filter both rows across into the shift of the last ten rows, row t lane l at bits 16 * (32 * t + l)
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

  reg signed [19:0] horizontal [0:1][0:31];
  reg signed [19:0] product;
  reg [9:0]         sample;
  integer lane;
  integer k;

  always @(*) begin
    for (row = 0; row < 2; row = row + 1) begin
      for (lane = 0; lane < 32; lane = lane + 1) begin
        horizontal[row][lane] = 20'sd0;
        for (k = 0; k < 8; k = k + 1) begin
          if (s1_chroma_reg) begin
            sample = select_reg[row][10*(2*((lane%16)+(k%4))+lane/16)+:10];
            product = (k < 4) ? chroma_tap(s1_frac_x_reg, k[1:0]) * $signed({10'd0, sample}) : 20'sd0;
          end else begin
            sample = select_reg[row][10*(lane+k)+:10];
            product = luma_tap(s1_frac_x_reg[1:0], k[2:0]) * $signed({10'd0, sample});
          end
          horizontal[row][lane] = horizontal[row][lane] + product;
        end
      end
    end
  end

  // Drop the extra bits of 10-bit samples, so the intermediate fits 16 bits
  reg signed [19:0]      scaled [0:1][0:31];
  reg [2*WINDOW_ROW-1:0] scaled_rows;

  always @(*) begin
    for (row = 0; row < 2; row = row + 1) begin
      for (lane = 0; lane < 32; lane = lane + 1) begin
        scaled[row][lane] = ten_bit ? (horizontal[row][lane] >>> 2) : horizontal[row][lane];
        scaled_rows[WINDOW_ROW*row+16*lane+:16] = scaled[row][lane][15:0];
      end
    end
  end

  integer t;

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

  // Filter two output rows down
  reg signed [24:0] vertical_reg [0:1][0:31];
  reg               s3_valid_reg;
  reg [3:0]         s3_pair_reg;
  reg               s3_bank_reg;
  reg               s3_last_reg;

  reg signed [24:0] vertical_sum [0:1][0:31];
  reg [9*8-1:0]     weights;
  reg signed [7:0]  weight;

  // Find the nine weights once for every lane
  always @(*) begin
    for (t = 0; t < 9; t = t + 1) begin
      weights[8*t+:8] = vertical_tap(s2_chroma_reg, s2_odd_reg, s2_frac_y_reg, t[3:0]);
    end
  end

  always @(*) begin
    for (lane = 0; lane < 32; lane = lane + 1) begin
      vertical_sum[0][lane] = 25'sd0;
      vertical_sum[1][lane] = 25'sd0;
      for (t = 0; t < 9; t = t + 1) begin
        weight = weights[8*t+:8];
        vertical_sum[0][lane] = vertical_sum[0][lane] + weight * $signed(window_reg[16*(32*t+lane)+:16]);
        vertical_sum[1][lane] = vertical_sum[1][lane] + weight * $signed(window_reg[16*(32*(t+1)+lane)+:16]);
      end
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg && s2_emit_reg) begin
      for (lane = 0; lane < 32; lane = lane + 1) begin
        vertical_reg[0][lane] <= vertical_sum[0][lane];
        vertical_reg[1][lane] <= vertical_sum[1][lane];
      end
    end
    s3_pair_reg <= s2_pair_reg;
    s3_bank_reg <= s2_bank_reg;
  end

  // Round once for the second shift and the default weighted prediction
  wire [9:0] maximum = ten_bit ? 10'd1023 : 10'd255;
  reg signed [24:0] rounded;
  reg [2*32*10-1:0] clipped;

  always @(*) begin
    for (row = 0; row < 2; row = row + 1) begin
      for (lane = 0; lane < 32; lane = lane + 1) begin
        rounded = ten_bit ? ((vertical_reg[row][lane] + 25'sd512) >>> 10)
                          : ((vertical_reg[row][lane] + 25'sd2048) >>> 12);
        if (rounded < 25'sd0) begin
          clipped[320*row+10*lane+:10] = 10'd0;
        end else if (rounded > $signed({15'd0, maximum})) begin
          clipped[320*row+10*lane+:10] = maximum;
        end else begin
          clipped[320*row+10*lane+:10] = rounded[9:0];
        end
      end
    end
  end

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
