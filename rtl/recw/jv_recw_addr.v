// Reconstruction burst requests

`include "jv_defs.vh"

module jv_recw_addr (
    input wire clk,
    input wire rst_n,
    // The port keeps the name of the microarchitecture, a C++ word to Verilator
    // verilator lint_off SYMRSVDWORD
    input wire abort,
    // verilator lint_on SYMRSVDWORD

    // Picture parameters
    input wire                    ten_bit,
    input wire [  `JV_ADDR_W-1:0] luma_base,
    input wire [  `JV_ADDR_W-1:0] chroma_base,
    input wire [`JV_STRIDE_W-1:0] luma_stride,
    input wire [`JV_STRIDE_W-1:0] chroma_stride,

    // CTU to write
    input  wire                      start,
    input  wire                      start_slot,
    input  wire [`JV_CTU_COL_W-1:0]  start_col,
    input  wire [`JV_CTU_ROW_W-1:0]  start_row,
    input  wire [               6:0] start_width,
    input  wire [               6:0] start_height,
    output wire                      ready,

    // Burst request of the rec_ client
    output wire                  aw_valid,
    input  wire                  aw_ready,
    output wire [`JV_ADDR_W-1:0] aw_addr,
    output wire [           3:0] aw_len,

    // Burst entry for the data side, and the last burst of the CTU
    output wire        burst_slot,
    output wire        burst_chroma,
    output wire [ 5:0] burst_y,
    output wire [ 1:0] burst_beat,
    output wire [ 1:0] burst_len_m1,
    output wire        burst_final,
    input  wire        queue_room,
    output wire        busy
);

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_SCALE = 2'd1;
  localparam [1:0] STATE_ORIGIN = 2'd2;
  localparam [1:0] STATE_WALK = 2'd3;
  localparam integer PRODUCT_W = `JV_CTU_ROW_W + `JV_STRIDE_W;

  reg  [                 1:0] state_reg;
  reg                         slot_reg;
  reg  [   `JV_CTU_COL_W-1:0] col_reg;
  reg  [   `JV_CTU_ROW_W-1:0] row_reg;
  reg  [                 2:0] beats_reg;
  reg  [                 5:0] luma_rows_m1_reg;
  reg  [                 4:0] chroma_rows_m1_reg;
  reg  [       PRODUCT_W-1:0] luma_product_reg;
  reg  [       PRODUCT_W-1:0] chroma_product_reg;
  reg  [      `JV_ADDR_W-1:0] chroma_origin_reg;
  reg  [      `JV_ADDR_W-1:0] row_addr_reg;
  reg  [      `JV_ADDR_W-1:0] cursor_reg;
  reg                         chroma_reg;
  reg  [                 5:0] y_reg;
  reg  [                 2:0] beat_reg;

  reg                         aw_valid_reg;
  reg  [      `JV_ADDR_W-1:0] aw_addr_reg;
  reg  [                 1:0] aw_len_reg;
  reg                         aw_slot_reg;
  reg                         aw_chroma_reg;
  reg  [                 5:0] aw_y_reg;
  reg  [                 1:0] aw_beat_reg;
  reg                         aw_final_reg;

  // Row length in beats
  wire [                 7:0] row_bytes = ten_bit ? {start_width, 1'b0} : {1'b0, start_width};
  wire [                 2:0] row_beats = row_bytes[7:5] + {2'b00, row_bytes[4:0] != 5'd0};
  wire [                12:0] col_offset = ten_bit ? {col_reg, 7'd0} : {1'b0, col_reg, 6'd0};

  // Cut the row at the next 4 KB boundary
  wire [                 7:0] to_boundary = 8'd128 - {1'b0, cursor_reg[11:5]};
  wire [                 2:0] beats_left = beats_reg - beat_reg;
  wire [                 2:0] length = (to_boundary < {5'd0, beats_left}) ? to_boundary[2:0] : beats_left;
  wire                        row_end = beat_reg + length == beats_reg;
  wire [                 5:0] rows_m1 = chroma_reg ? {1'b0, chroma_rows_m1_reg} : luma_rows_m1_reg;
  wire                        plane_end = row_end && y_reg == rows_m1;
  wire                        final_burst = plane_end && chroma_reg;
  wire [`JV_STRIDE_W-1:0]     stride = chroma_reg ? chroma_stride : luma_stride;
  wire [      `JV_ADDR_W-1:0] next_row_addr = row_addr_reg + {{(`JV_ADDR_W - `JV_STRIDE_W) {1'b0}}, stride};

  wire out_free = !aw_valid_reg || aw_ready;
  wire load = state_reg == STATE_WALK && out_free && queue_room && !abort;

  // Walk the rows of both planes
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (start && !abort) begin
            state_reg <= STATE_SCALE;
          end
        end
        STATE_SCALE: begin
          state_reg <= abort ? STATE_IDLE : STATE_ORIGIN;
        end
        STATE_ORIGIN: begin
          state_reg <= abort ? STATE_IDLE : STATE_WALK;
        end
        default: begin
          if (abort || (load && final_burst)) begin
            state_reg <= STATE_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_IDLE && start) begin
      slot_reg           <= start_slot;
      col_reg            <= start_col;
      row_reg            <= start_row;
      beats_reg          <= row_beats;
      luma_rows_m1_reg   <= start_height[5:0] - 1'b1;
      chroma_rows_m1_reg <= start_height[5:1] - 1'b1;
    end

    // Scale the CTU row by the strides
    if (state_reg == STATE_SCALE) begin
      luma_product_reg   <= row_reg * luma_stride;
      chroma_product_reg <= row_reg * chroma_stride;
    end

    // Add the CTU origin of both planes
    if (state_reg == STATE_ORIGIN) begin
      row_addr_reg      <= luma_base + {12'd0, luma_product_reg, 6'd0} + {27'd0, col_offset};
      cursor_reg        <= luma_base + {12'd0, luma_product_reg, 6'd0} + {27'd0, col_offset};
      chroma_origin_reg <= chroma_base + {13'd0, chroma_product_reg, 5'd0} + {27'd0, col_offset};
      chroma_reg        <= 1'b0;
      y_reg             <= 6'd0;
      beat_reg          <= 3'd0;
    end

    // Step to the next burst
    if (load) begin
      if (plane_end) begin
        chroma_reg   <= 1'b1;
        y_reg        <= 6'd0;
        beat_reg     <= 3'd0;
        row_addr_reg <= chroma_origin_reg;
        cursor_reg   <= chroma_origin_reg;
      end else if (row_end) begin
        y_reg        <= y_reg + 1'b1;
        beat_reg     <= 3'd0;
        row_addr_reg <= next_row_addr;
        cursor_reg   <= next_row_addr;
      end else begin
        beat_reg   <= beat_reg + length;
        cursor_reg <= cursor_reg + {32'd0, length, 5'd0};
      end
    end
  end

  // Hold the request until it is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
    end else if (load) begin
      aw_valid_reg <= 1'b1;
    end else if (aw_ready) begin
      aw_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      aw_addr_reg   <= cursor_reg;
      aw_len_reg    <= length[1:0] - 1'b1;
      aw_slot_reg   <= slot_reg;
      aw_chroma_reg <= chroma_reg;
      aw_y_reg      <= y_reg;
      aw_beat_reg   <= beat_reg[1:0];
      aw_final_reg  <= final_burst;
    end
  end

  wire unused_height = start_height[6];

  assign ready        = state_reg == STATE_IDLE;
  assign aw_valid     = aw_valid_reg;
  assign aw_addr      = aw_addr_reg;
  assign aw_len       = {2'b00, aw_len_reg};
  assign burst_slot   = aw_slot_reg;
  assign burst_chroma = aw_chroma_reg;
  assign burst_y      = aw_y_reg;
  assign burst_beat   = aw_beat_reg;
  assign burst_len_m1 = aw_len_reg;
  assign burst_final  = aw_final_reg;
  assign busy         = state_reg != STATE_IDLE || aw_valid_reg;

endmodule
