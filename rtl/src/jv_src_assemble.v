// Source slot writes

`include "jv_defs.vh"

module jv_src_assemble (
    input wire       clk,
    input wire       rst_n,
    input wire       clear,
    input wire       ten_bit,
    input wire       first_col,
    input wire [2:0] slot,
    input wire [5:0] width_last,
    input wire [5:0] height_last,

    // Clamped beat
    input wire         s2_valid,
    input wire [  1:0] s2_region,
    input wire [  5:0] s2_line,
    input wire [  3:0] s2_step,
    input wire         s2_line_last,
    input wire [319:0] s2_sample,

    // Sequences before and after the beats
    input  wire left_start,
    output wire left_done,
    input  wire drain_start,
    output wire drain_done,
    output wire busy,

    // Slot write port
    output wire [  2:0] wr_slot,
    output wire [  7:0] main_we,
    output wire [ 63:0] main_addr,
    output wire [639:0] main_data,
    output wire [  3:0] nb_we,
    output wire [ 15:0] nb_addr,
    output wire [319:0] nb_data
);

  localparam integer SW = `JV_SAMPLE_W;
  localparam integer GW = 8 * `JV_SAMPLE_W;

  localparam [1:0] REGION_LUMA_ABOVE = 2'd0;
  localparam [1:0] REGION_CHROMA_ABOVE = 2'd1;
  localparam [1:0] REGION_LUMA = 2'd2;
  localparam [1:0] REGION_CHROMA = 2'd3;

  // Neighbor lines as numbered on the neighbor port
  localparam [2:0] LINE_LUMA_ABOVE = 3'd0;
  localparam [2:0] LINE_LUMA_LEFT = 3'd1;
  localparam [2:0] LINE_CB_ABOVE = 3'd2;
  localparam [2:0] LINE_CB_LEFT = 3'd3;
  localparam [2:0] LINE_CR_ABOVE = 3'd4;
  localparam [2:0] LINE_CR_LEFT = 3'd5;

  // Slot word addresses of the planes
  localparam [7:0] BASE_CB = 8'd64;
  localparam [7:0] BASE_CR = 8'd96;
  localparam [7:0] BASE_DEC = 8'd128;

  reg     [   SW-1:0] carry_luma_reg;
  reg     [   SW-1:0] carry_cb_reg;
  reg     [   SW-1:0] carry_cr_reg;
  reg     [   SW-1:0] own_luma_reg     [ 0:6];
  reg     [   SW-1:0] own_cb_reg       [ 0:6];
  reg     [   SW-1:0] own_cr_reg       [ 0:6];
  reg     [   SW-1:0] own_luma_last_reg;
  reg     [   SW-1:0] own_cb_last_reg;
  reg     [   SW-1:0] own_cr_last_reg;
  reg     [      4:0] luma_above_next_reg;
  reg     [      4:0] chroma_above_next_reg;
  reg     [   SW-1:0] bottom_reg       [0:15];
  reg     [   SW-1:0] next_luma_reg    [0:63];
  reg     [   SW-1:0] next_cb_reg      [0:31];
  reg     [   SW-1:0] next_cr_reg      [0:31];
  reg     [     13:0] sum_reg          [0:15];
  reg                 dec_write_reg;
  reg     [      3:0] dec_row_reg;
  reg                 left_active_reg;
  reg     [      1:0] left_step_reg;
  reg                 drain_active_reg;
  reg     [      4:0] drain_step_reg;

  reg     [      2:0] wr_slot_reg;
  reg     [      7:0] main_we_reg;
  reg     [     63:0] main_addr_reg;
  reg     [    639:0] main_data_reg;
  reg     [      3:0] nb_we_reg;
  reg     [     15:0] nb_addr_reg;
  reg     [    319:0] nb_data_reg;

  wire    [16*SW-1:0] dec_read_data;

  integer             i;
  integer             k;
  integer             m;
  integer             t;

  // Unpack the beat samples
  reg     [   SW-1:0] sample           [0:31];
  always @(*) begin
    for (i = 0; i < 32; i = i + 1) begin
      sample[i] = s2_sample[SW*i+:SW];
    end
  end

  wire [1:0] column = s2_step[1:0] - 2'd1;
  wire beat_luma = s2_valid && s2_region == REGION_LUMA;
  wire beat_chroma = s2_valid && s2_region == REGION_CHROMA;
  wire beat_above = s2_valid && !s2_region[1] && s2_step != 4'd0;
  wire first_step = s2_step == 4'd1;
  wire group_end = s2_line[2:0] == 3'd7;
  wire drain_row = drain_active_reg && drain_step_reg != 5'd0 && drain_step_reg <= 5'd16;
  wire [3:0] drain_index = drain_step_reg[3:0] - 4'd1;

  // Complete a decimated row outside the picture. A 4x4 block right of the picture averages the edge
  // samples of its four lines, one below it the bottom line, and one at the corner is the corner sample,
  // which is what the mean of the replicated samples gives.
  wire        drain_inside_row = drain_index <= height_last[5:2];
  wire [11:0] edge_sum = {2'b00, next_luma_reg[{drain_index, 2'd0}]} + {2'b00, next_luma_reg[{drain_index, 2'd1}]}
                       + {2'b00, next_luma_reg[{drain_index, 2'd2}]} + {2'b00, next_luma_reg[{drain_index, 2'd3}]};
  wire [11:0] edge_round = edge_sum + 12'd2;
  wire [SW-1:0] edge_mean = edge_round[11:2];
  wire unused_geometry = &{1'b0, width_last[1:0], edge_round[1:0]};
  wire [SW-1:0] corner = next_luma_reg[height_last];
  reg [16*SW-1:0] dec_row;

  always @(*) begin
    for (m = 0; m < 16; m = m + 1) begin
      if (m[3:0] <= width_last[5:2]) begin
        dec_row[SW*m+:SW] = drain_inside_row ? dec_read_data[SW*m+:SW] : bottom_reg[m];
      end else begin
        dec_row[SW*m+:SW] = drain_inside_row ? edge_mean : corner;
      end
    end
  end

  // Form the eight 8-sample words of a CTU line in raster order
  reg [7:0] word_en;
  reg [GW-1:0] word_data[0:7];
  reg [7:0] word_addr[0:7];
  reg [2:0] word_rotate;

  always @(*) begin
    word_en     = 8'd0;
    word_rotate = s2_line[2:0];
    for (k = 0; k < 8; k = k + 1) begin
      word_data[k] = {GW{1'b0}};
      word_addr[k] = {2'b00, s2_line};
    end
    if (beat_luma) begin
      for (k = 0; k < 8; k = k + 1) begin
        if (ten_bit) begin
          word_en[k]   = k[2:1] == column;
          word_data[k] = s2_sample[GW*(k%2)+:GW];
        end else begin
          word_en[k]   = {1'b0, k[2]} == column;
          word_data[k] = s2_sample[GW*(k%4)+:GW];
        end
      end
    end else if (beat_chroma) begin
      for (k = 0; k < 4; k = k + 1) begin
        if (ten_bit) begin
          word_en[k]     = k[1:0] == column;
          word_en[k+4]   = k[1:0] == column;
          word_data[k]   = s2_sample[0+:GW];
          word_data[k+4] = s2_sample[2*GW+:GW];
        end else begin
          word_en[k]     = k[2:1] == column;
          word_en[k+4]   = k[2:1] == column;
          word_data[k]   = s2_sample[GW*(k%2)+:GW];
          word_data[k+4] = s2_sample[2*GW+GW*(k%2)+:GW];
        end
        word_addr[k]   = BASE_CB + {3'd0, s2_line[4:0]};
        word_addr[k+4] = BASE_CR + {3'd0, s2_line[4:0]};
      end
    end else if (drain_row) begin
      // Decimated row r goes to words 0 and 1 of line r
      word_rotate  = drain_index[2:0];
      word_en[0]   = 1'b1;
      word_en[1]   = 1'b1;
      word_data[0] = dec_row[0+:GW];
      word_data[1] = dec_row[GW+:GW];
      word_addr[0] = BASE_DEC + {6'd0, drain_index[3], 1'b0};
      word_addr[1] = BASE_DEC + {6'd0, drain_index[3], 1'b1};
    end
  end

  // Form up to four neighbor groups a cycle
  reg [3:0]    group_valid;
  reg [2:0]    group_line  [0:3];
  reg [4:0]    group_index [0:3];
  reg [GW-1:0] group_data  [0:3];
  reg [SW-1:0] luma_in;
  reg [SW-1:0] cb_in;
  reg [SW-1:0] cr_in;
  reg [4:0]    above_base;
  reg [5:0]    left_row;
  wire [4:0]   chroma_height_last = height_last[5:1];

  always @(*) begin
    group_valid = 4'd0;
    for (m = 0; m < 4; m = m + 1) begin
      group_line[m]  = LINE_LUMA_ABOVE;
      group_index[m] = 5'd0;
      group_data[m]  = {GW{1'b0}};
    end

    // The first group of column 0 starts with x = 0 in place of x = -1
    luma_in = (first_col && first_step) ? sample[0] : carry_luma_reg;
    cb_in = (first_col && first_step) ? sample[0] : carry_cb_reg;
    cr_in = (first_col && first_step) ? sample[16] : carry_cr_reg;

    above_base = {1'b0, s2_step} - 5'd1;

    if (beat_above && s2_region == REGION_LUMA_ABOVE) begin
      // Groups hold x = 8g - 1 to 8g + 6, so each starts with the sample before it
      for (m = 0; m < 4; m = m + 1) begin
        group_valid[m] = ten_bit ? (m < 2) : 1'b1;
        group_line[m]  = LINE_LUMA_ABOVE;
        group_index[m] = (ten_bit ? {above_base[3:0], 1'b0} : {above_base[2:0], 2'b00}) + m[4:0];
        for (t = 0; t < 8; t = t + 1) begin
          if (m + t > 0) begin
            group_data[m][SW*t+:SW] = sample[8*m+t-1];
          end
        end
      end
      group_data[0][0+:SW] = luma_in;
    end else if (beat_above) begin
      for (m = 0; m < 2; m = m + 1) begin
        group_valid[m]   = ten_bit ? (m == 0) : 1'b1;
        group_valid[m+2] = ten_bit ? (m == 0) : 1'b1;
        group_line[m]    = LINE_CB_ABOVE;
        group_line[m+2]  = LINE_CR_ABOVE;
        group_index[m]   = (ten_bit ? above_base : {above_base[3:0], 1'b0}) + m[4:0];
        group_index[m+2] = (ten_bit ? above_base : {above_base[3:0], 1'b0}) + m[4:0];
        for (t = 0; t < 8; t = t + 1) begin
          if (m + t > 0) begin
            group_data[m][SW*t+:SW]   = sample[8*m+t-1];
            group_data[m+2][SW*t+:SW] = sample[16+8*m+t-1];
          end
        end
      end
      group_data[0][0+:SW] = cb_in;
      group_data[2][0+:SW] = cr_in;
    end else if (first_col && beat_luma && first_step && group_end) begin
      // Column 0 takes its own first column as the left neighbor
      group_valid[0] = 1'b1;
      group_line[0]  = LINE_LUMA_LEFT;
      group_index[0] = {2'b00, s2_line[5:3]};
      for (t = 0; t < 7; t = t + 1) begin
        group_data[0][SW*t+:SW] = own_luma_reg[t];
      end
      group_data[0][SW*7+:SW] = sample[0];
    end else if (first_col && beat_chroma && first_step && group_end) begin
      group_valid[0] = 1'b1;
      group_valid[1] = 1'b1;
      group_line[0]  = LINE_CB_LEFT;
      group_line[1]  = LINE_CR_LEFT;
      group_index[0] = {3'b000, s2_line[4:3]};
      group_index[1] = {3'b000, s2_line[4:3]};
      for (t = 0; t < 7; t = t + 1) begin
        group_data[0][SW*t+:SW] = own_cb_reg[t];
        group_data[1][SW*t+:SW] = own_cr_reg[t];
      end
      group_data[0][SW*7+:SW] = sample[0];
      group_data[1][SW*7+:SW] = sample[16];
    end else if (left_active_reg) begin
      // Left column kept from the previous CTU of the row
      for (m = 0; m < 4; m = m + 1) begin
        group_valid[m] = 1'b1;
        case (left_step_reg)
          // Lines below the picture repeat its last line
          2'd0, 2'd1: begin
            group_line[m]  = LINE_LUMA_LEFT;
            group_index[m] = {2'b00, left_step_reg[0], m[1:0]};
            for (t = 0; t < 8; t = t + 1) begin
              left_row = {left_step_reg[0], m[1:0], t[2:0]};
              group_data[m][SW*t+:SW] = next_luma_reg[(left_row > height_last) ? height_last : left_row];
            end
          end
          2'd2: begin
            group_line[m]  = LINE_CB_LEFT;
            group_index[m] = {3'b000, m[1:0]};
            for (t = 0; t < 8; t = t + 1) begin
              left_row = {1'b0, m[1:0], t[2:0]};
              group_data[m][SW*t+:SW] =
                  next_cb_reg[(left_row[4:0] > chroma_height_last) ? chroma_height_last : left_row[4:0]];
            end
          end
          default: begin
            group_line[m]  = LINE_CR_LEFT;
            group_index[m] = {3'b000, m[1:0]};
            for (t = 0; t < 8; t = t + 1) begin
              left_row = {1'b0, m[1:0], t[2:0]};
              group_data[m][SW*t+:SW] =
                  next_cr_reg[(left_row[4:0] > chroma_height_last) ? chroma_height_last : left_row[4:0]];
            end
          end
        endcase
      end
    end else if (drain_active_reg) begin
      // Groups past the last beat of an above line repeat its last sample, four groups a step
      for (m = 0; m < 4; m = m + 1) begin
        if (drain_step_reg <= 5'd4) begin
          group_line[m]  = LINE_LUMA_ABOVE;
          group_index[m] = {drain_step_reg[2:0], m[1:0]};
          group_valid[m] = group_index[m] >= luma_above_next_reg && group_index[m] <= 5'd16;
          group_data[m]  = {8{carry_luma_reg}};
        end else if (drain_step_reg <= 5'd7) begin
          group_line[m]  = LINE_CB_ABOVE;
          group_index[m] = {1'b0, drain_step_reg[1:0] - 2'd1, m[1:0]};
          group_valid[m] = group_index[m] >= chroma_above_next_reg && group_index[m] <= 5'd8;
          group_data[m]  = {8{carry_cb_reg}};
        end else if (drain_step_reg <= 5'd10) begin
          group_line[m]  = LINE_CR_ABOVE;
          group_index[m] = {1'b0, drain_step_reg[1:0], m[1:0]};
          group_valid[m] = group_index[m] >= chroma_above_next_reg && group_index[m] <= 5'd8;
          group_data[m]  = {8{carry_cr_reg}};
        end else if (drain_step_reg <= 5'd12) begin
          // Column 0 repeats its own last line in the left groups below the picture
          group_line[m]  = LINE_LUMA_LEFT;
          group_index[m] = {2'b00, !drain_step_reg[0], m[1:0]};
          group_valid[m] = first_col && group_index[m][2:0] > height_last[5:3];
          group_data[m]  = {8{own_luma_last_reg}};
        end else if (drain_step_reg <= 5'd14) begin
          // A CbCr left group cut by the picture edge is completed from the lines held in own
          group_line[m]  = drain_step_reg[0] ? LINE_CB_LEFT : LINE_CR_LEFT;
          group_index[m] = {3'b000, m[1:0]};
          group_valid[m] = first_col && {m[1:0], 3'b111} > chroma_height_last;
          for (t = 0; t < 8; t = t + 1) begin
            if (t < 7 && {m[1:0], t[2:0]} <= chroma_height_last) begin
              group_data[m][SW*t+:SW] = drain_step_reg[0] ? own_cb_reg[t] : own_cr_reg[t];
            end else begin
              group_data[m][SW*t+:SW] = drain_step_reg[0] ? own_cb_last_reg : own_cr_last_reg;
            end
          end
        end
      end
    end
  end

  // Look up the word address and bank of a neighbor group
  function [3:0] line_base(input [2:0] line);
    case (line)
      LINE_LUMA_ABOVE: line_base = 4'd0;
      LINE_LUMA_LEFT:  line_base = 4'd5;
      LINE_CB_ABOVE:   line_base = 4'd7;
      LINE_CB_LEFT:    line_base = 4'd10;
      LINE_CR_ABOVE:   line_base = 4'd11;
      LINE_CR_LEFT:    line_base = 4'd14;
      default:         line_base = 4'd0;
    endcase
  endfunction

  function [1:0] line_bank(input [2:0] line, input [1:0] index);
    line_bank = index + ((line == LINE_CR_ABOVE || line == LINE_CR_LEFT) ? 2'd2 : 2'd0);
  endfunction

  // Route the words and groups to their banks
  reg [  7:0] main_we_next;
  reg [ 63:0] main_addr_next;
  reg [639:0] main_data_next;
  reg [  3:0] nb_we_next;
  reg [ 15:0] nb_addr_next;
  reg [319:0] nb_data_next;
  reg [  2:0] word_select;

  always @(*) begin
    for (k = 0; k < 8; k = k + 1) begin
      word_select              = k[2:0] - word_rotate;
      main_we_next[k]          = word_en[word_select];
      main_addr_next[8*k+:8]   = word_addr[word_select];
      main_data_next[GW*k+:GW] = word_data[word_select];
    end
    nb_we_next   = 4'd0;
    nb_addr_next = 16'd0;
    nb_data_next = 320'd0;
    for (k = 0; k < 4; k = k + 1) begin
      for (m = 0; m < 4; m = m + 1) begin
        if (group_valid[m] && line_bank(group_line[m], group_index[m][1:0]) == k[1:0]) begin
          nb_we_next[k]          = 1'b1;
          nb_addr_next[4*k+:4]   = line_base(group_line[m]) + {1'b0, group_index[m][4:2]};
          nb_data_next[GW*k+:GW] = group_data[m];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      main_we_reg <= 8'd0;
      nb_we_reg   <= 4'd0;
    end else begin
      main_we_reg <= main_we_next;
      nb_we_reg   <= nb_we_next;
    end
  end

  always @(posedge clk) begin
    wr_slot_reg   <= slot;
    main_addr_reg <= main_addr_next;
    main_data_reg <= main_data_next;
    nb_addr_reg   <= nb_addr_next;
    nb_data_reg   <= nb_data_next;
  end

  // Keep the last above sample, the own first column and the last column for the next CTU
  always @(posedge clk) begin
    if (s2_valid && s2_region == REGION_LUMA_ABOVE) begin
      carry_luma_reg <= ten_bit ? sample[15] : sample[31];
    end
    if (s2_valid && s2_region == REGION_CHROMA_ABOVE) begin
      carry_cb_reg <= ten_bit ? sample[7] : sample[15];
      carry_cr_reg <= ten_bit ? sample[23] : sample[31];
    end
    if (beat_luma && first_step && !group_end) begin
      own_luma_reg[s2_line[2:0]] <= sample[0];
    end
    if (beat_chroma && first_step && !group_end) begin
      own_cb_reg[s2_line[2:0]] <= sample[0];
      own_cr_reg[s2_line[2:0]] <= sample[16];
    end
    if (beat_luma && first_step) begin
      own_luma_last_reg <= sample[0];
    end
    if (beat_chroma && first_step) begin
      own_cb_last_reg <= sample[0];
      own_cr_last_reg <= sample[16];
    end
    if (beat_luma && s2_line_last) begin
      next_luma_reg[s2_line] <= ten_bit ? sample[15] : sample[31];
    end
    if (beat_chroma && s2_line_last) begin
      next_cb_reg[s2_line[4:0]] <= ten_bit ? sample[7] : sample[15];
      next_cr_reg[s2_line[4:0]] <= ten_bit ? sample[23] : sample[31];
    end
  end

  // Note the first above group that no beat has written
  always @(posedge clk) begin
    if (beat_above && s2_region == REGION_LUMA_ABOVE) begin
      luma_above_next_reg <= ten_bit ? {above_base[3:0], 1'b0} + 5'd2 : {above_base[2:0], 2'b00} + 5'd4;
    end
    if (beat_above && s2_region == REGION_CHROMA_ABOVE) begin
      chroma_above_next_reg <= ten_bit ? above_base + 5'd1 : {above_base[3:0], 1'b0} + 5'd2;
    end
  end

  // Sum each 4x4 luma block over its four lines
  reg [11:0] quad_sum[0:7];
  always @(*) begin
    for (m = 0; m < 8; m = m + 1) begin
      quad_sum[m] = {2'b00, sample[4*m]} + {2'b00, sample[4*m+1]}
                  + {2'b00, sample[4*m+2]} + {2'b00, sample[4*m+3]};
    end
  end

  always @(posedge clk) begin
    for (m = 0; m < 16; m = m + 1) begin
      if (beat_luma && (ten_bit ? m[3:2] == column : {1'b0, m[3]} == column)) begin
        sum_reg[m] <= ((s2_line[1:0] == 2'd0) ? 14'd0 : sum_reg[m])
                    + {2'b00, ten_bit ? quad_sum[m%4] : quad_sum[m%8]};
      end
    end
  end

  // Keep the means of the bottom line's groups of four for the decimated rows below the picture
  reg [11:0] bottom_round[0:15];
  always @(*) begin
    for (m = 0; m < 16; m = m + 1) begin
      bottom_round[m] = (ten_bit ? quad_sum[m%4] : quad_sum[m%8]) + 12'd2;
    end
  end

  always @(posedge clk) begin
    for (m = 0; m < 16; m = m + 1) begin
      if (beat_luma && s2_line == height_last && (ten_bit ? m[3:2] == column : {1'b0, m[3]} == column)) begin
        bottom_reg[m] <= bottom_round[m][11:2];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      dec_write_reg <= 1'b0;
    end else begin
      dec_write_reg <= beat_luma && s2_line_last && s2_line[1:0] == 2'd3;
    end
  end

  always @(posedge clk) begin
    dec_row_reg <= s2_line[5:2];
  end

  // Round each block mean and hold the rows until the drain
  reg [16*SW-1:0] dec_write_data;
  reg [     13:0] rounded;
  reg [     15:0] unused_round;
  always @(*) begin
    for (m = 0; m < 16; m = m + 1) begin
      rounded                  = sum_reg[m] + 14'd8;
      dec_write_data[SW*m+:SW] = rounded[13:4];
      unused_round[m]          = ^rounded[3:0];
    end
  end

  jv_ram_1r1w #(
      .WIDTH(16 * SW),
      .DEPTH(16)
  ) u_dec_rows (
      .clk  (clk),
      .we   (dec_write_reg),
      .waddr(dec_row_reg),
      .wdata(dec_write_data),
      .re   (drain_active_reg && !drain_step_reg[4]),
      .raddr(drain_step_reg[3:0]),
      .rdata(dec_read_data)
  );

  // Left and drain sequences
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      left_active_reg  <= 1'b0;
      left_step_reg    <= 2'd0;
      drain_active_reg <= 1'b0;
      drain_step_reg   <= 5'd0;
    end else begin
      if (left_start) begin
        left_active_reg <= 1'b1;
        left_step_reg   <= 2'd0;
      end else if (left_active_reg) begin
        left_step_reg <= left_step_reg + 2'd1;
        if (left_step_reg == 2'd3) begin
          left_active_reg <= 1'b0;
        end
      end
      if (drain_start) begin
        drain_active_reg <= 1'b1;
        drain_step_reg   <= 5'd0;
      end else if (drain_active_reg) begin
        drain_step_reg <= drain_step_reg + 5'd1;
        if (drain_step_reg == 5'd17) begin
          drain_active_reg <= 1'b0;
        end
      end
    end
  end

  assign left_done  = left_active_reg && left_step_reg == 2'd3;
  assign drain_done = drain_active_reg && drain_step_reg == 5'd17;
  assign busy       = dec_write_reg || main_we_reg != 8'd0 || nb_we_reg != 4'd0;

  assign wr_slot    = wr_slot_reg;
  assign main_we    = main_we_reg;
  assign main_addr  = main_addr_reg;
  assign main_data  = main_data_reg;
  assign nb_we      = nb_we_reg;
  assign nb_addr    = nb_addr_reg;
  assign nb_data    = nb_data_reg;

endmodule
