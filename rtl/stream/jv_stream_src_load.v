// Row store to source slot copy

`include "jv_defs.vh"

module jv_stream_src_load #(
    parameter MAX_WIDTH   = `JV_MAX_WIDTH,
    parameter COLUMNS     = MAX_WIDTH / 64,
    parameter ENTRIES     = MAX_WIDTH / 32,
    parameter ROW_ADDR_W  = $clog2(192 * COLUMNS),
    parameter RING_ADDR_W = $clog2(6 * ENTRIES)
) (
    input wire clk,
    input wire rst_n,
    input wire aborting,
    input wire read_phase,

    // CTU to load
    input wire       start,
    input wire [5:0] start_col,
    input wire [5:0] start_row,
    input wire [6:0] start_width,
    input wire [6:0] start_height,
    input wire       start_row_last,
    input wire [2:0] start_slot,

    // Row halves and above-line pairs
    input  wire                 row_ready,
    input  wire                 row_half,
    input  wire [`JV_DIM_W-1:0] row_width,
    output wire                 row_release,
    input  wire                 pair_valid,
    input  wire [          1:0] pair_slot,
    output wire                 pair_release,

    // Row store and ring reads
    output wire [             7:0] rs_rd_en,
    output wire [8*ROW_ADDR_W-1:0] rs_rd_addr,
    input  wire [           639:0] rs_rd_data,
    output wire                    ring_re,
    output wire [ RING_ADDR_W-1:0] ring_raddr,
    input  wire [           319:0] ring_rdata,

    // Line lengths and last samples, and the first replayed line of each half
    output wire         line_re,
    output wire [  5:0] line_raddr,
    input  wire [115:0] line_rdata,
    input  wire [ 13:0] half_replay,
    input  wire [161:0] pair_lines,

    // Slot write port
    output wire [  2:0] wr_slot,
    output wire [  7:0] wr_main_we,
    output wire [ 63:0] wr_main_addr,
    output wire [639:0] wr_main_data,
    output wire [  3:0] wr_nb_we,
    output wire [ 15:0] wr_nb_addr,
    output wire [319:0] wr_nb_data,

    output wire       read_half,
    output wire [1:0] read_pair,
    output wire       busy,
    output wire       waiting,
    output wire       done
);

  localparam integer SW = `JV_SAMPLE_W;
  localparam integer GW = 8 * `JV_SAMPLE_W;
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

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_WAIT = 3'd1;
  localparam [2:0] STATE_MAIN = 3'd2;
  localparam [2:0] STATE_ABOVE = 3'd3;
  localparam [2:0] STATE_TAIL = 3'd4;

  localparam [6:0] CHROMA_FIRST = 7'd64;
  localparam [6:0] ABOVE_LAST = 7'd9;
  localparam [6:0] FILL_FIRST = 7'd2;
  localparam [3:0] TAIL_LAST = 4'd8;

  integer i;
  integer t;
  integer l;

  reg [2:0] state_reg;
  reg [6:0] step_reg;
  reg [3:0] tail_reg;
  reg [5:0] col_reg;
  reg [5:0] row_reg;
  reg [5:0] width_reg;
  reg [6:0] height_reg;
  reg row_last_reg;
  reg [2:0] slot_reg;
  reg half_reg;
  reg [1:0] pair_reg;
  reg [`JV_DIM_W-1:0] picture_width_reg;

  // Edge geometry of the CTU and of its picture line
  wire [2:0] last_word = width_reg[5:3] - 3'd1;
  wire [5:0] width_minus = width_reg - 6'd1;
  wire [1:0] chroma_last_word = width_minus[5:4];
  wire [5:0] luma_last_line = height_reg[5:0] - 6'd1;
  wire [5:0] chroma_last_line = height_reg[6:1] - 6'd1;
  wire [`JV_DIM_W-1:0] picture_last = picture_width_reg - 1'b1;
  wire [`JV_DIM_W-1:0] picture_chroma_last = picture_width_reg - 12'd2;
  wire [6:0] luma_last_entry = picture_last[11:5];
  wire [1:0] luma_edge_group = picture_last[4:3];
  wire [6:0] chroma_last_entry = picture_chroma_last[11:5];
  wire [1:0] chroma_edge_group = picture_chroma_last[4:3];
  wire from_ring = row_reg != 6'd0;

  wire issue = read_phase && (state_reg == STATE_MAIN || state_reg == STATE_ABOVE) && !aborting;
  wire above_issue = issue && state_reg == STATE_ABOVE;

  // Read only the bands and word pairs inside the picture, the edge pair of a band first
  wire chroma_step = step_reg[6];
  wire [3:0] band = chroma_step ? {1'b0, step_reg[4:2]} : step_reg[5:2];
  wire [1:0] luma_index_last = last_word[2] ? 2'd3 : last_word[1:0];
  wire [1:0] index_last = chroma_step ? chroma_last_word : luma_index_last;
  wire [3:0] band_last = chroma_step ? {1'b0, chroma_last_line[4:2]} : luma_last_line[5:2];
  wire band_end = step_reg[1:0] == index_last;
  wire part_end = band == band_last;
  wire [1:0] pair_word = (chroma_step ? chroma_last_word : last_word[1:0]) - step_reg[1:0];

  // Sequence the CTU
  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      state_reg <= STATE_IDLE;
      step_reg  <= 7'd0;
      tail_reg  <= 4'd0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (start) begin
            state_reg <= STATE_WAIT;
          end
        end
        STATE_WAIT: begin
          if (row_ready && (row_reg == 6'd0 || pair_valid)) begin
            state_reg <= STATE_MAIN;
            step_reg  <= 7'd0;
          end
        end
        STATE_MAIN: begin
          if (issue && !band_end) begin
            step_reg <= step_reg + 7'd1;
          end else if (issue && !part_end) begin
            step_reg <= {step_reg[6], step_reg[5:2] + 4'd1, 2'b00};
          end else if (issue && !chroma_step) begin
            step_reg <= CHROMA_FIRST;
          end else if (issue) begin
            step_reg  <= 7'd0;
            state_reg <= STATE_ABOVE;
          end
        end
        STATE_ABOVE: begin
          if (issue) begin
            step_reg <= step_reg + 7'd1;
            if (step_reg == ABOVE_LAST) begin
              state_reg <= STATE_TAIL;
              tail_reg  <= 4'd0;
            end
          end
        end
        STATE_TAIL: begin
          tail_reg <= tail_reg + 4'd1;
          if (tail_reg == TAIL_LAST) begin
            state_reg <= STATE_IDLE;
          end
        end
        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (start && state_reg == STATE_IDLE) begin
      col_reg      <= start_col;
      row_reg      <= start_row;
      width_reg    <= start_width[5:0];
      height_reg   <= start_height;
      row_last_reg <= start_row_last;
      slot_reg     <= start_slot;
    end
    if (state_reg == STATE_WAIT) begin
      half_reg          <= row_half;
      pair_reg          <= pair_slot;
      picture_width_reg <= row_width;
    end
  end

  wire [5:0] first_line = {band, 2'b00};
  wire lane_a_on = chroma_step ? pair_word <= chroma_last_word : {1'b0, pair_word} <= last_word;
  wire lane_b_on = chroma_step ? pair_word <= chroma_last_word : {1'b1, pair_word} <= last_word;

  wire above_chroma = step_reg >= 7'd5;
  wire [2:0] above_index = above_chroma ? step_reg[2:0] - 3'd5 : step_reg[2:0];
  wire [6:0] above_entry = {col_reg, 1'b0} - 7'd1 + {4'd0, above_index};
  wire [6:0] above_last = above_chroma ? chroma_last_entry : luma_last_entry;
  wire [7:0] above_line = (above_chroma ? 8'd64 : 8'd0) + (half_reg ? 8'd96 : 8'd0);
  wire above_on = above_index == 3'd0 ? (from_ring && col_reg != 6'd0) : above_entry <= above_last;

  reg [5:0] lane_line[0:3];
  reg [2:0] lane_bank[0:7];
  reg [7:0] lane_on;
  reg [7:0] store_line[0:3];
  reg [ROW_ADDR_W-1:0] lane_addr[0:7];

  always @(*) begin
    for (i = 0; i < 4; i = i + 1) begin
      lane_line[i]  = first_line + i[5:0];
      store_line[i] = {2'b00, lane_line[i]} + (chroma_step ? 8'd64 : 8'd0) + (half_reg ? 8'd96 : 8'd0);
    end
    for (l = 0; l < 8; l = l + 1) begin
      if (state_reg == STATE_ABOVE) begin
        // Above entries from line 0 of the half: luma words 4e to 4e + 3, or two Cb and two Cr words
        lane_on[l]   = l < 4 && above_on && !from_ring && above_index != 3'd0;
        lane_bank[l] = above_chroma ? {l[1], above_entry[0], l[0]} : {above_entry[0], l[1:0]};
        lane_addr[l] = row_address(above_line, above_entry[6:1]);
      end else begin
        lane_on[l]   = (l < 4) ? lane_a_on : lane_b_on;
        lane_bank[l] = {l[2], pair_word} + lane_line[l%4][2:0];
        lane_addr[l] = row_address(store_line[l%4], col_reg);
      end
    end
  end

  // Drive each bank from the lane that names it; lanes that share a bank share the address
  reg [7:0] bank_en;
  reg [8*ROW_ADDR_W-1:0] bank_addr;
  integer b;
  always @(*) begin
    bank_en   = 8'd0;
    bank_addr = {8 * ROW_ADDR_W{1'b0}};
    for (b = 0; b < 8; b = b + 1) begin
      for (l = 0; l < 8; l = l + 1) begin
        if (lane_on[l] && lane_bank[l] == b[2:0]) begin
          bank_en[b]                          = issue;
          bank_addr[ROW_ADDR_W*b+:ROW_ADDR_W] = lane_addr[l];
        end
      end
    end
  end

  assign rs_rd_en   = bank_en;
  assign rs_rd_addr = bank_addr;
  assign ring_re    = above_issue && from_ring && above_on;
  assign ring_raddr = ring_address({1'b0, pair_reg, above_chroma}, above_entry);

  // Read the lengths of the band's lines beside the row store, or of line 0 for the above entries
  wire main_state = state_reg == STATE_MAIN;
  wire [4:0] line_band = main_state ? (chroma_step ? {2'b10, band[2:0]} : {1'b0, band}) : (above_chroma ? 5'd16 : 5'd0);
  wire [6:0] replay_first = half_reg ? half_replay[13:7] : half_replay[6:0];
  assign line_re    = issue;
  assign line_raddr = {1'b0, line_band} + (half_reg ? 6'd24 : 6'd0);

  // Find, for each lane, its word in the line and whether the line was replayed whole
  reg [8:0] lane_word[0:7];
  reg [1:0] lane_slot[0:7];
  reg lane_second[0:7];
  reg lane_whole[0:7];
  reg [6:0] lane_position;
  always @(*) begin
    for (l = 0; l < 8; l = l + 1) begin
      if (main_state) begin
        lane_slot[l]   = l[1:0];
        lane_second[l] = chroma_step && l >= 4;
        lane_word[l]   = chroma_step ? {1'b0, col_reg, pair_word} : {col_reg, l[2], pair_word};
        lane_position  = chroma_step ? {lane_line[l%4][4:0], 2'd2} : {lane_line[l%4][5:1], 1'b0, lane_line[l%4][0]};
      end else begin
        lane_slot[l]   = 2'd0;
        lane_second[l] = above_chroma && l[1];
        lane_word[l]   = above_chroma ? {1'b0, above_entry, l[0]} : {above_entry, l[1:0]};
        lane_position  = above_chroma ? 7'd2 : 7'd0;
      end
      lane_whole[l] = lane_position >= replay_first;
    end
  end

  // Pick the pair's last entry and samples for an above entry from the ring
  wire [26:0] above_pair_line = pair_lines[27*{pair_reg, above_chroma}+:27];
  wire above_beyond_sent = above_entry > above_pair_line[2*SW+:7];

  // Carry the read through the bank cycle and the lane register
  reg valid1_reg;
  reg main1_reg;
  reg chroma1_reg;
  reg ring1_reg;
  reg band_end1_reg;
  reg [1:0] word1_reg;
  reg [3:0] band1_reg;
  reg on_a1_reg;
  reg on_b1_reg;
  reg [2:0] above_index1_reg;
  reg above_last1_reg;
  reg above_beyond1_reg;
  reg [2:0] bank1_reg[0:7];
  reg [8:0] index1_reg[0:7];
  reg [1:0] slot1_reg[0:7];
  reg second1_reg[0:7];
  reg whole1_reg[0:7];
  reg ring_pad1_reg;
  reg [SW-1:0] ring_value_a1_reg;
  reg [SW-1:0] ring_value_b1_reg;

  reg valid2_reg;
  reg main2_reg;
  reg chroma2_reg;
  reg band_end2_reg;
  reg [1:0] word2_reg;
  reg [3:0] band2_reg;
  reg on_a2_reg;
  reg on_b2_reg;
  reg [2:0] above_index2_reg;
  reg above_last2_reg;
  reg above_beyond2_reg;
  reg [GW-1:0] lane_reg[0:7];

  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      valid1_reg <= 1'b0;
      valid2_reg <= 1'b0;
    end else begin
      valid1_reg <= issue;
      valid2_reg <= valid1_reg;
    end
  end

  // Stand in the last sample for every word past the last one the line sent
  reg [28:0] lane_line_data;
  reg [SW-1:0] lane_value[0:7];
  reg lane_pad[0:7];
  reg [SW-1:0] ring_lane_value[0:3];
  always @(*) begin
    for (l = 0; l < 8; l = l + 1) begin
      lane_line_data = line_rdata[29*slot1_reg[l]+:29];
      lane_value[l]  = second1_reg[l] ? lane_line_data[SW+:SW] : lane_line_data[0+:SW];
      lane_pad[l]    = !whole1_reg[l] && index1_reg[l] > lane_line_data[2*SW+:9];
    end
    for (l = 0; l < 4; l = l + 1) begin
      ring_lane_value[l] = chroma1_reg && l >= 2 ? ring_value_b1_reg : ring_value_a1_reg;
    end
  end

  always @(posedge clk) begin
    main1_reg         <= state_reg == STATE_MAIN;
    chroma1_reg       <= state_reg == STATE_MAIN ? chroma_step : above_chroma;
    ring1_reg         <= from_ring;
    band_end1_reg     <= band_end;
    word1_reg         <= pair_word;
    band1_reg         <= band;
    on_a1_reg         <= lane_a_on;
    on_b1_reg         <= lane_b_on;
    above_index1_reg  <= above_index;
    above_last1_reg   <= above_entry == above_last;
    above_beyond1_reg <= above_entry > above_last;
    for (l = 0; l < 8; l = l + 1) begin
      bank1_reg[l]   <= lane_bank[l];
      index1_reg[l]  <= lane_word[l];
      slot1_reg[l]   <= lane_slot[l];
      second1_reg[l] <= lane_second[l];
      whole1_reg[l]  <= lane_whole[l];
    end
    ring_pad1_reg     <= above_beyond_sent;
    ring_value_a1_reg <= above_pair_line[0+:SW];
    ring_value_b1_reg <= above_pair_line[SW+:SW];

    main2_reg         <= main1_reg;
    chroma2_reg       <= chroma1_reg;
    band_end2_reg     <= band_end1_reg;
    word2_reg         <= word1_reg;
    band2_reg         <= band1_reg;
    on_a2_reg         <= on_a1_reg;
    on_b2_reg         <= on_b1_reg;
    above_index2_reg  <= above_index1_reg;
    above_last2_reg   <= above_last1_reg;
    above_beyond2_reg <= above_beyond1_reg;
    for (l = 0; l < 8; l = l + 1) begin
      if (!main1_reg && ring1_reg && l < 4) begin
        lane_reg[l] <= ring_pad1_reg ? {8{ring_lane_value[l]}} : ring_rdata[GW*l+:GW];
      end else begin
        lane_reg[l] <= lane_pad[l] ? {8{lane_value[l]}} : rs_rd_data[GW*bank1_reg[l]+:GW];
      end
    end
  end

  // Replace words right of the picture by the last sample of their line
  reg [SW-1:0] held_a_reg[0:3];
  reg [SW-1:0] held_b_reg[0:3];
  reg [GW-1:0] word_a[0:3];
  reg [GW-1:0] word_b[0:3];
  reg [SW-1:0] edge_a[0:3];
  reg [SW-1:0] edge_b[0:3];
  reg holds_edge;

  always @(*) begin
    holds_edge = chroma2_reg ? word2_reg == chroma_last_word : word2_reg == last_word[1:0];
    for (i = 0; i < 4; i = i + 1) begin
      if (chroma2_reg) begin
        edge_a[i] = holds_edge ? lane_reg[i][7*SW+:SW] : held_a_reg[i];
        edge_b[i] = holds_edge ? lane_reg[4+i][7*SW+:SW] : held_b_reg[i];
      end else begin
        edge_a[i] = holds_edge ? (last_word[2] ? lane_reg[4+i][7*SW+:SW] : lane_reg[i][7*SW+:SW]) : held_a_reg[i];
        edge_b[i] = edge_a[i];
      end
      word_a[i] = on_a2_reg ? lane_reg[i] : {8{edge_a[i]}};
      word_b[i] = on_b2_reg ? lane_reg[4+i] : {8{edge_b[i]}};
    end
  end

  wire main_data = valid2_reg && main2_reg;
  wire above_data = valid2_reg && !main2_reg;

  always @(posedge clk) begin
    if (main_data && holds_edge) begin
      for (i = 0; i < 4; i = i + 1) begin
        held_a_reg[i] <= edge_a[i];
        held_b_reg[i] <= edge_b[i];
      end
    end
  end

  // Route the eight words to their slot banks
  reg [  7:0] main_we_next;
  reg [ 63:0] main_addr_next;
  reg [639:0] main_data_next;
  reg [  5:0] slot_line;
  reg [  2:0] bank_a;
  reg [  2:0] bank_b;

  always @(*) begin
    main_we_next   = 8'd0;
    main_addr_next = 64'd0;
    main_data_next = 640'd0;
    for (i = 0; i < 4; i = i + 1) begin
      slot_line                     = {band2_reg, 2'b00} + i[5:0];
      bank_a                        = {1'b0, word2_reg} + slot_line[2:0];
      bank_b                        = {1'b1, word2_reg} + slot_line[2:0];
      main_we_next[bank_a]          = main_data;
      main_we_next[bank_b]          = main_data;
      main_data_next[GW*bank_a+:GW] = word_a[i];
      main_data_next[GW*bank_b+:GW] = word_b[i];
      if (chroma2_reg) begin
        main_addr_next[8*bank_a+:8] = 8'd64 + {2'b00, slot_line};
        main_addr_next[8*bank_b+:8] = 8'd96 + {2'b00, slot_line};
      end else begin
        main_addr_next[8*bank_a+:8] = {2'b00, slot_line};
        main_addr_next[8*bank_b+:8] = {2'b00, slot_line};
      end
    end
  end

  // Decimate each 4x4 luma block of the band from the padded words
  reg [13:0] sum_a_low;
  reg [13:0] sum_a_high;
  reg [13:0] sum_b_low;
  reg [13:0] sum_b_high;
  reg [13:0] round_a_low;
  reg [13:0] round_a_high;
  reg [13:0] round_b_low;
  reg [13:0] round_b_high;

  always @(*) begin
    sum_a_low  = 14'd0;
    sum_a_high = 14'd0;
    sum_b_low  = 14'd0;
    sum_b_high = 14'd0;
    for (i = 0; i < 4; i = i + 1) begin
      for (t = 0; t < 4; t = t + 1) begin
        sum_a_low  = sum_a_low + {4'd0, word_a[i][SW*t+:SW]};
        sum_a_high = sum_a_high + {4'd0, word_a[i][SW*(t+4)+:SW]};
        sum_b_low  = sum_b_low + {4'd0, word_b[i][SW*t+:SW]};
        sum_b_high = sum_b_high + {4'd0, word_b[i][SW*(t+4)+:SW]};
      end
    end
    round_a_low  = sum_a_low + 14'd8;
    round_a_high = sum_a_high + 14'd8;
    round_b_low  = sum_b_low + 14'd8;
    round_b_high = sum_b_high + 14'd8;
  end

  // Decimate the band's last line alone, the rows below the picture repeating it
  reg [11:0] line_a_low;
  reg [11:0] line_a_high;
  reg [11:0] line_b_low;
  reg [11:0] line_b_high;

  always @(*) begin
    line_a_low  = 12'd2;
    line_a_high = 12'd2;
    line_b_low  = 12'd2;
    line_b_high = 12'd2;
    for (t = 0; t < 4; t = t + 1) begin
      line_a_low  = line_a_low + {2'd0, word_a[3][SW*t+:SW]};
      line_a_high = line_a_high + {2'd0, word_a[3][SW*(t+4)+:SW]};
      line_b_low  = line_b_low + {2'd0, word_b[3][SW*t+:SW]};
      line_b_high = line_b_high + {2'd0, word_b[3][SW*(t+4)+:SW]};
    end
  end

  wire unused_round = ^{round_a_low[3:0], round_a_high[3:0], round_b_low[3:0], round_b_high[3:0],
                        line_a_low[1:0], line_a_high[1:0], line_b_low[1:0], line_b_high[1:0],
                        picture_last[2:0], picture_chroma_last[2:0], width_minus[3:0], start_width[6]};

  reg [GW-1:0] decimated_reg[0:1];
  reg [GW-1:0] line_mean_reg[0:1];
  reg decimated_ready_reg;
  reg [3:0] decimated_row_reg;
  wire luma_data = main_data && !chroma2_reg;

  always @(posedge clk) begin
    if (luma_data) begin
      decimated_reg[0][SW*(2*word2_reg)+:2*SW] <= {round_a_high[13:4], round_a_low[13:4]};
      decimated_reg[1][SW*(2*word2_reg)+:2*SW] <= {round_b_high[13:4], round_b_low[13:4]};
      line_mean_reg[0][SW*(2*word2_reg)+:2*SW] <= {line_a_high[11:2], line_a_low[11:2]};
      line_mean_reg[1][SW*(2*word2_reg)+:2*SW] <= {line_b_high[11:2], line_b_low[11:2]};
      decimated_row_reg                        <= band2_reg;
    end
  end

  // Fill the means of word pairs right of a narrow CTU, which are not read, from the edge samples
  reg [11:0] edge_sum;
  reg [SW-1:0] edge_mean;
  reg [GW-1:0] decimated_row[0:1];
  reg [GW-1:0] line_row[0:1];

  always @(*) begin
    edge_sum = 12'd2;
    for (i = 0; i < 4; i = i + 1) begin
      edge_sum = edge_sum + {2'd0, held_a_reg[i]};
    end
    edge_mean = edge_sum[11:2];
    for (i = 0; i < 2; i = i + 1) begin
      for (t = 0; t < 4; t = t + 1) begin
        if ({1'b0, t[1:0]} > last_word) begin
          decimated_row[i][SW*(2*t)+:2*SW] = {edge_mean, edge_mean};
          line_row[i][SW*(2*t)+:2*SW]      = {held_a_reg[3], held_a_reg[3]};
        end else begin
          decimated_row[i][SW*(2*t)+:2*SW] = decimated_reg[i][SW*(2*t)+:2*SW];
          line_row[i][SW*(2*t)+:2*SW]      = line_mean_reg[i][SW*(2*t)+:2*SW];
        end
      end
    end
  end

  // Keep the last band's line means for the rows below the picture
  reg [GW-1:0] below_reg[0:1];
  reg [4:0] fill_row_reg;
  wire fill_active = !fill_row_reg[4] && (state_reg == STATE_TAIL || (state_reg == STATE_ABOVE && step_reg >= FILL_FIRST));

  always @(posedge clk) begin
    if (decimated_ready_reg) begin
      below_reg[0] <= line_row[0];
      below_reg[1] <= line_row[1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_row_reg <= 5'h10;
    end else if (state_reg == STATE_WAIT) begin
      fill_row_reg <= {1'b0, luma_last_line[5:2]} + 5'd1;
    end else if (fill_active) begin
      fill_row_reg <= fill_row_reg + 5'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      decimated_ready_reg <= 1'b0;
    end else begin
      decimated_ready_reg <= luma_data && band_end2_reg;
    end
  end

  // Keep the own first column and the last column, the left neighbors of this CTU and the next
  reg [SW-1:0] left_luma_reg[0:63];
  reg [SW-1:0] left_cb_reg  [0:31];
  reg [SW-1:0] left_cr_reg  [0:31];
  reg [SW-1:0] next_luma_reg[0:63];
  reg [SW-1:0] next_cb_reg  [0:31];
  reg [SW-1:0] next_cr_reg  [0:31];

  always @(posedge clk) begin
    if (state_reg == STATE_WAIT && row_ready && col_reg != 6'd0) begin
      for (i = 0; i < 64; i = i + 1) begin
        left_luma_reg[i] <= next_luma_reg[i];
      end
      for (i = 0; i < 32; i = i + 1) begin
        left_cb_reg[i] <= next_cb_reg[i];
        left_cr_reg[i] <= next_cr_reg[i];
      end
    end
    for (i = 0; i < 4; i = i + 1) begin
      if (main_data && !chroma2_reg && word2_reg == 2'd3) begin
        next_luma_reg[{band2_reg, i[1:0]}] <= word_b[i][7*SW+:SW];
      end
      if (main_data && chroma2_reg && word2_reg == 2'd3) begin
        next_cb_reg[{band2_reg[2:0], i[1:0]}] <= word_a[i][7*SW+:SW];
        next_cr_reg[{band2_reg[2:0], i[1:0]}] <= word_b[i][7*SW+:SW];
      end
      if (main_data && !chroma2_reg && word2_reg == 2'd0 && col_reg == 6'd0) begin
        left_luma_reg[{band2_reg, i[1:0]}] <= word_a[i][0+:SW];
      end
      if (main_data && chroma2_reg && word2_reg == 2'd0 && col_reg == 6'd0) begin
        left_cb_reg[{band2_reg[2:0], i[1:0]}] <= word_a[i][0+:SW];
        left_cr_reg[{band2_reg[2:0], i[1:0]}] <= word_b[i][0+:SW];
      end
    end
  end

  // Clamp an above entry at the right picture edge
  reg [SW-1:0] entry[0:31];
  reg [SW-1:0] clamped[0:31];
  reg [SW-1:0] edge_luma;
  reg [SW-1:0] edge_cb;
  reg [SW-1:0] edge_cr;
  reg [SW-1:0] last_luma_reg;
  reg [SW-1:0] last_cb_reg;
  reg [SW-1:0] last_cr_reg;

  always @(*) begin
    for (t = 0; t < 32; t = t + 1) begin
      entry[t] = lane_reg[t/8][SW*(t%8)+:SW];
    end
    edge_luma = entry[{luma_edge_group, 3'd7}];
    edge_cb   = entry[{1'b0, chroma_edge_group, 2'd3}];
    edge_cr   = entry[{1'b1, chroma_edge_group, 2'd3}];
    for (t = 0; t < 32; t = t + 1) begin
      if (!chroma2_reg) begin
        if (above_beyond2_reg) begin
          clamped[t] = last_luma_reg;
        end else if (above_last2_reg && t[4:3] > luma_edge_group) begin
          clamped[t] = edge_luma;
        end else begin
          clamped[t] = entry[t];
        end
      end else if (t < 16) begin
        if (above_beyond2_reg) begin
          clamped[t] = last_cb_reg;
        end else if (above_last2_reg && t[3:2] > chroma_edge_group) begin
          clamped[t] = edge_cb;
        end else begin
          clamped[t] = entry[t];
        end
      end else begin
        if (above_beyond2_reg) begin
          clamped[t] = last_cr_reg;
        end else if (above_last2_reg && t[3:2] > chroma_edge_group) begin
          clamped[t] = edge_cr;
        end else begin
          clamped[t] = entry[t];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (above_data && above_last2_reg && !chroma2_reg) begin
      last_luma_reg <= edge_luma;
    end
    if (above_data && above_last2_reg && chroma2_reg) begin
      last_cb_reg <= edge_cb;
      last_cr_reg <= edge_cr;
    end
  end

  // Form above groups, each starting with the sample left of it
  reg [SW-1:0] carry_luma_reg;
  reg [SW-1:0] carry_cb_reg;
  reg [SW-1:0] carry_cr_reg;
  reg [SW-1:0] luma_in;
  reg [SW-1:0] cb_in;
  reg [SW-1:0] cr_in;
  wire first_entry = above_index2_reg == 3'd1;
  wire [1:0] entry_number = above_index2_reg[1:0] - 2'd1;

  always @(*) begin
    if (first_entry && !from_ring) begin
      luma_in = left_luma_reg[0];
      cb_in   = left_cb_reg[0];
      cr_in   = left_cr_reg[0];
    end else if (first_entry && col_reg == 6'd0) begin
      luma_in = clamped[0];
      cb_in   = clamped[0];
      cr_in   = clamped[16];
    end else begin
      luma_in = carry_luma_reg;
      cb_in   = carry_cb_reg;
      cr_in   = carry_cr_reg;
    end
  end

  always @(posedge clk) begin
    if (above_data && !chroma2_reg) begin
      carry_luma_reg <= clamped[31];
    end
    if (above_data && chroma2_reg) begin
      carry_cb_reg <= clamped[15];
      carry_cr_reg <= clamped[31];
    end
  end

  reg [  3:0] nb_we_next;
  reg [ 15:0] nb_addr_next;
  reg [319:0] nb_data_next;
  reg [  2:0] group;
  reg [  1:0] group_bank;
  reg [  1:0] tail_step;
  reg [  5:0] left_line;

  always @(*) begin
    nb_we_next   = 4'd0;
    nb_addr_next = 16'd0;
    nb_data_next = 320'd0;
    tail_step    = 2'd0;
    left_line    = 6'd0;
    if (above_data && above_index2_reg != 3'd0 && !chroma2_reg) begin
      for (i = 0; i < 4; i = i + 1) begin
        nb_we_next[i]          = 1'b1;
        nb_addr_next[4*i+:4]   = {2'b00, entry_number};
        nb_data_next[GW*i+:SW] = (i == 0) ? luma_in : clamped[8*i-1];
        for (t = 1; t < 8; t = t + 1) begin
          nb_data_next[GW*i+SW*t+:SW] = clamped[8*i+t-1];
        end
      end
    end else if (above_data && above_index2_reg != 3'd0) begin
      for (i = 0; i < 2; i = i + 1) begin
        group                           = {entry_number, i[0]};
        group_bank                      = group[1:0];
        nb_we_next[group_bank]          = 1'b1;
        nb_addr_next[4*group_bank+:4]   = 4'd7 + {3'b000, group[2]};
        nb_data_next[GW*group_bank+:SW] = (i == 0) ? cb_in : clamped[8*i-1];
        for (t = 1; t < 8; t = t + 1) begin
          nb_data_next[GW*group_bank+SW*t+:SW] = clamped[8*i+t-1];
        end
        group_bank                      = group[1:0] + 2'd2;
        nb_we_next[group_bank]          = 1'b1;
        nb_addr_next[4*group_bank+:4]   = 4'd11 + {3'b000, group[2]};
        nb_data_next[GW*group_bank+:SW] = (i == 0) ? cr_in : clamped[16+8*i-1];
        for (t = 1; t < 8; t = t + 1) begin
          nb_data_next[GW*group_bank+SW*t+:SW] = clamped[16+8*i+t-1];
        end
      end
    end else if (state_reg == STATE_TAIL && tail_reg >= 4'd2 && tail_reg <= 4'd5) begin
      // Left columns: luma groups 0 to 7, then Cb and Cr groups 0 to 3
      tail_step = tail_reg[1:0] - 2'd2;
      for (i = 0; i < 4; i = i + 1) begin
        nb_we_next[i] = 1'b1;
        case (tail_step)
          2'd0, 2'd1: begin
            nb_addr_next[4*i+:4] = 4'd5 + {3'd0, tail_step[0]};
            for (t = 0; t < 8; t = t + 1) begin
              left_line = {tail_step[0], i[1:0], t[2:0]};
              left_line = (left_line > luma_last_line) ? luma_last_line : left_line;
              nb_data_next[GW*i+SW*t+:SW] = left_luma_reg[left_line];
            end
          end
          2'd2: begin
            nb_addr_next[4*i+:4] = 4'd10;
            for (t = 0; t < 8; t = t + 1) begin
              left_line = {1'b0, i[1:0], t[2:0]};
              left_line = (left_line > chroma_last_line) ? chroma_last_line : left_line;
              nb_data_next[GW*i+SW*t+:SW] = left_cb_reg[left_line[4:0]];
            end
          end
          default: begin
            nb_addr_next[4*(i^2)+:4] = 4'd14;
            for (t = 0; t < 8; t = t + 1) begin
              left_line = {1'b0, i[1:0], t[2:0]};
              left_line = (left_line > chroma_last_line) ? chroma_last_line : left_line;
              nb_data_next[GW*(i^2)+SW*t+:SW] = left_cr_reg[left_line[4:0]];
            end
          end
        endcase
      end
    end else if (state_reg == STATE_TAIL && tail_reg == 4'd6) begin
      // The last group of an above line repeats its last sample
      nb_we_next[0]          = 1'b1;
      nb_addr_next[0+:4]     = 4'd4;
      nb_data_next[0+:GW]    = {8{carry_luma_reg}};
      nb_we_next[2]          = 1'b1;
      nb_addr_next[8+:4]     = 4'd13;
      nb_data_next[2*GW+:GW] = {8{carry_cr_reg}};
    end else if (state_reg == STATE_TAIL && tail_reg == 4'd7) begin
      nb_we_next[0]       = 1'b1;
      nb_addr_next[0+:4]  = 4'd9;
      nb_data_next[0+:GW] = {8{carry_cb_reg}};
    end
  end

  // Register the slot writes: block words in even cycles, decimated rows between them
  reg [  7:0] main_we_reg;
  reg [ 63:0] main_addr_reg;
  reg [639:0] main_data_reg;
  reg [  3:0] nb_we_reg;
  reg [ 15:0] nb_addr_reg;
  reg [319:0] nb_data_reg;
  reg [  7:0] decimated_we;
  reg [ 63:0] decimated_addr;
  reg [639:0] decimated_data;
  reg [  2:0] decimated_bank;

  always @(*) begin
    decimated_we   = 8'd0;
    decimated_addr = 64'd0;
    decimated_data = 640'd0;
    for (i = 0; i < 2; i = i + 1) begin
      decimated_bank                        = decimated_row_reg[2:0] + i[2:0];
      decimated_we[decimated_bank]          = decimated_ready_reg;
      decimated_addr[8*decimated_bank+:8]   = 8'd128 + {6'd0, decimated_row_reg[3], i[0]};
      decimated_data[GW*decimated_bank+:GW] = decimated_row[i];
    end

    // Rows below the picture, written after the last band
    if (fill_active) begin
      decimated_we   = 8'd0;
      decimated_addr = 64'd0;
      decimated_data = 640'd0;
      for (i = 0; i < 2; i = i + 1) begin
        decimated_bank                        = fill_row_reg[2:0] + i[2:0];
        decimated_we[decimated_bank]          = 1'b1;
        decimated_addr[8*decimated_bank+:8]   = 8'd128 + {6'd0, fill_row_reg[3], i[0]};
        decimated_data[GW*decimated_bank+:GW] = below_reg[i];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      main_we_reg <= 8'd0;
      nb_we_reg   <= 4'd0;
    end else begin
      main_we_reg <= main_data ? main_we_next : decimated_we;
      nb_we_reg   <= nb_we_next;
    end
  end

  always @(posedge clk) begin
    main_addr_reg <= main_data ? main_addr_next : decimated_addr;
    main_data_reg <= main_data ? main_data_next : decimated_data;
    nb_addr_reg   <= nb_addr_next;
    nb_data_reg   <= nb_data_next;
  end

  wire finish = state_reg == STATE_TAIL && tail_reg == TAIL_LAST && !aborting;

  assign wr_slot = slot_reg;
  assign wr_main_we = main_we_reg;
  assign wr_main_addr = main_addr_reg;
  assign wr_main_data = main_data_reg;
  assign wr_nb_we = nb_we_reg;
  assign wr_nb_addr = nb_addr_reg;
  assign wr_nb_data = nb_data_reg;

  assign row_release = finish && row_last_reg;
  assign pair_release = finish && row_last_reg && from_ring;
  assign read_half = half_reg;
  assign read_pair = pair_reg;
  assign busy = state_reg == STATE_MAIN || state_reg == STATE_ABOVE || state_reg == STATE_TAIL;
  assign waiting = state_reg == STATE_WAIT;
  assign done = finish;

endmodule
