// Stream line intake

`include "jv_defs.vh"

module jv_stream_src_intake #(
    parameter MAX_WIDTH   = `JV_MAX_WIDTH,
    parameter COLUMNS     = MAX_WIDTH / 64,
    parameter ENTRIES     = MAX_WIDTH / 32,
    parameter ROW_ADDR_W  = $clog2(192 * COLUMNS),
    parameter RING_ADDR_W = $clog2(6 * ENTRIES)
) (
    input wire clk,
    input wire rst_n,
    input wire aborting,
    input wire write_phase,

    // Geometry of the picture on the stream, sampled with its first beat
    input wire [`JV_DIM_W-1:0] stream_width,
    input wire [`JV_DIM_W-1:0] stream_height,
    input wire                 stream_ten_bit,

    input  wire                       s_axis_tvalid,
    output wire                       s_axis_tready,
    input  wire [`JV_AXIS_DATA_W-1:0] s_axis_tdata,
    input  wire [                0:0] s_axis_tuser,
    input  wire                       s_axis_tlast,

    // Row store writes, issued in write-phase cycles
    output wire                  rs_we,
    output wire [           2:0] rs_bank,
    output wire [ROW_ADDR_W-1:0] rs_addr,
    output wire [          79:0] rs_data_a,
    output wire [          79:0] rs_data_b,
    output wire                  rs_two,
    output wire                  rs_half,

    // Above-line ring writes as lines land
    output wire                   ring_we,
    output wire [RING_ADDR_W-1:0] ring_waddr,
    output wire [          319:0] ring_wdata,
    input  wire                   pair_ready,
    input  wire [            1:0] pair_slot,
    output wire                   pair_commit,
    output wire                   pair_release,

    // Padding of a short line's tail, handed to the fill engine
    output wire                    job_valid,
    input  wire                    job_ready,
    output wire                    job_chroma,
    output wire                    job_half,
    output wire [             5:0] job_line,
    output wire [             1:0] job_pair,
    output wire [             6:0] job_first,
    output wire [             3:0] job_lanes,
    output wire                    job_ring_skip,
    output wire [             6:0] job_last,
    output wire [`JV_SAMPLE_W-1:0] job_value_a,
    output wire [`JV_SAMPLE_W-1:0] job_value_b,

    // Rest of a cut picture, handed to the fill engine
    output wire       cut,
    output wire [1:0] cut_member,
    output wire [4:0] cut_pair,
    output wire [5:0] cut_row,
    output wire       cut_row_open,
    output wire       cut_half,
    output wire [1:0] cut_ring_pair,
    output wire [5:0] cut_row_last,
    output wire [4:0] cut_pair_last,
    output wire [6:0] cut_entry_last,
    output wire       cut_ten_bit,
    output wire       cut_chroma_seen,
    output wire [1:0] cut_luma_source,
    output wire [1:0] cut_chroma_source,
    output wire [2:0] cut_words,
    output wire       word_pop,

    // Row halves claimed and written by the fill engine
    input  wire fill_claim,
    output wire fill_grant,
    output wire claim_half,
    input  wire fill_blocks,
    input  wire fill_walking,
    input  wire fill_row_done,
    input  wire fill_row_half,
    input  wire fill_row_last,
    input  wire fill_issue,
    input  wire fill_issue_half,
    input  wire fill_finish,
    input  wire fill_finish_half,

    // Row halves, consumed by LOAD
    output wire                 row_ready,
    output wire                 row_half,
    output wire [`JV_DIM_W-1:0] row_width,
    input  wire                 row_release,

    output wire [1:0] half_state0,
    output wire [1:0] half_state1,
    output wire [2:0] fifo_count,
    output wire [1:0] input_count,
    output wire       picture_start,
    output wire       err_line,
    output wire       err_sof
);

  localparam integer SW = `JV_SAMPLE_W;

  localparam [1:0] STATE_WAIT = 2'd0;
  localparam [1:0] STATE_RUN = 2'd1;
  localparam [1:0] STATE_DROP = 2'd2;

  localparam [1:0] HALF_FREE = 2'd0;
  localparam [1:0] HALF_FILLING = 2'd1;
  localparam [1:0] HALF_FULL = 2'd2;

  localparam integer FIFO_DEPTH = 4;
  localparam integer INPUT_W = `JV_AXIS_DATA_W + 2;
  localparam integer COLUMN_COUNT = COLUMNS;
  localparam integer ENTRY_COUNT = ENTRIES;
  localparam [19:0] COLUMNS_WIDE = COLUMN_COUNT[19:0];
  localparam [19:0] ENTRIES_WIDE = ENTRY_COUNT[19:0];

  // Word address of a row store line, and of a ring entry
  function [ROW_ADDR_W-1:0] row_address(input [7:0] line, input [5:0] column);
    reg [19:0] wide;
    begin
      wide        = {12'd0, line} * COLUMNS_WIDE + {14'd0, column};
      row_address = wide[ROW_ADDR_W-1:0];
    end
  endfunction

  function [RING_ADDR_W-1:0] ring_address(input [3:0] line, input [6:0] entry);
    reg [19:0] wide;
    begin
      wide         = {16'd0, line} * ENTRIES_WIDE + {13'd0, entry};
      ring_address = wide[RING_ADDR_W-1:0];
    end
  endfunction
  localparam integer ENTRY_W = 1 + 1 + 1 + 3 + ROW_ADDR_W + 160;

  reg [1:0] state_reg;
  reg [`JV_DIM_W-1:0] width_reg;
  reg [`JV_DIM_W-1:0] height_reg;
  reg ten_bit_reg;
  reg [9:0] beat_reg;
  reg [1:0] member_reg;
  reg [4:0] pair_reg;
  reg [5:0] row_reg;
  reg row_open_reg;
  reg row_half_reg;
  reg [1:0] row_pair_reg;
  reg open_half_reg;
  reg load_half_reg;
  reg [1:0] half_state_reg[0:1];
  reg [`JV_DIM_W-1:0] half_width_reg[0:1];
  reg half_done_reg[0:1];
  reg half_last_reg[0:1];
  reg [1:0] half_jobs_reg[0:1];
  reg own_release_reg;
  reg [SW-1:0] last_luma_reg;
  reg [SW-1:0] last_cb_reg;
  reg [SW-1:0] last_cr_reg;
  reg [4*SW-1:0] luma_low_reg;
  reg [8*SW-1:0] cb_word_reg;
  reg [8*SW-1:0] cr_word_reg;
  reg [32*SW-1:0] entry_reg;
  reg [1:0] luma_source_reg;
  reg [1:0] chroma_source_reg;
  reg chroma_seen_reg;

  // Input FIFO: it takes the cycles of an early start of frame without lowering s_axis_tready
  reg [INPUT_W-1:0] input_reg[0:2];
  reg [1:0] input_head_reg;
  reg [1:0] input_tail_reg;
  reg [1:0] input_count_reg;

  wire head_valid = input_count_reg != 2'd0;
  wire [INPUT_W-1:0] head = input_reg[input_head_reg];
  wire [`JV_AXIS_DATA_W-1:0] head_data = head[`JV_AXIS_DATA_W-1:0];
  wire head_sof = head_valid && head[`JV_AXIS_DATA_W];
  wire head_last = head[`JV_AXIS_DATA_W+1];

  // Geometry of the beat in hand, the first beat of a picture taking it from the ports
  wire starting = state_reg == STATE_WAIT;
  wire [`JV_DIM_W-1:0] width = starting ? stream_width : width_reg;
  wire [`JV_DIM_W-1:0] height = starting ? stream_height : height_reg;
  wire ten_bit = starting ? stream_ten_bit : ten_bit_reg;
  wire [`JV_DIM_W-1:0] height_last = height - 1'b1;
  wire [9:0] beat_last = width[11:2] - 10'd1;
  wire [5:0] row_last = height_last[11:6];
  wire last_row = row_reg == row_last;
  wire [4:0] pair_last = last_row ? height_last[5:1] : 5'd31;
  wire unused_height = height_last[0];
  wire line_end = beat_reg == beat_last;
  wire chroma = member_reg == 2'd2;
  wire row_start = beat_reg == 10'd0 && member_reg == 2'd0 && pair_reg == 5'd0;

  // Unpack the beat in hand
  reg [4*SW-1:0] axis_samples;
  integer i;
  always @(*) begin
    for (i = 0; i < 4; i = i + 1) begin
      axis_samples[SW*i+:SW] = ten_bit ? head_data[16*i+:SW] : {2'b00, head_data[16*i+:8]};
    end
  end

  // Write FIFO towards the row store
  reg [ENTRY_W-1:0] fifo_reg[0:FIFO_DEPTH-1];
  reg [1:0] fifo_head_reg;
  reg [1:0] fifo_tail_reg;
  reg [2:0] fifo_count_reg;
  wire fifo_room = fifo_count_reg < 3'd3;
  wire fifo_pop = write_phase && fifo_count_reg != 3'd0;

  // Decide what happens to the beat in hand
  wire half_free = half_state_reg[open_half_reg] == HALF_FREE;
  wire open_ok = row_open_reg || !row_start || (half_free && pair_ready && !fill_blocks);
  wire run_state = state_reg == STATE_RUN;
  wire drop_state = state_reg == STATE_DROP;

  // A start of frame in mid-line ends the line with a beat of its last samples, padded as a short line
  wire early_sof = head_sof && (run_state || drop_state);
  wire cut_mid_line = early_sof && beat_reg != 10'd0;

  // A short tail needs a padding job, so the beat waits for room in the job queue
  wire beat_tlast = cut_mid_line || head_last;
  wire short_tail = beat_tlast && !line_end;
  wire [8:0] luma_next_word = beat_reg[9:1] + 9'd1;
  wire [7:0] chroma_next_word = beat_reg[9:2] + 8'd1;
  wire [6:0] tail_first = chroma ? chroma_next_word[7:1] : luma_next_word[8:2];
  wire tail_partial = chroma ? chroma_next_word[0] : luma_next_word[1:0] != 2'd0;
  wire [6:0] entry_last = beat_last[9:3];
  wire tail_job = short_tail && tail_first <= entry_last;
  wire job_ok = !tail_job || job_ready;

  wire head_use = !aborting && head_valid && fifo_room && job_ok && open_ok
                  && ((starting && head_sof && !fill_blocks) || (run_state && !head_sof));
  // A new cut waits until the fill engine has taken every line of the previous one
  wire synthetic_use = !aborting && cut_mid_line && fifo_room && job_ok && !fill_walking;
  wire beat_use = head_use || synthetic_use;
  wire cut_go = !aborting && early_sof && !fill_walking && (!cut_mid_line || synthetic_use);
  wire head_drop = !aborting && head_valid && !head_sof && (starting || drop_state);
  wire take = head_use || head_drop;

  wire [4*SW-1:0] synthetic_samples = chroma ? {last_cr_reg, last_cb_reg, last_cr_reg, last_cb_reg} :
      {4{last_luma_reg}};
  wire [4*SW-1:0] samples = synthetic_use ? synthetic_samples : axis_samples;

  // Classify the beat
  wire line_close = beat_use && (line_end || beat_tlast);
  wire row_end = line_close && chroma && pair_reg == pair_last;
  wire picture_end = row_end && last_row;
  wire short_line = head_use && head_last && !line_end;
  wire long_line = head_use && line_end && !head_last;
  wire row_open = beat_use && row_start && !row_open_reg;

  // Form row store words: two beats a luma word, four beats a Cb and a Cr word
  wire [5:0] luma_line = {pair_reg, member_reg[0]};
  wire [8:0] word_index = beat_reg[9:1];
  wire [7:0] chroma_word = beat_reg[9:2];
  wire [1:0] chroma_step = beat_reg[1:0];
  wire [SW-1:0] s0 = samples[0+:SW];
  wire [SW-1:0] s1 = samples[SW+:SW];
  wire [SW-1:0] s2 = samples[2*SW+:SW];
  wire [SW-1:0] s3 = samples[3*SW+:SW];

  reg [8*SW-1:0] cb_merged;
  reg [8*SW-1:0] cr_merged;
  integer c;
  always @(*) begin
    cb_merged = cb_word_reg;
    cr_merged = cr_word_reg;
    cb_merged[SW*(2*chroma_step)+:2*SW] = {s2, s0};
    cr_merged[SW*(2*chroma_step)+:2*SW] = {s3, s1};

    // Fill the half word that ends a line whose CbCr width is an odd multiple of 4
    if (chroma_step == 2'd1) begin
      cb_merged[4*SW+:4*SW] = {4{s2}};
      cr_merged[4*SW+:4*SW] = {4{s3}};
    end

    // Repeat the last Cb and Cr samples of a short line to the end of the word
    for (c = 1; c < 4; c = c + 1) begin
      if (short_tail && c > chroma_step) begin
        cb_merged[SW*(2*c)+:2*SW] = {2{s2}};
        cr_merged[SW*(2*c)+:2*SW] = {2{s3}};
      end
    end
  end

  wire [79:0] luma_word = beat_reg[0] ? {s3, s2, s1, s0, luma_low_reg} : {{4{s3}}, s3, s2, s1, s0};
  wire luma_push = beat_use && !chroma && (beat_reg[0] || short_tail);
  wire chroma_push = beat_use && chroma && (chroma_step == 2'd3 || line_end || short_tail);
  wire [6:0] store_line = chroma ? {2'b10, pair_reg} : {1'b0, luma_line};
  wire write_half = row_open ? open_half_reg : row_half_reg;
  wire [7:0] half_line = {1'b0, store_line} + (write_half ? 8'd96 : 8'd0);
  wire [ROW_ADDR_W-1:0] push_addr = row_address(half_line, chroma ? chroma_word[7:2] : word_index[8:3]);
  wire [2:0] push_bank = chroma ? {1'b0, chroma_word[1:0]} + pair_reg[2:0] : word_index[2:0] + luma_line[2:0];
  wire [159:0] push_data = chroma ? {cr_merged, cb_merged} : {80'd0, luma_word};
  wire [ENTRY_W-1:0] push_entry = {row_end, write_half, chroma, push_bank, push_addr, push_data};
  wire fifo_push = luma_push || chroma_push;

  always @(posedge clk) begin
    if (beat_use && !chroma && !beat_reg[0]) begin
      luma_low_reg <= samples;
    end
    if (beat_use && chroma) begin
      cb_word_reg <= cb_merged;
      cr_word_reg <= cr_merged;
    end
  end

  wire [2:0] fifo_count_next = fifo_count_reg + {2'b00, fifo_push} - {2'b00, fifo_pop};

  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      fifo_head_reg  <= 2'd0;
      fifo_tail_reg  <= 2'd0;
      fifo_count_reg <= 3'd0;
    end else begin
      if (fifo_push) begin
        fifo_tail_reg <= fifo_tail_reg + 2'd1;
      end
      if (fifo_pop) begin
        fifo_head_reg <= fifo_head_reg + 2'd1;
      end
      fifo_count_reg <= fifo_count_next;
    end
  end

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_reg[fifo_tail_reg] <= push_entry;
    end
  end

  wire [ENTRY_W-1:0] fifo_head = fifo_reg[fifo_head_reg];
  wire head_row_end = fifo_head[ENTRY_W-1];
  wire head_half = fifo_head[ENTRY_W-2];

  assign rs_we     = fifo_pop;
  assign rs_two    = fifo_head[ENTRY_W-3];
  assign rs_bank   = fifo_head[ENTRY_W-4-:3];
  assign rs_addr   = fifo_head[160+:ROW_ADDR_W];
  assign rs_data_a = fifo_head[0+:80];
  assign rs_data_b = fifo_head[80+:80];
  assign rs_half   = head_half;
  assign word_pop  = fifo_pop;

  // Copy every line into the row's ring pair, so the pair ends with the row's last luma and CbCr lines
  wire [2:0] entry_step = beat_reg[2:0];
  wire [6:0] entry_index = beat_reg[9:3];
  reg [32*SW-1:0] entry_merged;
  integer e;
  always @(*) begin
    entry_merged = entry_reg;
    if (chroma) begin
      entry_merged[SW*(2*entry_step)+:2*SW]    = {s2, s0};
      entry_merged[SW*(16+2*entry_step)+:2*SW] = {s3, s1};
    end else begin
      entry_merged[SW*(4*entry_step)+:4*SW] = samples;
    end

    // Repeat the last samples of a short line to the end of the entry
    for (e = 1; e < 8; e = e + 1) begin
      if (short_tail && e > entry_step) begin
        if (chroma) begin
          entry_merged[SW*(2*e)+:2*SW]    = {2{s2}};
          entry_merged[SW*(16+2*e)+:2*SW] = {2{s3}};
        end else begin
          entry_merged[SW*(4*e)+:4*SW] = {4{s3}};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (beat_use) begin
      entry_reg <= entry_merged;
    end
  end

  wire [1:0] ring_pair = row_open ? pair_slot : row_pair_reg;
  assign ring_we       = beat_use && (entry_step == 3'd7 || line_close);
  assign ring_waddr    = ring_address({1'b0, ring_pair, chroma}, entry_index);
  assign ring_wdata    = entry_merged;
  assign pair_commit   = row_open;

  // Hand the padding of a short tail to the fill engine
  assign job_valid     = beat_use && tail_job;
  assign job_chroma    = chroma;
  assign job_half      = write_half;
  assign job_line      = chroma ? {1'b0, pair_reg} : luma_line;
  assign job_pair      = ring_pair;
  assign job_first     = tail_first;
  assign job_lanes     = chroma ? (tail_partial ? 4'b1010 : 4'b1111) : (4'b1111 << luma_next_word[1:0]);
  assign job_ring_skip = tail_partial;
  assign job_last      = entry_last;
  assign job_value_a   = chroma ? s2 : s3;
  assign job_value_b   = s3;

  // Track the line position
  reg [9:0] beat_next;
  reg [1:0] member_next;
  reg [4:0] pair_next;
  reg [5:0] row_next;
  reg row_open_next;
  always @(*) begin
    beat_next     = beat_reg;
    member_next   = member_reg;
    pair_next     = pair_reg;
    row_next      = row_reg;
    row_open_next = row_open_reg || row_open;
    if (line_close) begin
      beat_next = 10'd0;
      if (chroma) begin
        member_next = 2'd0;
        if (row_end) begin
          pair_next     = 5'd0;
          row_next      = last_row ? 6'd0 : row_reg + 6'd1;
          row_open_next = 1'b0;
        end else begin
          pair_next = pair_reg + 5'd1;
        end
      end else begin
        member_next = member_reg + 2'd1;
      end
    end else if (beat_use) begin
      beat_next = beat_reg + 10'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || aborting || cut_go) begin
      beat_reg     <= 10'd0;
      member_reg   <= 2'd0;
      pair_reg     <= 5'd0;
      row_reg      <= 6'd0;
      row_open_reg <= 1'b0;
    end else begin
      beat_reg     <= beat_next;
      member_reg   <= member_next;
      pair_reg     <= pair_next;
      row_reg      <= row_next;
      row_open_reg <= row_open_next;
    end
  end

  always @(posedge clk) begin
    if (row_open) begin
      row_half_reg <= open_half_reg;
      row_pair_reg <= pair_slot;
    end
  end

  // Keep the geometry, the last samples and the pairs holding the last complete lines
  always @(posedge clk) begin
    if (head_use && starting) begin
      width_reg   <= stream_width;
      height_reg  <= stream_height;
      ten_bit_reg <= stream_ten_bit;
    end
    if (beat_use) begin
      last_luma_reg <= s3;
      last_cb_reg   <= s2;
      last_cr_reg   <= s3;
    end
  end

  wire [1:0] luma_source_next = line_close && !chroma ? ring_pair : luma_source_reg;
  wire [1:0] chroma_source_next = line_close && chroma ? ring_pair : chroma_source_reg;
  wire chroma_seen_next = chroma_seen_reg || (line_close && chroma);

  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      luma_source_reg   <= 2'd0;
      chroma_source_reg <= 2'd0;
    end else begin
      luma_source_reg   <= luma_source_next;
      chroma_source_reg <= chroma_source_next;
    end
  end

  // Note whether the picture has a CbCr line yet
  always @(posedge clk) begin
    if (!rst_n || aborting || (head_use && starting)) begin
      chroma_seen_reg <= 1'b0;
    end else begin
      chroma_seen_reg <= chroma_seen_next;
    end
  end

  // Hand the rest of a cut picture to the fill engine, unless the padded line was the picture's last
  assign cut               = cut_go && !picture_end;
  assign cut_member        = member_next;
  assign cut_pair          = pair_next;
  assign cut_row           = row_next;
  assign cut_row_open      = row_open_next;
  assign cut_half          = row_half_reg;
  assign cut_ring_pair     = row_pair_reg;
  assign cut_row_last      = row_last;
  assign cut_pair_last     = height_last[5:1];
  assign cut_entry_last    = entry_last;
  assign cut_ten_bit       = ten_bit;
  assign cut_chroma_seen   = chroma_seen_next;
  assign cut_luma_source   = luma_source_next;
  assign cut_chroma_source = chroma_source_next;
  assign cut_words         = fifo_count_next;

  // Sequence pictures and faults
  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      state_reg <= STATE_WAIT;
    end else if (cut_go) begin
      state_reg <= STATE_WAIT;
    end else begin
      case (state_reg)
        STATE_WAIT: begin
          if (head_use) begin
            state_reg <= picture_end ? STATE_WAIT : STATE_RUN;
          end
        end
        STATE_RUN: begin
          if (head_use && picture_end) begin
            state_reg <= STATE_WAIT;
          end else if (long_line) begin
            state_reg <= STATE_DROP;
          end
        end
        default: begin
          if (head_drop && head_last) begin
            state_reg <= STATE_RUN;
          end
        end
      endcase
    end
  end

  // Take beats into the input FIFO while it has room or its head moves on
  wire input_push = s_axis_tvalid && s_axis_tready && !aborting;

  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      input_head_reg  <= 2'd0;
      input_tail_reg  <= 2'd0;
      input_count_reg <= 2'd0;
    end else begin
      if (input_push) begin
        input_tail_reg <= input_tail_reg == 2'd2 ? 2'd0 : input_tail_reg + 2'd1;
      end
      if (take) begin
        input_head_reg <= input_head_reg == 2'd2 ? 2'd0 : input_head_reg + 2'd1;
      end
      input_count_reg <= input_count_reg + {1'b0, input_push} - {1'b0, take};
    end
  end

  always @(posedge clk) begin
    if (input_push) begin
      input_reg[input_tail_reg] <= {s_axis_tlast, s_axis_tuser[0], s_axis_tdata};
    end
  end

  assign s_axis_tready = rst_n && (aborting || input_count_reg != 2'd3 || take);

  // Own the row halves: rows take them in stream order, from the intake or the fill engine
  assign fill_grant = fill_claim && !row_open && (half_free || (row_release && load_half_reg == open_half_reg));
  wire half_open = row_open || fill_grant;
  wire [1:0] jobs_add0 = {1'b0, fill_issue && !fill_issue_half} + {1'b0, job_valid && !write_half};
  wire [1:0] jobs_add1 = {1'b0, fill_issue && fill_issue_half} + {1'b0, job_valid && write_half};
  wire [1:0] jobs_next0 = half_jobs_reg[0] + jobs_add0 - {1'b0, fill_finish && !fill_finish_half};
  wire [1:0] jobs_next1 = half_jobs_reg[1] + jobs_add1 - {1'b0, fill_finish && fill_finish_half};

  integer h;
  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      half_state_reg[0] <= HALF_FREE;
      half_state_reg[1] <= HALF_FREE;
      half_done_reg[0]  <= 1'b0;
      half_done_reg[1]  <= 1'b0;
      half_jobs_reg[0]  <= 2'd0;
      half_jobs_reg[1]  <= 2'd0;
      open_half_reg     <= 1'b0;
      load_half_reg     <= 1'b0;
      own_release_reg   <= 1'b0;
    end else begin
      half_jobs_reg[0] <= jobs_next0;
      half_jobs_reg[1] <= jobs_next1;
      own_release_reg  <= 1'b0;

      // Complete a row once its last word is written and its padding jobs are done
      if (fifo_pop && head_row_end) begin
        half_done_reg[head_half] <= 1'b1;
      end
      if (fill_row_done) begin
        half_done_reg[fill_row_half] <= 1'b1;
      end
      for (h = 0; h < 2; h = h + 1) begin
        if (half_state_reg[h] == HALF_FILLING && half_done_reg[h] && half_jobs_reg[h] == 2'd0) begin
          half_state_reg[h] <= HALF_FULL;
          half_done_reg[h]  <= 1'b0;
        end
      end

      // Free a loaded row. The last row of a picture also gives back its own pair, a cycle later
      if (row_release && half_state_reg[load_half_reg] == HALF_FULL) begin
        half_state_reg[load_half_reg] <= HALF_FREE;
        load_half_reg                 <= !load_half_reg;
        own_release_reg               <= half_last_reg[load_half_reg];
      end

      // Open the next half, taking it straight from a release if the fill engine is waiting for it
      if (half_open) begin
        half_state_reg[open_half_reg] <= HALF_FILLING;
        half_done_reg[open_half_reg]  <= 1'b0;
        half_width_reg[open_half_reg] <= row_open ? width : width_reg;
        half_last_reg[open_half_reg]  <= row_open ? last_row : fill_row_last;
        open_half_reg                 <= !open_half_reg;
      end
    end
  end

  assign pair_release  = own_release_reg;
  assign claim_half    = open_half_reg;
  assign row_ready     = half_state_reg[load_half_reg] == HALF_FULL;
  assign row_half      = load_half_reg;
  assign row_width     = half_width_reg[load_half_reg];
  assign half_state0   = half_state_reg[0];
  assign half_state1   = half_state_reg[1];
  assign fifo_count    = fifo_count_reg;
  assign input_count   = input_count_reg;
  assign picture_start = head_use && starting;
  assign err_line      = short_line || long_line;
  assign err_sof       = cut_go;

endmodule
