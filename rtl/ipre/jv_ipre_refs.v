// Reference samples of the PUs of a job

module jv_ipre_refs (
    input wire clk,

    // CTU position and size
    input wire       column_zero,
    input wire       row_zero,
    input wire [6:0] ctu_width,
    input wire [6:0] ctu_height,
    input wire [7:0] right_room,
    input wire       ten_bit,

    // Job, one cycle after issue
    input wire [1:0] kind,
    input wire [3:0] group,

    // Edge words of the group and the outer lines
    input wire [     1279:0] edge_data,
    input wire [4*64*10-1:0] columns,
    input wire [ 129*10-1:0] above,
    input wire [3*64*10-1:0] rows,

    // Substituted references, two cycles later
    output reg [  64*10-1:0] big_left,
    output reg [  64*10-1:0] big_top,
    output reg [     10-1:0] big_corner,
    output reg [4*16*10-1:0] p8_left,
    output reg [4*16*10-1:0] p8_top,
    output reg [   4*10-1:0] p8_corner,
    output reg [16*8*10-1:0] p4_left,
    output reg [16*8*10-1:0] p4_top,
    output reg [  16*10-1:0] p4_corner
);

  localparam integer SW = 10;
  localparam [1:0] KIND_P32 = 2'd2;

  // Z-scan address of a 4x4 block inside the CTU
  function automatic [7:0] zscan(input [3:0] x4, input [3:0] y4);
    begin
      zscan = {y4[3], x4[3], y4[2], x4[2], y4[1], x4[1], y4[0], x4[0]};
    end
  endfunction

  function automatic [5:0] clamp_extent(input [7:0] limit, input [6:0] start, input [5:0] size);
    reg [7:0] room;
    begin
      room = (limit > {1'b0, start}) ? limit - {1'b0, start} : 8'd0;
      clamp_extent = (room > {2'b00, size}) ? size : room[5:0];
    end
  endfunction

  // Availability of the neighbors of a block at (x4, y4) of size4, in 4-sample units: {left, top,
  // below-left run, above-right run}. Left, above and above-left neighbors are earlier in z-order
  // whenever they are in the picture; the below-left and above-right runs also need the z-scan test
  function automatic [13:0] availability(input [3:0] x4, input [3:0] y4, input [3:0] size4);
    reg left_ok;
    reg top_ok;
    reg [4:0] below4;
    reg [4:0] right4;
    reg below_earlier;
    reg right_earlier;
    reg [5:0] below_inside;
    reg [5:0] above_inside;
    reg [5:0] right_inside;
    reg [5:0] below_run;
    reg [5:0] right_run;
    begin
      left_ok = x4 != 4'd0 || !column_zero;
      top_ok = y4 != 4'd0 || !row_zero;
      below4 = {1'b0, y4} + {1'b0, size4};
      right4 = {1'b0, x4} + {1'b0, size4};
      below_earlier = x4 == 4'd0 || zscan(x4 - 4'd1, below4[3:0]) < zscan(x4, y4);
      right_earlier = zscan(right4[3:0], y4 - 4'd1) < zscan(x4, y4);
      below_inside = clamp_extent({1'b0, ctu_height}, {below4, 2'b00}, {size4, 2'b00});
      above_inside = clamp_extent(right_room, {right4, 2'b00}, {size4, 2'b00});
      right_inside = clamp_extent({1'b0, ctu_width}, {right4, 2'b00}, {size4, 2'b00});
      below_run = (left_ok && !below4[4] && below_earlier) ? below_inside : 6'd0;
      if (!top_ok) begin
        right_run = 6'd0;
      end else if (y4 == 4'd0) begin
        right_run = above_inside;
      end else begin
        right_run = (!right4[4] && right_earlier) ? right_inside : 6'd0;
      end
      availability = {left_ok, top_ok, below_run, right_run};
    end
  endfunction

  // Outer lines as one vector of samples: the columns (256), the above line (129) and the rows (192)
  localparam integer ABOVE_BASE = 256;
  localparam integer ROWS_BASE = 385;
  localparam integer LINE_SAMPLES = 577;

  wire [LINE_SAMPLES*SW-1:0] lines = {rows, above, columns};

  // Sample y of column k, clamped to the CTU
  function integer column_index(input integer line, input integer y);
    begin
      column_index = 64 * line + ((y > 63) ? 63 : y);
    end
  endfunction

  // Sample x + 1 of row k, where row 0 is the above line and x = -1 is on the left column
  function integer row_index(input integer line, input integer x1);
    begin
      if (line == 0) begin
        row_index = ABOVE_BASE + ((x1 > 128) ? 128 : x1);
      end else if (x1 == 0) begin
        row_index = 16 * line - 1;
      end else begin
        row_index = ROWS_BASE + 64 * (line - 1) + ((x1 > 64) ? 63 : x1 - 1);
      end
    end
  endfunction

  wire [1:0] group_x = {group[2], group[0]};
  wire [1:0] group_y = {group[3], group[1]};
  wire [5:0] group_px = {group_x, 4'd0};
  wire [5:0] group_py = {group_y, 4'd0};
  wire [9:0] fill = ten_bit ? 10'd512 : 10'd128;

  // Edge words: column 3, column 7, row 3 and row 7 of quadrant q, sample r
  function automatic [SW-1:0] edge_sample(input [1:0] quadrant, input [1:0] line,
                                          input [2:0] index);
    begin
      edge_sample = edge_data[SW*{quadrant, line, index}+:SW];
    end
  endfunction

  // Columns x = gx + 4u - 1 and rows y = gy + 4v - 1 of the group, position r along them. Each sample is
  // picked among the 16 groups from constant positions, because a computed part-select of the outer lines
  // builds a barrel shifter for every sample.
  wire [15:0] group_hot = 16'd1 << group;
  reg [SW-1:0] outer_column[0:24];
  reg [SW-1:0] outer_row[0:24];
  reg [SW-1:0] group_column[0:3][0:15];
  reg [SW-1:0] group_row[0:3][0:15];
  wire [25*SW-1:0] outer_column_flat;
  wire [25*SW-1:0] outer_row_flat;

  genvar gr;
  genvar gs;
  generate
    for (gr = 0; gr < 25; gr = gr + 1) begin : g_outer
      reg [SW-1:0] column_pick;
      reg [SW-1:0] row_pick;
      wire [16*SW-1:0] column_terms;
      wire [16*SW-1:0] row_terms;

      for (gs = 0; gs < 16; gs = gs + 1) begin : g_group
        localparam integer GX = 2 * ((gs >> 2) & 1) + (gs & 1);
        localparam integer GY = 2 * ((gs >> 3) & 1) + ((gs >> 1) & 1);
        localparam integer COLUMN = (gr == 0) ? row_index(GY, 16 * GX) : column_index(GX, 16 * GY + gr - 1);
        localparam integer ROW = row_index(GY, 16 * GX + gr);
        assign column_terms[SW*gs+:SW] = group_hot[gs] ? lines[SW*COLUMN+:SW] : {SW{1'b0}};
        assign row_terms[SW*gs+:SW] = group_hot[gs] ? lines[SW*ROW+:SW] : {SW{1'b0}};
      end

      // Merge the one selected term
      integer term;
      always @(*) begin
        column_pick = {SW{1'b0}};
        row_pick = {SW{1'b0}};
        for (term = 0; term < 16; term = term + 1) begin
          column_pick = column_pick | column_terms[SW*term+:SW];
          row_pick = row_pick | row_terms[SW*term+:SW];
        end
      end

      assign outer_column_flat[SW*gr+:SW] = column_pick;
      assign outer_row_flat[SW*gr+:SW] = row_pick;
    end
  endgenerate

  integer r;
  always @(*) begin
    for (r = 0; r < 25; r = r + 1) begin
      outer_column[r] = outer_column_flat[SW*r+:SW];
      outer_row[r] = outer_row_flat[SW*r+:SW];
    end
    for (r = 0; r < 16; r = r + 1) begin
      group_column[0][r] = outer_column[r+1];
      group_column[1][r] = edge_sample({r[3], 1'b0}, 2'd0, r[2:0]);
      group_column[2][r] = edge_sample({r[3], 1'b0}, 2'd1, r[2:0]);
      group_column[3][r] = edge_sample({r[3], 1'b1}, 2'd0, r[2:0]);
      group_row[0][r] = outer_row[r+1];
      group_row[1][r] = edge_sample({1'b0, r[3]}, 2'd2, r[2:0]);
      group_row[2][r] = edge_sample({1'b0, r[3]}, 2'd3, r[2:0]);
      group_row[3][r] = edge_sample({1'b1, r[3]}, 2'd2, r[2:0]);
    end
  end

  // Gather the lines of the 16x16 or 32x32 PU the same way. Position p below 16 is the 16x16 PU of
  // group p, and 16 + q is the 32x32 PU of quadrant q.
  wire big32 = kind == KIND_P32;
  wire [5:0] big_px = big32 ? {group[2], 5'd0} : group_px;
  wire [5:0] big_py = big32 ? {group[3], 5'd0} : group_py;
  wire [5:0] big_size = big32 ? 6'd32 : 6'd16;
  wire [3:0] quadrant_hot = 4'd1 << {group[3], group[2]};
  wire [19:0] big_hot = big32 ? {quadrant_hot, 16'd0} : {4'd0, group_hot};
  wire [64*SW-1:0] raw_big_left;
  wire [64*SW-1:0] raw_big_top;
  wire [SW-1:0] raw_big_corner;

  // The above line past x = 111 is never a reference of these PUs
  wire unused_refs = &{1'b0, lines[SW*(ABOVE_BASE+113)+:16*SW], big_px[1:0], big_py[1:0]};

  generate
    for (gr = 0; gr < 65; gr = gr + 1) begin : g_big
      reg [SW-1:0] left_pick;
      reg [SW-1:0] top_pick;
      wire [20*SW-1:0] left_terms;
      wire [20*SW-1:0] top_terms;

      // Sample 64 of the top line stands for the corner
      for (gs = 0; gs < 20; gs = gs + 1) begin : g_position
        localparam integer LX = (gs < 16) ? 2 * ((gs >> 2) & 1) + (gs & 1) : 2 * ((gs - 16) & 1);
        localparam integer LY = (gs < 16) ? 2 * ((gs >> 3) & 1) + ((gs >> 1) & 1) : 2 * (((gs - 16) >> 1) & 1);
        localparam integer LEFT = column_index(LX, 16 * LY + gr);
        localparam integer TOP = (gr < 64) ? row_index(LY, 16 * LX + 1 + gr) : row_index(LY, 16 * LX);
        assign left_terms[SW*gs+:SW] = big_hot[gs] ? lines[SW*LEFT+:SW] : {SW{1'b0}};
        assign top_terms[SW*gs+:SW]  = big_hot[gs] ? lines[SW*TOP+:SW] : {SW{1'b0}};
      end

      // Merge the one selected term
      integer term;
      always @(*) begin
        left_pick = {SW{1'b0}};
        top_pick  = {SW{1'b0}};
        for (term = 0; term < 20; term = term + 1) begin
          left_pick = left_pick | left_terms[SW*term+:SW];
          top_pick  = top_pick | top_terms[SW*term+:SW];
        end
      end

      if (gr < 64) begin : g_line
        assign raw_big_left[SW*gr+:SW] = left_pick;
        assign raw_big_top[SW*gr+:SW]  = top_pick;
      end else begin : g_corner
        assign raw_big_corner = top_pick;
        wire unused_left = &{1'b0, left_pick};
      end
    end
  endgenerate

  reg     [16*SW-1:0] raw_p8_left                                     [ 0:3];
  reg     [16*SW-1:0] raw_p8_top                                      [ 0:3];
  reg     [   SW-1:0] raw_p8_corner                                   [ 0:3];
  reg     [ 8*SW-1:0] raw_p4_left                                     [0:15];
  reg     [ 8*SW-1:0] raw_p4_top                                      [0:15];
  reg     [   SW-1:0] raw_p4_corner                                   [0:15];
  reg     [     13:0] big_avail;
  reg     [     13:0] p8_avail                                        [ 0:3];
  reg     [     13:0] p4_avail                                        [0:15];

  integer             i;
  integer             pu;
  reg     [      1:0] u;
  reg     [      1:0] v;
  reg     [      4:0] along;
  always @(*) begin
    big_avail = availability(big_px[5:2], big_py[5:2], big_size[5:2]);

    for (pu = 0; pu < 4; pu = pu + 1) begin
      u = {pu[0], 1'b0};
      v = {pu[1], 1'b0};
      for (i = 0; i < 16; i = i + 1) begin
        along = {pu[1], 3'd0} + i[4:0];
        raw_p8_left[pu][SW*i+:SW] = (u == 2'd0) ? outer_column[1+along] :
                                    group_column[u][along[4] ? 4'd15 : along[3:0]];
        along = {pu[0], 3'd0} + i[4:0];
        raw_p8_top[pu][SW*i+:SW] = (v == 2'd0) ? outer_row[1+along] :
                                   group_row[v][along[4] ? 4'd15 : along[3:0]];
      end
      raw_p8_corner[pu] = (v == 2'd0) ? outer_row[{1'b0, pu[0], 3'd0}] :
                          (u == 2'd0) ? outer_column[{1'b0, pu[1], 3'd0}] : group_column[u][7];
      p8_avail[pu] = availability({group_x, pu[0], 1'b0}, {group_y, pu[1], 1'b0}, 4'd2);
    end

    for (pu = 0; pu < 16; pu = pu + 1) begin
      u = {pu[2], pu[0]};
      v = {pu[3], pu[1]};
      for (i = 0; i < 8; i = i + 1) begin
        along = {1'b0, v, 2'b00} + i[4:0];
        raw_p4_left[pu][SW*i+:SW] = (u == 2'd0) ? outer_column[1+along] :
                                    group_column[u][along[4] ? 4'd15 : along[3:0]];
        along = {1'b0, u, 2'b00} + i[4:0];
        raw_p4_top[pu][SW*i+:SW] = (v == 2'd0) ? outer_row[1+along] :
                                   group_row[v][along[4] ? 4'd15 : along[3:0]];
      end
      raw_p4_corner[pu] = (v == 2'd0) ? outer_row[{1'b0, u, 2'b00}] :
                          (u == 2'd0) ? outer_column[{1'b0, v, 2'b00}] : group_column[u][{v, 2'b00} - 4'd1];
      p4_avail[pu] = availability({group_x, u}, {group_y, v}, 4'd1);
    end
  end

  // Register the raw samples
  reg [64*SW-1:0] big_left_reg;
  reg [64*SW-1:0] big_top_reg;
  reg [SW-1:0] big_corner_reg;
  reg [5:0] big_size_reg;
  reg [13:0] big_avail_reg;
  reg [16*SW-1:0] p8_left_reg[0:3];
  reg [16*SW-1:0] p8_top_reg[0:3];
  reg [SW-1:0] p8_corner_reg[0:3];
  reg [13:0] p8_avail_reg[0:3];
  reg [8*SW-1:0] p4_left_reg[0:15];
  reg [8*SW-1:0] p4_top_reg[0:15];
  reg [SW-1:0] p4_corner_reg[0:15];
  reg [13:0] p4_avail_reg[0:15];
  reg [9:0] fill_reg;

  always @(posedge clk) begin
    big_left_reg   <= raw_big_left;
    big_top_reg    <= raw_big_top;
    big_corner_reg <= raw_big_corner;
    big_size_reg   <= big_size;
    big_avail_reg  <= big_avail;
    fill_reg       <= fill;
    for (pu = 0; pu < 4; pu = pu + 1) begin
      p8_left_reg[pu]   <= raw_p8_left[pu];
      p8_top_reg[pu]    <= raw_p8_top[pu];
      p8_corner_reg[pu] <= raw_p8_corner[pu];
      p8_avail_reg[pu]  <= p8_avail[pu];
    end
    for (pu = 0; pu < 16; pu = pu + 1) begin
      p4_left_reg[pu]   <= raw_p4_left[pu];
      p4_top_reg[pu]    <= raw_p4_top[pu];
      p4_corner_reg[pu] <= raw_p4_corner[pu];
      p4_avail_reg[pu]  <= p4_avail[pu];
    end
  end

  // Substitute the unavailable samples
  wire [64*SW-1:0] sub_big_left;
  wire [64*SW-1:0] sub_big_top;
  wire [SW-1:0] sub_big_corner;
  wire [4*16*SW-1:0] sub_p8_left;
  wire [4*16*SW-1:0] sub_p8_top;
  wire [4*SW-1:0] sub_p8_corner;
  wire [16*8*SW-1:0] sub_p4_left;
  wire [16*8*SW-1:0] sub_p4_top;
  wire [16*SW-1:0] sub_p4_corner;

  jv_ipre_subst #(
      .MAXN(32)
  ) u_big (
      .size       (big_size_reg),
      .fill       (fill_reg),
      .left_ok    (big_avail_reg[13]),
      .top_ok     (big_avail_reg[12]),
      .below_left (big_avail_reg[11:6]),
      .above_right(big_avail_reg[5:0]),
      .raw_left   (big_left_reg),
      .raw_top    (big_top_reg),
      .raw_corner (big_corner_reg),
      .left       (sub_big_left),
      .top        (sub_big_top),
      .corner     (sub_big_corner)
  );

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_p8
      jv_ipre_subst #(
          .MAXN(8)
      ) u_p8 (
          .size       (6'd8),
          .fill       (fill_reg),
          .left_ok    (p8_avail_reg[g][13]),
          .top_ok     (p8_avail_reg[g][12]),
          .below_left (p8_avail_reg[g][11:6]),
          .above_right(p8_avail_reg[g][5:0]),
          .raw_left   (p8_left_reg[g]),
          .raw_top    (p8_top_reg[g]),
          .raw_corner (p8_corner_reg[g]),
          .left       (sub_p8_left[16*SW*g+:16*SW]),
          .top        (sub_p8_top[16*SW*g+:16*SW]),
          .corner     (sub_p8_corner[SW*g+:SW])
      );
    end
    for (g = 0; g < 16; g = g + 1) begin : g_p4
      jv_ipre_subst #(
          .MAXN(4)
      ) u_p4 (
          .size       (6'd4),
          .fill       (fill_reg),
          .left_ok    (p4_avail_reg[g][13]),
          .top_ok     (p4_avail_reg[g][12]),
          .below_left (p4_avail_reg[g][11:6]),
          .above_right(p4_avail_reg[g][5:0]),
          .raw_left   (p4_left_reg[g]),
          .raw_top    (p4_top_reg[g]),
          .raw_corner (p4_corner_reg[g]),
          .left       (sub_p4_left[8*SW*g+:8*SW]),
          .top        (sub_p4_top[8*SW*g+:8*SW]),
          .corner     (sub_p4_corner[SW*g+:SW])
      );
    end
  endgenerate

  // Register the substituted references
  always @(posedge clk) begin
    big_left   <= sub_big_left;
    big_top    <= sub_big_top;
    big_corner <= sub_big_corner;
    p8_left    <= sub_p8_left;
    p8_top     <= sub_p8_top;
    p8_corner  <= sub_p8_corner;
    p4_left    <= sub_p4_left;
    p4_top     <= sub_p4_top;
    p4_corner  <= sub_p4_corner;
  end

endmodule
