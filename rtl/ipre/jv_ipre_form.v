// Filtered, oriented and projected references

`include "jv_defs.vh"

module jv_ipre_form (
    input wire clk,

    // Job, three cycles after issue
    input wire [ 1:0] kind,
    input wire [ 1:0] sub,
    input wire [ 5:0] mode,
    input wire [23:0] modes4,

    // Substituted references of the job
    input wire [  64*10-1:0] big_left,
    input wire [  64*10-1:0] big_top,
    input wire [     10-1:0] big_corner,
    input wire [4*16*10-1:0] p8_left,
    input wire [4*16*10-1:0] p8_top,
    input wire [   4*10-1:0] p8_corner,
    input wire [16*8*10-1:0] p4_left,
    input wire [16*8*10-1:0] p4_top,
    input wire [  16*10-1:0] p4_corner,

    // Job and references three cycles later. Main lines hold ref[-N..2N+1] from index 0
    // (index x + 32, x + 8 and x + 4), side lines side[0..N]. Mode words are
    // {horizontal, angle, class}, and row words are (y + 1) * angle
    output reg [                  1:0] out_kind,
    output reg [                  1:0] out_sub,
    output reg [            98*10-1:0] big_main,
    output reg [            33*10-1:0] big_side,
    output reg [               10-1:0] big_corner_out,
    output reg [               10-1:0] big_dc,
    output reg [  `JV_IPRE_INFO_W-1:0] big_info,
    output reg [            32*12-1:0] big_rows,
    output reg [          4*26*10-1:0] p8_main,
    output reg [           4*9*10-1:0] p8_side,
    output reg [             4*10-1:0] p8_corner_out,
    output reg [             4*10-1:0] p8_dc,
    output reg [  `JV_IPRE_INFO_W-1:0] p8_info,
    output reg [             8*12-1:0] p8_rows,
    output reg [         16*14*10-1:0] p4_main,
    output reg [          16*5*10-1:0] p4_side,
    output reg [            16*10-1:0] p4_corner_out,
    output reg [            16*10-1:0] p4_dc,
    output reg [4*`JV_IPRE_INFO_W-1:0] p4_info,
    output reg [           4*4*12-1:0] p4_rows
);

  localparam integer SW = 10;
  localparam [1:0] KIND_P32 = 2'd2;
  localparam [1:0] CLASS_PLANAR = 2'd0;
  localparam [1:0] CLASS_DC = 2'd1;
  localparam [1:0] CLASS_ANGULAR = 2'd2;

  // intraPredAngle of a mode
  function automatic signed [6:0] angle_of(input [5:0] m);
    begin
      case (m)
        6'd2, 6'd34: angle_of = 7'sd32;
        6'd3, 6'd33: angle_of = 7'sd26;
        6'd4, 6'd32: angle_of = 7'sd21;
        6'd5, 6'd31: angle_of = 7'sd17;
        6'd6, 6'd30: angle_of = 7'sd13;
        6'd7, 6'd29: angle_of = 7'sd9;
        6'd8, 6'd28: angle_of = 7'sd5;
        6'd9, 6'd27: angle_of = 7'sd2;
        6'd11, 6'd25: angle_of = -7'sd2;
        6'd12, 6'd24: angle_of = -7'sd5;
        6'd13, 6'd23: angle_of = -7'sd9;
        6'd14, 6'd22: angle_of = -7'sd13;
        6'd15, 6'd21: angle_of = -7'sd17;
        6'd16, 6'd20: angle_of = -7'sd21;
        6'd17, 6'd19: angle_of = -7'sd26;
        6'd18: angle_of = -7'sd32;
        default: angle_of = 7'sd0;
      endcase
    end
  endfunction

  function automatic [`JV_IPRE_INFO_W-1:0] info_of(input [5:0] m);
    reg [1:0] mode_class;
    begin
      mode_class = (m == 6'd0) ? CLASS_PLANAR : (m == 6'd1) ? CLASS_DC : CLASS_ANGULAR;
      info_of[`JV_IPRE_INFO_CLASS] = mode_class;
      info_of[`JV_IPRE_INFO_ANGLE] = angle_of(m);
      info_of[`JV_IPRE_INFO_HORIZONTAL] = m >= 6'd2 && m < 6'd18;
    end
  endfunction

  // Filtering of neighbouring samples by block size and mode (8.4.4.2.3)
  function automatic filter_on(input [1:0] size_code, input [5:0] m);
    begin
      case (size_code)
        2'd3: filter_on = m != 6'd1 && m != 6'd10 && m != 6'd26;
        2'd2: filter_on = m != 6'd1 && (m < 6'd9 || m > 6'd11) && (m < 6'd25 || m > 6'd27);
        2'd1: filter_on = m == 6'd0 || m == 6'd2 || m == 6'd18 || m == 6'd34;
        default: filter_on = 1'b0;
      endcase
    end
  endfunction

  // invAngle index k of ref[-x] for a negative angle, as a side line position k - 1
  function automatic integer projection_index(input integer x, input integer angle_code,
                                              input integer limit);
    integer inverse;
    integer k;
    begin
      case (angle_code)
        0: inverse = 4096;
        1: inverse = 1638;
        2: inverse = 910;
        3: inverse = 630;
        4: inverse = 482;
        5: inverse = 390;
        6: inverse = 315;
        default: inverse = 256;
      endcase
      k = (x * inverse + 128) >> 8;
      projection_index = (k - 1 > limit) ? limit : k - 1;
    end
  endfunction

  function automatic [11:0] row_angle(input [5:0] step, input signed [6:0] angle);
    reg signed [11:0] product;
    begin
      product   = $signed({6'd0, step}) * $signed({{5{angle[6]}}, angle});
      row_angle = product;
    end
  endfunction

  function automatic [2:0] negative_code(input signed [6:0] angle);
    begin
      case (angle)
        -7'sd2:  negative_code = 3'd0;
        -7'sd5:  negative_code = 3'd1;
        -7'sd9:  negative_code = 3'd2;
        -7'sd13: negative_code = 3'd3;
        -7'sd17: negative_code = 3'd4;
        -7'sd21: negative_code = 3'd5;
        -7'sd26: negative_code = 3'd6;
        default: negative_code = 3'd7;
      endcase
    end
  endfunction

  // Merge eight terms of which at most one is not zero
  function automatic [SW-1:0] merge_terms(input [8*SW-1:0] terms);
    integer term;
    begin
      merge_terms = {SW{1'b0}};
      for (term = 0; term < 8; term = term + 1) begin
        merge_terms = merge_terms | terms[SW*term+:SW];
      end
    end
  endfunction

  // Four times the [1 2 1] filtered sample, rounded up by 2
  function automatic [SW+1:0] smooth_sum(input [SW-1:0] prior, input [SW-1:0] middle,
                                         input [SW-1:0] later);
    begin
      smooth_sum = {2'b00, prior} + {1'b0, middle, 1'b0} + {2'b00, later} + 12'd2;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Cycle 3: [1 2 1] filtered copies and partial DC sums
  // ---------------------------------------------------------------------------------------------

  wire big32 = kind == KIND_P32;

  wire [64*SW-1:0] big_left_f;
  wire [64*SW-1:0] big_top_f;
  wire [SW-1:0] big_corner_f;
  wire [4*16*SW-1:0] p8_left_f;
  wire [4*16*SW-1:0] p8_top_f;
  wire [4*SW-1:0] p8_corner_f;
  reg [12*16-1:0] big_sum4;
  reg [12*4*4-1:0] p8_sum4;
  reg [12*16*2-1:0] p4_sum4;

  // Neighbors of each sample along a line, the corner before the first
  genvar gi;
  genvar gp;
  generate
    for (gi = 0; gi < 64; gi = gi + 1) begin : g_big_smooth
      localparam integer PRIOR = (gi == 0) ? 0 : gi - 1;
      localparam integer LATER = (gi == 63) ? 63 : gi + 1;
      wire [SW+1:0] left_sum = smooth_sum(
          (gi == 0) ? big_corner : big_left[SW*PRIOR+:SW],
          big_left[SW*gi+:SW],
          big_left[SW*LATER+:SW]
      );
      wire [SW+1:0] top_sum = smooth_sum(
          (gi == 0) ? big_corner : big_top[SW*PRIOR+:SW], big_top[SW*gi+:SW], big_top[SW*LATER+:SW]
      );
      wire keep = (gi == 63) || (gi == 31 && !big32);
      assign big_left_f[SW*gi+:SW] = keep ? big_left[SW*gi+:SW] : left_sum[SW+1:2];
      assign big_top_f[SW*gi+:SW]  = keep ? big_top[SW*gi+:SW] : top_sum[SW+1:2];
      wire unused_ok = &{1'b0, left_sum[1:0], top_sum[1:0]};
    end
    for (gp = 0; gp < 4; gp = gp + 1) begin : g_p8_smooth
      for (gi = 0; gi < 16; gi = gi + 1) begin : g_sample
        localparam integer PRIOR = 16 * gp + ((gi == 0) ? 0 : gi - 1);
        localparam integer LATER = 16 * gp + ((gi == 15) ? 15 : gi + 1);
        localparam integer HERE = 16 * gp + gi;
        wire [SW+1:0] left_sum = smooth_sum(
            (gi == 0) ? p8_corner[SW*gp+:SW] : p8_left[SW*PRIOR+:SW],
            p8_left[SW*HERE+:SW],
            p8_left[SW*LATER+:SW]
        );
        wire [SW+1:0] top_sum = smooth_sum(
            (gi == 0) ? p8_corner[SW*gp+:SW] : p8_top[SW*PRIOR+:SW],
            p8_top[SW*HERE+:SW],
            p8_top[SW*LATER+:SW]
        );
        assign p8_left_f[SW*HERE+:SW] = (gi == 15) ? p8_left[SW*HERE+:SW] : left_sum[SW+1:2];
        assign p8_top_f[SW*HERE+:SW]  = (gi == 15) ? p8_top[SW*HERE+:SW] : top_sum[SW+1:2];
        wire unused_ok = &{1'b0, left_sum[1:0], top_sum[1:0]};
      end
      wire [SW+1:0] corner_sum = smooth_sum(
          p8_left[SW*16*gp+:SW], p8_corner[SW*gp+:SW], p8_top[SW*16*gp+:SW]
      );
      assign p8_corner_f[SW*gp+:SW] = corner_sum[SW+1:2];
      wire unused_ok = &{1'b0, corner_sum[1:0]};
    end
  endgenerate
  wire [SW+1:0] big_corner_sum = smooth_sum(big_left[SW-1:0], big_corner, big_top[SW-1:0]);
  assign big_corner_f = big_corner_sum[SW+1:2];

  integer i;
  integer pu;
  integer k;
  always @(*) begin
    // Sums of four: top then left
    for (k = 0; k < 8; k = k + 1) begin
      big_sum4[12*k+:12] = {2'b00, big_top[SW*4*k+:SW]} + {2'b00, big_top[SW*(4*k+1)+:SW]}
                         + {2'b00, big_top[SW*(4*k+2)+:SW]} + {2'b00, big_top[SW*(4*k+3)+:SW]};
      big_sum4[12*(8+k)+:12] = {2'b00, big_left[SW*4*k+:SW]} + {2'b00, big_left[SW*(4*k+1)+:SW]}
                             + {2'b00, big_left[SW*(4*k+2)+:SW]} + {2'b00, big_left[SW*(4*k+3)+:SW]};
    end
    for (pu = 0; pu < 4; pu = pu + 1) begin
      for (k = 0; k < 2; k = k + 1) begin
        p8_sum4[12*(4*pu+k)+:12] = {2'b00, p8_top[SW*(16*pu+4*k)+:SW]}
                                 + {2'b00, p8_top[SW*(16*pu+4*k+1)+:SW]}
                                 + {2'b00, p8_top[SW*(16*pu+4*k+2)+:SW]}
                                 + {2'b00, p8_top[SW*(16*pu+4*k+3)+:SW]};
        p8_sum4[12*(4*pu+2+k)+:12] = {2'b00, p8_left[SW*(16*pu+4*k)+:SW]}
                                   + {2'b00, p8_left[SW*(16*pu+4*k+1)+:SW]}
                                   + {2'b00, p8_left[SW*(16*pu+4*k+2)+:SW]}
                                   + {2'b00, p8_left[SW*(16*pu+4*k+3)+:SW]};
      end
    end
    for (pu = 0; pu < 16; pu = pu + 1) begin
      p4_sum4[12*(2*pu)+:12] = {2'b00, p4_top[SW*8*pu+:SW]} + {2'b00, p4_top[SW*(8*pu+1)+:SW]}
                             + {2'b00, p4_top[SW*(8*pu+2)+:SW]} + {2'b00, p4_top[SW*(8*pu+3)+:SW]};
      p4_sum4[12*(2*pu+1)+:12] = {2'b00, p4_left[SW*8*pu+:SW]} + {2'b00, p4_left[SW*(8*pu+1)+:SW]}
                               + {2'b00, p4_left[SW*(8*pu+2)+:SW]} + {2'b00, p4_left[SW*(8*pu+3)+:SW]};
    end
  end

  reg [1:0] kind_4;
  reg [1:0] sub_4;
  reg [5:0] mode_4;
  reg [23:0] modes4_4;
  reg [64*SW-1:0] big_left_4;
  reg [64*SW-1:0] big_top_4;
  reg [SW-1:0] big_corner_4;
  reg [64*SW-1:0] big_left_f4;
  reg [64*SW-1:0] big_top_f4;
  reg [SW-1:0] big_corner_f4;
  reg [4*16*SW-1:0] p8_left_4;
  reg [4*16*SW-1:0] p8_top_4;
  reg [4*SW-1:0] p8_corner_4;
  reg [4*16*SW-1:0] p8_left_f4;
  reg [4*16*SW-1:0] p8_top_f4;
  reg [4*SW-1:0] p8_corner_f4;
  reg [16*8*SW-1:0] p4_left_4;
  reg [16*8*SW-1:0] p4_top_4;
  reg [16*SW-1:0] p4_corner_4;
  reg [12*16-1:0] big_sum4_4;
  reg [12*4*4-1:0] p8_sum4_4;
  reg [12*16*2-1:0] p4_sum4_4;

  always @(posedge clk) begin
    kind_4        <= kind;
    sub_4         <= sub;
    mode_4        <= mode;
    modes4_4      <= modes4;
    big_left_4    <= big_left;
    big_top_4     <= big_top;
    big_corner_4  <= big_corner;
    big_left_f4   <= big_left_f;
    big_top_f4    <= big_top_f;
    big_corner_f4 <= big_corner_f;
    p8_left_4     <= p8_left;
    p8_top_4      <= p8_top;
    p8_corner_4   <= p8_corner;
    p8_left_f4    <= p8_left_f;
    p8_top_f4     <= p8_top_f;
    p8_corner_f4  <= p8_corner_f;
    p4_left_4     <= p4_left;
    p4_top_4      <= p4_top;
    p4_corner_4   <= p4_corner;
    big_sum4_4    <= big_sum4;
    p8_sum4_4     <= p8_sum4;
    p4_sum4_4     <= p4_sum4;
  end

  // ---------------------------------------------------------------------------------------------
  // Cycle 4: choose filtered or plain lines, orient them by the mode, row angles, DC of 8x8 and 4x4
  // ---------------------------------------------------------------------------------------------

  wire big32_4 = kind_4 == KIND_P32;
  wire [`JV_IPRE_INFO_W-1:0] common_info = info_of(mode_4);
  wire common_horizontal = common_info[`JV_IPRE_INFO_HORIZONTAL];
  wire signed [6:0] common_angle = common_info[`JV_IPRE_INFO_ANGLE];
  wire big_filter = filter_on(big32_4 ? 2'd3 : 2'd2, mode_4);
  wire p8_filter = filter_on(2'd1, mode_4);

  reg [66*SW-1:0] big_main_pos;
  reg [33*SW-1:0] big_side_5;
  reg [SW-1:0] big_corner_5;
  reg [4*18*SW-1:0] p8_main_pos;
  reg [4*9*SW-1:0] p8_side_5;
  reg [4*SW-1:0] p8_corner_5;
  reg [16*10*SW-1:0] p4_main_pos;
  reg [16*5*SW-1:0] p4_side_5;
  reg [16*SW-1:0] p4_corner_5;
  reg [32*12-1:0] big_rows_5;
  reg [8*12-1:0] p8_rows_5;
  reg [4*4*12-1:0] p4_rows_5;
  reg [4*`JV_IPRE_INFO_W-1:0] p4_info_5;
  reg [14*4-1:0] big_sum16;
  reg [4*SW-1:0] p8_dc_5;
  reg [16*SW-1:0] p4_dc_5;

  reg [64*SW-1:0] line_left;
  reg [64*SW-1:0] line_top;
  reg [SW-1:0] line_corner;
  reg quadrant_horizontal;
  reg [6:0] quadrant_angle;
  reg [`JV_IPRE_INFO_W-1:0] quadrant_info;
  reg [13:0] p8_total[0:3];
  reg [12:0] p4_total[0:15];
  integer q;
  always @(*) begin
    line_left   = big_filter ? big_left_f4 : big_left_4;
    line_top    = big_filter ? big_top_f4 : big_top_4;
    line_corner = big_filter ? big_corner_f4 : big_corner_4;
    big_main_pos[SW-1:0] = line_corner;
    for (i = 0; i < 64; i = i + 1) begin
      big_main_pos[SW*(1+i)+:SW] = common_horizontal ? line_left[SW*i+:SW] : line_top[SW*i+:SW];
    end
    big_main_pos[SW*65+:SW] = common_horizontal ? line_left[SW*63+:SW] : line_top[SW*63+:SW];
    for (i = 0; i < 33; i = i + 1) begin
      big_side_5[SW*i+:SW] = common_horizontal ? line_top[SW*i+:SW] : line_left[SW*i+:SW];
    end
    big_corner_5 = line_corner;

    for (pu = 0; pu < 4; pu = pu + 1) begin
      line_left[16*SW-1:0] = p8_filter ? p8_left_f4[16*SW*pu+:16*SW] : p8_left_4[16*SW*pu+:16*SW];
      line_top[16*SW-1:0] = p8_filter ? p8_top_f4[16*SW*pu+:16*SW] : p8_top_4[16*SW*pu+:16*SW];
      line_corner = p8_filter ? p8_corner_f4[SW*pu+:SW] : p8_corner_4[SW*pu+:SW];
      p8_main_pos[SW*18*pu+:SW] = line_corner;
      for (i = 0; i < 16; i = i + 1) begin
        p8_main_pos[SW*(18*pu+1+i)+:SW] = common_horizontal ? line_left[SW*i+:SW] : line_top[SW*i+:SW];
      end
      p8_main_pos[SW*(18*pu+17)+:SW] = common_horizontal ? line_left[SW*15+:SW] : line_top[SW*15+:SW];
      for (i = 0; i < 9; i = i + 1) begin
        p8_side_5[SW*(9*pu+i)+:SW] = common_horizontal ? line_top[SW*i+:SW] : line_left[SW*i+:SW];
      end
      p8_corner_5[SW*pu+:SW] = line_corner;
    end

    for (q = 0; q < 4; q = q + 1) begin
      p4_info_5[`JV_IPRE_INFO_W*q+:`JV_IPRE_INFO_W] = info_of(modes4_4[6*q+:6]);
    end
    for (pu = 0; pu < 16; pu = pu + 1) begin
      quadrant_info = p4_info_5[`JV_IPRE_INFO_W*(pu>>2)+:`JV_IPRE_INFO_W];
      quadrant_horizontal = quadrant_info[`JV_IPRE_INFO_HORIZONTAL];
      p4_main_pos[SW*10*pu+:SW] = p4_corner_4[SW*pu+:SW];
      for (i = 0; i < 8; i = i + 1) begin
        p4_main_pos[SW*(10*pu+1+i)+:SW] = quadrant_horizontal ? p4_left_4[SW*(8*pu+i)+:SW] :
                                                            p4_top_4[SW*(8*pu+i)+:SW];
      end
      p4_main_pos[SW*(10*pu+9)+:SW] = quadrant_horizontal ? p4_left_4[SW*(8*pu+7)+:SW] :
                                                        p4_top_4[SW*(8*pu+7)+:SW];
      for (i = 0; i < 5; i = i + 1) begin
        p4_side_5[SW*(5*pu+i)+:SW] = quadrant_horizontal ? p4_top_4[SW*(8*pu+i)+:SW] :
                                                       p4_left_4[SW*(8*pu+i)+:SW];
      end
      p4_corner_5[SW*pu+:SW] = p4_corner_4[SW*pu+:SW];
    end

    // Row angles (y + 1) * intraPredAngle
    for (i = 0; i < 32; i = i + 1) begin
      big_rows_5[12*i+:12] = row_angle(i[5:0] + 6'd1, common_angle);
    end
    for (i = 0; i < 8; i = i + 1) begin
      p8_rows_5[12*i+:12] = row_angle(i[5:0] + 6'd1, common_angle);
    end
    for (q = 0; q < 4; q = q + 1) begin
      quadrant_info = p4_info_5[`JV_IPRE_INFO_W*q+:`JV_IPRE_INFO_W];
      quadrant_angle = quadrant_info[`JV_IPRE_INFO_ANGLE];
      for (i = 0; i < 4; i = i + 1) begin
        p4_rows_5[12*(4*q+i)+:12] = row_angle(i[5:0] + 6'd1, quadrant_angle);
      end
    end

    // DC: sums of sixteen for the large PU, final values for 8x8 and 4x4
    for (k = 0; k < 4; k = k + 1) begin
      big_sum16[14*k+:14] = {2'b00, big_sum4_4[12*4*k+:12]} + {2'b00, big_sum4_4[12*(4*k+1)+:12]}
                          + {2'b00, big_sum4_4[12*(4*k+2)+:12]} + {2'b00, big_sum4_4[12*(4*k+3)+:12]};
    end
    for (pu = 0; pu < 4; pu = pu + 1) begin
      p8_total[pu] = {2'b00, p8_sum4_4[12*4*pu+:12]} + {2'b00, p8_sum4_4[12*(4*pu+1)+:12]}
                   + {2'b00, p8_sum4_4[12*(4*pu+2)+:12]} + {2'b00, p8_sum4_4[12*(4*pu+3)+:12]} + 14'd8;
      p8_dc_5[SW*pu+:SW] = p8_total[pu][13:4];
    end
    for (pu = 0; pu < 16; pu = pu + 1) begin
      p4_total[pu] = {1'b0, p4_sum4_4[12*2*pu+:12]} + {1'b0, p4_sum4_4[12*(2*pu+1)+:12]} + 13'd4;
      p4_dc_5[SW*pu+:SW] = p4_total[pu][12:3];
    end
  end

  reg [1:0] kind_5;
  reg [1:0] sub_5;
  reg [`JV_IPRE_INFO_W-1:0] common_info_5;
  reg [66*SW-1:0] big_main_pos_5;
  reg [33*SW-1:0] big_side_5r;
  reg [SW-1:0] big_corner_5r;
  reg [4*18*SW-1:0] p8_main_pos_5;
  reg [4*9*SW-1:0] p8_side_5r;
  reg [4*SW-1:0] p8_corner_5r;
  reg [16*10*SW-1:0] p4_main_pos_5;
  reg [16*5*SW-1:0] p4_side_5r;
  reg [16*SW-1:0] p4_corner_5r;
  reg [32*12-1:0] big_rows_5r;
  reg [8*12-1:0] p8_rows_5r;
  reg [4*4*12-1:0] p4_rows_5r;
  reg [4*`JV_IPRE_INFO_W-1:0] p4_info_5r;
  reg [14*4-1:0] big_sum16_5;
  reg [4*SW-1:0] p8_dc_5r;
  reg [16*SW-1:0] p4_dc_5r;

  always @(posedge clk) begin
    kind_5         <= kind_4;
    sub_5          <= sub_4;
    common_info_5  <= common_info;
    big_main_pos_5 <= big_main_pos;
    big_side_5r    <= big_side_5;
    big_corner_5r  <= big_corner_5;
    p8_main_pos_5  <= p8_main_pos;
    p8_side_5r     <= p8_side_5;
    p8_corner_5r   <= p8_corner_5;
    p4_main_pos_5  <= p4_main_pos;
    p4_side_5r     <= p4_side_5;
    p4_corner_5r   <= p4_corner_5;
    big_rows_5r    <= big_rows_5;
    p8_rows_5r     <= p8_rows_5;
    p4_rows_5r     <= p4_rows_5;
    p4_info_5r     <= p4_info_5;
    big_sum16_5    <= big_sum16;
    p8_dc_5r       <= p8_dc_5;
    p4_dc_5r       <= p4_dc_5;
  end

  // ---------------------------------------------------------------------------------------------
  // Cycle 5: project the side line for negative angles, DC of the large PU
  // ---------------------------------------------------------------------------------------------

  wire big32_5 = kind_5 == KIND_P32;
  wire [2:0] common_code = negative_code(common_info_5[8:2]);

  reg [98*SW-1:0] big_main_6;
  reg [4*26*SW-1:0] p8_main_6;
  reg [16*14*SW-1:0] p4_main_6;
  reg [SW-1:0] big_dc_6;
  reg [15:0] big_total;

  // Project the side line for each negative angle from constant positions, because a computed
  // part-select of the side lines builds a barrel shifter for every sample
  wire [7:0] common_hot = 8'd1 << common_code;
  wire [32*SW-1:0] big_projected;
  wire [4*8*SW-1:0] p8_projected;
  wire [16*4*SW-1:0] p4_projected;

  genvar ga;
  genvar gx;
  generate
    for (gx = 1; gx <= 32; gx = gx + 1) begin : g_big
      wire [8*SW-1:0] terms;
      for (ga = 0; ga < 8; ga = ga + 1) begin : g_angle
        localparam integer INDEX = projection_index(gx, ga, 32);
        assign terms[SW*ga+:SW] = common_hot[ga] ? big_side_5r[SW*INDEX+:SW] : {SW{1'b0}};
      end
      assign big_projected[SW*(gx-1)+:SW] = merge_terms(terms);
    end

    for (gp = 0; gp < 4; gp = gp + 1) begin : g_p8
      for (gx = 1; gx <= 8; gx = gx + 1) begin : g_sample
        wire [8*SW-1:0] terms;
        for (ga = 0; ga < 8; ga = ga + 1) begin : g_angle
          localparam integer INDEX = 9 * gp + projection_index(gx, ga, 8);
          assign terms[SW*ga+:SW] = common_hot[ga] ? p8_side_5r[SW*INDEX+:SW] : {SW{1'b0}};
        end
        assign p8_projected[SW*(8*gp+gx-1)+:SW] = merge_terms(terms);
      end
    end

    for (gp = 0; gp < 16; gp = gp + 1) begin : g_p4
      // Take the angle field (bits 8:2) of the quadrant's info word
      localparam integer ANGLE_LSB = `JV_IPRE_INFO_W * (gp / 4) + 2;
      wire [7:0] quadrant_hot = 8'd1 << negative_code(p4_info_5r[ANGLE_LSB+:7]);
      for (gx = 1; gx <= 4; gx = gx + 1) begin : g_sample
        wire [8*SW-1:0] terms;
        for (ga = 0; ga < 8; ga = ga + 1) begin : g_angle
          localparam integer INDEX = 5 * gp + projection_index(gx, ga, 4);
          assign terms[SW*ga+:SW] = quadrant_hot[ga] ? p4_side_5r[SW*INDEX+:SW] : {SW{1'b0}};
        end
        assign p4_projected[SW*(4*gp+gx-1)+:SW] = merge_terms(terms);
      end
    end
  endgenerate

  integer x;
  always @(*) begin
    big_main_6 = {98 * SW{1'b0}};
    big_main_6[SW*32+:66*SW] = big_main_pos_5;
    for (x = 1; x <= 32; x = x + 1) begin
      big_main_6[SW*(32-x)+:SW] = big_projected[SW*(x-1)+:SW];
    end

    p8_main_6 = {4 * 26 * SW{1'b0}};
    for (pu = 0; pu < 4; pu = pu + 1) begin
      p8_main_6[SW*(26*pu+8)+:18*SW] = p8_main_pos_5[SW*18*pu+:18*SW];
      for (x = 1; x <= 8; x = x + 1) begin
        p8_main_6[SW*(26*pu+8-x)+:SW] = p8_projected[SW*(8*pu+x-1)+:SW];
      end
    end

    p4_main_6 = {16 * 14 * SW{1'b0}};
    for (pu = 0; pu < 16; pu = pu + 1) begin
      p4_main_6[SW*(14*pu+4)+:10*SW] = p4_main_pos_5[SW*10*pu+:10*SW];
      for (x = 1; x <= 4; x = x + 1) begin
        p4_main_6[SW*(14*pu+4-x)+:SW] = p4_projected[SW*(4*pu+x-1)+:SW];
      end
    end

    big_total = {2'b00, big_sum16_5[13:0]} + {2'b00, big_sum16_5[14*2+:14]}
              + (big32_5 ? {2'b00, big_sum16_5[14+:14]} + {2'b00, big_sum16_5[14*3+:14]} : 16'd0)
              + (big32_5 ? 16'd32 : 16'd16);
    big_dc_6 = big32_5 ? big_total[15:6] : big_total[14:5];
  end

  // Rounding bits below the DC values and the corner
  reg [4*4+16*3-1:0] dropped;
  always @(*) begin
    for (pu = 0; pu < 4; pu = pu + 1) begin
      dropped[4*pu+:4] = p8_total[pu][3:0];
    end
    for (pu = 0; pu < 16; pu = pu + 1) begin
      dropped[16+3*pu+:3] = p4_total[pu][2:0];
    end
  end
  wire unused_ok = &{1'b0, dropped, big_total[4:0], big_corner_sum[1:0], quadrant_info[`JV_IPRE_INFO_CLASS],
                     p4_info_5r[`JV_IPRE_INFO_CLASS], p4_info_5r[`JV_IPRE_INFO_HORIZONTAL]};

  always @(posedge clk) begin
    out_kind       <= kind_5;
    out_sub        <= sub_5;
    big_main       <= big_main_6;
    big_side       <= big_side_5r;
    big_corner_out <= big_corner_5r;
    big_dc         <= big_dc_6;
    big_info       <= common_info_5;
    big_rows       <= big_rows_5r;
    p8_main        <= p8_main_6;
    p8_side        <= p8_side_5r;
    p8_corner_out  <= p8_corner_5r;
    p8_dc          <= p8_dc_5r;
    p8_info        <= common_info_5;
    p8_rows        <= p8_rows_5r;
    p4_main        <= p4_main_6;
    p4_side        <= p4_side_5r;
    p4_corner_out  <= p4_corner_5r;
    p4_dc          <= p4_dc_5r;
    p4_info        <= p4_info_5r;
    p4_rows        <= p4_rows_5r;
  end

endmodule
