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

    // Row store writes, up to three words or pairs in one write-phase cycle
    output wire [             7:0] rs_we,
    output wire [8*ROW_ADDR_W-1:0] rs_addr,
    output wire [           639:0] rs_data,
    output wire [             7:0] rs_half,

    // Length and last samples of every line, for the padding that readers substitute
    output wire [  3:0] line_we,
    output wire [  5:0] line_addr,
    output wire [115:0] line_data,
    output wire [ 13:0] half_replay,
    output wire [161:0] pair_lines,
    input  wire         fill_line_done,
    input  wire [  1:0] fill_line_pair,
    input  wire         fill_line_chroma,

    // Above-line ring writes as lines land
    output wire                   ring_we,
    output wire [RING_ADDR_W-1:0] ring_waddr,
    output wire [          319:0] ring_wdata,
    input  wire                   pair_ready,
    input  wire [            1:0] pair_slot,
    output wire                   pair_commit,
    output wire                   pair_release,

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
    output wire [1:0] word_pops,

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
  localparam [6:0] REPLAY_NONE = 7'h7f;
  localparam [6:0] ENTRY_ALL = 7'h7f;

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

  // Word FIFO entry: row end, half, the banks of the first and second word, address and two words
  localparam integer ENTRY_W = 1 + 1 + 8 + 8 + ROW_ADDR_W + 160;
  localparam integer ENTRY_DATA = 0;
  localparam integer ENTRY_ADDR = 160;
  localparam integer ENTRY_BANK_B = 160 + ROW_ADDR_W;
  localparam integer ENTRY_BANK_A = ENTRY_BANK_B + 8;
  localparam integer ENTRY_HALF = ENTRY_BANK_A + 8;
  localparam integer ENTRY_END = ENTRY_HALF + 1;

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
  reg [6:0] half_replay_reg[0:1];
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
  reg [6:0] pair_last_reg[0:5];
  reg [SW-1:0] pair_value_a_reg[0:5];
  reg [SW-1:0] pair_value_b_reg[0:5];

  // Input FIFO: it decouples s_axis_tready from the intake and shows the beat after the head
  reg [INPUT_W-1:0] input_reg[0:2];
  reg [1:0] input_head_reg;
  reg [1:0] input_tail_reg;
  reg [1:0] input_count_reg;

  wire head_valid = input_count_reg != 2'd0;
  wire [INPUT_W-1:0] head = input_reg[input_head_reg];
  wire [`JV_AXIS_DATA_W-1:0] head_data = head[`JV_AXIS_DATA_W-1:0];
  wire head_sof = head_valid && head[`JV_AXIS_DATA_W];
  wire head_last = head[`JV_AXIS_DATA_W+1];

  // Look at the beat behind the head, or at the port when the FIFO holds only the head
  wire [1:0] second_slot = input_head_reg == 2'd2 ? 2'd0 : input_head_reg + 2'd1;
  wire [INPUT_W-1:0] second = input_reg[second_slot];
  wire second_sof = second[`JV_AXIS_DATA_W];
  wire unused_second = ^{second[`JV_AXIS_DATA_W+1], second[`JV_AXIS_DATA_W-1:0]};
  wire port_sof = s_axis_tvalid && s_axis_tuser[0];
  wire next_sof = input_count_reg[1] ? second_sof : input_count_reg == 2'd1 && port_sof;
  wire hand_sof = head_valid ? head_sof : port_sof;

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

  // Decide what happens to the beat in hand
  wire half_free = half_state_reg[open_half_reg] == HALF_FREE;
  wire open_ok = row_open_reg || !row_start || (half_free && pair_ready && !fill_blocks);
  wire run_state = state_reg == STATE_RUN;
  wire drop_state = state_reg == STATE_DROP;

  wire head_use = !aborting && head_valid && open_ok
                  && ((starting && head_sof && !fill_blocks) || (run_state && !head_sof));
  wire head_drop = !aborting && head_valid && !head_sof && (starting || drop_state);
  wire take = head_use || head_drop;

  // A start of frame before the picture's last line ends the line in progress. The beat before it ends the
  // line when the start of frame is already behind it, otherwise a beat of the last samples does, in a cycle
  // with no beat in hand, so the cut takes no cycle from the stream.
  wire hand_early = (run_state || drop_state) && hand_sof;
  wire synthetic_use = !aborting && run_state && hand_early && beat_reg != 10'd0;
  wire beat_use = head_use || synthetic_use;
  wire forced_end = head_use && next_sof;

  wire [4*SW-1:0] synthetic_samples = chroma ? {last_cr_reg, last_cb_reg, last_cr_reg, last_cb_reg} :
      {4{last_luma_reg}};
  wire [4*SW-1:0] samples = synthetic_use ? synthetic_samples : axis_samples;

  // Classify the beat
  wire beat_tlast = synthetic_use || forced_end || head_last;
  wire short_tail = beat_tlast && !line_end;
  wire line_close = beat_use && (line_end || beat_tlast);
  wire row_end = line_close && chroma && pair_reg == pair_last;
  wire picture_end = row_end && last_row;
  wire short_line = head_use && head_last && !line_end;
  wire long_line = head_use && line_end && !head_last;
  wire row_open = beat_use && row_start && !row_open_reg;

  // Hand the rest of a cut picture to the fill engine once it has issued every line of the previous cut
  wire close_cut = (synthetic_use || forced_end) && !picture_end;
  wire drop_cut = head_drop && drop_state && next_sof;
  wire edge_cut = hand_early && beat_reg == 10'd0;
  wire cut_go = !aborting && !fill_walking && (close_cut || drop_cut || edge_cut);
  wire early_end = picture_end && (synthetic_use || (forced_end && !head_last && !line_end));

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
  wire [7:0] push_bank_a = 8'd1 << push_bank;
  wire [7:0] push_bank_b = chroma ? 8'd1 << (push_bank + 3'd4) : 8'd0;
  wire [159:0] push_data = chroma ? {cr_merged, cb_merged} : {80'd0, luma_word};
  wire [ENTRY_W-1:0] push_entry = {row_end, write_half, push_bank_a, push_bank_b, push_addr, push_data};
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

  // Word FIFO towards the row store. A write-phase cycle writes the oldest entries while their banks differ,
  // up to three, because a run of short lines can queue one entry in every cycle.
  reg [ENTRY_W-1:0] fifo_reg[0:FIFO_DEPTH-1];
  reg [1:0] fifo_head_reg;
  reg [1:0] fifo_tail_reg;
  reg [2:0] fifo_count_reg;

  wire [ENTRY_W-1:0] entry0 = fifo_reg[fifo_head_reg];
  wire [ENTRY_W-1:0] entry1 = fifo_reg[fifo_head_reg+2'd1];
  wire [ENTRY_W-1:0] entry2 = fifo_reg[fifo_head_reg+2'd2];
  wire [7:0] banks0 = entry0[ENTRY_BANK_A+:8] | entry0[ENTRY_BANK_B+:8];
  wire [7:0] banks1 = entry1[ENTRY_BANK_A+:8] | entry1[ENTRY_BANK_B+:8];
  wire [7:0] banks2 = entry2[ENTRY_BANK_A+:8] | entry2[ENTRY_BANK_B+:8];
  wire pop0 = write_phase && fifo_count_reg != 3'd0;
  wire pop1 = pop0 && fifo_count_reg >= 3'd2 && (banks1 & banks0) == 8'd0;
  wire pop2 = pop1 && fifo_count_reg >= 3'd3 && (banks2 & (banks0 | banks1)) == 8'd0;
  wire [1:0] fifo_pops = {1'b0, pop0} + {1'b0, pop1} + {1'b0, pop2};
  wire [2:0] fifo_count_next = fifo_count_reg + {2'b00, fifo_push} - {1'b0, fifo_pops};

  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      fifo_head_reg  <= 2'd0;
      fifo_tail_reg  <= 2'd0;
      fifo_count_reg <= 3'd0;
    end else begin
      if (fifo_push) begin
        fifo_tail_reg <= fifo_tail_reg + 2'd1;
      end
      fifo_head_reg  <= fifo_head_reg + fifo_pops;
      fifo_count_reg <= fifo_count_next;
    end
  end

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_reg[fifo_tail_reg] <= push_entry;
    end
  end

  // Route each written entry to its banks, the Cr word of a pair to the second bank
  reg [7:0] bank_we;
  reg [7:0] bank_half;
  reg [8*ROW_ADDR_W-1:0] bank_addr;
  reg [639:0] bank_data;
  reg [ENTRY_W-1:0] bank_entry;
  reg bank_row_end[0:1];
  integer b;
  always @(*) begin
    bank_row_end[0] = 1'b0;
    bank_row_end[1] = 1'b0;
    for (b = 0; b < 8; b = b + 1) begin
      if (pop0 && banks0[b]) begin
        bank_entry = entry0;
      end else if (pop1 && banks1[b]) begin
        bank_entry = entry1;
      end else begin
        bank_entry = entry2;
      end
      bank_we[b] = (pop0 && banks0[b]) || (pop1 && banks1[b]) || (pop2 && banks2[b]);
      bank_half[b] = bank_entry[ENTRY_HALF];
      bank_addr[ROW_ADDR_W*b+:ROW_ADDR_W] = bank_entry[ENTRY_ADDR+:ROW_ADDR_W];
      bank_data[80*b+:80] = bank_entry[ENTRY_BANK_B+b] ? bank_entry[ENTRY_DATA+80+:80] : bank_entry[ENTRY_DATA+:80];
    end

    // Note the last word of a row
    if (pop0 && entry0[ENTRY_END]) begin
      bank_row_end[entry0[ENTRY_HALF]] = 1'b1;
    end
    if (pop1 && entry1[ENTRY_END]) begin
      bank_row_end[entry1[ENTRY_HALF]] = 1'b1;
    end
    if (pop2 && entry2[ENTRY_END]) begin
      bank_row_end[entry2[ENTRY_HALF]] = 1'b1;
    end
  end

  assign rs_we     = bank_we;
  assign rs_addr   = bank_addr;
  assign rs_data   = bank_data;
  assign rs_half   = bank_half;
  assign word_pops = fifo_pops;

  // Record the last word and samples of every line, which stand for the words that the line did not send
  wire [1:0] table_lane = chroma ? pair_reg[1:0] : luma_line[1:0];
  wire [5:0] table_band = chroma ? {3'b010, pair_reg[4:2]} : {2'b00, luma_line[5:2]};
  wire [8:0] table_last = chroma ? {1'b0, chroma_word} : word_index;
  wire [SW-1:0] value_a = chroma ? s2 : s3;
  wire [SW-1:0] value_b = s3;

  assign line_we   = line_close ? 4'b0001 << table_lane : 4'b0000;
  assign line_addr = table_band + (write_half ? 6'd24 : 6'd0);
  assign line_data = {4{table_last, value_b, value_a}};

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
  assign ring_we     = beat_use && (entry_step == 3'd7 || line_close);
  assign ring_waddr  = ring_address({1'b0, ring_pair, chroma}, entry_index);
  assign ring_wdata  = entry_merged;
  assign pair_commit = row_open;

  // Keep the last ring entry and samples of the line each pair holds, a replayed line being whole
  wire [2:0] pair_line = {ring_pair, chroma};
  wire [2:0] fill_line = {fill_line_pair, fill_line_chroma};
  integer p;
  always @(posedge clk) begin
    for (p = 0; p < 6; p = p + 1) begin
      if (line_close && pair_line == p[2:0]) begin
        pair_last_reg[p]    <= entry_index;
        pair_value_a_reg[p] <= value_a;
        pair_value_b_reg[p] <= value_b;
      end else if (fill_line_done && fill_line == p[2:0]) begin
        pair_last_reg[p] <= ENTRY_ALL;
      end
    end
  end

  reg [161:0] pair_lines_flat;
  always @(*) begin
    for (p = 0; p < 6; p = p + 1) begin
      pair_lines_flat[27*p+:27] = {pair_last_reg[p], pair_value_b_reg[p], pair_value_a_reg[p]};
    end
  end
  assign pair_lines = pair_lines_flat;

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
  wire chroma_seen_next = (chroma_seen_reg && !starting) || (line_close && chroma);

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

  // Hand the rest of a cut picture to the fill engine
  assign cut               = cut_go;
  assign cut_member        = member_next;
  assign cut_pair          = pair_next;
  assign cut_row           = row_next;
  assign cut_row_open      = row_open_next;
  assign cut_half          = write_half;
  assign cut_ring_pair     = ring_pair;
  assign cut_row_last      = row_last;
  assign cut_pair_last     = height_last[5:1];
  assign cut_entry_last    = beat_last[9:3];
  assign cut_ten_bit       = ten_bit;
  assign cut_chroma_seen   = chroma_seen_next;
  assign cut_luma_source   = luma_source_next;
  assign cut_chroma_source = chroma_source_next;
  assign cut_words         = fifo_count_next;

  // Sequence pictures and faults
  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      state_reg <= STATE_WAIT;
    end else if (cut_go || (beat_use && picture_end)) begin
      state_reg <= STATE_WAIT;
    end else begin
      case (state_reg)
        STATE_WAIT: begin
          if (head_use) begin
            state_reg <= STATE_RUN;
          end
        end
        STATE_RUN: begin
          if (long_line) begin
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
        input_head_reg <= second_slot;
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
  wire [1:0] jobs_add0 = {1'b0, fill_issue && !fill_issue_half};
  wire [1:0] jobs_add1 = {1'b0, fill_issue && fill_issue_half};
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

      // Complete a row once its last word is written and its replayed lines are done
      for (h = 0; h < 2; h = h + 1) begin
        if (bank_row_end[h]) begin
          half_done_reg[h] <= 1'b1;
        end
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

  // Note from which line each half is replayed by the fill engine, none for a row the stream fills
  always @(posedge clk) begin
    if (half_open) begin
      half_replay_reg[open_half_reg] <= row_open ? REPLAY_NONE : 7'd0;
    end
    if (cut_go && row_open_next) begin
      half_replay_reg[write_half] <= {pair_next, member_next};
    end
  end

  assign half_replay   = {half_replay_reg[1], half_replay_reg[0]};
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
  assign err_sof       = cut_go || early_end;

endmodule
