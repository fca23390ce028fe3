// Merge and AMVP candidates

`include "jv_defs.vh"

module jv_md_mvp (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        flush,
    input  wire                        start,
    input  wire                        active,
    input  wire [5:0]                  ctu_col,
    input  wire [5:0]                  ctu_row,
    input  wire [3:0]                  ctu_width8,
    input  wire [3:0]                  ctu_height8,
    input  wire [`JV_DIM_W-1:0]        pic_width,
    input  wire [`JV_DIM_W-1:0]        pic_height,
    input  wire                        clean,
    input  wire [`JV_DIM_W-1:0]        clean_x,

    // Motion results of jv_fme
    output wire                        fmv_rd_en,
    output wire [`JV_PU_W-1:0]         fmv_rd_pu,
    input  wire [`JV_FMV_W-1:0]        fmv_rd_data,
    input  wire [6:0]                  fmv_count,

    // Final decisions of earlier CTUs
    input  wire [16*`JV_MD_LEFT_W-1:0] left_units,
    output wire                        above_rd_en,
    output wire [7:0]                  above_rd_addr,
    input  wire [2*`JV_MD_ABOVE_W-1:0] above_rd_data,

    // Candidates of each CU inside the picture, in post-order
    output wire                        cu_valid,
    input  wire [2:0]                  cu_space,
    output wire [`JV_PU_W-1:0]         cu_pu,
    output wire [7:0]                  cu_place,
    output wire [2:0]                  cu_merge_exists,
    output wire [3*`JV_MD_MV_W-1:0]    cu_merge_mv,
    output wire                        cu_amvp_valid,
    output wire [`JV_MD_MV_W-1:0]      cu_amvp_mv,
    output wire [`JV_SATD_W-1:0]       cu_amvp_satd,
    output wire                        cu_mvp_idx,
    output wire [5:0]                  cu_amvp_header,
    output wire                        done
);

  localparam [1:0] KIND_INTER = 2'd2;
  localparam integer MV_W = `JV_MD_MV_W;

  // PU index of a CU from its level and position in 8x8 units
  function [6:0] pu_index(input [1:0] level, input [2:0] x8, input [2:0] y8);
    begin
      case (level)
        2'd0: pu_index = 7'd21 + {1'b0, y8[2], x8[2], y8[1], x8[1], y8[0], x8[0]};
        2'd1: pu_index = 7'd5 + {3'b000, y8[2], x8[2], y8[1], x8[1]};
        2'd2: pu_index = 7'd1 + {5'b00000, y8[2], x8[2]};
        default: pu_index = 7'd0;
      endcase
    end
  endfunction

  // Level and position of the CU at a place in post-order: 21 places per 32x32 quadrant, 5 per 16x16 group
  function [7:0] post_cu(input [6:0] place);
    reg [1:0] q;
    reg [1:0] g;
    reg [6:0] rest;
    reg [6:0] k;
    begin
      q = (place >= 7'd63) ? 2'd3 : (place >= 7'd42) ? 2'd2 : (place >= 7'd21) ? 2'd1 : 2'd0;
      rest = place - 7'd21 * {5'd0, q};
      g = (rest >= 7'd15) ? 2'd3 : (rest >= 7'd10) ? 2'd2 : (rest >= 7'd5) ? 2'd1 : 2'd0;
      k = rest - 7'd5 * {5'd0, g};
      if (place == 7'd84) begin
        post_cu = {2'd3, 3'd0, 3'd0};
      end else if (rest == 7'd20) begin
        post_cu = {2'd2, q[0], 2'b00, q[1], 2'b00};
      end else if (k == 7'd4) begin
        post_cu = {2'd1, q[0], g[0], 1'b0, q[1], g[1], 1'b0};
      end else begin
        post_cu = {2'd0, q[0], g[0], k[0], q[1], g[1], k[1]};
      end
    end
  endfunction

  // Z-scan order of a 4x4 block of the CTU
  function [7:0] morton(input [3:0] x4, input [3:0] y4);
    begin
      morton = {y4[3], x4[3], y4[2], x4[2], y4[1], x4[1], y4[0], x4[0]};
    end
  endfunction

  // Bins of one vector difference component. Every vector and predictor is allowed, so a difference stays
  // within 1,024 and its code within 10 bits
  function [4:0] mvd_bits(input [MV_W/2:0] difference);
    reg [MV_W/2:0] size;
    reg [MV_W/2:0] code;
    reg [3:0] length;
    integer bit_index;
    begin
      size = difference[MV_W/2] ? -difference : difference;
      code = ((size - 2) >> 1) + 1;
      length = 4'd0;
      for (bit_index = 0; bit_index <= MV_W / 2; bit_index = bit_index + 1) begin
        if (code[bit_index]) length = bit_index[3:0] + 4'd1;
      end
      if (size == 0) mvd_bits = 5'd1;
      else if (size == 1) mvd_bits = 5'd3;
      else mvd_bits = 5'd3 + {length, 1'b0};
    end
  endfunction

  // Vector allowed for the CU: search range, and the clean area in a clean CTU
  function allowed(input [MV_W-1:0] mv, input [`JV_DIM_W-1:0] x, input [6:0] size, input in_clean,
                   input [`JV_DIM_W-1:0] clean_edge);
    reg signed [MV_W/2-1:0] mvx;
    reg signed [MV_W/2-1:0] mvy;
    reg signed [15:0] luma_end;
    reg signed [15:0] chroma_end;
    begin
      mvx = mv[MV_W/2-1:0];
      mvy = mv[MV_W-1:MV_W/2];
      luma_end = $signed({4'd0, x}) + $signed({9'd0, size}) - 16'sd1 + (mvx >>> 2)
                 + ((mvx[1:0] != 2'd0) ? 16'sd4 : 16'sd0);
      chroma_end = $signed({5'd0, x[`JV_DIM_W-1:1]}) + $signed({10'd0, size[6:1]}) - 16'sd1 + (mvx >>> 3)
                   + ((mvx[2:0] != 3'd0) ? 16'sd2 : 16'sd0);
      allowed = (mvx >= -16'sd512) && (mvx <= 16'sd512) && (mvy >= -16'sd192) && (mvy <= 16'sd192)
                && (!in_clean || ((luma_end <= $signed({4'd0, clean_edge}) - 16'sd6)
                                  && (chroma_end <= $signed({5'd0, clean_edge[`JV_DIM_W-1:1]}) - 16'sd3)));
    end
  endfunction

  wire [`JV_DIM_W-1:0] ctu_x0 = {ctu_col, 6'd0};
  wire [`JV_DIM_W-1:0] ctu_y0 = {ctu_row, 6'd0};

  // Read every PU's motion result in post-order as soon as jv_fme has it
  reg       load_active_reg;
  reg [6:0] load_place_reg;
  reg [6:0] loaded_reg;
  reg       load1_valid_reg;
  reg       load2_valid_reg;
  reg [6:0] load1_pu_reg;
  reg [6:0] load2_pu_reg;

  wire [7:0] load_cu   = post_cu(load_place_reg);
  wire       load_read = load_active_reg && (load_place_reg < fmv_count);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      load_active_reg <= 1'b0;
      load1_valid_reg <= 1'b0;
      load2_valid_reg <= 1'b0;
    end else begin
      if (start) begin
        load_active_reg <= active;
      end else if (load_read && load_place_reg == 7'd84) begin
        load_active_reg <= 1'b0;
      end
      load1_valid_reg <= load_read;
      load2_valid_reg <= load1_valid_reg;
    end
    if (start) begin
      load_place_reg <= 7'd0;
    end else if (load_read) begin
      load_place_reg <= load_place_reg + 7'd1;
    end
    load1_pu_reg <= fmv_rd_pu;
    load2_pu_reg <= load1_pu_reg;
  end

  assign fmv_rd_en = load_read;
  assign fmv_rd_pu = pu_index(load_cu[7:6], load_cu[5:3], load_cu[2:0]);

  reg                  motion_valid_reg[0:84];
  reg [MV_W-1:0]       motion_mv_reg[0:84];
  reg [`JV_SATD_W-1:0] motion_satd_reg[0:84];

  wire [MV_W/2-1:0] fmv_x = {{(MV_W / 2 - 11) {fmv_rd_data[11]}}, fmv_rd_data[`JV_FMV_X]};
  wire [MV_W/2-1:0] fmv_y = {{(MV_W / 2 - 9) {fmv_rd_data[20]}}, fmv_rd_data[`JV_FMV_Y]};

  always @(posedge clk) begin
    if (load2_valid_reg) begin
      motion_mv_reg[load2_pu_reg]   <= {fmv_y, fmv_x};
      motion_satd_reg[load2_pu_reg] <= fmv_rd_data[`JV_FMV_SATD];
    end
  end

  // Clear the motion flags at reset, because the AMVP flag of every walked CU is read from them
  integer pu;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (pu = 0; pu < 85; pu = pu + 1) begin
        motion_valid_reg[pu] <= 1'b0;
      end
    end else if (load2_valid_reg) begin
      motion_valid_reg[load2_pu_reg] <= fmv_rd_data[`JV_FMV_VALID];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      loaded_reg <= 7'd0;
    end else if (load2_valid_reg) begin
      loaded_reg <= loaded_reg + 7'd1;
    end
  end

  // Take the above line from 8 columns left of the CTU to 72 right of its left edge. The entry left of
  // the CTU is kept from the previous CTU's read, because that CTU has since written its own bottom row
  // over it
  reg [2:0]                above_word_reg;
  reg                      above_active_reg;
  reg                      above_valid_reg;
  reg [2:0]                above_index_reg;
  reg [`JV_MD_ABOVE_W-1:0] above_reg[0:9];
  reg [`JV_MD_ABOVE_W-1:0] corner_next_reg;
  reg                      above_done_reg;

  wire right_inside = ({1'b0, ctu_x0} + 13'd64 < {1'b0, pic_width});
  wire above_read   = above_active_reg && (above_word_reg != 3'd4 || right_inside);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      above_active_reg <= 1'b0;
      above_valid_reg  <= 1'b0;
      above_done_reg   <= 1'b0;
    end else begin
      if (start) begin
        above_active_reg <= 1'b1;
        above_done_reg   <= 1'b0;
      end else if (above_active_reg && above_word_reg == 3'd4) begin
        above_active_reg <= 1'b0;
      end
      above_valid_reg <= above_read;
      if (above_valid_reg && above_index_reg == 3'd4) begin
        above_done_reg <= 1'b1;
      end else if (above_active_reg && above_word_reg == 3'd4 && !above_read) begin
        above_done_reg <= 1'b1;
      end
    end
    if (start) begin
      above_word_reg <= 3'd0;
      above_reg[0]   <= corner_next_reg;
    end else if (above_active_reg) begin
      above_word_reg <= above_word_reg + 3'd1;
    end
    above_index_reg <= above_word_reg;
    if (above_valid_reg) begin
      case (above_index_reg)
        3'd0: {above_reg[2], above_reg[1]} <= above_rd_data;
        3'd1: {above_reg[4], above_reg[3]} <= above_rd_data;
        3'd2: {above_reg[6], above_reg[5]} <= above_rd_data;
        3'd3: begin
          {above_reg[8], above_reg[7]} <= above_rd_data;
          corner_next_reg <= above_rd_data[`JV_MD_ABOVE_W+:`JV_MD_ABOVE_W];
        end
        default: above_reg[9] <= above_rd_data[`JV_MD_ABOVE_W-1:0];
      endcase
    end
  end

  assign above_rd_en   = above_read;
  assign above_rd_addr = {ctu_col, 2'b00} + {5'd0, above_word_reg};

  // Walk the CUs in post-order once their own result is loaded; the same-size neighbors come earlier
  reg       s1_valid_reg;
  reg       s2_valid_reg;
  reg       s3_valid_reg;
  reg       walk_active_reg;
  reg [6:0] walk_place_reg;

  wire [7:0] walk_cu    = post_cu(walk_place_reg);
  wire [1:0] walk_level = walk_cu[7:6];
  wire [2:0] walk_x8    = walk_cu[5:3];
  wire [2:0] walk_y8    = walk_cu[2:0];
  wire [3:0] walk_span  = 4'd1 << walk_level;
  wire       walk_whole = ({1'b0, walk_x8} + walk_span <= ctu_width8) && ({1'b0, walk_y8} + walk_span <= ctu_height8);
  wire [1:0] in_flight  = {1'b0, s1_valid_reg} + {1'b0, s2_valid_reg} + {1'b0, s3_valid_reg};
  wire       walk_room  = (cu_space > {1'b0, in_flight});
  wire       walk_step  = walk_active_reg && above_done_reg && (walk_place_reg < loaded_reg) && walk_room;
  wire       walk_issue = walk_step && walk_whole;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      walk_active_reg <= 1'b0;
    end else if (start) begin
      walk_active_reg <= active;
    end else if (walk_step && walk_place_reg == 7'd84) begin
      walk_active_reg <= 1'b0;
    end
    if (!rst_n || start) begin
      walk_place_reg <= 7'd0;
    end else if (walk_step) begin
      walk_place_reg <= walk_place_reg + 7'd1;
    end
  end

  // Locate the neighbors A1, B1, B0, A0 and B2 of the CU
  wire [3:0] x4 = {walk_x8, 1'b0};
  wire [3:0] y4 = {walk_y8, 1'b0};
  wire [4:0] span4 = {walk_span, 1'b0};
  wire [7:0] here = morton(x4, y4);
  wire [2:0] span8 = walk_span[2:0];
  wire [3:0] right8 = {1'b0, walk_x8} + walk_span;
  wire [3:0] below8 = {1'b0, walk_y8} + walk_span;
  wire [`JV_DIM_W:0] right_x = {1'b0, ctu_x0} + {6'd0, right8, 3'b000};
  wire [`JV_DIM_W:0] below_y = {1'b0, ctu_y0} + {6'd0, below8, 3'b000};
  wire [3:0] right4 = x4 + {walk_span[2:0], 1'b0};
  wire [4:0] below4 = {1'b0, y4} + span4;
  wire       has_left  = (ctu_col != 6'd0);
  wire       has_above = (ctu_row != 6'd0);

  reg [4:0]      in_ctu;
  reg [4:0]      position_ok;
  reg [6:0]      inside_pu[0:4];
  reg [1:0]      outside_kind[0:4];
  reg [MV_W-1:0] outside_mv[0:4];

  wire [3:0]               a1_unit = below4[3:0] - 4'd1;
  wire [3:0]               b2_unit = y4 - 4'd1;
  wire [`JV_MD_LEFT_W-1:0] left_a1 = left_units[`JV_MD_LEFT_W*a1_unit+:`JV_MD_LEFT_W];
  wire [`JV_MD_LEFT_W-1:0] left_a0 = left_units[`JV_MD_LEFT_W*below4[3:0]+:`JV_MD_LEFT_W];
  wire [`JV_MD_LEFT_W-1:0] left_b2 = left_units[`JV_MD_LEFT_W*b2_unit+:`JV_MD_LEFT_W];
  wire [`JV_MD_ABOVE_W-1:0] above_b1 = above_reg[right8];
  wire [`JV_MD_ABOVE_W-1:0] above_b0 = above_reg[right8+4'd1];
  wire [`JV_MD_ABOVE_W-1:0] above_b2 = above_reg[{1'b0, walk_x8}];

  wire unused_modes = &{1'b0, left_a1[`JV_MD_LEFT_MODE], left_a0[`JV_MD_LEFT_MODE], left_b2[`JV_MD_LEFT_MODE],
                        above_b1[11:0], above_b0[11:0], above_b2[11:0], below4[4]};

  integer n;

  always @(*) begin
    for (n = 0; n < 5; n = n + 1) begin
      in_ctu[n]       = 1'b0;
      position_ok[n]  = 1'b0;
      inside_pu[n]    = 7'd0;
      outside_kind[n] = 2'd0;
      outside_mv[n]   = {MV_W{1'b0}};
    end

    // A1, left of the bottom row
    if (walk_x8 != 3'd0) begin
      in_ctu[0]      = 1'b1;
      position_ok[0] = 1'b1;
      inside_pu[0]   = pu_index(walk_level, walk_x8 - span8, walk_y8);
    end else begin
      position_ok[0]  = has_left;
      outside_kind[0] = left_a1[`JV_MD_LEFT_KIND];
      outside_mv[0]   = left_a1[`JV_MD_LEFT_MV];
    end

    // B1, above the right column
    if (walk_y8 != 3'd0) begin
      in_ctu[1]      = 1'b1;
      position_ok[1] = 1'b1;
      inside_pu[1]   = pu_index(walk_level, walk_x8, walk_y8 - span8);
    end else begin
      position_ok[1]  = has_above;
      outside_kind[1] = above_b1[`JV_MD_ABOVE_KIND];
      outside_mv[1]   = above_b1[`JV_MD_ABOVE_MV];
    end

    // B0, above and right, which must be earlier in z-scan and inside the picture
    if (walk_y8 != 3'd0) begin
      in_ctu[2]      = 1'b1;
      position_ok[2] = !right8[3] && (morton(right4, y4 - 4'd1) < here) && (right_x < {1'b0, pic_width});
      inside_pu[2]   = pu_index(walk_level, right8[2:0], walk_y8 - span8);
    end else begin
      position_ok[2]  = has_above && (right_x < {1'b0, pic_width});
      outside_kind[2] = above_b0[`JV_MD_ABOVE_KIND];
      outside_mv[2]   = above_b0[`JV_MD_ABOVE_MV];
    end

    // A0, left and below, in the CTU or in the left CTU above the next CTU row
    if (walk_x8 != 3'd0) begin
      in_ctu[3]      = 1'b1;
      position_ok[3] = !below8[3] && (morton(x4 - 4'd1, below4[3:0]) < here) && (below_y < {1'b0, pic_height});
      inside_pu[3]   = pu_index(walk_level, walk_x8 - span8, below8[2:0]);
    end else begin
      position_ok[3]  = has_left && !below8[3] && (below_y < {1'b0, pic_height});
      outside_kind[3] = left_a0[`JV_MD_LEFT_KIND];
      outside_mv[3]   = left_a0[`JV_MD_LEFT_MV];
    end

    // B2, above and left
    if (walk_x8 != 3'd0 && walk_y8 != 3'd0) begin
      in_ctu[4]      = 1'b1;
      position_ok[4] = 1'b1;
      inside_pu[4]   = pu_index(walk_level, walk_x8 - span8, walk_y8 - span8);
    end else if (walk_y8 != 3'd0) begin
      position_ok[4]  = has_left;
      outside_kind[4] = left_b2[`JV_MD_LEFT_KIND];
      outside_mv[4]   = left_b2[`JV_MD_LEFT_MV];
    end else begin
      position_ok[4]  = has_above && (walk_x8 != 3'd0 || has_left);
      outside_kind[4] = above_b2[`JV_MD_ABOVE_KIND];
      outside_mv[4]   = above_b2[`JV_MD_ABOVE_MV];
    end
  end

  // Stage 1: fetch the neighbor vectors
  reg [6:0]            s1_pu_reg;
  reg [7:0]            s1_place_reg;
  reg [`JV_DIM_W-1:0]  s1_x_reg;
  reg [6:0]            s1_size_reg;
  reg [4:0]            s1_available_reg;
  reg [5*MV_W-1:0]     s1_mv_reg;
  reg                  s1_amvp_valid_reg;
  reg [MV_W-1:0]       s1_amvp_mv_reg;
  reg [`JV_SATD_W-1:0] s1_amvp_satd_reg;

  wire [6:0] own_pu = pu_index(walk_level, walk_x8, walk_y8);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= walk_issue;
    end
    s1_pu_reg   <= own_pu;
    s1_place_reg <= {walk_level, walk_x8, walk_y8};
    s1_x_reg    <= ctu_x0 + {6'd0, walk_x8, 3'b000};
    s1_size_reg <= {walk_span, 3'b000};
    for (n = 0; n < 5; n = n + 1) begin
      if (in_ctu[n]) begin
        s1_available_reg[n]       <= position_ok[n] && motion_valid_reg[inside_pu[n]];
        s1_mv_reg[MV_W*n+:MV_W]   <= motion_mv_reg[inside_pu[n]];
      end else begin
        s1_available_reg[n]       <= position_ok[n] && (outside_kind[n] == KIND_INTER);
        s1_mv_reg[MV_W*n+:MV_W]   <= outside_mv[n];
      end
    end
    s1_amvp_mv_reg    <= motion_mv_reg[own_pu];
    s1_amvp_satd_reg  <= motion_satd_reg[own_pu];
  end

  // Stage 2: prune the spatial merge list, pad it to three with zero vectors, and form the AMVP list
  wire [MV_W-1:0] mv_a1 = s1_mv_reg[0+:MV_W];
  wire [MV_W-1:0] mv_b1 = s1_mv_reg[MV_W+:MV_W];
  wire [MV_W-1:0] mv_b0 = s1_mv_reg[2*MV_W+:MV_W];
  wire [MV_W-1:0] mv_a0 = s1_mv_reg[3*MV_W+:MV_W];
  wire [MV_W-1:0] mv_b2 = s1_mv_reg[4*MV_W+:MV_W];
  wire            av_a1 = s1_available_reg[0];
  wire            av_b1 = s1_available_reg[1];
  wire            av_b0 = s1_available_reg[2];
  wire            av_a0 = s1_available_reg[3];
  wire            av_b2 = s1_available_reg[4];

  wire flag_a1 = av_a1;
  wire flag_b1 = av_b1 && !(av_a1 && mv_a1 == mv_b1);
  wire flag_b0 = av_b0 && !(av_b1 && mv_b1 == mv_b0);
  wire flag_a0 = av_a0 && !(av_a1 && mv_a1 == mv_a0);
  wire flag_b2 = av_b2 && !(av_a1 && mv_a1 == mv_b2) && !(av_b1 && mv_b1 == mv_b2)
                 && !(flag_a1 && flag_b1 && flag_b0 && flag_a0);

  reg [3*MV_W-1:0] merge_list;
  reg [1:0]        merge_fill;
  wire [4:0]       merge_flags = {flag_b2, flag_a0, flag_b0, flag_b1, flag_a1};

  always @(*) begin
    merge_list = {3 * MV_W{1'b0}};
    merge_fill = 2'd0;
    for (n = 0; n < 5; n = n + 1) begin
      if (merge_flags[n] && merge_fill != 2'd3) begin
        merge_list[MV_W*merge_fill+:MV_W] = s1_mv_reg[MV_W*n+:MV_W];
        merge_fill = merge_fill + 2'd1;
      end
    end
  end

  wire            scaled   = av_a0 || av_a1;
  wire [MV_W-1:0] first_a  = av_a0 ? mv_a0 : mv_a1;
  wire            found_b  = av_b0 || av_b1 || av_b2;
  wire [MV_W-1:0] first_b  = av_b0 ? mv_b0 : av_b1 ? mv_b1 : mv_b2;
  wire            found_a  = scaled || found_b;
  wire [MV_W-1:0] vector_a = scaled ? first_a : first_b;
  wire [MV_W-1:0] mvp0     = found_a ? vector_a : {MV_W{1'b0}};
  wire [MV_W-1:0] mvp1     = (found_a && found_b && first_b != vector_a) ? first_b : {MV_W{1'b0}};

  reg [6:0]            s2_pu_reg;
  reg [7:0]            s2_place_reg;
  reg [`JV_DIM_W-1:0]  s2_x_reg;
  reg [6:0]            s2_size_reg;
  reg [3*MV_W-1:0]     s2_merge_reg;
  reg                  s2_amvp_valid_reg;
  reg [MV_W-1:0]       s2_amvp_mv_reg;
  reg [`JV_SATD_W-1:0] s2_amvp_satd_reg;
  reg [MV_W-1:0]       s2_mvp0_reg;
  reg [MV_W-1:0]       s2_mvp1_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
    s2_pu_reg         <= s1_pu_reg;
    s2_place_reg      <= s1_place_reg;
    s2_x_reg          <= s1_x_reg;
    s2_size_reg       <= s1_size_reg;
    s2_merge_reg      <= merge_list;
    s2_amvp_mv_reg    <= s1_amvp_mv_reg;
    s2_amvp_satd_reg  <= s1_amvp_satd_reg;
    s2_mvp0_reg       <= mvp0;
    s2_mvp1_reg       <= mvp1;
  end

  // Stage 3: keep the allowed merge vectors that differ from earlier ones, and pick the cheaper predictor
  wire [MV_W-1:0] merge0 = s2_merge_reg[0+:MV_W];
  wire [MV_W-1:0] merge1 = s2_merge_reg[MV_W+:MV_W];
  wire [MV_W-1:0] merge2 = s2_merge_reg[2*MV_W+:MV_W];
  wire allowed0 = allowed(merge0, s2_x_reg, s2_size_reg, clean, clean_x);
  wire allowed1 = allowed(merge1, s2_x_reg, s2_size_reg, clean, clean_x);
  wire allowed2 = allowed(merge2, s2_x_reg, s2_size_reg, clean, clean_x);
  wire exists0  = allowed0;
  wire exists1  = allowed1 && !(exists0 && merge1 == merge0);
  wire exists2  = allowed2 && !(exists0 && merge2 == merge0) && !(exists1 && merge2 == merge1);

  wire [MV_W/2:0] mvd0_x = {s2_amvp_mv_reg[MV_W/2-1], s2_amvp_mv_reg[MV_W/2-1:0]}
                           - {s2_mvp0_reg[MV_W/2-1], s2_mvp0_reg[MV_W/2-1:0]};
  wire [MV_W/2:0] mvd0_y = {s2_amvp_mv_reg[MV_W-1], s2_amvp_mv_reg[MV_W-1:MV_W/2]}
                           - {s2_mvp0_reg[MV_W-1], s2_mvp0_reg[MV_W-1:MV_W/2]};
  wire [MV_W/2:0] mvd1_x = {s2_amvp_mv_reg[MV_W/2-1], s2_amvp_mv_reg[MV_W/2-1:0]}
                           - {s2_mvp1_reg[MV_W/2-1], s2_mvp1_reg[MV_W/2-1:0]};
  wire [MV_W/2:0] mvd1_y = {s2_amvp_mv_reg[MV_W-1], s2_amvp_mv_reg[MV_W-1:MV_W/2]}
                           - {s2_mvp1_reg[MV_W-1], s2_mvp1_reg[MV_W-1:MV_W/2]};
  wire [5:0] bits0 = {1'b0, mvd_bits(mvd0_x)} + {1'b0, mvd_bits(mvd0_y)};
  wire [5:0] bits1 = {1'b0, mvd_bits(mvd1_x)} + {1'b0, mvd_bits(mvd1_y)};

  reg [6:0]            s3_pu_reg;
  reg [7:0]            s3_place_reg;
  reg [2:0]            s3_exists_reg;
  reg [3*MV_W-1:0]     s3_merge_reg;
  reg                  s3_amvp_valid_reg;
  reg [MV_W-1:0]       s3_amvp_mv_reg;
  reg [`JV_SATD_W-1:0] s3_amvp_satd_reg;
  reg                  s3_mvp_idx_reg;
  reg [5:0]            s3_header_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
    s3_pu_reg         <= s2_pu_reg;
    s3_place_reg      <= s2_place_reg;
    s3_exists_reg     <= {exists2, exists1, exists0};
    s3_merge_reg      <= s2_merge_reg;
    s3_amvp_mv_reg    <= s2_amvp_mv_reg;
    s3_amvp_satd_reg  <= s2_amvp_satd_reg;
    s3_mvp_idx_reg    <= (bits1 < bits0);
    s3_header_reg     <= 6'd6 + ((bits1 < bits0) ? bits1 : bits0);
  end

  // Carry the AMVP flag through the three stages
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_amvp_valid_reg <= 1'b0;
      s2_amvp_valid_reg <= 1'b0;
      s3_amvp_valid_reg <= 1'b0;
    end else begin
      s1_amvp_valid_reg <= motion_valid_reg[own_pu];
      s2_amvp_valid_reg <= s1_amvp_valid_reg;
      s3_amvp_valid_reg <= s2_amvp_valid_reg;
    end
  end

  assign cu_valid        = s3_valid_reg;
  assign cu_pu           = s3_pu_reg;
  assign cu_place        = s3_place_reg;
  assign cu_merge_exists = s3_exists_reg;
  assign cu_merge_mv     = s3_merge_reg;
  assign cu_amvp_valid   = s3_amvp_valid_reg;
  assign cu_amvp_mv      = s3_amvp_mv_reg;
  assign cu_amvp_satd    = s3_amvp_satd_reg;
  assign cu_mvp_idx      = s3_mvp_idx_reg;
  assign cu_amvp_header  = s3_header_reg;
  assign done            = !walk_active_reg && !s1_valid_reg && !s2_valid_reg && !s3_valid_reg;

endmodule
