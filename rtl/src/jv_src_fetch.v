// Source burst requests

`include "jv_defs.vh"

module jv_src_fetch (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    start,
    input  wire                    stop,
    input  wire                    ten_bit,
    input  wire [             5:0] col,
    input  wire [             5:0] row,
    input  wire [             5:0] height_last,
    input  wire [             7:0] first_beat,
    input  wire [             7:0] last_beat,
    input  wire [  `JV_ADDR_W-1:0] luma_base,
    input  wire [  `JV_ADDR_W-1:0] chroma_base,
    input  wire [`JV_STRIDE_W-1:0] luma_stride,
    input  wire [`JV_STRIDE_W-1:0] chroma_stride,
    output wire                    ar_valid,
    input  wire                    ar_ready,
    output wire [  `JV_ADDR_W-1:0] ar_addr,
    output wire [             3:0] ar_len,
    output wire                    busy
);

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_MULTIPLY = 3'd1;
  localparam [2:0] STATE_ADD = 3'd2;
  localparam [2:0] STATE_CALC = 3'd3;
  localparam [2:0] STATE_ISSUE = 3'd4;

  localparam [1:0] REGION_LUMA_ABOVE = 2'd0;
  localparam [1:0] REGION_CHROMA_ABOVE = 2'd1;
  localparam [1:0] REGION_LUMA = 2'd2;
  localparam [1:0] REGION_CHROMA = 2'd3;

  reg  [           2:0] state_reg;
  reg  [           1:0] region_reg;
  reg  [           5:0] line_reg;
  reg  [           7:0] beat_reg;
  reg  [          27:0] luma_offset_reg;
  reg  [          26:0] chroma_offset_reg;
  reg  [`JV_ADDR_W-1:0] luma_line_reg;
  reg  [`JV_ADDR_W-1:0] chroma_line_reg;
  reg  [`JV_ADDR_W-1:0] ar_addr_reg;
  reg  [           4:0] ar_beats_reg;

  // Beat positions of the lines
  wire [           7:0] line_beats = ten_bit ? 8'd4 : 8'd2;
  wire                  first_col = col == 6'd0;
  wire                  first_row = row == 6'd0;
  wire [           7:0] above_first = first_col ? first_beat : first_beat - 8'd1;
  wire [           7:0] above_last = first_beat + {line_beats[6:0], 1'b0} - 8'd1;
  wire [           7:0] body_last = first_beat + line_beats - 8'd1;
  wire                  above = !region_reg[1];
  wire [           7:0] line_last_beat = above ? above_last : body_last;
  wire [           7:0] end_beat = (line_last_beat < last_beat) ? line_last_beat : last_beat;

  // Rows above the CTU, clamped to the first picture line
  wire [          11:0] luma_above_row = first_row ? 12'd0 : {row, 6'd0} - 12'd1;
  wire [          10:0] chroma_above_row = first_row ? 11'd0 : {row, 5'd0} - 11'd1;

  // Build a burst from the current beat to the last beat of the line inside the picture
  wire                  at_luma = !region_reg[0];
  wire [`JV_ADDR_W-1:0] line_addr = at_luma ? luma_line_reg : chroma_line_reg;
  wire [`JV_ADDR_W-1:0] burst_addr = line_addr + {{(`JV_ADDR_W - 13) {1'b0}}, beat_reg, 5'd0};
  wire [           7:0] run_beats = end_beat - beat_reg + 8'd1;
  wire [           7:0] page_beats = 8'd128 - {1'b0, burst_addr[11:5]};
  wire [           7:0] burst_beats = (run_beats < page_beats) ? run_beats : page_beats;

  wire                  unused_beats = &{1'b0, burst_beats[7:5]};
  wire                  issued = state_reg == STATE_ISSUE && ar_ready;
  wire [           7:0] next_beat = beat_reg + {3'd0, ar_beats_reg};
  wire                  line_done = next_beat > end_beat;
  wire                  last_line = region_reg == REGION_CHROMA && line_reg == {1'b0, height_last[5:1]};

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (start && !stop) begin
            state_reg <= STATE_MULTIPLY;
          end
        end
        STATE_MULTIPLY: begin
          state_reg <= stop ? STATE_IDLE : STATE_ADD;
        end
        STATE_ADD: begin
          state_reg <= stop ? STATE_IDLE : STATE_CALC;
        end
        STATE_CALC: begin
          state_reg <= stop ? STATE_IDLE : STATE_ISSUE;
        end
        STATE_ISSUE: begin
          if (ar_ready) begin
            state_reg <= (stop || (line_done && last_line)) ? STATE_IDLE : STATE_CALC;
          end
        end
        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  // Offsets of the above rows
  always @(posedge clk) begin
    if (state_reg == STATE_MULTIPLY) begin
      luma_offset_reg   <= luma_above_row * luma_stride;
      chroma_offset_reg <= chroma_above_row * chroma_stride;
    end
  end

  // Walk the lines inside the picture: luma above, CbCr above, luma lines, CbCr lines
  always @(posedge clk) begin
    if (state_reg == STATE_ADD) begin
      region_reg      <= REGION_LUMA_ABOVE;
      line_reg        <= 6'd0;
      beat_reg        <= above_first;
      luma_line_reg   <= luma_base + {{(`JV_ADDR_W - 28) {1'b0}}, luma_offset_reg};
      chroma_line_reg <= chroma_base + {{(`JV_ADDR_W - 27) {1'b0}}, chroma_offset_reg};
    end else if (issued) begin
      if (!line_done) begin
        beat_reg <= next_beat;
      end else begin
        case (region_reg)
          REGION_LUMA_ABOVE: begin
            region_reg <= REGION_CHROMA_ABOVE;
            beat_reg   <= above_first;
            if (!first_row) begin
              luma_line_reg <= luma_line_reg + {{(`JV_ADDR_W - `JV_STRIDE_W) {1'b0}}, luma_stride};
            end
          end
          REGION_CHROMA_ABOVE: begin
            region_reg <= REGION_LUMA;
            beat_reg   <= first_beat;
            if (!first_row) begin
              chroma_line_reg <= chroma_line_reg + {{(`JV_ADDR_W - `JV_STRIDE_W) {1'b0}}, chroma_stride};
            end
          end
          REGION_LUMA: begin
            beat_reg      <= first_beat;
            luma_line_reg <= luma_line_reg + {{(`JV_ADDR_W - `JV_STRIDE_W) {1'b0}}, luma_stride};
            if (line_reg == height_last) begin
              region_reg <= REGION_CHROMA;
              line_reg   <= 6'd0;
            end else begin
              line_reg <= line_reg + 6'd1;
            end
          end
          default: begin
            beat_reg        <= first_beat;
            line_reg        <= line_reg + 6'd1;
            chroma_line_reg <= chroma_line_reg + {{(`JV_ADDR_W - `JV_STRIDE_W) {1'b0}}, chroma_stride};
          end
        endcase
      end
    end
  end

  // Register the burst
  always @(posedge clk) begin
    if (state_reg == STATE_CALC) begin
      ar_addr_reg  <= burst_addr;
      ar_beats_reg <= burst_beats[4:0];
    end
  end

  assign ar_valid = state_reg == STATE_ISSUE;
  assign ar_addr  = ar_addr_reg;
  assign ar_len   = ar_beats_reg[3:0] - 4'd1;
  assign busy     = state_reg != STATE_IDLE;

endmodule
