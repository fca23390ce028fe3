// Interpolation of one request from its footprint

module jv_pred_eval (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire ten_bit,

    // Oldest fetched request, its buffer and the result buffer it would take
    input  wire        go,
    output wire        begin_request,
    input  wire [ 1:0] size,
    input  wire [ 2:0] x,
    input  wire [ 2:0] y,
    input  wire [10:0] mvx,
    input  wire [ 8:0] mvy,
    input  wire        score,
    input  wire [ 1:0] buffer,
    input  wire [ 1:0] slot,
    output wire        release_buffer,

    // Footprint bank reads, bank b in field b
    output wire [       7:0] bank_re,
    output wire [   8*6-1:0] bank_raddr,
    input  wire [8*1440-1:0] bank_rdata,

    // Source read, one cycle ahead of the predictions
    output wire       src_re,
    output wire [5:0] src_addr,

    // Predictions: luma blocks A and B, or Cb and Cr, and their step
    output wire         out_valid,
    output wire         out_chroma,
    output wire         out_small,
    output wire [  2:0] out_row,
    output wire [  1:0] out_column,
    output wire         out_first,
    output wire         out_last,
    output wire         out_score,
    output wire [  1:0] out_slot,
    output wire         out_swap,
    output wire [  1:0] out_quadrant,
    output wire [639:0] out_pred_a,
    output wire [639:0] out_pred_b
);

  localparam integer SW = 10;
  localparam integer DATA_W = 1440;
  localparam integer ROW_SAMPLES = 72;
  localparam integer TILE_COLUMNS = 24;
  localparam integer ADDR_W = 6;
  localparam integer DEPTH = 8;

  // Request held for its steps
  reg       busy_reg;
  reg [1:0] size_reg;
  reg [2:0] x_reg;
  reg [2:0] y_reg;
  reg [6:0] luma_word_reg;
  reg [6:0] chroma_word_reg;
  reg       luma_odd_reg;
  reg       chroma_odd_reg;
  reg [2:0] frac_x_reg;
  reg [2:0] frac_y_reg;
  reg       score_reg;
  reg [1:0] slot_reg;
  reg [1:0] buffer_reg;
  reg       chroma_reg;
  reg [2:0] row_reg;
  reg [1:0] column_reg;

  wire [6:0] geom_luma_word;
  wire [6:0] geom_chroma_word;
  wire       geom_luma_odd;
  wire       geom_chroma_odd;
  wire [9:0] unused_luma_x;
  wire [9:0] unused_chroma_x;

  jv_pred_geom u_geom (
      .x          (x),
      .y          (y),
      .mvx        (mvx),
      .mvy        (mvy),
      .luma_word  (geom_luma_word),
      .luma_odd   (geom_luma_odd),
      .luma_x     (unused_luma_x),
      .chroma_word(geom_chroma_word),
      .chroma_odd (geom_chroma_odd),
      .chroma_x   (unused_chroma_x)
  );

  // Steps: S / 8 luma rows, then max(1, S / 16) chroma rows, of max(1, S / 16) columns each
  wire [1:0] last_column = (size_reg == 2'd3) ? 2'd3 : (size_reg == 2'd2) ? 2'd1 : 2'd0;
  wire [2:0] luma_last_row = (3'd1 << size_reg) - 3'd1;
  wire [2:0] last_row = chroma_reg ? {1'b0, last_column} : luma_last_row;
  wire row_end = (column_reg == last_column);
  wire last_step = busy_reg && chroma_reg && row_end && (row_reg == last_row);
  wire step = busy_reg;

  assign begin_request = go && !clear && (!busy_reg || last_step);
  assign release_buffer = last_step;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      busy_reg   <= 1'b0;
      chroma_reg <= 1'b0;
      row_reg    <= 3'd0;
      column_reg <= 2'd0;
    end else if (begin_request) begin
      busy_reg   <= 1'b1;
      chroma_reg <= 1'b0;
      row_reg    <= 3'd0;
      column_reg <= 2'd0;
    end else if (step) begin
      if (!row_end) begin
        column_reg <= column_reg + 2'd1;
      end else begin
        column_reg <= 2'd0;
        if (row_reg != last_row) begin
          row_reg <= row_reg + 3'd1;
        end else if (!chroma_reg) begin
          chroma_reg <= 1'b1;
          row_reg    <= 3'd0;
        end else begin
          busy_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (begin_request) begin
      size_reg        <= size;
      x_reg           <= x;
      y_reg           <= y;
      luma_word_reg   <= geom_luma_word;
      chroma_word_reg <= geom_chroma_word;
      luma_odd_reg    <= geom_luma_odd;
      chroma_odd_reg  <= geom_chroma_odd;
      frac_x_reg      <= mvx[2:0];
      frac_y_reg      <= mvy[2:0];
      score_reg       <= score;
      slot_reg        <= slot;
      buffer_reg      <= buffer;
    end
  end

  // Read the eight words from four rows of the step down, one per bank
  wire [6:0] first_word = chroma_reg ? chroma_word_reg : luma_word_reg;
  wire [6:0] start_word = first_word + {2'd0, row_reg, 2'd0};
  wire [ADDR_W-1:0] buffer_addr = {1'b0, buffer_reg, 3'd0} + {3'd0, buffer_reg, 1'b0} +
      (chroma_reg ? 6'd6 : 6'd0);

  wire [8*ADDR_W-1:0] raddr;
  genvar b;
  generate
    for (b = 0; b < 8; b = b + 1) begin : g_read
      wire [2:0] offset = b - start_word[2:0];
      wire [6:0] word = start_word + {4'd0, offset};
      wire [3:0] group = word[6:3] - first_word[6:3];
      assign raddr[ADDR_W*b+:ADDR_W] = buffer_addr + {3'd0, group[2:0]};
      wire unused_word = &{1'b0, word[2:0], group[3]};
    end
  endgenerate

  assign bank_re = {8{step}};
  assign bank_raddr = raddr;

  // Source block of the step: luma blocks by bank of their column, Cb and Cr side by side
  wire [2:0] src_row = chroma_reg ? {1'b0, y_reg[2:1]} + row_reg : y_reg + row_reg;
  wire [2:0] src_column = {1'b0, x_reg[2:1]} + {1'b0, column_reg};
  wire [ADDR_W-1:0] step_src_addr = chroma_reg ? {1'b1, src_row, src_column[1:0]} :
      {1'b0, src_row, src_column[1:0]};
  wire unused_src_column = &{1'b0, src_column[2]};

  // Step tags along the pipeline
  localparam integer TAG_SLOT = 0;
  localparam integer TAG_SCORE = 2;
  localparam integer TAG_FIRST = 3;
  localparam integer TAG_COLUMN = 4;
  localparam integer TAG_ROW = 6;
  localparam integer TAG_SMALL = 9;
  localparam integer TAG_CHROMA = 10;
  localparam integer TAG_FRAC_Y = 11;
  localparam integer TAG_FRAC_X = 14;
  localparam integer TAG_ODD = 17;
  localparam integer TAG_ROTATE = 18;
  localparam integer TAG_QUADRANT = 21;
  localparam integer TAG_SWAP = 23;
  localparam integer TAG_SRC = 24;
  localparam integer TAG_W = 30;

  wire [TAG_W-1:0] tag_in = {
    step_src_addr,
    size_reg == 2'd0 && x_reg[0],
    y_reg[0],
    x_reg[0],
    start_word[2:0],
    chroma_reg ? chroma_odd_reg : luma_odd_reg,
    frac_x_reg,
    frac_y_reg,
    chroma_reg,
    size_reg == 2'd0,
    row_reg,
    column_reg,
    !chroma_reg && row_reg == 3'd0 && column_reg == 2'd0,
    score_reg,
    slot_reg
  };

  reg [DEPTH*TAG_W-1:0] tag_pipe;
  reg [DEPTH:1] valid_pipe;
  reg [DEPTH:1] last_pipe;
  always @(posedge clk) begin
    tag_pipe <= {tag_pipe[(DEPTH-1)*TAG_W-1:0], tag_in};
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_pipe <= {DEPTH{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[DEPTH-1:1], step};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_pipe <= {DEPTH{1'b0}};
    end else begin
      last_pipe <= {last_pipe[DEPTH-1:1], last_step};
    end
  end

  // Tag fields by stage
  wire [TAG_W-1:0] tag_1 = tag_pipe[0+:TAG_W];
  wire [TAG_W-1:0] tag_2 = tag_pipe[TAG_W+:TAG_W];
  wire [TAG_W-1:0] tag_3 = tag_pipe[2*TAG_W+:TAG_W];
  wire [TAG_W-1:0] tag_7 = tag_pipe[6*TAG_W+:TAG_W];
  wire [TAG_W-1:0] tag_8 = tag_pipe[7*TAG_W+:TAG_W];
  wire [2:0] rotate_1 = tag_1[TAG_ROTATE+:3];
  wire [1:0] column_1 = tag_1[TAG_COLUMN+:2];
  wire       odd_2 = tag_2[TAG_ODD];
  wire [2:0] frac_x_2 = tag_2[TAG_FRAC_X+:3];
  wire [2:0] frac_y_2 = tag_2[TAG_FRAC_Y+:3];
  wire [2:0] frac_x_3 = tag_3[TAG_FRAC_X+:3];
  wire [2:0] frac_y_3 = tag_3[TAG_FRAC_Y+:3];

  // Take the step's column group of 24 samples from both rows of every bank word
  function [TILE_COLUMNS*SW-1:0] column_group;
    input [ROW_SAMPLES*SW-1:0] row;
    input [1:0] column;
    begin
      case (column)
        2'd0: column_group = row[0+:TILE_COLUMNS*SW];
        2'd1: column_group = row[16*SW+:TILE_COLUMNS*SW];
        2'd2: column_group = row[32*SW+:TILE_COLUMNS*SW];
        default: column_group = row[48*SW+:TILE_COLUMNS*SW];
      endcase
    end
  endfunction

  localparam integer GROUP_W = 2 * TILE_COLUMNS * SW;

  wire [8*GROUP_W-1:0] bank_groups;
  genvar w;
  genvar half;
  generate
    for (w = 0; w < 8; w = w + 1) begin : g_word
      for (half = 0; half < 2; half = half + 1) begin : g_half
        assign bank_groups[GROUP_W*w+TILE_COLUMNS*SW*half+:TILE_COLUMNS*SW] = column_group(
            bank_rdata[DATA_W*w+ROW_SAMPLES*SW*half+:ROW_SAMPLES*SW], column_1);
      end
    end
  endgenerate

  // Rotate the banks into footprint order, word w from bank rotate + w
  wire [8*GROUP_W-1:0] rotate_by_1 = rotate_1[0] ?
      {bank_groups[0+:GROUP_W], bank_groups[8*GROUP_W-1:GROUP_W]} : bank_groups;
  wire [8*GROUP_W-1:0] rotate_by_2 = rotate_1[1] ?
      {rotate_by_1[0+:2*GROUP_W], rotate_by_1[8*GROUP_W-1:2*GROUP_W]} : rotate_by_1;
  wire [8*GROUP_W-1:0] rotate_by_4 = rotate_1[2] ?
      {rotate_by_2[0+:4*GROUP_W], rotate_by_2[8*GROUP_W-1:4*GROUP_W]} : rotate_by_2;

  reg [16*TILE_COLUMNS*SW-1:0] rows_reg;
  always @(posedge clk) begin
    rows_reg <= rotate_by_4;
  end

  // Luma tiles A and B, eight samples apart
  wire [2559:0] tile_a;
  wire [2559:0] tile_b;
  genvar r;
  genvar c;
  generate
    for (r = 0; r < 16; r = r + 1) begin : g_tile
      assign tile_a[160*r+:160] = rows_reg[TILE_COLUMNS*SW*r+:160];
      assign tile_b[160*r+:160] = rows_reg[TILE_COLUMNS*SW*r+80+:160];
    end
  endgenerate

  // Chroma windows of 11x11, Cb in the even and Cr in the odd samples
  reg [1209:0] cb_window_reg;
  reg [1209:0] cr_window_reg;
  generate
    for (r = 0; r < 11; r = r + 1) begin : g_chroma_row
      for (c = 0; c < 11; c = c + 1) begin : g_chroma_column
        always @(posedge clk) begin
          cb_window_reg[SW*(11*r+c)+:SW] <= odd_2 ? rows_reg[SW*(TILE_COLUMNS*(r+1)+2*c)+:SW] :
              rows_reg[SW*(TILE_COLUMNS*r+2*c)+:SW];
          cr_window_reg[SW*(11*r+c)+:SW] <= odd_2 ? rows_reg[SW*(TILE_COLUMNS*(r+1)+2*c+1)+:SW] :
              rows_reg[SW*(TILE_COLUMNS*r+2*c+1)+:SW];
        end
      end
    end
  endgenerate

  wire unused_rows = &{1'b0, rows_reg[TILE_COLUMNS*SW*16-1:TILE_COLUMNS*SW*15]};
  wire unused_fracs = &{1'b0, frac_x_2[2], frac_y_2[2]};

  // Interpolate
  wire [639:0] luma_a;
  wire [639:0] luma_b;
  wire [639:0] cb;
  wire [639:0] cr;

  jv_fme_interp u_luma_a (
      .clk     (clk),
      .ten_bit (ten_bit),
      .tile    (tile_a),
      .offset_x(1'b0),
      .offset_y(odd_2),
      .frac_x  (frac_x_2[1:0]),
      .frac_y  (frac_y_2[1:0]),
      .pred    (luma_a)
  );

  jv_fme_interp u_luma_b (
      .clk     (clk),
      .ten_bit (ten_bit),
      .tile    (tile_b),
      .offset_x(1'b0),
      .offset_y(odd_2),
      .frac_x  (frac_x_2[1:0]),
      .frac_y  (frac_y_2[1:0]),
      .pred    (luma_b)
  );

  jv_fme_chroma u_cb (
      .clk    (clk),
      .ten_bit(ten_bit),
      .window (cb_window_reg),
      .frac_x (frac_x_3),
      .frac_y (frac_y_3),
      .pred   (cb)
  );

  jv_fme_chroma u_cr (
      .clk    (clk),
      .ten_bit(ten_bit),
      .window (cr_window_reg),
      .frac_x (frac_x_3),
      .frac_y (frac_y_3),
      .pred   (cr)
  );

  // Keep only the top-left 4x4 of the chroma of an 8x8 CU
  function [639:0] corner;
    input [639:0] block;
    integer n;
    begin
      corner = {640{1'b0}};
      for (n = 0; n < 64; n = n + 1) begin
        if ((n % 8) < 4 && (n / 8) < 4) begin
          corner[SW*n+:SW] = block[SW*n+:SW];
        end
      end
    end
  endfunction

  wire chroma_8 = tag_8[TAG_CHROMA];
  wire small_8 = tag_8[TAG_SMALL];
  assign out_pred_a = chroma_8 ? (small_8 ? corner(cb) : cb) : luma_a;
  assign out_pred_b = chroma_8 ? (small_8 ? corner(cr) : cr) : luma_b;

  assign src_re = valid_pipe[7] && tag_7[TAG_SCORE];
  assign src_addr = tag_7[TAG_SRC+:6];

  assign out_valid = valid_pipe[8];
  assign out_chroma = chroma_8;
  assign out_small = small_8;
  assign out_row = tag_8[TAG_ROW+:3];
  assign out_column = tag_8[TAG_COLUMN+:2];
  assign out_first = tag_8[TAG_FIRST];
  assign out_last = last_pipe[DEPTH];
  assign out_score = tag_8[TAG_SCORE];
  assign out_slot = tag_8[TAG_SLOT+:2];
  assign out_swap = tag_8[TAG_SWAP];
  assign out_quadrant = tag_8[TAG_QUADRANT+:2];

  wire unused_tags = &{1'b0, tag_pipe, tag_1, tag_3};

endmodule
