// Source and neighbor-line loader

`include "jv_defs.vh"

module jv_md_load (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              flush,
    input  wire                              start,
    input  wire [2:0]                        slot,
    input  wire [3:0]                        ctu_width8,
    input  wire [3:0]                        ctu_height8,
    input  wire [4:0]                        width_rest8,

    // Source slot read port
    output wire                              rd_en,
    output wire [2:0]                        rd_slot,
    output wire [1:0]                        rd_plane,
    output wire [2:0]                        rd_block_x,
    output wire [2:0]                        rd_block_y,
    input  wire [639:0]                      rd_data,

    // Source slot neighbor port
    output wire                              nb_en,
    output wire [2:0]                        nb_slot,
    output wire [2:0]                        nb_line,
    output wire [4:0]                        nb_group,
    input  wire [79:0]                       nb_data,

    // Source copy writes
    output wire [3:0]                        store_wr_en,
    output wire [6:0]                        store_wr_addr,
    output wire [639:0]                      store_wr_data,

    // Line store writes
    output wire [7:0]                        row_wr_en,
    output wire [4:0]                        row_wr_addr,
    output wire [79:0]                       row_wr_data,
    output wire [7:0]                        column_wr_en,
    output wire [4:0]                        column_wr_addr,
    output wire [79:0]                       column_wr_data,

    // Lines around the CTU, index 0 of an above line is x = -1
    output wire [1289:0]                     above_luma,
    output wire [649:0]                      above_cb,
    output wire [649:0]                      above_cr,
    output wire [639:0]                      left_luma,
    output wire [319:0]                      left_cb,
    output wire [319:0]                      left_cr,

    // Progress: 16x16 groups whose luma, Cb and Cr are stored, and groups written of each neighbor line
    output wire [4:0]                        groups_loaded,
    output wire [3*`JV_MD_LINES_PLANE_W-1:0] lines_loaded,
    output wire [3*`JV_MD_LINES_PLANE_W-1:0] lines_last
);

  localparam [1:0] PLANE_LUMA = 2'd0;
  localparam [1:0] PLANE_CB   = 2'd1;
  localparam [1:0] PLANE_CR   = 2'd2;

  // Block requests: in every 16x16 group the four luma blocks, then Cb and Cr, one request every second
  // cycle so the other half of the port stays free. Blocks outside the picture are passed over in a cycle
  reg       block_active_reg;
  reg       block_phase_reg;
  reg [3:0] group_reg;
  reg [2:0] part_reg;

  wire       part_last = (part_reg == 3'd5);
  wire [5:0] luma_z = {group_reg, part_reg[1:0]};
  wire [1:0] request_plane = part_reg[2] ? (part_reg[0] ? PLANE_CR : PLANE_CB) : PLANE_LUMA;
  wire [2:0] request_x = part_reg[2] ? {1'b0, group_reg[2], group_reg[0]} : {luma_z[4], luma_z[2], luma_z[0]};
  wire [2:0] request_y = part_reg[2] ? {1'b0, group_reg[3], group_reg[1]} : {luma_z[5], luma_z[3], luma_z[1]};
  wire [2:0] luma_x = part_reg[2] ? {group_reg[2], group_reg[0], 1'b0} : request_x;
  wire [2:0] luma_y = part_reg[2] ? {group_reg[3], group_reg[1], 1'b0} : request_y;
  wire       block_inside = ({1'b0, luma_x} < ctu_width8) && ({1'b0, luma_y} < ctu_height8);
  wire       block_request = block_active_reg && block_inside && !block_phase_reg;
  wire       block_step = block_active_reg && (!block_inside || !block_phase_reg);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      block_active_reg <= 1'b0;
      block_phase_reg  <= 1'b0;
      group_reg        <= 4'd0;
      part_reg         <= 3'd0;
    end else if (start) begin
      block_active_reg <= 1'b1;
      block_phase_reg  <= 1'b0;
      group_reg        <= 4'd0;
      part_reg         <= 3'd0;
    end else if (block_active_reg) begin
      block_phase_reg <= !block_phase_reg;
      // A group whose first block is outside lies wholly outside, so it is passed over at once
      if (block_step) begin
        if (part_last || (part_reg == 3'd0 && !block_inside)) begin
          part_reg  <= 3'd0;
          group_reg <= group_reg + 4'd1;
          if (group_reg == 4'd15) begin
            block_active_reg <= 1'b0;
          end
        end else begin
          part_reg <= part_reg + 3'd1;
        end
      end
    end
  end

  assign rd_en      = block_request;
  assign rd_slot    = slot;
  assign rd_plane   = request_plane;
  assign rd_block_x = request_x;
  assign rd_block_y = request_y;

  // Track each request until its data returns two cycles later
  localparam INFO_W = 4 + 2 + 3 + 3 + 1;

  reg              info1_valid_reg;
  reg              info2_valid_reg;
  reg [INFO_W-1:0] info1_reg;
  reg [INFO_W-1:0] info2_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      info1_valid_reg <= 1'b0;
      info2_valid_reg <= 1'b0;
    end else begin
      info1_valid_reg <= block_request;
      info2_valid_reg <= info1_valid_reg;
    end
    info1_reg <= {group_reg, request_plane, request_x, request_y, part_last};
    info2_reg <= info1_reg;
  end

  // Capture the block, then write its upper and lower halves in the next two cycles
  reg              write_valid_reg;
  reg              write_half_reg;
  reg [INFO_W-1:0] write_info_reg;
  reg [639:0]      block_reg;
  reg [4:0]        groups_reg;

  wire [3:0] write_group = write_info_reg[12:9];
  wire [1:0] write_plane = write_info_reg[8:7];
  wire [2:0] write_x     = write_info_reg[6:4];
  wire [2:0] write_y     = write_info_reg[3:1];
  wire       write_last  = write_info_reg[0];
  wire       write_luma  = (write_plane == PLANE_LUMA);

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      write_valid_reg <= 1'b0;
      write_half_reg  <= 1'b0;
      groups_reg      <= 5'd0;
    end else begin
      if (info2_valid_reg) begin
        write_valid_reg <= 1'b1;
        write_half_reg  <= 1'b0;
      end else if (write_valid_reg && !write_half_reg) begin
        write_half_reg <= 1'b1;
      end else begin
        write_valid_reg <= 1'b0;
      end
      if (write_valid_reg && write_half_reg && write_last) begin
        groups_reg <= {1'b0, write_group} + 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (info2_valid_reg) begin
      block_reg      <= rd_data;
      write_info_reg <= info2_reg;
    end
  end

  // Split the half into two 4x4 sub-blocks
  wire [159:0] sub_left;
  wire [159:0] sub_right;
  wire [79:0]  half_row;
  wire [79:0]  half_column;

  genvar row, column;
  generate
    for (row = 0; row < 4; row = row + 1) begin : g_sub_row
      for (column = 0; column < 4; column = column + 1) begin : g_sub_column
        assign sub_left[10*(4*row+column)+:10] =
            write_half_reg ? block_reg[10*(8*(row+4)+column)+:10] : block_reg[10*(8*row+column)+:10];
        assign sub_right[10*(4*row+column)+:10] =
            write_half_reg ? block_reg[10*(8*(row+4)+column+4)+:10] : block_reg[10*(8*row+column+4)+:10];
      end
    end

    // Row 3 or 7 and column 3 or 7 of the block
    for (column = 0; column < 8; column = column + 1) begin : g_line
      assign half_row[10*column+:10] =
          write_half_reg ? block_reg[10*(8*7+column)+:10] : block_reg[10*(8*3+column)+:10];
      assign half_column[10*column+:10] =
          write_half_reg ? block_reg[10*(8*column+7)+:10] : block_reg[10*(8*column+3)+:10];
    end
  endgenerate

  wire [4:0] chroma_base = write_plane[1] ? 5'd24 : 5'd16;
  wire [6:0] store_base  = write_luma ? 7'd0 : (write_plane[1] ? 7'd80 : 7'd64);

  assign store_wr_en = write_valid_reg ? (write_x[0] ? 4'b1100 : 4'b0011) : 4'b0000;
  assign store_wr_addr = write_luma
      ? {1'b0, write_y, write_half_reg, write_x[2:1]}
      : store_base + {2'b00, write_y[1:0], write_half_reg, write_x[1]};
  assign store_wr_data = {sub_right, sub_left, sub_right, sub_left};

  assign row_wr_en      = write_valid_reg ? (8'd1 << write_x) : 8'd0;
  assign row_wr_addr    = write_luma ? {1'b0, write_y, write_half_reg} : chroma_base + {2'b00, write_y[1:0], write_half_reg};
  assign row_wr_data    = half_row;
  assign column_wr_en   = write_valid_reg ? (8'd1 << write_y) : 8'd0;
  assign column_wr_addr = write_luma ? {1'b0, write_x, write_half_reg} : chroma_base + {2'b00, write_x[1:0], write_half_reg};
  assign column_wr_data = half_column;
  assign groups_loaded  = groups_reg;

  // Neighbor-line requests, round-robin over the lines that still have groups to read, with two turns in
  // seven for the luma above line. A line is read only as far as the picture reaches
  localparam [2:0] LINE_LUMA_ABOVE = 3'd0;
  localparam [2:0] LINE_LUMA_LEFT  = 3'd1;
  localparam [2:0] LINE_CB_ABOVE   = 3'd2;
  localparam [2:0] LINE_CB_LEFT    = 3'd3;
  localparam [2:0] LINE_CR_ABOVE   = 3'd4;
  localparam [2:0] LINE_CR_LEFT    = 3'd5;

  function [2:0] turn_line(input [2:0] turn);
    begin
      case (turn)
        3'd0, 3'd2: turn_line = LINE_LUMA_ABOVE;
        3'd1: turn_line = LINE_LUMA_LEFT;
        3'd3: turn_line = LINE_CB_ABOVE;
        3'd4: turn_line = LINE_CB_LEFT;
        3'd5: turn_line = LINE_CR_ABOVE;
        default: turn_line = LINE_CR_LEFT;
      endcase
    end
  endfunction

  // Last group of each line inside the picture
  wire [4:0] last_luma_above   = (width_rest8 > 5'd16) ? 5'd16 : width_rest8;
  wire [4:0] last_luma_left    = {1'b0, ctu_height8} - 5'd1;
  wire [4:0] last_chroma_above = (width_rest8 > 5'd16) ? 5'd8 : {1'b0, width_rest8[4:1]};
  wire [5:0] chroma_rows_last  = {ctu_height8, 2'b00} - 6'd1;
  wire [4:0] last_chroma_left  = {2'b00, chroma_rows_last[5:3]};
  wire       unused_rows       = &{1'b0, chroma_rows_last[2:0]};
  wire [29:0] line_last = {last_chroma_left, last_chroma_above, last_chroma_left, last_chroma_above, last_luma_left,
                           last_luma_above};

  reg        line_active_reg;
  reg  [2:0] turn_reg;
  reg  [4:0] next_group_reg[0:5];
  reg  [5:0] pending;
  reg  [2:0] pick_turn;
  reg        pick_found;
  reg  [3:0] turn_sum;
  reg  [3:0] turn_wrap;
  reg        unused_turn;
  integer    line;
  integer    offset;

  always @(*) begin
    for (line = 0; line < 6; line = line + 1) begin
      pending[line] = (next_group_reg[line] <= line_last[5*line+:5]);
    end
    pick_turn  = turn_reg;
    pick_found = 1'b0;
    for (offset = 6; offset >= 0; offset = offset - 1) begin
      turn_sum  = {1'b0, turn_reg} + offset[3:0];
      turn_wrap = (turn_sum >= 4'd7) ? turn_sum - 4'd7 : turn_sum;
      unused_turn = turn_wrap[3];
      if (pending[turn_line(turn_wrap[2:0])]) begin
        pick_turn  = turn_wrap[2:0];
        pick_found = 1'b1;
      end
    end
  end

  wire [2:0] pick_line  = turn_line(pick_turn);
  wire [4:0] pick_group = next_group_reg[pick_line];
  wire       line_request = line_active_reg && pick_found;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      line_active_reg <= 1'b0;
      turn_reg        <= 3'd0;
    end else if (start) begin
      line_active_reg <= 1'b1;
      turn_reg        <= 3'd0;
    end else if (line_active_reg) begin
      if (!pick_found) begin
        line_active_reg <= 1'b0;
      end
      turn_reg <= (pick_turn == 3'd6) ? 3'd0 : pick_turn + 3'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      for (line = 0; line < 6; line = line + 1) begin
        next_group_reg[line] <= 5'd0;
      end
    end else if (line_request) begin
      next_group_reg[pick_line] <= pick_group + 5'd1;
    end
  end

  assign nb_en      = line_request;
  assign nb_slot    = slot;
  assign nb_line    = pick_line;
  assign nb_group   = pick_group;

  // Write the returned group two cycles later and count the groups of each line
  reg       line1_valid_reg;
  reg       line2_valid_reg;
  reg [7:0] line1_reg;
  reg [7:0] line2_reg;
  reg [4:0] lines_reg[0:5];

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      line1_valid_reg <= 1'b0;
      line2_valid_reg <= 1'b0;
      for (line = 0; line < 6; line = line + 1) begin
        lines_reg[line] <= 5'd0;
      end
    end else begin
      line1_valid_reg <= line_request;
      line2_valid_reg <= line1_valid_reg;
      if (line2_valid_reg) begin
        lines_reg[line2_reg[7:5]] <= line2_reg[4:0] + 5'd1;
      end
    end
    line1_reg <= {pick_line, pick_group};
    line2_reg <= line1_reg;
  end

  // Pack the counts of each plane, lines 2p (above) and 2p + 1 (left)
  genvar plane;
  generate
    for (plane = 0; plane < 3; plane = plane + 1) begin : g_plane_lines
      wire [`JV_MD_LINES_PLANE_W-1:0] last;
      wire [`JV_MD_LINES_PLANE_W-1:0] loaded;

      assign last[`JV_MD_LINES_ABOVE]   = line_last[5*(2*plane)+:5];
      assign last[`JV_MD_LINES_LEFT]    = line_last[5*(2*plane+1)+:5];
      assign loaded[`JV_MD_LINES_ABOVE] = lines_reg[2*plane];
      assign loaded[`JV_MD_LINES_LEFT]  = lines_reg[2*plane+1];

      assign lines_last[`JV_MD_LINES_PLANE_W*plane+:`JV_MD_LINES_PLANE_W]   = last;
      assign lines_loaded[`JV_MD_LINES_PLANE_W*plane+:`JV_MD_LINES_PLANE_W] = loaded;
    end
  endgenerate

  wire [2:0] return_line  = line2_reg[7:5];
  wire [4:0] return_group = line2_reg[4:0];

  reg [9:0] above_luma_reg[0:128];
  reg [9:0] above_cb_reg[0:64];
  reg [9:0] above_cr_reg[0:64];
  reg [9:0] left_luma_reg[0:63];
  reg [9:0] left_cb_reg[0:31];
  reg [9:0] left_cr_reg[0:31];

  genvar entry;
  generate
    for (entry = 0; entry < 129; entry = entry + 1) begin : g_above_luma
      localparam integer GROUP_INDEX = entry / 8;
      localparam [4:0] GROUP = GROUP_INDEX[4:0];
      always @(posedge clk) begin
        if (line2_valid_reg && return_line == 3'd0 && return_group == GROUP) begin
          above_luma_reg[entry] <= nb_data[10*(entry%8)+:10];
        end
      end
      assign above_luma[10*entry+:10] = above_luma_reg[entry];
    end

    for (entry = 0; entry < 65; entry = entry + 1) begin : g_above_chroma
      localparam integer GROUP_INDEX = entry / 8;
      localparam [4:0] GROUP = GROUP_INDEX[4:0];
      always @(posedge clk) begin
        if (line2_valid_reg && return_line == 3'd2 && return_group == GROUP) begin
          above_cb_reg[entry] <= nb_data[10*(entry%8)+:10];
        end
        if (line2_valid_reg && return_line == 3'd4 && return_group == GROUP) begin
          above_cr_reg[entry] <= nb_data[10*(entry%8)+:10];
        end
      end
      assign above_cb[10*entry+:10] = above_cb_reg[entry];
      assign above_cr[10*entry+:10] = above_cr_reg[entry];
    end

    for (entry = 0; entry < 64; entry = entry + 1) begin : g_left_luma
      localparam integer GROUP_INDEX = entry / 8;
      localparam [4:0] GROUP = GROUP_INDEX[4:0];
      always @(posedge clk) begin
        if (line2_valid_reg && return_line == 3'd1 && return_group == GROUP) begin
          left_luma_reg[entry] <= nb_data[10*(entry%8)+:10];
        end
      end
      assign left_luma[10*entry+:10] = left_luma_reg[entry];
    end

    for (entry = 0; entry < 32; entry = entry + 1) begin : g_left_chroma
      localparam integer GROUP_INDEX = entry / 8;
      localparam [4:0] GROUP = GROUP_INDEX[4:0];
      always @(posedge clk) begin
        if (line2_valid_reg && return_line == 3'd3 && return_group == GROUP) begin
          left_cb_reg[entry] <= nb_data[10*(entry%8)+:10];
        end
        if (line2_valid_reg && return_line == 3'd5 && return_group == GROUP) begin
          left_cr_reg[entry] <= nb_data[10*(entry%8)+:10];
        end
      end
      assign left_cb[10*entry+:10] = left_cb_reg[entry];
      assign left_cr[10*entry+:10] = left_cr_reg[entry];
    end
  endgenerate

endmodule
