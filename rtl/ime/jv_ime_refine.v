// Full-pel refinement around two centers

`include "jv_defs.vh"

module jv_ime_refine (
    input  wire clk,
    input  wire rst_n,
    // The port name matches a C library function, which Verilator only renames
    /* verilator lint_off SYMRSVDWORD */
    input  wire abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire idle,

    input wire       pic_inter,
    input wire       pic_refresh,
    input wire [5:0] pic_refresh_column,

    // CTU from SEARCH
    input  wire                  in_valid,
    output wire                  in_ready,
    input  wire [`JV_DESC_W-1:0] in_desc,
    input  wire [           2:0] in_src_slot,
    input  wire [           1:0] in_cand_slot,
    input  wire [          22:0] in_lambda,

    // Coarse result of the same CTU
    input  wire       coarse_valid,
    input  wire [6:0] coarse_dx,
    input  wire [4:0] coarse_dy,
    output wire       coarse_release,

    // Block read port 1 of the source slots
    output wire         rd_en,
    output wire [  2:0] rd_slot,
    output wire [  1:0] rd_plane,
    output wire [  2:0] rd_block_x,
    output wire [  2:0] rd_block_y,
    input  wire [639:0] rd_data,

    // Window port 1
    output wire                      win_req,
    output wire [               5:0] win_req_col,
    output wire [               5:0] win_req_row,
    input  wire                      win_grant,
    output wire                      win_free,
    output wire                      win_rd_en,
    output wire                      win_rd_plane,
    output wire [`JV_WIN_COL_W-1:0]  win_rd_col,
    output wire [`JV_WIN_ROW_W-1:0]  win_rd_row,
    input  wire [`JV_WIN_PAIR_DATA_W-1:0] win_rd_data,
    input  wire [`JV_WIN_PHASE_W-1:0] win_phase,
    input  wire                      win_frame,

    // Integer-motion ring, producer side
    input  wire                                  imv_ready,
    input  wire                                  imv_slot,
    output wire                                  imv_commit,
    output wire [(`JV_PU_COUNT+1)*`JV_IMV_W-1:0] imv_words,

    // CTU to DECIDE
    output wire                  out_valid,
    input  wire                  out_ready,
    output wire [`JV_DESC_W-1:0] out_desc,
    output wire [           2:0] out_src_slot,
    output wire [           1:0] out_cand_slot,
    output wire                  out_imv_slot,

    output wire                         stat_valid,
    output wire [`JV_CYCLE_COUNT_W-1:0] stat_cycles
);

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_RUN = 2'd1;
  localparam [1:0] STATE_DRAIN = 2'd2;
  localparam [1:0] STATE_HOLD = 2'd3;

  localparam integer TAG_LAST = 6;
  localparam [4:0] LAST_OFFSET = 5'd16;
  localparam [6:0] SOURCE_BLOCKS = 7'd64;

  // Center limits in full samples
  localparam signed [8:0] RANGE_X = 9'sd120;
  localparam signed [6:0] RANGE_Y = 7'sd40;

  reg [1:0] state_reg;
  reg skip_reg;
  reg [`JV_DESC_W-1:0] desc_reg;
  reg [2:0] src_slot_reg;
  reg [1:0] cand_slot_reg;
  reg [22:0] lambda_reg;
  reg [1:0] last_quarter_reg;
  reg clean_reg;
  reg [11:0] clean_edge_reg;
  reg [11:0] ctu_x_reg;
  reg [`JV_PU_COUNT-1:0] pu_inside_reg;

  reg signed [8:0] c2_x_reg;
  reg signed [6:0] c2_y_reg;
  reg signed [8:0] center_x_reg[0:1];
  reg signed [6:0] center_y_reg[0:1];

  reg left_valid_reg;
  reg signed [8:0] left_x_reg;
  reg signed [6:0] left_y_reg;

  reg out_valid_reg;
  reg [`JV_DESC_W-1:0] out_desc_reg;
  reg [2:0] out_src_slot_reg;
  reg [1:0] out_cand_slot_reg;
  reg out_imv_slot_reg;

  wire accept = in_valid && in_ready;
  wire commit;
  wire rows_done;

  // ---------------------------------------------------------------------------------------------
  // Centers and geometry of the accepted CTU
  // ---------------------------------------------------------------------------------------------

  wire [5:0] accept_column = in_desc[`JV_DESC_COL];
  wire [6:0] accept_width = in_desc[`JV_DESC_WIDTH];
  wire [6:0] accept_height = in_desc[`JV_DESC_HEIGHT];
  wire [6:0] accept_height_less = accept_height - 7'd1;
  wire accept_skip = in_desc[`JV_DESC_INTRA] || !pic_inter;

  wire signed [8:0] c1_x = {coarse_dx, 2'b00};
  wire signed [6:0] c1_y = {coarse_dy, 2'b00};
  wire use_left = accept_column != 6'd0 && left_valid_reg;
  wire signed [8:0] c2_x = use_left ? left_x_reg : 9'sd0;
  wire signed [6:0] c2_y = use_left ? left_y_reg : 7'sd0;

  function signed [8:0] clip_x;
    input signed [8:0] value;
    begin
      clip_x = value < -RANGE_X ? -RANGE_X : value > RANGE_X ? RANGE_X : value;
    end
  endfunction

  function signed [6:0] clip_y;
    input signed [6:0] value;
    begin
      clip_y = value < -RANGE_Y ? -RANGE_Y : value > RANGE_Y ? RANGE_Y : value;
    end
  endfunction

  reg [`JV_PU_COUNT-1:0] pu_inside;
  reg [2:0] block_x;
  reg [2:0] block_y;
  integer index;
  always @(*) begin
    pu_inside = {`JV_PU_COUNT{1'b0}};
    pu_inside[0] = accept_width == 7'd64 && accept_height == 7'd64;
    for (index = 0; index < 4; index = index + 1) begin
      pu_inside[1+index] = {1'b0, index[0], 5'd0} + 7'd32 <= accept_width &&
          {1'b0, index[1], 5'd0} + 7'd32 <= accept_height;
    end
    for (index = 0; index < 16; index = index + 1) begin
      block_x = {1'b0, index[2], index[0]};
      block_y = {1'b0, index[3], index[1]};
      pu_inside[5+index] = {1'b0, block_x[1:0], 4'd0} + 7'd16 <= accept_width &&
          {1'b0, block_y[1:0], 4'd0} + 7'd16 <= accept_height;
    end
    for (index = 0; index < 64; index = index + 1) begin
      block_x = {index[4], index[2], index[0]};
      block_y = {index[5], index[3], index[1]};
      pu_inside[21+index] = {1'b0, block_x, 3'd0} + 7'd8 <= accept_width &&
          {1'b0, block_y, 3'd0} + 7'd8 <= accept_height;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      skip_reg <= accept_skip;
      desc_reg <= in_desc;
      src_slot_reg <= in_src_slot;
      cand_slot_reg <= in_cand_slot;
      lambda_reg <= in_lambda;
      last_quarter_reg <= accept_height_less[5:4];
      clean_reg <= pic_inter && pic_refresh && accept_column < pic_refresh_column;
      clean_edge_reg <= {pic_refresh_column, 6'd0};
      ctu_x_reg <= {accept_column, 6'd0};
      pu_inside_reg <= pu_inside;
      c2_x_reg <= c2_x;
      c2_y_reg <= c2_y;
      center_x_reg[0] <= clip_x(c1_x);
      center_y_reg[0] <= clip_y(c1_y);
      center_x_reg[1] <= clip_x(c2_x);
      center_y_reg[1] <= clip_y(c2_y);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // CTU sequence
  // ---------------------------------------------------------------------------------------------

  reg win_req_reg;
  reg granted_reg;
  reg freed_reg;
  reg running_reg;
  reg started_reg;
  reg [TAG_LAST+1:1] tag_valid_reg;
  reg [6:0] source_landed_reg;

  wire source_done = source_landed_reg == SOURCE_BLOCKS;
  wire window_released = freed_reg || !win_req_reg && !granted_reg;
  wire run_done = skip_reg ? window_released : started_reg && !running_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      state_reg <= STATE_IDLE;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (accept) begin
            state_reg <= STATE_RUN;
          end
        end
        STATE_RUN: begin
          if (run_done) begin
            state_reg <= skip_reg ? STATE_HOLD : STATE_DRAIN;
          end
        end
        STATE_DRAIN: begin
          if (tag_valid_reg == {TAG_LAST + 1{1'b0}} && window_released) begin
            state_reg <= STATE_HOLD;
          end
        end
        default: begin
          if (commit) begin
            state_reg <= STATE_IDLE;
          end
        end
      endcase
    end
  end

  // Window handshake
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      win_req_reg <= 1'b0;
      granted_reg <= 1'b0;
      freed_reg   <= 1'b0;
    end else if (accept) begin
      win_req_reg <= pic_inter;
      granted_reg <= 1'b0;
      freed_reg   <= 1'b0;
    end else if (win_req_reg && win_grant) begin
      win_req_reg <= 1'b0;
      granted_reg <= 1'b1;
    end else if (win_free) begin
      granted_reg <= 1'b0;
      freed_reg   <= 1'b1;
    end
  end

  assign win_free = granted_reg && (skip_reg || rows_done);

  // ---------------------------------------------------------------------------------------------
  // Source luma on block port 1, one block a cycle in raster order
  // ---------------------------------------------------------------------------------------------

  reg [6:0] source_issue_reg;
  reg source_rd_reg;
  reg [5:0] source_block_reg;
  reg [1:0] source_pipe_reg;
  reg [5:0] source_land_block_reg[0:1];

  wire source_go = state_reg == STATE_RUN && !skip_reg && source_issue_reg != SOURCE_BLOCKS;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      source_rd_reg <= 1'b0;
      source_pipe_reg <= 2'b00;
    end else begin
      source_rd_reg <= source_go;
      source_pipe_reg <= {source_pipe_reg[0], source_rd_reg};
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      source_issue_reg  <= 7'd0;
      source_landed_reg <= 7'd0;
    end else begin
      if (source_go) begin
        source_issue_reg <= source_issue_reg + 7'd1;
      end
      if (source_pipe_reg[1]) begin
        source_landed_reg <= source_landed_reg + 7'd1;
      end
    end
    if (source_go) begin
      source_block_reg <= source_issue_reg[5:0];
    end
    source_land_block_reg[0] <= source_block_reg;
    source_land_block_reg[1] <= source_land_block_reg[0];
  end

  // ---------------------------------------------------------------------------------------------
  // Reference regions of the two centers
  // ---------------------------------------------------------------------------------------------

  // Window row of region row 0: picture row y0 + cy - 8 sits at window row 51 + cy - 8
  reg [`JV_WIN_ROW_W-1:0] base_row[0:1];
  reg [`JV_WIN_COL_W-1:0] middle[0:1];
  reg [6:0] offset[0:1];
  reg signed [9:0] left_edge;
  reg signed [3:0] column_step;
  reg beyond;
  integer center;
  always @(*) begin
    for (center = 0; center < 2; center = center + 1) begin
      base_row[center] = 8'd43 + {center_y_reg[center][6], center_y_reg[center]};

      // Read the three columns that hold the 80 samples from cx - 8, never beyond column n + 2
      left_edge = {center_x_reg[center][8], center_x_reg[center]} - 10'sd8;
      beyond = left_edge[9:6] == 4'sd1;
      column_step = beyond ? 4'sd1 : left_edge[9:6] + 4'sd1;
      middle[center] = {2'd0, desc_reg[`JV_DESC_COL]} + {{4{column_step[3]}}, column_step};
      offset[center] = {beyond, left_edge[5:0]};
    end
  end

  wire ready0;
  wire ready1;
  wire spare0;
  wire spare1;
  wire advance0;
  wire advance1;
  wire [64*800-1:0] strip0_rows;
  wire [64*800-1:0] strip1_rows;

  jv_ime_rows u_rows (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (abort),
      .start      (accept && !accept_skip),
      .base_row0  (base_row[0]),
      .base_row1  (base_row[1]),
      .middle0    (middle[0]),
      .middle1    (middle[1]),
      .offset0    (offset[0]),
      .offset1    (offset[1]),
      .granted    (granted_reg),
      .win_phase  (win_phase),
      .win_frame  (win_frame),
      .win_rd_en  (win_rd_en),
      .win_rd_col (win_rd_col),
      .win_rd_row (win_rd_row),
      .win_rd_data(win_rd_data),
      .advance0   (advance0),
      .advance1   (advance1),
      .ready0     (ready0),
      .ready1     (ready1),
      .spare0     (spare0),
      .spare1     (spare1),
      .done       (rows_done),
      .strip0_rows(strip0_rows),
      .strip1_rows(strip1_rows)
  );

  // ---------------------------------------------------------------------------------------------
  // Positions: center, then j and i from -8 to 8, then the quarters of the CTU
  // ---------------------------------------------------------------------------------------------

  reg center_reg;
  reg [4:0] row_reg;
  reg [4:0] column_reg;
  reg [1:0] quarter_reg;

  wire quarter_end = quarter_reg == last_quarter_reg;
  wire column_end = column_reg == LAST_OFFSET;
  wire row_end = row_reg == LAST_OFFSET;
  wire first_quarter = quarter_reg == 2'd0;

  // A position starts only when every row that it or the row step after it needs is in
  wire start_search = state_reg == STATE_RUN && !skip_reg && !started_reg && source_done && ready0;
  wire spare_needed = column_end && !row_end && !(center_reg ? spare1 : spare0);
  wire second_waits = center_reg && row_reg == 5'd0 && column_reg == 5'd0 && !ready1;
  wire issue = running_reg && !(first_quarter && (spare_needed || second_waits));
  wire position_end = issue && quarter_end && column_end;

  assign advance0 = position_end && !row_end && !center_reg;
  assign advance1 = position_end && !row_end && center_reg;

  always @(posedge clk) begin
    if (!rst_n || abort || accept) begin
      running_reg <= 1'b0;
      started_reg <= 1'b0;
    end else if (start_search) begin
      running_reg <= 1'b1;
      started_reg <= 1'b1;
    end else if (position_end && row_end && center_reg) begin
      running_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start_search) begin
      center_reg  <= 1'b0;
      row_reg     <= 5'd0;
      column_reg  <= 5'd0;
      quarter_reg <= 2'd0;
    end else if (issue) begin
      quarter_reg <= quarter_end ? 2'd0 : quarter_reg + 2'd1;
      if (quarter_end) begin
        column_reg <= column_end ? 5'd0 : column_reg + 5'd1;
        if (column_end) begin
          row_reg <= row_end ? 5'd0 : row_reg + 5'd1;
          if (row_end) begin
            center_reg <= 1'b1;
          end
        end
      end
    end
  end

  // Vector of the position in full samples
  wire signed [8:0] vector_x = center_x_reg[center_reg] + $signed({4'd0, column_reg}) - 9'sd8;
  wire signed [6:0] vector_y = center_y_reg[center_reg] + $signed({2'd0, row_reg}) - 7'sd8;

  // Clean-area limits for every right edge of a partition, at integer vectors
  wire signed [14:0] vector_x_wide = {{6{vector_x[8]}}, vector_x};
  reg [7:0] allowed;
  reg signed [14:0] right;
  reg signed [14:0] luma_end;
  reg signed [14:0] chroma_end;
  integer edge_index;
  always @(*) begin
    for (edge_index = 0; edge_index < 8; edge_index = edge_index + 1) begin
      right = $signed({3'd0, ctu_x_reg}) + $signed({8'd0, edge_index[3:0] + 4'd1, 3'd0});
      luma_end = right - 15'sd1 + vector_x_wide;
      chroma_end = (right >>> 1) - 15'sd1 + (vector_x_wide >>> 1) + (vector_x[0] ? 15'sd2 : 15'sd0);
      allowed[edge_index] = !clean_reg ||
          luma_end <= $signed({3'd0, clean_edge_reg}) - 15'sd6 &&
          chroma_end <= $signed({4'd0, clean_edge_reg[11:1]}) - 15'sd3;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Difference array, bit term and the tag of each quarter
  // ---------------------------------------------------------------------------------------------

  wire [16*16-1:0] sad8;
  wire [4*18-1:0] sad16;
  wire [2*20-1:0] sad32;
  wire [21:0] sad64;

  jv_ime_sad u_sad (
      .clk           (clk),
      .source_we     (source_pipe_reg[1]),
      .source_block_x(source_land_block_reg[1][2:0]),
      .source_block_y(source_land_block_reg[1][5:3]),
      .source_data   (rd_data),
      .strip0_rows   (strip0_rows),
      .strip1_rows   (strip1_rows),
      .issue         (issue),
      .issue_center  (center_reg),
      .issue_quarter (quarter_reg),
      .issue_offset  (column_reg),
      .sad8          (sad8),
      .sad16         (sad16),
      .sad32         (sad32),
      .sad64         (sad64)
  );

  // Vector difference to the predictor 4 * c2, in quarter samples
  wire [11:0] diff_x = {{1{vector_x[8]}}, vector_x, 2'b00} - {{1{c2_x_reg[8]}}, c2_x_reg, 2'b00};
  wire [11:0] diff_y = {{3{vector_y[6]}}, vector_y, 2'b00} - {{3{c2_y_reg[6]}}, c2_y_reg, 2'b00};
  wire [13:0] term;

  jv_ime_bits #(
      .SHIFT(16)
  ) u_bits (
      .clk   (clk),
      .lambda(lambda_reg),
      .diff_x(diff_x),
      .diff_y(diff_y),
      .term  (term)
  );

  reg [1:0] tag_quarter_reg[1:TAG_LAST];
  reg [7:0] tag_allowed_reg[1:TAG_LAST];
  reg [8:0] tag_x_reg[1:TAG_LAST];
  reg [6:0] tag_y_reg[1:TAG_LAST];
  reg [13:0] term5_reg;
  reg [13:0] term6_reg;
  integer stage;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      tag_valid_reg <= {TAG_LAST + 1{1'b0}};
    end else begin
      tag_valid_reg <= {tag_valid_reg[TAG_LAST:1], issue};
    end
  end

  always @(posedge clk) begin
    tag_quarter_reg[1] <= quarter_reg;
    tag_allowed_reg[1] <= allowed;
    tag_x_reg[1] <= vector_x;
    tag_y_reg[1] <= vector_y;
    for (stage = 2; stage <= TAG_LAST; stage = stage + 1) begin
      tag_quarter_reg[stage] <= tag_quarter_reg[stage-1];
      tag_allowed_reg[stage] <= tag_allowed_reg[stage-1];
      tag_x_reg[stage] <= tag_x_reg[stage-1];
      tag_y_reg[stage] <= tag_y_reg[stage-1];
    end
    term5_reg <= term;
    term6_reg <= term5_reg;
  end

  wire [`JV_PU_COUNT*`JV_IMV_W-1:0] words;

  jv_ime_best u_best (
      .clk     (clk),
      .clear   (!rst_n || abort || accept),
      .pu_inside  (pu_inside_reg),
      .valid   (tag_valid_reg[TAG_LAST]),
      .quarter (tag_quarter_reg[TAG_LAST]),
      .allowed (tag_allowed_reg[TAG_LAST]),
      .vector_x(tag_x_reg[TAG_LAST]),
      .vector_y(tag_y_reg[TAG_LAST]),
      .term    (term6_reg),
      .sad8    (sad8),
      .sad16   (sad16),
      .sad32   (sad32),
      .sad64   (sad64),
      .words   (words)
  );

  // ---------------------------------------------------------------------------------------------
  // Commit: the ring slot, the output register and the left vector for the next CTU
  // ---------------------------------------------------------------------------------------------

  assign commit = state_reg == STATE_HOLD && imv_ready && (!out_valid_reg || out_ready);

  wire [`JV_IMV_W-1:0] ctu_word = skip_reg ? {`JV_IMV_W{1'b0}} :
      {{(`JV_IMV_W - 17) {1'b0}}, c2_y_reg, c2_x_reg, 1'b1};

  wire [`JV_IMV_W-1:0] word64 = words[0*`JV_IMV_W+:`JV_IMV_W];
  wire [`JV_IMV_W-1:0] word32 = words[1*`JV_IMV_W+:`JV_IMV_W];
  wire [`JV_IMV_W-1:0] word16 = words[5*`JV_IMV_W+:`JV_IMV_W];
  wire [`JV_IMV_W-1:0] word8 = words[21*`JV_IMV_W+:`JV_IMV_W];
  wire [`JV_IMV_W-1:0] left_word = word64[0] ? word64 : word32[0] ? word32 : word16[0] ? word16 : word8;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      left_valid_reg <= 1'b0;
    end else if (commit) begin
      left_valid_reg <= !skip_reg && left_word[`JV_IMV_VALID];
      left_x_reg <= left_word[`JV_IMV_X];
      left_y_reg <= left_word[`JV_IMV_Y];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      out_valid_reg <= 1'b0;
    end else if (commit) begin
      out_valid_reg <= 1'b1;
    end else if (out_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (commit) begin
      out_desc_reg <= desc_reg;
      out_src_slot_reg <= src_slot_reg;
      out_cand_slot_reg <= cand_slot_reg;
      out_imv_slot_reg <= imv_slot;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Busy count: cycles before the window grant are waits, even while the source is read
  // ---------------------------------------------------------------------------------------------

  wire busy = !skip_reg && (state_reg == STATE_DRAIN || state_reg == STATE_RUN && (granted_reg || freed_reg));

  jv_busy u_busy (
      .clk        (clk),
      .rst_n      (rst_n && !abort),
      .start      (accept),
      .busy       (busy),
      .done       (commit),
      .stat_valid (stat_valid),
      .stat_cycles(stat_cycles)
  );

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------

  assign in_ready = rst_n && !abort && state_reg == STATE_IDLE && coarse_valid;
  assign idle = state_reg == STATE_IDLE && !out_valid_reg;
  assign coarse_release = accept;

  assign rd_en = source_rd_reg;
  assign rd_slot = src_slot_reg;
  assign rd_plane = 2'd0;
  assign rd_block_x = source_block_reg[2:0];
  assign rd_block_y = source_block_reg[5:3];

  assign win_req = win_req_reg;
  assign win_req_col = desc_reg[`JV_DESC_COL];
  assign win_req_row = desc_reg[`JV_DESC_ROW];
  assign win_rd_plane = 1'b0;

  assign imv_commit = commit;
  assign imv_words = {ctu_word, words};

  assign out_valid = rst_n && !abort && out_valid_reg;
  assign out_desc = out_desc_reg;
  assign out_src_slot = out_src_slot_reg;
  assign out_cand_slot = out_cand_slot_reg;
  assign out_imv_slot = out_imv_slot_reg;

  wire unused_ok = &{1'b0, accept_height_less[6], accept_height_less[3:0], left_word[`JV_IMV_SAD]};

endmodule
