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

    // Above-line ring: writes as lines land, replay reads in write-phase cycles
    output wire                   ring_we,
    output wire [RING_ADDR_W-1:0] ring_waddr,
    output wire [          319:0] ring_wdata,
    output wire                   ring_re,
    output wire [RING_ADDR_W-1:0] ring_raddr,
    input  wire [          319:0] ring_rdata,
    input  wire                   pair_ready,
    input  wire [            1:0] pair_slot,
    output wire                   pair_commit,

    // Row halves, consumed by LOAD
    output wire                 row_ready,
    output wire                 row_half,
    output wire [`JV_DIM_W-1:0] row_width,
    input  wire                 row_release,

    output wire [1:0] half_state0,
    output wire [1:0] half_state1,
    output wire [2:0] fifo_count,
    output wire       picture_start,
    output wire       err_line,
    output wire       err_sof
);

  localparam integer SW = `JV_SAMPLE_W;

  localparam [2:0] STATE_WAIT = 3'd0;
  localparam [2:0] STATE_RUN = 3'd1;
  localparam [2:0] STATE_DROP = 3'd2;
  localparam [2:0] STATE_PAD = 3'd3;
  localparam [2:0] STATE_REPEAT = 3'd4;

  localparam [1:0] HALF_FREE = 2'd0;
  localparam [1:0] HALF_FILLING = 2'd1;
  localparam [1:0] HALF_FULL = 2'd2;

  localparam integer FIFO_DEPTH = 4;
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

  reg [2:0] state_reg;
  reg [`JV_DIM_W-1:0] width_reg;
  reg [`JV_DIM_W-1:0] height_reg;
  reg ten_bit_reg;
  reg [9:0] beat_reg;
  reg [1:0] member_reg;
  reg [4:0] pair_reg;
  reg [5:0] row_reg;
  reg row_open_reg;
  reg fill_half_reg;
  reg load_half_reg;
  reg [1:0] half_state_reg[0:1];
  reg [`JV_DIM_W-1:0] half_width_reg[0:1];
  reg sof_cut_reg;
  reg picture_end_seen_reg;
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
  reg replay_read_reg;
  reg replay_have_reg;
  reg [32*SW-1:0] replay_entry_reg;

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
  wire row_end = line_end && chroma && pair_reg == pair_last;
  wire picture_end = row_end && last_row;
  wire row_start = beat_reg == 10'd0 && member_reg == 2'd0 && pair_reg == 5'd0;

  // Unpack the stream beat
  reg [4*SW-1:0] axis_samples;
  integer i;
  always @(*) begin
    for (i = 0; i < 4; i = i + 1) begin
      axis_samples[SW*i+:SW] = ten_bit ? s_axis_tdata[16*i+:SW] : {2'b00, s_axis_tdata[16*i+:8]};
    end
  end

  // Synthetic beats pad a short line or repeat the last line of a cut picture
  wire [2:0] replay_index = beat_reg[2:0];
  wire [SW-1:0] replay_y0 = replay_entry_reg[SW*(4*replay_index)+:SW];
  wire [SW-1:0] replay_y1 = replay_entry_reg[SW*(4*replay_index+1)+:SW];
  wire [SW-1:0] replay_y2 = replay_entry_reg[SW*(4*replay_index+2)+:SW];
  wire [SW-1:0] replay_y3 = replay_entry_reg[SW*(4*replay_index+3)+:SW];
  wire [SW-1:0] replay_cb0 = replay_entry_reg[SW*(2*replay_index)+:SW];
  wire [SW-1:0] replay_cb1 = replay_entry_reg[SW*(2*replay_index+1)+:SW];
  wire [SW-1:0] replay_cr0 = replay_entry_reg[SW*(16+2*replay_index)+:SW];
  wire [SW-1:0] replay_cr1 = replay_entry_reg[SW*(16+2*replay_index+1)+:SW];

  // A picture cut before its first CbCr line has no chroma to repeat, so its Cb and Cr lines take mid-level
  wire [SW-1:0] chroma_middle = ten_bit ? 10'd512 : 10'd128;

  reg [4*SW-1:0] synthetic_samples;
  always @(*) begin
    if (state_reg == STATE_REPEAT && chroma && !chroma_seen_reg) begin
      synthetic_samples = {4{chroma_middle}};
    end else if (state_reg == STATE_REPEAT) begin
      synthetic_samples = chroma ? {replay_cr1, replay_cb1, replay_cr0, replay_cb0} :
          {replay_y3, replay_y2, replay_y1, replay_y0};
    end else begin
      synthetic_samples = chroma ? {last_cr_reg, last_cb_reg, last_cr_reg, last_cb_reg} : {4{last_luma_reg}};
    end
  end

  // Write FIFO towards the row store
  reg [ENTRY_W-1:0] fifo_reg[0:FIFO_DEPTH-1];
  reg [1:0] fifo_head_reg;
  reg [1:0] fifo_tail_reg;
  reg [2:0] fifo_count_reg;
  wire fifo_room = fifo_count_reg < 3'd3;
  wire fifo_pop = write_phase && fifo_count_reg != 3'd0;

  // Decide whether a beat is taken this cycle
  wire half_free = half_state_reg[fill_half_reg] == HALF_FREE;
  wire open_ok = row_open_reg || !row_start || (half_free && pair_ready);
  wire axis_sof = s_axis_tvalid && s_axis_tuser[0];
  wire run_state = state_reg == STATE_RUN;
  wire early_sof = run_state && axis_sof;
  wire synthetic_state = state_reg == STATE_PAD || state_reg == STATE_REPEAT;

  wire axis_take = s_axis_tvalid && s_axis_tready && !aborting;
  wire axis_use = axis_take && ((starting && axis_sof) || (run_state && !axis_sof));
  wire synthetic_use = !aborting && synthetic_state && fifo_room && open_ok
                       && (state_reg == STATE_PAD || replay_have_reg);
  wire beat_use = axis_use || synthetic_use;
  wire [4*SW-1:0] samples = synthetic_state ? synthetic_samples : axis_samples;

  wire drop_end = state_reg == STATE_DROP && s_axis_tvalid && (s_axis_tlast || axis_sof);

  reg ready_next;
  always @(*) begin
    case (state_reg)
      STATE_WAIT: ready_next = !axis_sof || (fifo_room && half_free && pair_ready);
      STATE_RUN:  ready_next = !axis_sof && fifo_room && open_ok;
      STATE_DROP: ready_next = !axis_sof;
      default:    ready_next = 1'b0;
    endcase
  end
  assign s_axis_tready = rst_n && (aborting || ready_next);

  // Classify the beat
  wire short_line = axis_use && s_axis_tlast && !line_end;
  wire long_line = axis_use && line_end && !s_axis_tlast;
  wire cut_mid_line = early_sof && s_axis_tvalid && !aborting && beat_reg != 10'd0;
  wire cut_at_line = early_sof && s_axis_tvalid && !aborting && beat_reg == 10'd0;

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
  end

  wire luma_push = beat_use && !chroma && beat_reg[0];
  wire chroma_push = beat_use && chroma && (chroma_step == 2'd3 || line_end);
  wire [6:0] store_line = chroma ? {2'b10, pair_reg} : {1'b0, luma_line};
  wire [7:0] half_line = {1'b0, store_line} + (fill_half_reg ? 8'd96 : 8'd0);
  wire [ROW_ADDR_W-1:0] push_addr = row_address(
      half_line, chroma ? chroma_word[7:2] : word_index[8:3]
  );
  wire [2:0] push_bank = chroma ? {1'b0, chroma_word[1:0]} + pair_reg[2:0] : word_index[2:0] + luma_line[2:0];
  wire [159:0] push_data = chroma ? {cr_merged, cb_merged} : {80'd0, s3, s2, s1, s0, luma_low_reg};
  wire [ENTRY_W-1:0] push_entry = {row_end, fill_half_reg, chroma, push_bank, push_addr, push_data};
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
      fifo_count_reg <= fifo_count_reg + {2'b00, fifo_push} - {2'b00, fifo_pop};
    end
  end

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_reg[fifo_tail_reg] <= push_entry;
    end
  end

  wire [ENTRY_W-1:0] head = fifo_reg[fifo_head_reg];
  wire head_row_end = head[ENTRY_W-1];
  wire head_half = head[ENTRY_W-2];

  assign rs_we     = fifo_pop;
  assign rs_two    = head[ENTRY_W-3];
  assign rs_bank   = head[ENTRY_W-4-:3];
  assign rs_addr   = head[160+:ROW_ADDR_W];
  assign rs_data_a = head[0+:80];
  assign rs_data_b = head[80+:80];
  assign rs_half   = head_half;

  // Copy every line into the row's ring pair, so the pair ends with the row's last luma and CbCr lines
  wire [2:0] entry_step = beat_reg[2:0];
  wire [6:0] entry_index = beat_reg[9:3];
  reg [32*SW-1:0] entry_merged;
  always @(*) begin
    entry_merged = entry_reg;
    if (chroma) begin
      entry_merged[SW*(2*entry_step)+:2*SW]    = {s2, s0};
      entry_merged[SW*(16+2*entry_step)+:2*SW] = {s3, s1};
    end else begin
      entry_merged[SW*(4*entry_step)+:4*SW] = samples;
    end
  end

  always @(posedge clk) begin
    if (beat_use) begin
      entry_reg <= entry_merged;
    end
  end

  wire [3:0] ring_line = {1'b0, pair_slot, chroma};
  assign ring_we     = beat_use && (entry_step == 3'd7 || line_end);
  assign ring_waddr  = ring_address(ring_line, entry_index);
  assign ring_wdata  = entry_merged;
  assign pair_commit = beat_use && row_end && !last_row;

  // Read back the pair that holds the last line of the kind to repeat
  wire [1:0] replay_pair = chroma ? chroma_source_reg : luma_source_reg;
  wire replay_read = write_phase && state_reg == STATE_REPEAT && !replay_have_reg && !replay_read_reg && !aborting;
  assign ring_re    = replay_read;
  assign ring_raddr = ring_address({1'b0, replay_pair, chroma}, entry_index);

  always @(posedge clk) begin
    if (!rst_n || aborting || state_reg != STATE_REPEAT) begin
      replay_read_reg <= 1'b0;
      replay_have_reg <= 1'b0;
    end else begin
      replay_read_reg <= replay_read;
      if (replay_read_reg) begin
        replay_have_reg <= 1'b1;
      end else if (synthetic_use && (entry_step == 3'd7 || line_end)) begin
        replay_have_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (replay_read_reg) begin
      replay_entry_reg <= ring_rdata;
    end
  end

  // Track the line position
  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      beat_reg     <= 10'd0;
      member_reg   <= 2'd0;
      pair_reg     <= 5'd0;
      row_reg      <= 6'd0;
      row_open_reg <= 1'b0;
    end else if (beat_use) begin
      if (row_start && !row_open_reg) begin
        row_open_reg <= 1'b1;
      end
      if (line_end) begin
        beat_reg <= 10'd0;
        if (chroma) begin
          member_reg <= 2'd0;
          if (row_end) begin
            pair_reg     <= 5'd0;
            row_reg      <= last_row ? 6'd0 : row_reg + 6'd1;
            row_open_reg <= 1'b0;
          end else begin
            pair_reg <= pair_reg + 5'd1;
          end
        end else begin
          member_reg <= member_reg + 2'd1;
        end
      end else begin
        beat_reg <= beat_reg + 10'd1;
      end
    end
  end

  // Keep the geometry, the last samples and the pairs holding the last complete lines
  always @(posedge clk) begin
    if (axis_use && starting) begin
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

  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      luma_source_reg   <= 2'd0;
      chroma_source_reg <= 2'd0;
    end else begin
      if (beat_use && line_end && !chroma) begin
        luma_source_reg <= pair_slot;
      end
      if (beat_use && line_end && chroma) begin
        chroma_source_reg <= pair_slot;
      end
    end
  end

  // Note whether the picture has a CbCr line yet
  always @(posedge clk) begin
    if (!rst_n || aborting || (axis_use && starting)) begin
      chroma_seen_reg <= 1'b0;
    end else if (beat_use && line_end && chroma) begin
      chroma_seen_reg <= 1'b1;
    end
  end

  // Sequence pictures, faults and padding
  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      state_reg   <= STATE_WAIT;
      sof_cut_reg <= 1'b0;
    end else begin
      case (state_reg)
        STATE_WAIT: begin
          if (axis_use) begin
            state_reg   <= short_line ? STATE_PAD : STATE_RUN;
            sof_cut_reg <= 1'b0;
          end
        end
        STATE_RUN: begin
          if (cut_mid_line) begin
            state_reg   <= STATE_PAD;
            sof_cut_reg <= 1'b1;
          end else if (cut_at_line) begin
            state_reg <= STATE_REPEAT;
          end else if (axis_use) begin
            if (short_line) begin
              state_reg <= STATE_PAD;
            end else if (long_line) begin
              state_reg <= STATE_DROP;
            end else if (picture_end) begin
              state_reg <= STATE_WAIT;
            end
          end
        end
        STATE_DROP: begin
          if (drop_end) begin
            state_reg <= picture_end_seen_reg ? STATE_WAIT : STATE_RUN;
          end
        end
        STATE_PAD: begin
          if (synthetic_use && line_end) begin
            if (picture_end) begin
              state_reg <= STATE_WAIT;
            end else begin
              state_reg <= sof_cut_reg ? STATE_REPEAT : STATE_RUN;
            end
          end
        end
        default: begin
          if (synthetic_use && picture_end) begin
            state_reg <= STATE_WAIT;
          end
        end
      endcase
    end
  end

  // Remember that a long line ended the picture, so the beats after it wait for a new start
  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      picture_end_seen_reg <= 1'b0;
    end else if (beat_use) begin
      picture_end_seen_reg <= picture_end;
    end
  end

  // Own the row halves: the intake fills one while LOAD drains the other
  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      half_state_reg[0] <= HALF_FREE;
      half_state_reg[1] <= HALF_FREE;
      fill_half_reg     <= 1'b0;
      load_half_reg     <= 1'b0;
    end else begin
      if (beat_use && row_start && !row_open_reg) begin
        half_state_reg[fill_half_reg] <= HALF_FILLING;
        half_width_reg[fill_half_reg] <= width;
      end
      if (beat_use && row_end) begin
        fill_half_reg <= !fill_half_reg;
      end
      if (fifo_pop && head_row_end) begin
        half_state_reg[head_half] <= HALF_FULL;
      end
      if (row_release && half_state_reg[load_half_reg] == HALF_FULL) begin
        half_state_reg[load_half_reg] <= HALF_FREE;
        load_half_reg                 <= !load_half_reg;
      end
    end
  end

  assign row_ready     = half_state_reg[load_half_reg] == HALF_FULL;
  assign row_half      = load_half_reg;
  assign row_width     = half_width_reg[load_half_reg];
  assign half_state0   = half_state_reg[0];
  assign half_state1   = half_state_reg[1];
  assign fifo_count    = fifo_count_reg;
  assign picture_start = axis_use && starting;
  assign err_line      = short_line || long_line;
  assign err_sof       = cut_mid_line || cut_at_line;

endmodule
