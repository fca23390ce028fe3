// Reference samples of each transform unit

`include "jv_defs.vh"

module jv_md_ref (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        flush,
    input  wire [`JV_DIM_W-1:0]        pic_width,
    input  wire [`JV_DIM_W-1:0]        pic_height,
    input  wire [`JV_DIM_W-1:0]        ctu_x0,
    input  wire [`JV_DIM_W-1:0]        ctu_y0,
    input  wire                        ten_bit,

    // Transform units
    input  wire                        tu_valid,
    output wire                        tu_ready,
    input  wire [`JV_MD_TU_W-1:0]      tu_data,

    // Line store
    output wire                        line_rd_en,
    output wire [4:0]                  row_rd_addr,
    output wire [4:0]                  column_rd_addr,
    input  wire [639:0]                row_rd_data,
    input  wire [639:0]                column_rd_data,

    // Lines around the CTU
    input  wire [1289:0]               above_luma,
    input  wire [649:0]                above_cb,
    input  wire [649:0]                above_cr,
    input  wire [639:0]                left_luma,
    input  wire [319:0]                left_cb,
    input  wire [319:0]                left_cr,

    // Extended main reference E[-32..64] at E index k + 32, with top[N], left[N], four partial DC sums and
    // the TU
    output wire                        out_valid,
    input  wire                        out_ready,
    output wire [969:0]                out_ref,
    output wire [`JV_MD_SCALARS_W-1:0] out_scalars,
    output wire [`JV_MD_TU_W-1:0]      out_tu
);

  localparam [5:0] MODE_DC = 6'd1;

  // Each stage moves on when the next one is empty or moving, so bubbles close up behind a stalled output
  wire out_advance;
  wire p4_advance;
  wire p3_advance;
  wire p2_advance;
  wire p1_advance;

  // Stage 0: availability of the left column, the corner and the top row
  wire [1:0] in_plane = tu_data[`JV_MD_TU_PLANE];
  wire [5:0] in_x = tu_data[`JV_MD_TU_X];
  wire [5:0] in_y = tu_data[`JV_MD_TU_Y];
  wire [1:0] in_size = tu_data[`JV_MD_TU_SIZE];
  wire       in_chroma = (in_plane != 2'd0);
  wire [6:0] in_n = 7'd4 << in_size;

  wire [12:0] plane_width  = in_chroma ? {2'b00, pic_width[11:1]} : {1'b0, pic_width};
  wire [12:0] plane_height = in_chroma ? {2'b00, pic_height[11:1]} : {1'b0, pic_height};
  wire [12:0] origin_x     = in_chroma ? {2'b00, ctu_x0[11:1]} : {1'b0, ctu_x0};
  wire [12:0] origin_y     = in_chroma ? {2'b00, ctu_y0[11:1]} : {1'b0, ctu_y0};
  wire [12:0] ctu_size     = in_chroma ? 13'd32 : 13'd64;
  wire [12:0] width_rest   = plane_width - origin_x;
  wire [12:0] height_rest  = plane_height - origin_y;
  wire [12:0] ctu_width    = (width_rest < ctu_size) ? width_rest : ctu_size;
  wire [12:0] ctu_height   = (height_rest < ctu_size) ? height_rest : ctu_size;

  wire has_left = (origin_x + {7'd0, in_x}) != 13'd0;
  wire has_top  = (origin_y + {7'd0, in_y}) != 13'd0;

  // Block coordinates at the TU size, for the z-order of the neighboring blocks
  wire [3:0] block_u = in_x[5:2] >> in_size;
  wire [3:0] block_v = in_y[5:2] >> in_size;

  function [7:0] morton(input [3:0] u, input [3:0] v);
    begin
      morton = {v[3], u[3], v[2], u[2], v[1], u[1], v[0], u[0]};
    end
  endfunction

  // Samples from 0 to n that stay inside an extent, for a run that starts at offset
  function [6:0] run_inside(input [12:0] extent, input [12:0] offset, input [6:0] n);
    reg [13:0] room;
    begin
      room = {1'b0, extent} - {1'b0, offset};
      if (room[13] || room == 14'd0) begin
        run_inside = 7'd0;
      end else if (room > {7'd0, n}) begin
        run_inside = n;
      end else begin
        run_inside = room[6:0];
      end
    end
  endfunction

  wire [12:0] below_start = {7'd0, in_y} + {6'd0, in_n};
  wire [12:0] right_start = {7'd0, in_x} + {6'd0, in_n};
  wire below_in_ctu  = below_start < ctu_size;
  wire right_in_ctu  = right_start < ctu_size;
  wire below_earlier = (in_x == 6'd0) || (morton(block_u - 4'd1, block_v + 4'd1) < morton(block_u, block_v));
  wire right_earlier = morton(block_u + 4'd1, block_v - 4'd1) < morton(block_u, block_v);

  wire [6:0] below_count = (below_in_ctu && below_earlier) ? run_inside(ctu_height, below_start, in_n) : 7'd0;
  wire [6:0] right_count = (in_y == 6'd0) ? run_inside(width_rest, right_start, in_n) :
                           (right_in_ctu && right_earlier) ? run_inside(ctu_width, right_start, in_n) : 7'd0;
  wire [6:0] left_avail  = has_left ? in_n + below_count : 7'd0;
  wire [6:0] top_avail   = has_top ? in_n + right_count : 7'd0;

  // Read the row above and the column left of the TU; the lines sit at 4i + 3
  wire [4:0] line_base = (in_plane == 2'd0) ? 5'd0 : (in_plane == 2'd1) ? 5'd16 : 5'd24;

  assign line_rd_en     = tu_valid && p1_advance;
  assign row_rd_addr    = line_base + {1'b0, in_y[5:2]} - 5'd1;
  assign column_rd_addr = line_base + {1'b0, in_x[5:2]} - 5'd1;
  assign tu_ready       = p1_advance;

  reg                   p1_valid_reg;
  reg [`JV_MD_TU_W-1:0] p1_tu_reg;
  reg [6:0]             p1_left_avail_reg;
  reg [6:0]             p1_top_avail_reg;
  reg                   p1_corner_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      p1_valid_reg <= 1'b0;
    end else if (p1_advance) begin
      p1_valid_reg <= tu_valid;
    end
    if (p1_advance) begin
      p1_tu_reg         <= tu_data;
      p1_left_avail_reg <= left_avail;
      p1_top_avail_reg  <= top_avail;
      p1_corner_reg     <= has_left && has_top;
    end
  end

  // Stage 1: raw top row T[0..64] from x - 1 and left column L[0..63] from y
  wire [1:0] p1_plane = p1_tu_reg[`JV_MD_TU_PLANE];
  wire [5:0] p1_x     = p1_tu_reg[`JV_MD_TU_X];
  wire [5:0] p1_y     = p1_tu_reg[`JV_MD_TU_Y];

  wire [1289:0] above_line = (p1_plane == 2'd0) ? above_luma :
                             (p1_plane == 2'd1) ? {640'd0, above_cb} : {640'd0, above_cr};
  wire [639:0]  left_line  = (p1_plane == 2'd0) ? left_luma :
                             (p1_plane == 2'd1) ? {320'd0, left_cb} : {320'd0, left_cr};
  wire [5:0]    corner_row = p1_y - 6'd1;
  wire [9:0]    left_of_row = left_line[10*corner_row+:10];

  wire [1289:0] top_source = (p1_y == 6'd0) ? above_line : {640'd0, row_rd_data, left_of_row};
  wire [639:0]  left_source = (p1_x == 6'd0) ? left_line : column_rd_data;

  // Shift both lines down by the TU position, one stage a position bit. A part-select at a computed
  // position in each lane would build one wide shifter a lane in synthesis
  wire [7*1290-1:0] top_stages;
  wire [7*640-1:0]  left_stages;

  assign top_stages[0+:1290] = top_source;
  assign left_stages[0+:640] = left_source;

  genvar k;
  generate
    for (k = 0; k < 6; k = k + 1) begin : g_shift
      wire [1289:0] top_in  = top_stages[1290*k+:1290];
      wire [639:0]  left_in = left_stages[640*k+:640];
      assign top_stages[1290*(k+1)+:1290] = p1_x[k] ? top_in >> (10 << k) : top_in;
      assign left_stages[640*(k+1)+:640]  = p1_y[k] ? left_in >> (10 << k) : left_in;
    end
  endgenerate

  // Take T[0..64] and L[0..63]; the left samples below the column are zero
  wire [649:0] raw_top  = top_stages[6*1290+:650];
  wire [639:0] raw_left = left_stages[6*640+:640];
  wire         unused_top = &{1'b0, top_stages[6*1290+650+:640]};

  reg                   p2_valid_reg;
  reg [`JV_MD_TU_W-1:0] p2_tu_reg;
  reg [6:0]             p2_left_avail_reg;
  reg [6:0]             p2_top_avail_reg;
  reg                   p2_corner_reg;
  reg [649:0]           p2_top_reg;
  reg [639:0]           p2_left_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      p2_valid_reg <= 1'b0;
    end else if (p2_advance) begin
      p2_valid_reg <= p1_valid_reg;
    end
    if (p2_advance) begin
      p2_tu_reg         <= p1_tu_reg;
      p2_left_avail_reg <= p1_left_avail_reg;
      p2_top_avail_reg  <= p1_top_avail_reg;
      p2_corner_reg     <= p1_corner_reg;
      p2_top_reg        <= raw_top;
      p2_left_reg       <= raw_left;
    end
  end

  // Stage 2: substitution by clause 8.4.4.2.2. Available samples form one run in search order, so every
  // missing sample takes the nearest end of that run
  wire [9:0] mid_value = ten_bit ? 10'd512 : 10'd128;
  wire [9:0] left_last = p2_left_reg[10*(p2_left_avail_reg[6:0] - 7'd1)+:10];
  wire [9:0] top_last  = p2_top_reg[10*p2_top_avail_reg+:10];
  wire [9:0] top_first = p2_top_reg[19:10];
  wire [9:0] raw_corner = p2_top_reg[9:0];
  wire [9:0] left_first = p2_left_reg[9:0];
  wire       any_left = (p2_left_avail_reg != 7'd0);
  wire       any_top  = (p2_top_avail_reg != 7'd0);

  wire [9:0] left_fill = any_left ? left_last : p2_corner_reg ? raw_corner : any_top ? top_first : mid_value;
  wire [9:0] corner_value = p2_corner_reg ? raw_corner : any_left ? left_first : any_top ? top_first : mid_value;
  wire [9:0] top_fill = any_top ? top_last : p2_corner_reg ? raw_corner : any_left ? left_first : mid_value;

  wire [639:0] sub_left;
  wire [639:0] sub_top;

  generate
    for (k = 0; k < 64; k = k + 1) begin : g_substitute
      assign sub_left[10*k+:10] = (k < p2_left_avail_reg) ? p2_left_reg[10*k+:10] : left_fill;
      assign sub_top[10*k+:10]  = (k < p2_top_avail_reg) ? p2_top_reg[10*(k+1)+:10] : top_fill;
    end
  endgenerate

  reg                   p3_valid_reg;
  reg [`JV_MD_TU_W-1:0] p3_tu_reg;
  reg [639:0]           p3_left_reg;
  reg [639:0]           p3_top_reg;
  reg [9:0]             p3_corner_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      p3_valid_reg <= 1'b0;
    end else if (p3_advance) begin
      p3_valid_reg <= p2_valid_reg;
    end
    if (p3_advance) begin
      p3_tu_reg     <= p2_tu_reg;
      p3_left_reg   <= sub_left;
      p3_top_reg    <= sub_top;
      p3_corner_reg <= corner_value;
    end
  end

  // Stage 3: [1 2 1] filter of clause 8.4.4.2.3, DC partial sums and the projection indices
  wire [1:0] p3_plane = p3_tu_reg[`JV_MD_TU_PLANE];
  wire [1:0] p3_size = p3_tu_reg[`JV_MD_TU_SIZE];
  wire [5:0] p3_mode = p3_tu_reg[`JV_MD_TU_MODE];
  wire [5:0] distance_vertical = (p3_mode > 6'd26) ? p3_mode - 6'd26 : 6'd26 - p3_mode;
  wire [5:0] distance_horizontal = (p3_mode > 6'd10) ? p3_mode - 6'd10 : 6'd10 - p3_mode;
  wire [5:0] distance = (distance_vertical < distance_horizontal) ? distance_vertical : distance_horizontal;
  wire [5:0] threshold = (p3_size == 2'd1) ? 6'd7 : (p3_size == 2'd2) ? 6'd1 : 6'd0;
  wire       smooth = (p3_plane == 2'd0) && (p3_size != 2'd0) && (p3_mode != MODE_DC) && (distance > threshold);
  wire [6:0] last_kept = (7'd8 << p3_size) - 7'd1;

  wire [639:0] filtered_left;
  wire [639:0] filtered_top;
  wire [11:0]  corner_sum = {2'b00, p3_left_reg[9:0]} + {1'b0, p3_corner_reg, 1'b0} + {2'b00, p3_top_reg[9:0]} + 12'd2;
  wire [9:0]   filtered_corner = smooth ? corner_sum[11:2] : p3_corner_reg;
  wire         unused_corner = &{1'b0, corner_sum[1:0]};

  generate
    for (k = 0; k < 64; k = k + 1) begin : g_filter
      wire [9:0]  left_before = (k == 0) ? p3_corner_reg : p3_left_reg[10*(k-1)+:10];
      wire [9:0]  top_before  = (k == 0) ? p3_corner_reg : p3_top_reg[10*(k-1)+:10];
      localparam AFTER = (k == 63) ? k : k + 1;
      wire [9:0]  left_after  = p3_left_reg[10*AFTER+:10];
      wire [9:0]  top_after   = p3_top_reg[10*AFTER+:10];
      wire [11:0] left_sum = {2'b00, left_before} + {1'b0, p3_left_reg[10*k+:10], 1'b0} + {2'b00, left_after} + 12'd2;
      wire [11:0] top_sum  = {2'b00, top_before} + {1'b0, p3_top_reg[10*k+:10], 1'b0} + {2'b00, top_after} + 12'd2;
      wire        keep = !smooth || (k == last_kept) || (k == 63);
      assign filtered_left[10*k+:10] = keep ? p3_left_reg[10*k+:10] : left_sum[11:2];
      assign filtered_top[10*k+:10]  = keep ? p3_top_reg[10*k+:10] : top_sum[11:2];
      wire   unused_round = &{1'b0, left_sum[1:0], top_sum[1:0]};
    end
  endgenerate

  // Sums of four unfiltered samples for DC
  wire [191:0] partial_sums;

  generate
    for (k = 0; k < 8; k = k + 1) begin : g_partial
      assign partial_sums[12*k+:12] = {2'b00, p3_top_reg[40*k+:10]} + {2'b00, p3_top_reg[40*k+10+:10]}
                                      + {2'b00, p3_top_reg[40*k+20+:10]} + {2'b00, p3_top_reg[40*k+30+:10]};
      assign partial_sums[96+12*k+:12] = {2'b00, p3_left_reg[40*k+:10]} + {2'b00, p3_left_reg[40*k+10+:10]}
                                         + {2'b00, p3_left_reg[40*k+20+:10]} + {2'b00, p3_left_reg[40*k+30+:10]};
    end
  endgenerate

  // Side reference index of the projected samples, ((j * invAngle + 128) >> 8) - 1 for j = 1..32
  reg [12:0] inverse_angle;

  always @(*) begin
    case (p3_mode)
      6'd11, 6'd25: inverse_angle = 13'd4096;
      6'd12, 6'd24: inverse_angle = 13'd1638;
      6'd13, 6'd23: inverse_angle = 13'd910;
      6'd14, 6'd22: inverse_angle = 13'd630;
      6'd15, 6'd21: inverse_angle = 13'd482;
      6'd16, 6'd20: inverse_angle = 13'd390;
      6'd17, 6'd19: inverse_angle = 13'd315;
      default: inverse_angle = 13'd256;
    endcase
  end

  wire [159:0] project_index;

  generate
    for (k = 1; k <= 32; k = k + 1) begin : g_project
      localparam [5:0] J = k;
      wire [18:0] scaled = {13'd0, J} * {6'd0, inverse_angle} + 19'd128;
      wire [10:0] position = scaled[18:8] - 11'd1;
      assign project_index[5*(k-1)+:5] = position[4:0];
      wire   unused_position = &{1'b0, scaled[7:0], position[10:5]};
    end
  endgenerate

  reg                   p4_valid_reg;
  reg [`JV_MD_TU_W-1:0] p4_tu_reg;
  reg [639:0]           p4_left_reg;
  reg [639:0]           p4_top_reg;
  reg [9:0]             p4_corner_reg;
  reg [191:0]           p4_partial_reg;
  reg [159:0]           p4_project_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      p4_valid_reg <= 1'b0;
    end else if (p4_advance) begin
      p4_valid_reg <= p3_valid_reg;
    end
    if (p4_advance) begin
      p4_tu_reg      <= p3_tu_reg;
      p4_left_reg    <= filtered_left;
      p4_top_reg     <= filtered_top;
      p4_corner_reg  <= filtered_corner;
      p4_partial_reg <= partial_sums;
      p4_project_reg <= project_index;
    end
  end

  // Stage 4: extended main reference, DC value and the planar corners
  wire [1:0]   p4_size = p4_tu_reg[`JV_MD_TU_SIZE];
  wire [5:0]   p4_mode = p4_tu_reg[`JV_MD_TU_MODE];
  wire         vertical = (p4_mode >= 6'd18) || (p4_mode < 6'd2);
  wire         project = (p4_mode >= 6'd11) && (p4_mode <= 6'd25);
  wire [639:0] main_line = vertical ? p4_top_reg : p4_left_reg;
  wire [319:0] side_line = vertical ? p4_left_reg[319:0] : p4_top_reg[319:0];

  wire [969:0] extended;

  assign extended[329:320] = p4_corner_reg;

  generate
    for (k = 1; k <= 64; k = k + 1) begin : g_main
      assign extended[10*(32+k)+:10] = main_line[10*(k-1)+:10];
    end
    for (k = 1; k <= 32; k = k + 1) begin : g_side
      wire [4:0] index = p4_project_reg[5*(k-1)+:5];
      assign extended[10*(32-k)+:10] = project ? side_line[10*index+:10] : side_line[10*(k-1)+:10];
    end
  endgenerate

  // Add the sums of four of the N top and N left samples down to four terms; the prediction stage adds
  // them up, with N, and divides
  wire [13:0] dc_terms[0:15];
  wire [13:0] dc_level1[0:7];
  wire [13:0] dc_level2[0:3];

  generate
    for (k = 0; k < 8; k = k + 1) begin : g_dc_terms
      wire used = (k < (1 << p4_size));
      assign dc_terms[k]     = used ? {2'd0, p4_partial_reg[12*k+:12]} : 14'd0;
      assign dc_terms[8+k]   = used ? {2'd0, p4_partial_reg[96+12*k+:12]} : 14'd0;
      assign dc_level1[k]    = dc_terms[2*k] + dc_terms[2*k+1];
    end
    for (k = 0; k < 4; k = k + 1) begin : g_dc_level2
      assign dc_level2[k] = dc_level1[2*k] + dc_level1[2*k+1];
    end
  endgenerate

  wire [5:0]  n_index   = 6'd4 << p4_size;
  wire [9:0]  top_n     = p4_top_reg[10*n_index+:10];
  wire [9:0]  left_n    = p4_left_reg[10*n_index+:10];

  // Pack top[N], left[N] and the partial DC sums
  wire [`JV_MD_SCALARS_W-1:0] scalars;

  assign scalars[`JV_MD_SCALARS_TOP_N]  = top_n;
  assign scalars[`JV_MD_SCALARS_LEFT_N] = left_n;
  assign scalars[`JV_MD_SCALARS_DC]     = {dc_level2[3], dc_level2[2], dc_level2[1], dc_level2[0]};

  reg                        out_valid_reg;
  reg [`JV_MD_TU_W-1:0]      out_tu_reg;
  reg [969:0]                out_ref_reg;
  reg [`JV_MD_SCALARS_W-1:0] out_scalars_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg <= 1'b0;
    end else if (out_advance) begin
      out_valid_reg <= p4_valid_reg;
    end
    if (out_advance) begin
      out_tu_reg      <= p4_tu_reg;
      out_ref_reg     <= extended;
      out_scalars_reg <= scalars;
    end
  end

  assign out_advance = !out_valid_reg || out_ready;
  assign p4_advance  = !p4_valid_reg || out_advance;
  assign p3_advance  = !p3_valid_reg || p4_advance;
  assign p2_advance  = !p2_valid_reg || p3_advance;
  assign p1_advance  = !p1_valid_reg || p2_advance;

  assign out_valid   = out_valid_reg;
  assign out_tu      = out_tu_reg;
  assign out_ref     = out_ref_reg;
  assign out_scalars = out_scalars_reg;


endmodule
