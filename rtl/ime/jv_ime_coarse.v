// Coarse search on the decimated luma

`include "jv_defs.vh"

module jv_ime_coarse (
    input wire clk,
    input wire rst_n,
    // The port name matches a C library function, which Verilator only renames
    /* verilator lint_off SYMRSVDWORD */
    input wire abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire idle,

    input wire pic_inter,

    // CTU accept, shared with jv_ipre
    input  wire                  srch_valid,
    output wire                  srch_ready,
    input  wire [`JV_DESC_W-1:0] srch_desc,
    input  wire [           2:0] srch_src_slot,
    input  wire [          22:0] srch_lambda,

    // Search finished for the CTU
    output wire srch_done_valid,
    input  wire srch_done_ready,

    // Block read port 0 of the source slots
    output wire         rd_en,
    output wire [  2:0] rd_slot,
    output wire [  1:0] rd_plane,
    output wire [  2:0] rd_block_x,
    output wire [  2:0] rd_block_y,
    input  wire [639:0] rd_data,

    // Window port 0
    output wire                          win_req,
    output wire [                   5:0] win_req_col,
    output wire [                   5:0] win_req_row,
    input  wire                          win_grant,
    output wire                          win_free,
    output wire                          win_rd_en,
    output wire [     `JV_WIN_COL_W-1:0] win_rd_col,
    output wire [     `JV_WIN_ROW_W-1:0] win_rd_row,
    input  wire [`JV_WIN_DEC_DATA_W-1:0] win_rd_data,

    // Coarse result ring, producer side
    input  wire       ring_ready,
    output wire       ring_commit,
    output wire [6:0] result_dx,
    output wire [4:0] result_dy,

    output wire                         stat_valid,
    output wire [`JV_CYCLE_COUNT_W-1:0] stat_cycles
);

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_RUN = 2'd1;
  localparam [1:0] STATE_DRAIN = 2'd2;
  localparam [1:0] STATE_HOLD = 2'd3;

  localparam integer SAMPLE_W = 10;
  localparam integer SIDE = 16;
  localparam integer STRIP_W = 80;
  localparam integer ROW_BITS = STRIP_W * SAMPLE_W;
  localparam [5:0] WINDOW_ROWS = 6'd40;

  // Block port 0 belongs to jv_ipre for the 64 cycles after the accept
  localparam [6:0] READ_FIRST = 7'd65;
  localparam [6:0] READ_LAST = 7'd68;
  localparam [6:0] SOURCE_DONE = 7'd71;

  localparam signed [6:0] DX_FIRST = -7'sd32;
  localparam signed [6:0] DX_LAST = 7'sd32;
  localparam signed [4:0] DY_FIRST = -5'sd12;
  localparam signed [4:0] DY_LAST = 5'sd12;

  reg [1:0] state_reg;
  reg skip_reg;
  reg [2:0] slot_reg;
  reg [5:0] column_reg;
  reg [5:0] row_reg;
  reg [4:0] width4_reg;
  reg [4:0] height4_reg;
  reg [22:0] lambda_reg;
  reg [6:0] cycle_reg;
  reg done_valid_reg;

  wire accept = srch_valid && srch_ready;
  wire commit;

  // ---------------------------------------------------------------------------------------------
  // CTU sequence
  // ---------------------------------------------------------------------------------------------

  reg win_req_reg;
  reg granted_reg;
  reg freed_reg;
  reg searching_reg;
  reg started_reg;
  reg [4:0] tag_valid_reg;
  wire window_done;

  wire source_done = cycle_reg >= SOURCE_DONE;
  wire run_done = skip_reg ? (freed_reg || !win_req_reg && !granted_reg) : started_reg && !searching_reg;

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
          if (tag_valid_reg == 5'd0 && window_done) begin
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

  wire [6:0] accept_width = srch_desc[`JV_DESC_WIDTH];
  wire [6:0] accept_height = srch_desc[`JV_DESC_HEIGHT];

  always @(posedge clk) begin
    if (accept) begin
      skip_reg    <= srch_desc[`JV_DESC_INTRA] || !pic_inter;
      slot_reg    <= srch_src_slot;
      column_reg  <= srch_desc[`JV_DESC_COL];
      row_reg     <= srch_desc[`JV_DESC_ROW];
      width4_reg  <= accept_width[6:2];
      height4_reg <= accept_height[6:2];
      lambda_reg  <= srch_lambda;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      cycle_reg <= 7'd0;
    end else if (accept) begin
      cycle_reg <= 7'd1;
    end else if (state_reg == STATE_RUN && cycle_reg != 7'h7f) begin
      cycle_reg <= cycle_reg + 7'd1;
    end
  end

  // Result handshake
  assign commit = state_reg == STATE_HOLD && ring_ready && (!done_valid_reg || srch_done_ready);

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      done_valid_reg <= 1'b0;
    end else if (commit) begin
      done_valid_reg <= 1'b1;
    end else if (srch_done_ready) begin
      done_valid_reg <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Decimated source
  // ---------------------------------------------------------------------------------------------

  wire [6:0] read_count = cycle_reg - READ_FIRST;
  wire [6:0] land_count = cycle_reg - (READ_FIRST + 7'd2);
  wire [1:0] read_step = read_count[1:0];
  wire [1:0] land_step = land_count[1:0];
  wire source_read = state_reg == STATE_RUN && !skip_reg && cycle_reg >= READ_FIRST && cycle_reg <= READ_LAST;
  wire source_land = state_reg == STATE_RUN && !skip_reg && cycle_reg >= READ_FIRST + 7'd2 &&
      cycle_reg <= READ_LAST + 7'd2;

  reg [SIDE*SIDE*SAMPLE_W-1:0] source_reg;

  genvar block;
  genvar line;
  generate
    for (block = 0; block < 4; block = block + 1) begin : g_block
      wire hit = source_land && land_step == block;
      for (line = 0; line < 8; line = line + 1) begin : g_line
        always @(posedge clk) begin
          if (hit) begin
            source_reg[((8*(block/2)+line)*SIDE+8*(block%2))*SAMPLE_W+:8*SAMPLE_W] <=
                rd_data[8*line*SAMPLE_W+:8*SAMPLE_W];
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Window rows: a strip of 16 rows, one spare row, and the working copy that slides along dx
  // ---------------------------------------------------------------------------------------------

  reg [5:0] row_issue_reg;
  reg [5:0] row_land_reg;
  reg [1:0] land_pipe_reg;
  reg [4:0] strip_count_reg;
  reg next_valid_reg;
  reg rd_en_reg;
  reg [5:0] rd_row_reg;

  wire [1:0] in_flight = {1'b0, rd_en_reg} + {1'b0, land_pipe_reg[0]} + {1'b0, land_pipe_reg[1]};
  wire [5:0] held = {1'b0, strip_count_reg} + {5'd0, next_valid_reg} + {4'd0, in_flight};
  wire issue_row = state_reg == STATE_RUN && !skip_reg && granted_reg && row_issue_reg != WINDOW_ROWS &&
      held < 6'd17;
  wire landed = land_pipe_reg[1];
  wire to_strip = landed && strip_count_reg != 5'd16;
  wire to_next = landed && strip_count_reg == 5'd16;

  assign window_done = row_land_reg == WINDOW_ROWS;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      win_req_reg <= 1'b0;
      granted_reg <= 1'b0;
      freed_reg <= 1'b0;
      rd_en_reg <= 1'b0;
      land_pipe_reg <= 2'b00;
    end else begin
      if (accept) begin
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
      rd_en_reg <= issue_row;
      land_pipe_reg <= {land_pipe_reg[0], rd_en_reg};
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      row_issue_reg <= 6'd0;
      row_land_reg  <= 6'd0;
    end else begin
      if (issue_row) begin
        row_issue_reg <= row_issue_reg + 6'd1;
      end
      if (landed) begin
        row_land_reg <= row_land_reg + 6'd1;
      end
    end
    if (issue_row) begin
      rd_row_reg <= row_issue_reg;
    end
  end

  // Free the window once every row has landed, or at once for a CTU without a search
  assign win_free = granted_reg && (skip_reg || window_done);

  // Flat vectors rather than arrays, so that synthesis keeps them as registers
  reg [SIDE*ROW_BITS-1:0] strip_reg;
  reg [ROW_BITS-1:0] next_reg;
  reg [SIDE*ROW_BITS-1:0] work_reg;

  reg signed [6:0] dx_reg;
  reg signed [4:0] dy_reg;

  wire start_search = state_reg == STATE_RUN && !skip_reg && !started_reg && source_done &&
      strip_count_reg == 5'd16;
  wire row_end = dx_reg == DX_LAST;
  wire last_row = dy_reg == DY_LAST;
  wire issue = searching_reg && (!row_end || last_row || next_valid_reg);
  wire step_row = issue && row_end && !last_row;

  always @(posedge clk) begin
    if (!rst_n || abort || accept) begin
      strip_count_reg <= 5'd0;
      next_valid_reg  <= 1'b0;
    end else begin
      if (to_strip) begin
        strip_count_reg <= strip_count_reg + 5'd1;
      end
      if (to_next) begin
        next_valid_reg <= 1'b1;
      end else if (step_row) begin
        next_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (to_next) begin
      next_reg <= win_rd_data[ROW_BITS-1:0];
    end
  end

  // Move the strip up at a landed row or a row step. The working copy loads at the start of a row of positions
  // and slides by one sample per position. Each row is written by its own process to keep every multiplexer one
  // row wide, because Yosys checks a wide one in a time that grows with the square of its width.
  genvar row;
  generate
    for (row = 0; row < SIDE; row = row + 1) begin : g_row
      wire [ROW_BITS-1:0] strip_up;
      wire [ROW_BITS-1:0] step_up;

      if (row < SIDE - 1) begin : g_inner
        assign strip_up = strip_reg[(row+1)*ROW_BITS+:ROW_BITS];
        assign step_up  = strip_reg[(row+1)*ROW_BITS+:ROW_BITS];
      end else begin : g_last
        assign strip_up = to_strip ? win_rd_data[ROW_BITS-1:0] : next_reg;
        assign step_up  = next_reg;
      end

      always @(posedge clk) begin
        if (to_strip || step_row) begin
          strip_reg[row*ROW_BITS+:ROW_BITS] <= strip_up;
        end
      end

      always @(posedge clk) begin
        if (start_search) begin
          work_reg[row*ROW_BITS+:ROW_BITS] <= strip_reg[row*ROW_BITS+:ROW_BITS];
        end else if (step_row) begin
          work_reg[row*ROW_BITS+:ROW_BITS] <= step_up;
        end else if (issue) begin
          work_reg[row*ROW_BITS+:ROW_BITS] <= {{SAMPLE_W{1'b0}}, work_reg[row*ROW_BITS+SAMPLE_W+:ROW_BITS-SAMPLE_W]};
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Positions, dy outer and dx inner
  // ---------------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n || abort || accept) begin
      searching_reg <= 1'b0;
      started_reg   <= 1'b0;
    end else if (start_search) begin
      searching_reg <= 1'b1;
      started_reg   <= 1'b1;
    end else if (issue && row_end && last_row) begin
      searching_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start_search) begin
      dx_reg <= DX_FIRST;
      dy_reg <= DY_FIRST;
    end else if (issue) begin
      if (row_end) begin
        dx_reg <= DX_FIRST;
        dy_reg <= dy_reg + 5'sd1;
      end else begin
        dx_reg <= dx_reg + 7'sd1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Differences, sums and costs
  // ---------------------------------------------------------------------------------------------

  integer y;
  integer x;
  reg [SIDE*SIDE*SAMPLE_W-1:0] diff_reg;
  reg [SIDE*14-1:0] row_sum_reg;
  reg [17:0] sad_reg;
  reg [17:0] sad_delay_reg;
  reg [19:0] cost_reg;
  reg signed [6:0] tag_dx_reg[1:5];
  reg signed [4:0] tag_dy_reg[1:5];

  reg [SIDE*SIDE*SAMPLE_W-1:0] diff_next;
  reg [SIDE*14-1:0] row_sum_next;
  reg [17:0] total_next;
  reg [SAMPLE_W-1:0] source_sample;
  reg [SAMPLE_W-1:0] reference_sample;
  always @(*) begin
    for (y = 0; y < SIDE; y = y + 1) begin
      for (x = 0; x < SIDE; x = x + 1) begin
        source_sample = source_reg[(y*SIDE+x)*SAMPLE_W+:SAMPLE_W];
        reference_sample = work_reg[y*ROW_BITS+x*SAMPLE_W+:SAMPLE_W];
        if (x >= width4_reg || y >= height4_reg) begin
          diff_next[(y*SIDE+x)*SAMPLE_W+:SAMPLE_W] = {SAMPLE_W{1'b0}};
        end else if (source_sample >= reference_sample) begin
          diff_next[(y*SIDE+x)*SAMPLE_W+:SAMPLE_W] = source_sample - reference_sample;
        end else begin
          diff_next[(y*SIDE+x)*SAMPLE_W+:SAMPLE_W] = reference_sample - source_sample;
        end
      end
    end
  end

  // Sum the rows, then the CTU
  always @(*) begin
    for (y = 0; y < SIDE; y = y + 1) begin
      row_sum_next[y*14+:14] = 14'd0;
      for (x = 0; x < SIDE; x = x + 1) begin
        row_sum_next[y*14+:14] = row_sum_next[y*14+:14] + {4'd0, diff_reg[(y*SIDE+x)*SAMPLE_W+:SAMPLE_W]};
      end
    end
    total_next = 18'd0;
    for (y = 0; y < SIDE; y = y + 1) begin
      total_next = total_next + {4'd0, row_sum_reg[y*14+:14]};
    end
  end

  always @(posedge clk) begin
    diff_reg <= diff_next;
    row_sum_reg <= row_sum_next;
    sad_reg <= total_next;
  end

  wire [13:0] term;
  jv_ime_bits #(
      .SHIFT(20)
  ) u_bits (
      .clk   (clk),
      .lambda(lambda_reg),
      .diff_x({dx_reg[6], dx_reg, 4'd0}),
      .diff_y({{3{dy_reg[4]}}, dy_reg, 4'd0}),
      .term  (term)
  );

  // The bit term comes four cycles after the issue, one after the SAD
  always @(posedge clk) begin
    sad_delay_reg <= sad_reg;
    cost_reg <= {2'd0, sad_delay_reg} + {6'd0, term};
  end

  // Tag of the position along the pipeline
  integer stage;
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      tag_valid_reg <= 5'd0;
    end else begin
      tag_valid_reg <= {tag_valid_reg[3:0], issue};
    end
  end

  always @(posedge clk) begin
    tag_dx_reg[1] <= dx_reg;
    tag_dy_reg[1] <= dy_reg;
    for (stage = 2; stage <= 5; stage = stage + 1) begin
      tag_dx_reg[stage] <= tag_dx_reg[stage-1];
      tag_dy_reg[stage] <= tag_dy_reg[stage-1];
    end
  end

  // Keep the first lowest cost
  reg best_valid_reg;
  reg [19:0] best_cost_reg;
  reg signed [6:0] best_dx_reg;
  reg signed [4:0] best_dy_reg;

  always @(posedge clk) begin
    if (!rst_n || abort || accept) begin
      best_valid_reg <= 1'b0;
      best_dx_reg    <= 7'sd0;
      best_dy_reg    <= 5'sd0;
    end else if (tag_valid_reg[4] && (!best_valid_reg || cost_reg < best_cost_reg)) begin
      best_valid_reg <= 1'b1;
      best_cost_reg  <= cost_reg;
      best_dx_reg    <= tag_dx_reg[5];
      best_dy_reg    <= tag_dy_reg[5];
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

  assign srch_ready = rst_n && !abort && state_reg == STATE_IDLE;
  assign srch_done_valid = rst_n && !abort && done_valid_reg;
  assign idle = state_reg == STATE_IDLE && !done_valid_reg;

  assign rd_en = source_read;
  assign rd_slot = slot_reg;
  assign rd_plane = 2'd3;
  assign rd_block_x = {2'd0, read_step[0]};
  assign rd_block_y = {2'd0, read_step[1]};

  assign win_req = win_req_reg;
  assign win_req_col = column_reg;
  assign win_req_row = row_reg;
  assign win_rd_en = rd_en_reg;
  assign win_rd_col = {2'd0, column_reg};
  assign win_rd_row = {2'd0, rd_row_reg};

  assign ring_commit = commit;
  assign result_dx = skip_reg ? 7'd0 : best_dx_reg;

  wire unused_ok = &{1'b0, srch_desc, accept_width[1:0], accept_height[1:0], read_count[6:2], land_count[6:2]};
  assign result_dy = skip_reg ? 5'd0 : best_dy_reg;

endmodule
