// Prediction requests and fill of the prediction copies

`include "jv_defs.vh"

module jv_md_fill (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        flush,
    input  wire                        start,

    // Inter evaluations in issue order
    input  wire                        eval_push,
    input  wire [`JV_MD_EVAL_W-1:0]    eval_data,
    output wire                        eval_full,

    // Sample requests to the prediction service
    output wire                        req_valid,
    input  wire                        req_ready,
    output wire [`JV_PRED_POS_W-1:0]   req_x,
    output wire [`JV_PRED_POS_W-1:0]   req_y,
    output wire [`JV_PRED_SIZE_W-1:0]  req_size,
    output wire [`JV_PRED_MVX_W-1:0]   req_mvx,
    output wire [`JV_PRED_MVY_W-1:0]   req_mvy,

    // Result slots
    input  wire                        pred_valid,
    input  wire                        pred_slot,
    output wire                        pred_rd_en,
    output wire                        pred_rd_slot,
    output wire [`JV_PRED_PLANE_W-1:0] pred_rd_plane,
    output wire [2:0]                  pred_rd_block_x,
    output wire [2:0]                  pred_rd_block_y,
    input  wire [`JV_PRED_DATA_W-1:0]  pred_rd_data,
    output wire                        pred_release,

    // Prediction copies, written in the source store's layout
    output wire [7:0]                  copy_wr_en,
    output wire [6:0]                  copy_wr_addr,
    output wire [1279:0]               copy_wr_data,

    // Predictions filled, and the units of each prediction whose last reader has issued its residual
    output wire [8:0]                  filled,
    input  wire                        consumed,
    input  wire [6:0]                  consumed_units,

    output wire                        idle
);

  localparam integer DEPTH = 16;
  localparam [7:0]   RING  = 8'd128;

  function [6:0] cu_units(input [1:0] level);
    begin
      cu_units = (level == 2'd3) ? 7'd48 : (level == 2'd2) ? 7'd12 : (level == 2'd1) ? 7'd4 : 7'd3;
    end
  endfunction

  // Queue entry: size code, position, vector and whether chroma is needed
  localparam ENTRY_LEVEL  = 0;
  localparam ENTRY_X8     = 2;
  localparam ENTRY_Y8     = 5;
  localparam ENTRY_VEC    = 8;
  localparam ENTRY_CHROMA = ENTRY_VEC + `JV_MD_VEC_W;
  localparam ENTRY_W      = ENTRY_CHROMA + 1;

  reg [ENTRY_W-1:0] entry_reg[0:DEPTH-1];
  reg [6:0]         base_reg[0:DEPTH-1];
  reg [3:0]         tail_reg;
  reg [3:0]         request_reg;
  reg [3:0]         head_reg;
  reg [4:0]         count_reg;
  reg [4:0]         unsent_reg;
  reg [6:0]         alloc_reg;
  reg [7:0]         used_reg;

  wire [ENTRY_W-1:0] entry;
  wire [23:0]        eval_modes = eval_data[`JV_MD_EVAL_MODES];
  wire [19:0]        eval_vector = eval_modes[`JV_MD_VEC_W-1:0];

  assign entry[ENTRY_LEVEL+:2]           = eval_data[`JV_MD_EVAL_LEVEL];
  assign entry[ENTRY_X8+:3]              = eval_data[`JV_MD_EVAL_X8];
  assign entry[ENTRY_Y8+:3]              = eval_data[`JV_MD_EVAL_Y8];
  assign entry[ENTRY_VEC+:`JV_MD_VEC_W]  = eval_vector;
  assign entry[ENTRY_CHROMA]             = eval_data[`JV_MD_EVAL_CHROMA];

  always @(posedge clk) begin
    if (eval_push) begin
      entry_reg[tail_reg] <= entry;
    end
  end

  // Send the requests in order, each once its units of the ring are free, so that every result leaves its
  // slot at once and a waiting slot never holds up the score requests behind it in the service
  wire [ENTRY_W-1:0] request = entry_reg[request_reg];
  wire [6:0]         request_units = cu_units(request[ENTRY_LEVEL+:2]);
  wire               room    = ({1'b0, used_reg} + {2'b00, request_units} <= {1'b0, RING});
  wire               send    = req_valid && req_ready;

  always @(posedge clk) begin
    if (send) begin
      base_reg[request_reg] <= alloc_reg;
    end
  end

  assign req_valid = (unsent_reg != 5'd0) && room;
  assign req_x     = request[ENTRY_X8+:3];
  assign req_y     = request[ENTRY_Y8+:3];
  assign req_size  = request[ENTRY_LEVEL+:2];
  assign req_mvx   = request[ENTRY_VEC+0+:`JV_PRED_MVX_W];
  assign req_mvy   = request[ENTRY_VEC+11+:`JV_PRED_MVY_W];

  // Walk the blocks of the oldest complete slot: luma, then Cb and Cr
  reg        active_reg;
  reg        slot_reg;
  reg [1:0]  plane_reg;
  reg [2:0]  block_x_reg;
  reg [2:0]  block_y_reg;
  reg        release_reg;
  reg [8:0]  filled_reg;

  wire [ENTRY_W-1:0] head       = entry_reg[head_reg];
  wire [1:0]         head_level = head[ENTRY_LEVEL+:2];
  wire [2:0]         luma_last  = (head_level == 2'd3) ? 3'd7 : (head_level == 2'd2) ? 3'd3 :
                                  (head_level == 2'd1) ? 3'd1 : 3'd0;
  wire [2:0]         chroma_last = (head_level == 2'd3) ? 3'd3 : (head_level == 2'd2) ? 3'd1 : 3'd0;
  wire [2:0]         block_last = (plane_reg == `JV_PRED_PLANE_LUMA) ? luma_last : chroma_last;
  wire               row_end    = (block_x_reg == block_last);
  wire               plane_end  = row_end && (block_y_reg == block_last);
  wire               fill_end   = plane_end && ((plane_reg == `JV_PRED_PLANE_CR) || !head[ENTRY_CHROMA]);

  wire begin_fill = !active_reg && !release_reg && pred_valid && (count_reg != unsent_reg);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg  <= 1'b0;
      release_reg <= 1'b0;
    end else begin
      release_reg <= active_reg && fill_end;
      if (begin_fill) begin
        active_reg <= 1'b1;
      end else if (fill_end) begin
        active_reg <= 1'b0;
      end
    end
    if (begin_fill) begin
      slot_reg    <= pred_slot;
      plane_reg   <= `JV_PRED_PLANE_LUMA;
      block_x_reg <= 3'd0;
      block_y_reg <= 3'd0;
    end else if (active_reg) begin
      if (plane_end) begin
        plane_reg   <= plane_reg + 2'd1;
        block_x_reg <= 3'd0;
        block_y_reg <= 3'd0;
      end else if (row_end) begin
        block_x_reg <= 3'd0;
        block_y_reg <= block_y_reg + 3'd1;
      end else begin
        block_x_reg <= block_x_reg + 3'd1;
      end
    end
  end

  assign pred_rd_en      = active_reg;
  assign pred_rd_slot    = slot_reg;
  assign pred_rd_plane   = plane_reg;
  assign pred_rd_block_x = block_x_reg;
  assign pred_rd_block_y = block_y_reg;
  assign pred_release    = release_reg;

  // Queue pointers, and the units of the ring in use
  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      tail_reg    <= 4'd0;
      request_reg <= 4'd0;
      head_reg    <= 4'd0;
      count_reg   <= 5'd0;
      unsent_reg  <= 5'd0;
      alloc_reg   <= 7'd0;
      used_reg    <= 8'd0;
    end else begin
      if (eval_push) begin
        tail_reg <= tail_reg + 4'd1;
      end
      if (send) begin
        request_reg <= request_reg + 4'd1;
        alloc_reg   <= alloc_reg + request_units;
      end
      if (release_reg) begin
        head_reg <= head_reg + 4'd1;
      end
      count_reg  <= count_reg + {4'd0, eval_push} - {4'd0, release_reg};
      unsent_reg <= unsent_reg + {4'd0, eval_push} - {4'd0, send};
      used_reg   <= used_reg + (send ? {1'b0, request_units} : 8'd0) - (consumed ? {1'b0, consumed_units} : 8'd0);
    end
  end

  // Write each block two cycles after its read, at its place in the CTU
  reg       w1_valid_reg;
  reg       w2_valid_reg;
  reg [1:0] w1_x8_reg;
  reg [1:0] w2_x8_reg;
  reg       w1_y8_reg;
  reg       w2_y8_reg;
  reg       w1_corner_reg;
  reg       w2_corner_reg;
  reg       w1_last_reg;
  reg       w2_last_reg;
  reg [6:0] w1_addr_reg;
  reg [6:0] w2_addr_reg;

  // Unit of the block in the ring: the plane's units follow the luma and Cb units of the CU, a unit is a row of
  // blocks 16 samples wide. Its banks follow the block's column in the CTU, and the chroma of an 8x8 CU is the
  // 4x4 sub-block at its place in the 8x8 chroma block
  wire [2:0] head_x8      = head[ENTRY_X8+:3];
  wire [2:0] head_y8      = head[ENTRY_Y8+:3];
  wire       luma         = (plane_reg == `JV_PRED_PLANE_LUMA);
  wire       corner       = !luma && (head_level == 2'd0);
  wire [1:0] width_shift  = luma ? ((head_level == 2'd3) ? 2'd2 : (head_level == 2'd2) ? 2'd1 : 2'd0)
                                 : ((head_level == 2'd3) ? 2'd1 : 2'd0);
  wire [5:0] luma_units   = (head_level == 2'd3) ? 6'd32 : (head_level == 2'd2) ? 6'd8 :
                            (head_level == 2'd1) ? 6'd2 : 6'd1;
  wire [5:0] chroma_units = (head_level == 2'd3) ? 6'd8 : (head_level == 2'd2) ? 6'd2 : 6'd1;
  wire [5:0] plane_units  = luma ? 6'd0 : (plane_reg == `JV_PRED_PLANE_CB) ? luma_units : luma_units + chroma_units;
  wire [5:0] unit         = plane_units + ({3'd0, block_y_reg} << width_shift) + {4'd0, block_x_reg[2:1]};
  wire [2:0] column8      = luma ? head_x8 + block_x_reg : {1'b0, head_x8[2:1]} + block_x_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      w1_valid_reg <= 1'b0;
      w2_valid_reg <= 1'b0;
    end else begin
      w1_valid_reg <= active_reg;
      w2_valid_reg <= w1_valid_reg;
    end
    w1_x8_reg     <= corner ? head_x8[1:0] : {1'b0, column8[0]};
    w1_y8_reg     <= head_y8[0];
    w1_corner_reg <= corner;
    w1_last_reg   <= fill_end;
    w1_addr_reg   <= base_reg[head_reg] + {1'b0, unit};
    w2_x8_reg     <= w1_x8_reg;
    w2_y8_reg     <= w1_y8_reg;
    w2_corner_reg <= w1_corner_reg;
    w2_last_reg   <= w1_last_reg;
    w2_addr_reg   <= w1_addr_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      filled_reg <= 9'd0;
    end else if (w2_valid_reg && w2_last_reg) begin
      filled_reg <= filled_reg + 9'd1;
    end
  end

  // Split the block into its four 4x4 sub-blocks, upper half to RAM set 0 and lower half to set 1
  wire [159:0] upper_left;
  wire [159:0] upper_right;
  wire [159:0] lower_left;
  wire [159:0] lower_right;

  genvar row, column;
  generate
    for (row = 0; row < 4; row = row + 1) begin : g_sub_row
      for (column = 0; column < 4; column = column + 1) begin : g_sub_column
        assign upper_left[10*(4*row+column)+:10]  = pred_rd_data[10*(8*row+column)+:10];
        assign upper_right[10*(4*row+column)+:10] = pred_rd_data[10*(8*row+column+4)+:10];
        assign lower_left[10*(4*row+column)+:10]  = pred_rd_data[10*(8*(row+4)+column)+:10];
        assign lower_right[10*(4*row+column)+:10] = pred_rd_data[10*(8*(row+4)+column+4)+:10];
      end
    end
  endgenerate

  // A block fills banks 0 and 1 or 2 and 3; a corner sub-block fills bank x8 mod 4 of set y8 mod 2
  wire [3:0] pair_banks   = w2_x8_reg[0] ? 4'b1100 : 4'b0011;
  wire [3:0] corner_bank  = 4'b0001 << w2_x8_reg[1:0];
  wire       corner_lower = w2_y8_reg;

  assign copy_wr_en[3:0] = !w2_valid_reg ? 4'b0000 : w2_corner_reg ? (corner_lower ? 4'b0000 : corner_bank) : pair_banks;
  assign copy_wr_en[7:4] = !w2_valid_reg ? 4'b0000 : w2_corner_reg ? (corner_lower ? corner_bank : 4'b0000) : pair_banks;
  assign copy_wr_addr    = w2_addr_reg;
  assign copy_wr_data    = w2_corner_reg ? {8{upper_left}}
                                         : {lower_right, lower_left, lower_right, lower_left,
                                            upper_right, upper_left, upper_right, upper_left};

  assign eval_full = (count_reg == 5'd16);
  assign filled    = filled_reg;
  wire unused_ok = &{1'b0, head_y8[2:1], column8[2:1], eval_data[`JV_MD_EVAL_KEEP], eval_data[`JV_MD_EVAL_INTER], eval_data[`JV_MD_EVAL_PASS],
                     eval_data[`JV_MD_EVAL_HEADER], eval_data[`JV_MD_EVAL_CAND], eval_data[`JV_MD_EVAL_SPLIT],
                     eval_data[`JV_MD_EVAL_NXN], eval_data[`JV_MD_EVAL_PU], eval_modes[23:`JV_MD_VEC_W], request[ENTRY_CHROMA]};

  assign idle      = (count_reg == 5'd0) && !active_reg && !release_reg && !w1_valid_reg && !w2_valid_reg;

endmodule
