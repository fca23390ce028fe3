// Reference column fetch

`include "jv_defs.vh"

module jv_refc_fetch (
    input wire clk,
    input wire rst_n,

    // Picture
    input wire                     aborting,
    input wire                     pic_start,
    input wire                     pic_inter,
    input wire [    `JV_DIM_W-1:0] pic_width,
    input wire [    `JV_DIM_W-1:0] pic_height,
    input wire                     pic_ten_bit,
    input wire [   `JV_ADDR_W-1:0] pic_ref_luma,
    input wire [   `JV_ADDR_W-1:0] pic_ref_chroma,
    input wire [ `JV_STRIDE_W-1:0] pic_ref_luma_stride,
    input wire [ `JV_STRIDE_W-1:0] pic_ref_chroma_stride,
    input wire [`JV_CTU_COL_W-1:0] last_col,
    input wire [`JV_CTU_ROW_W-1:0] last_row,

    // Reference progress
    input wire [`JV_CTU_ROW_W:0] ref_rows,
    input wire                   ref_last,
    input wire                   pic_ref_complete,

    // Slot room and column starts
    input  wire room,
    output wire column_start,

    // AXI read client
    output wire                  ar_valid,
    input  wire                  ar_ready,
    output wire [`JV_ADDR_W-1:0] ar_addr,
    output wire [           3:0] ar_len,
    input  wire                  r_valid,
    input  wire                  r_last,
    output wire                  idle
);

  localparam AW = `JV_ADDR_W;
  localparam DW = `JV_DIM_W;
  localparam SW = `JV_STRIDE_W;
  localparam CW = `JV_CTU_COL_W;
  localparam RW = `JV_CTU_ROW_W;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_MULTIPLY = 2'd1;
  localparam [1:0] STATE_ADD = 2'd2;
  localparam [1:0] STATE_ISSUE = 2'd3;

  reg  [      1:0] state_reg;
  reg              active_reg;
  reg  [   RW-1:0] row_reg;
  reg  [   CW-1:0] col_reg;
  reg              chroma_reg;
  reg  [      7:0] rows_left_reg;
  reg  [      7:0] chroma_rows_reg;
  reg  [      2:0] beats_reg;
  reg  [      2:0] beat_done_reg;
  reg  [   DW-1:0] luma_first_reg;
  reg  [   DW-1:0] chroma_first_reg;
  reg  [DW+SW-1:0] luma_offset_reg;
  reg  [DW+SW-1:0] chroma_offset_reg;
  reg  [   AW-1:0] row_addr_reg;
  reg  [   AW-1:0] chroma_addr_reg;
  reg  [   AW-1:0] burst_addr_reg;
  reg              ar_valid_reg;
  reg  [   AW-1:0] ar_addr_reg;
  reg  [      3:0] ar_len_reg;
  reg  [      9:0] outstanding_reg;

  wire [   DW-1:0] luma_first_y;
  wire [      7:0] luma_rows;
  wire [   DW-1:0] chroma_first_y;
  wire [      7:0] chroma_rows;
  wire [      2:0] beats;
  wire [      7:0] unused_luma_first_k;
  wire [      7:0] unused_luma_last_k;
  wire [      7:0] unused_chroma_first_k;
  wire [      7:0] unused_chroma_last_k;
  wire [      6:0] unused_inside_width;

  jv_refc_geom u_geom (
      .row           (row_reg),
      .col           (col_reg),
      .width         (pic_width),
      .height        (pic_height),
      .ten_bit       (pic_ten_bit),
      .luma_first_y  (luma_first_y),
      .luma_rows     (luma_rows),
      .luma_first_k  (unused_luma_first_k),
      .luma_last_k   (unused_luma_last_k),
      .chroma_first_y(chroma_first_y),
      .chroma_rows   (chroma_rows),
      .chroma_first_k(unused_chroma_first_k),
      .chroma_last_k (unused_chroma_last_k),
      .inside_width  (unused_inside_width),
      .beats         (beats)
  );

  // Check the reference rows that the column covers
  wire [     RW:0] rows_needed = ({1'b0, row_reg} + 7'd2 < {1'b0, last_row} + 7'd1) ?
      {1'b0, row_reg} + 7'd2 : {1'b0, last_row} + 7'd1;
  wire reference_ready = pic_ref_complete || ref_last || (ref_rows >= rows_needed);
  wire start = (state_reg == STATE_IDLE) && active_reg && !aborting && room && reference_ready;

  // Cut the next burst of the row at the 4 KB boundary
  wire slot_free = !ar_valid_reg || ar_ready;
  wire [2:0] remaining = beats_reg - beat_done_reg;
  wire [7:0] to_boundary = 8'd128 - {1'b0, burst_addr_reg[11:5]};
  wire [2:0] burst_beats = ({5'd0, remaining} <= to_boundary) ? remaining : to_boundary[2:0];
  wire issue = (state_reg == STATE_ISSUE) && slot_free && !aborting;
  wire row_end = burst_beats == remaining;
  wire plane_end = row_end && (rows_left_reg == 8'd1);
  wire [SW-1:0] stride = chroma_reg ? pic_ref_chroma_stride : pic_ref_luma_stride;
  wire [AW-1:0] next_row_addr = row_addr_reg + {{(AW - SW) {1'b0}}, stride};
  wire [     AW-1:0] column_offset = pic_ten_bit ? {{(AW - CW - 7) {1'b0}}, col_reg, 7'd0} :
      {{(AW - CW - 6) {1'b0}}, col_reg, 6'd0};
  wire last_column = (col_reg == last_col) && (row_reg == last_row);

  // Sequence the columns
  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      state_reg <= STATE_IDLE;
      active_reg <= 1'b0;
      row_reg <= {RW{1'b0}};
      col_reg <= {CW{1'b0}};
      chroma_reg <= 1'b0;
      rows_left_reg <= 8'd0;
      beat_done_reg <= 3'd0;
    end else if (pic_start) begin
      state_reg <= STATE_IDLE;
      active_reg <= pic_inter;
      row_reg <= {RW{1'b0}};
      col_reg <= {CW{1'b0}};
      chroma_reg <= 1'b0;
      rows_left_reg <= 8'd0;
      beat_done_reg <= 3'd0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (start) begin
            state_reg <= STATE_MULTIPLY;
          end
        end
        STATE_MULTIPLY: begin
          state_reg <= STATE_ADD;
        end
        STATE_ADD: begin
          state_reg <= STATE_ISSUE;
          chroma_reg <= 1'b0;
          rows_left_reg <= luma_rows;
          beat_done_reg <= 3'd0;
        end
        default: begin
          if (issue) begin
            if (!row_end) begin
              beat_done_reg <= beat_done_reg + burst_beats;
            end else begin
              beat_done_reg <= 3'd0;
              rows_left_reg <= rows_left_reg - 8'd1;
              if (plane_end && !chroma_reg) begin
                chroma_reg <= 1'b1;
                rows_left_reg <= chroma_rows_reg;
              end else if (plane_end) begin
                state_reg  <= STATE_IDLE;
                chroma_reg <= 1'b0;
                if (last_column) begin
                  active_reg <= 1'b0;
                end
                if (col_reg == last_col) begin
                  col_reg <= {CW{1'b0}};
                  row_reg <= row_reg + 1'b1;
                end else begin
                  col_reg <= col_reg + 1'b1;
                end
              end
            end
          end
        end
      endcase
    end
  end

  // Form the plane addresses
  always @(posedge clk) begin
    if (start) begin
      luma_first_reg <= luma_first_y;
      chroma_first_reg <= chroma_first_y;
      chroma_rows_reg <= chroma_rows;
      beats_reg <= beats;
    end
    if (state_reg == STATE_MULTIPLY) begin
      luma_offset_reg   <= luma_first_reg * pic_ref_luma_stride;
      chroma_offset_reg <= chroma_first_reg * pic_ref_chroma_stride;
    end
    if (state_reg == STATE_ADD) begin
      row_addr_reg <= pic_ref_luma + {{(AW - DW - SW) {1'b0}}, luma_offset_reg} + column_offset;
      burst_addr_reg <= pic_ref_luma + {{(AW - DW - SW) {1'b0}}, luma_offset_reg} + column_offset;
      chroma_addr_reg <= pic_ref_chroma + {{(AW - DW - SW) {1'b0}}, chroma_offset_reg} + column_offset;
    end else if (issue && plane_end && !chroma_reg) begin
      row_addr_reg   <= chroma_addr_reg;
      burst_addr_reg <= chroma_addr_reg;
    end else if (issue && row_end) begin
      row_addr_reg   <= next_row_addr;
      burst_addr_reg <= next_row_addr;
    end else if (issue) begin
      burst_addr_reg <= burst_addr_reg + {{(AW - 8) {1'b0}}, burst_beats, 5'd0};
    end
  end

  // Present the bursts, holding each until accepted
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
    end else if (issue) begin
      ar_valid_reg <= 1'b1;
    end else if (ar_ready) begin
      ar_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      ar_addr_reg <= burst_addr_reg;
      ar_len_reg  <= {1'b0, burst_beats} - 4'd1;
    end
  end

  // Count the bursts in flight
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 10'd0;
    end else begin
      outstanding_reg <= outstanding_reg + {9'd0, ar_valid_reg && ar_ready} - {9'd0, r_valid && r_last};
    end
  end

  assign column_start = start;
  assign ar_valid     = ar_valid_reg;
  assign ar_addr      = ar_addr_reg;
  assign ar_len       = ar_len_reg;
  assign idle         = (outstanding_reg == 10'd0) && !ar_valid_reg && (state_reg == STATE_IDLE);

endmodule
