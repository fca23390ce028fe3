// Vertical edge padding of filled columns

`include "jv_defs.vh"

module jv_refc_pad (
    input wire clk,
    input wire rst_n,

    // Picture
    input wire                     aborting,
    input wire                     pic_start,
    input wire [    `JV_DIM_W-1:0] pic_width,
    input wire [    `JV_DIM_W-1:0] pic_height,
    input wire                     pic_ten_bit,
    input wire [`JV_CTU_COL_W-1:0] last_col,

    // Columns whose rows have all arrived
    input wire column_arrived,

    // Reader 0 of the store, free when the fill does not write
    input  wire [`JV_WIN_PHASE_W:0] turn,
    input  wire                     fill_write,
    output wire                     pad_rd_en,
    output wire [              3:0] pad_slot,
    output wire                     pad_chroma,
    output wire [`JV_WIN_WORD_W-1:0] pad_word,
    input  wire [`JV_WIN_PAIR_W-1:0] pad_rdata,
    output wire                     pad_wr_en,
    output wire [`JV_WIN_PAIR_W-1:0] pad_wr_data,
    output wire                     pad_dec_wr_en,
    output wire [              5:0] pad_dec_wr_row,
    output wire [            179:0] pad_dec_wr_data,

    // Filled columns
    output wire [`JV_CTU_ROW_W-1:0] done_row,
    output wire [`JV_CTU_COL_W-1:0] done_col,
    output wire                     column_filled,
    output wire                     idle
);

  localparam SAMPLE_W = `JV_SAMPLE_W;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_SELECT = 3'd1;
  localparam [2:0] STATE_READ = 3'd2;
  localparam [2:0] STATE_CAPTURE = 3'd3;
  localparam [2:0] STATE_PREPARE = 3'd4;
  localparam [2:0] STATE_WRITE = 3'd5;
  localparam [2:0] STATE_FINISH = 3'd6;

  localparam [1:0] SEGMENT_LUMA_TOP = 2'd0;
  localparam [1:0] SEGMENT_LUMA_BOTTOM = 2'd1;
  localparam [1:0] SEGMENT_CHROMA_TOP = 2'd2;
  localparam [1:0] SEGMENT_CHROMA_BOTTOM = 2'd3;

  reg  [              2:0] state_reg;
  reg  [              1:0] segment_reg;
  reg  [`JV_CTU_ROW_W-1:0] row_reg;
  reg  [`JV_CTU_COL_W-1:0] col_reg;
  reg  [              3:0] slot_reg;
  reg  [              3:0] waiting_reg;
  reg  [              6:0] word_reg;
  reg  [              5:0] dec_row_reg;
  reg  [            639:0] edge_row_reg;
  reg  [            179:0] dec_value_reg;

  wire [              7:0] luma_last_k;
  wire [              7:0] chroma_last_k;
  wire [    `JV_DIM_W-1:0] unused_luma_first_y;
  wire [    `JV_DIM_W-1:0] unused_chroma_first_y;
  wire [              7:0] unused_luma_rows;
  wire [              7:0] unused_luma_first_k;
  wire [              7:0] unused_chroma_rows;
  wire [              7:0] unused_chroma_first_k;
  wire [              6:0] unused_inside_width;
  wire [              2:0] unused_beats;

  jv_refc_geom u_geom (
      .row           (row_reg),
      .col           (col_reg),
      .width         (pic_width),
      .height        (pic_height),
      .ten_bit       (pic_ten_bit),
      .luma_first_y  (unused_luma_first_y),
      .luma_rows     (unused_luma_rows),
      .luma_first_k  (unused_luma_first_k),
      .luma_last_k   (luma_last_k),
      .chroma_first_y(unused_chroma_first_y),
      .chroma_rows   (unused_chroma_rows),
      .chroma_first_k(unused_chroma_first_k),
      .chroma_last_k (chroma_last_k),
      .inside_width  (unused_inside_width),
      .beats         (unused_beats)
  );

  // Bound the segment by its edge row, the rows it fills and the decimated rows it fills
  wire       top = row_reg == {`JV_CTU_ROW_W{1'b0}};
  reg        segment_on;
  reg  [7:0] edge_k;
  reg  [7:0] first_k;
  reg  [7:0] last_k;
  reg        chroma;
  reg        dec_on;
  reg  [5:0] dec_first;
  always @(*) begin
    segment_on = 1'b0;
    edge_k = 8'd0;
    first_k = 8'd0;
    last_k = 8'd0;
    chroma = 1'b0;
    dec_on = 1'b0;
    dec_first = 6'd0;
    case (segment_reg)
      SEGMENT_LUMA_TOP: begin
        segment_on = top;
        edge_k = 8'd51;
        last_k = 8'd50;
        dec_on = 1'b1;
      end
      SEGMENT_LUMA_BOTTOM: begin
        segment_on = luma_last_k < 8'd165;
        edge_k = luma_last_k;
        first_k = luma_last_k + 8'd1;
        last_k = 8'd165;
        dec_on = luma_last_k < 8'd162;
        dec_first = luma_last_k[7:2];
      end
      SEGMENT_CHROMA_TOP: begin
        segment_on = top;
        edge_k = 8'd25;
        last_k = 8'd24;
        chroma = 1'b1;
      end
      default: begin
        segment_on = chroma_last_k < 8'd81;
        edge_k = chroma_last_k;
        first_k = chroma_last_k + 8'd1;
        last_k = 8'd81;
        chroma = 1'b1;
      end
    endcase
  end

  // Cover the segment in whole words of two copies of the edge row
  wire [6:0] first_word = first_k[7:1];
  wire [6:0] last_word = last_k[7:1];
  wire [5:0] dec_last = (segment_reg == SEGMENT_LUMA_TOP) ? 6'd11 : 6'd39;
  wire       rows_left = word_reg <= last_word;
  wire       dec_left = dec_on && (dec_row_reg <= dec_last);
  wire       last_segment = segment_reg == SEGMENT_CHROMA_BOTTOM;
  wire       unused_bounds = &{1'b0, first_k[0], last_k[0]};

  // Use reader 0 only in its own bank, in a fill frame and when the fill does not write
  wire       free = !turn[`JV_WIN_PHASE_W] && !fill_write;
  wire       edge_turn = free && (edge_k[3:1] == turn[`JV_WIN_PHASE_W-1:0]);
  wire       word_turn = free && rows_left && (word_reg[2:0] == turn[`JV_WIN_PHASE_W-1:0]);

  // Sequence the segments of each arrived column
  always @(posedge clk) begin
    if (!rst_n || aborting || pic_start) begin
      state_reg <= STATE_IDLE;
      segment_reg <= SEGMENT_LUMA_TOP;
      row_reg <= {`JV_CTU_ROW_W{1'b0}};
      col_reg <= {`JV_CTU_COL_W{1'b0}};
      slot_reg <= 4'd0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (waiting_reg != 4'd0) begin
            state_reg   <= STATE_SELECT;
            segment_reg <= SEGMENT_LUMA_TOP;
          end
        end
        STATE_SELECT: begin
          if (segment_on) begin
            state_reg <= STATE_READ;
          end else if (last_segment) begin
            state_reg <= STATE_FINISH;
          end else begin
            segment_reg <= segment_reg + 2'd1;
          end
        end
        STATE_READ: begin
          if (edge_turn) begin
            state_reg <= STATE_CAPTURE;
          end
        end
        STATE_CAPTURE: begin
          state_reg <= STATE_PREPARE;
        end
        STATE_PREPARE: begin
          state_reg <= STATE_WRITE;
        end
        STATE_WRITE: begin
          if (!rows_left && !dec_left) begin
            if (last_segment) begin
              state_reg <= STATE_FINISH;
            end else begin
              state_reg   <= STATE_SELECT;
              segment_reg <= segment_reg + 2'd1;
            end
          end
        end
        default: begin
          state_reg <= STATE_IDLE;
          slot_reg  <= (slot_reg == 4'd11) ? 4'd0 : slot_reg + 4'd1;
          if (col_reg == last_col) begin
            col_reg <= {`JV_CTU_COL_W{1'b0}};
            row_reg <= row_reg + 1'b1;
          end else begin
            col_reg <= col_reg + 1'b1;
          end
        end
      endcase
    end
  end

  // Count the columns that wait for padding
  wire finish = state_reg == STATE_FINISH;
  always @(posedge clk) begin
    if (!rst_n || aborting || pic_start) begin
      waiting_reg <= 4'd0;
    end else begin
      waiting_reg <= waiting_reg + {3'd0, column_arrived} - {3'd0, finish};
    end
  end

  // Step through the rows of the segment
  always @(posedge clk) begin
    if (state_reg == STATE_PREPARE) begin
      word_reg <= first_word;
      dec_row_reg <= dec_first;
    end else if (state_reg == STATE_WRITE) begin
      if (word_turn) begin
        word_reg <= word_reg + 7'd1;
      end
      if (dec_left) begin
        dec_row_reg <= dec_row_reg + 6'd1;
      end
    end
  end

  // Decimate the edge row as four equal rows
  reg [179:0] dec_value;
  reg [11:0] edge_sum;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < 16; lane = lane + 1) begin
      edge_sum = {2'b00, edge_row_reg[(4*lane)*SAMPLE_W+:SAMPLE_W]} +
          {2'b00, edge_row_reg[(4*lane+1)*SAMPLE_W+:SAMPLE_W]} +
          {2'b00, edge_row_reg[(4*lane+2)*SAMPLE_W+:SAMPLE_W]} +
          {2'b00, edge_row_reg[(4*lane+3)*SAMPLE_W+:SAMPLE_W]} + 12'd2;
      dec_value[lane*SAMPLE_W+:SAMPLE_W] = edge_sum[11:2];
    end
    dec_value[16*SAMPLE_W+:SAMPLE_W] = edge_row_reg[0+:SAMPLE_W];
    dec_value[17*SAMPLE_W+:SAMPLE_W] = edge_row_reg[63*SAMPLE_W+:SAMPLE_W];
  end

  wire unused_edge_sum = &{1'b0, edge_sum[1:0]};

  always @(posedge clk) begin
    if (state_reg == STATE_CAPTURE) begin
      edge_row_reg <= edge_k[0] ? pad_rdata[640+:640] : pad_rdata[0+:640];
    end
    if (state_reg == STATE_PREPARE) begin
      dec_value_reg <= dec_value;
    end
  end

  assign pad_rd_en       = (state_reg == STATE_READ) && edge_turn;
  assign pad_slot        = slot_reg;
  assign pad_chroma      = chroma;
  assign pad_word        = (state_reg == STATE_WRITE) ? word_reg : edge_k[7:1];
  assign pad_wr_en       = (state_reg == STATE_WRITE) && word_turn;
  assign pad_wr_data     = {edge_row_reg, edge_row_reg};
  assign pad_dec_wr_en   = (state_reg == STATE_WRITE) && dec_left;
  assign pad_dec_wr_row  = dec_row_reg;
  assign pad_dec_wr_data = dec_value_reg;
  assign done_row        = row_reg;
  assign done_col        = col_reg;
  assign column_filled   = finish;
  assign idle            = (state_reg == STATE_IDLE) && (waiting_reg == 4'd0);

endmodule
