// CTU copy from the source slot

module jv_ipre_copy (
    input wire       clk,
    input wire       rst_n,
    input wire       flush,
    input wire       start,
    input wire [2:0] src_slot,

    // Block read port of the source slot
    output wire         rd_en,
    output wire [  2:0] rd_slot,
    output wire [  1:0] rd_plane,
    output wire [  2:0] rd_block_x,
    output wire [  2:0] rd_block_y,
    input  wire [639:0] rd_data,

    // Neighbor read port of the source slot
    output wire        nb_en,
    output wire [ 2:0] nb_slot,
    output wire [ 2:0] nb_line,
    output wire [ 4:0] nb_group,
    input  wire [79:0] nb_data,

    // Landed block, in z-order
    output wire         block_we,
    output wire [  5:0] block_index,
    output wire [639:0] block_data,

    // Landed neighbor group
    output wire        line_we,
    output wire        line_left,
    output wire [ 4:0] line_group,
    output wire [79:0] line_data,

    // Progress
    output wire [6:0] blocks_done,
    output wire [4:0] lines_done
);

  localparam [6:0] BLOCK_COUNT = 7'd64;
  localparam [4:0] LINE_COUNT = 5'd25;
  localparam [4:0] PAIRED_LINES = 5'd16;

  reg [6:0] block_issue_reg;
  reg [4:0] line_issue_reg;
  reg [2:0] slot_reg;

  reg rd_en_reg;
  reg [5:0] rd_index_reg;
  reg nb_en_reg;
  reg nb_left_reg;
  reg [4:0] nb_group_reg;

  reg [1:0] block_pipe_valid;
  reg [5:0] block_pipe_index[0:1];
  reg [1:0] line_pipe_valid;
  reg line_pipe_left[0:1];
  reg [4:0] line_pipe_group[0:1];

  reg block_we_reg;
  reg [5:0] block_index_reg;
  reg [639:0] block_data_reg;

  reg [6:0] blocks_done_reg;
  reg [4:0] lines_done_reg;

  // Pair each above group with a left group first, so the first 16x16 group can start early
  wire issue_block = block_issue_reg != BLOCK_COUNT;
  wire issue_line = line_issue_reg != LINE_COUNT;
  wire next_left = line_issue_reg < PAIRED_LINES && line_issue_reg[0];
  wire [4:0] next_group = line_issue_reg < PAIRED_LINES ? {1'b0, line_issue_reg[4:1]} :
                          line_issue_reg - 5'd8;

  // Issue the reads, the first ones in the start cycle
  wire block_go = start || issue_block;
  wire line_go = start || issue_line;
  wire [5:0] block_next = start ? 6'd0 : block_issue_reg[5:0];
  wire left_next = !start && next_left;
  wire [4:0] group_next = start ? 5'd0 : next_group;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      block_issue_reg <= BLOCK_COUNT;
      line_issue_reg  <= LINE_COUNT;
      rd_en_reg       <= 1'b0;
      nb_en_reg       <= 1'b0;
    end else begin
      rd_en_reg <= block_go;
      nb_en_reg <= line_go;
      if (start) begin
        block_issue_reg <= 7'd1;
        line_issue_reg  <= 5'd1;
      end else begin
        if (issue_block) begin
          block_issue_reg <= block_issue_reg + 7'd1;
        end
        if (issue_line) begin
          line_issue_reg <= line_issue_reg + 5'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      slot_reg <= src_slot;
    end
    if (block_go) begin
      rd_index_reg <= block_next;
    end
    if (line_go) begin
      nb_left_reg  <= left_next;
      nb_group_reg <= group_next;
    end
  end

  // Track the reads until their data lands two cycles later
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      block_pipe_valid <= 2'b00;
      line_pipe_valid  <= 2'b00;
    end else begin
      block_pipe_valid <= {block_pipe_valid[0], rd_en_reg};
      line_pipe_valid  <= {line_pipe_valid[0], nb_en_reg};
    end
  end

  always @(posedge clk) begin
    block_pipe_index[0] <= rd_index_reg;
    block_pipe_index[1] <= block_pipe_index[0];
    line_pipe_left[0]   <= nb_left_reg;
    line_pipe_left[1]   <= line_pipe_left[0];
    line_pipe_group[0]  <= nb_group_reg;
    line_pipe_group[1]  <= line_pipe_group[0];
  end

  // Register the landed block in front of the store, so that the read data port drives no macro pin directly
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      block_we_reg <= 1'b0;
    end else begin
      block_we_reg <= block_pipe_valid[1];
    end
  end

  always @(posedge clk) begin
    block_index_reg <= block_pipe_index[1];
    block_data_reg  <= rd_data;
  end

  // Count what has been written
  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      blocks_done_reg <= 7'd0;
      lines_done_reg  <= 5'd0;
    end else begin
      if (block_we_reg) begin
        blocks_done_reg <= blocks_done_reg + 7'd1;
      end
      if (line_pipe_valid[1]) begin
        lines_done_reg <= lines_done_reg + 5'd1;
      end
    end
  end

  assign rd_en       = rd_en_reg;
  assign rd_slot     = slot_reg;
  assign rd_plane    = 2'd0;
  assign rd_block_x  = {rd_index_reg[4], rd_index_reg[2], rd_index_reg[0]};
  assign rd_block_y  = {rd_index_reg[5], rd_index_reg[3], rd_index_reg[1]};

  assign nb_en       = nb_en_reg;
  assign nb_slot     = slot_reg;
  assign nb_line     = {2'b00, nb_left_reg};
  assign nb_group    = nb_group_reg;

  assign block_we    = block_we_reg;
  assign block_index = block_index_reg;
  assign block_data  = block_data_reg;

  assign line_we     = line_pipe_valid[1];
  assign line_left   = line_pipe_left[1];
  assign line_group  = line_pipe_group[1];
  assign line_data   = nb_data;

  assign blocks_done = blocks_done_reg;
  assign lines_done  = lines_done_reg;

endmodule
