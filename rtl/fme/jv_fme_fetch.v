// Reference fetch into the footprint buffer

module jv_fme_fetch (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // CTU column and the granted window
    input wire [5:0] ctu_col,
    input wire       run,

    // Unit to fetch: kind, lane vectors and the PU position inside the CTU
    input  wire        unit_valid,
    output wire        unit_ready,
    input  wire [ 1:0] unit_kind,
    input  wire [ 3:0] unit_lanes,
    input  wire [35:0] unit_vx,
    input  wire [27:0] unit_vy,
    input  wire [23:0] unit_x,
    input  wire [23:0] unit_y,
    input  wire [ 4:0] unit_base,
    output wire        unit_done,

    // Window port 2 and its second lane
    output wire          win_rd_en,
    output wire [   7:0] win_rd_col,
    output wire [   7:0] win_rd_row,
    input  wire [1919:0] win_rd_data,
    output wire [   7:0] win_rd_row_b,
    input  wire [1919:0] win_rd_data_b,
    input  wire [   1:0] win_phase,

    // Footprint rows for the evaluation, one row of every bank per read
    input  wire         buf_re,
    input  wire [  4:0] buf_addr,
    output wire [5759:0] buf_data
);

  localparam [1:0] KIND_8 = 2'd0;
  localparam [1:0] KIND_16 = 2'd1;
  localparam [1:0] KIND_32 = 2'd2;
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_RUN = 2'd1;
  localparam integer SW = 10;
  localparam integer ROW_W = 72 * SW;

  reg [1:0] state_reg;
  reg [1:0] kind_reg;
  reg [3:0] lanes_reg;
  reg [35:0] vx_reg;
  reg [27:0] vy_reg;
  reg [23:0] x_reg;
  reg [23:0] y_reg;
  reg [4:0] base_reg;
  reg [1:0] lane_reg;
  reg [5:0] count_reg;
  reg [2:0] end_pipe;

  // Footprint of the current lane: S + 8 rows in (S + 8) / 2 reads, top window row and left sample
  reg [5:0] reads;
  wire [8:0] lane_vx = vx_reg[9*lane_reg+:9];
  wire [6:0] lane_vy = vy_reg[7*lane_reg+:7];
  wire [5:0] lane_x = x_reg[6*lane_reg+:6];
  wire [5:0] lane_y = y_reg[6*lane_reg+:6];
  wire signed [9:0] top_row = $signed({4'd0, lane_y}) + $signed({{3{lane_vy[6]}}, lane_vy}) + 10'sd47;
  wire signed [13:0] left_x = $signed({2'd0, ctu_col, lane_x}) + $signed({{5{lane_vx[8]}}, lane_vx}) - 14'sd4;
  wire signed [7:0] left_col = left_x[13:6];
  wire signed [7:0] col_low = $signed({2'd0, ctu_col}) - 8'sd2;
  wire signed [7:0] col_high = $signed({2'd0, ctu_col}) + 8'sd2;
  wire signed [7:0] col_pick = left_col + 8'sd1;
  wire signed [7:0] read_col = (col_pick < col_low) ? col_low : (col_pick > col_high) ? col_high : col_pick;
  wire signed [13:0] col_base = $signed({read_col - 8'sd1, 6'd0});
  wire [13:0] offset_full = left_x - col_base;
  wire [6:0] offset = offset_full[6:0];
  wire unused_offset = &{1'b0, offset_full[13:7]};

  always @(*) begin
    case (kind_reg)
      KIND_8: reads = 6'd8;
      KIND_16: reads = 6'd12;
      KIND_32: reads = 6'd20;
      default: reads = 6'd36;
    endcase
  end

  // Read each group of four rows in two cycles, two rows apart, in the order that the bank phase serves.
  // Two consecutive phases cover all four rows, so a run starts in any phase and loses no cycle.
  wire [1:0] pick_a = win_phase + 2'd2 - top_row[1:0];
  wire [6:0] row_a = {count_reg[5:1], pick_a};
  wire [6:0] row_b = {count_reg[5:1], ~pick_a[1], pick_a[0]};
  wire signed [9:0] window_row_a = top_row + $signed({3'd0, row_a});
  wire signed [9:0] window_row_b = top_row + $signed({3'd0, row_b});
  wire inside_a = (window_row_a >= 0) && (window_row_a <= 10'sd165);
  wire inside_b = (window_row_b >= 0) && (window_row_b <= 10'sd165);
  wire issue = (state_reg == STATE_RUN) && run;
  wire last_read = (count_reg == reads - 6'd1);

  // Keep a lane whose row lies outside the window on a row of the same bank inside it
  function [7:0] window_bank_row;
    input signed [9:0] row;
    begin
      if (row < 0) begin
        window_bank_row = {6'd0, row[1:0]};
      end else if (row > 10'sd165) begin
        window_bank_row = {6'd40, row[1:0]};
      end else begin
        window_bank_row = row[7:0];
      end
    end
  endfunction

  // Next lane with a vector, after the current one
  reg [1:0] next_lane;
  reg       more_lanes;
  integer k;
  always @(*) begin
    next_lane  = lane_reg;
    more_lanes = 1'b0;
    for (k = 3; k >= 0; k = k - 1) begin
      if (k > lane_reg && lanes_reg[k] && kind_reg == KIND_8) begin
        next_lane  = k[1:0];
        more_lanes = 1'b1;
      end
    end
  end

  reg [1:0] first_lane;
  always @(*) begin
    first_lane = 2'd0;
    for (k = 3; k >= 0; k = k - 1) begin
      if (unit_lanes[k]) begin
        first_lane = k[1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg <= STATE_IDLE;
      lane_reg  <= 2'd0;
      count_reg <= 6'd0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (unit_valid) begin
            state_reg <= STATE_RUN;
            lane_reg  <= (unit_kind == KIND_8) ? first_lane : 2'd0;
            count_reg <= 6'd0;
          end
        end
        STATE_RUN: begin
          if (issue) begin
            count_reg <= count_reg + 6'd1;
            if (last_read) begin
              count_reg <= 6'd0;
              if (more_lanes) begin
                lane_reg <= next_lane;
              end else begin
                state_reg <= STATE_IDLE;
              end
            end
          end
        end
        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  // Hold the unit while it is fetched
  always @(posedge clk) begin
    if (state_reg == STATE_IDLE && unit_valid) begin
      kind_reg  <= unit_kind;
      lanes_reg <= unit_lanes;
      vx_reg    <= unit_vx;
      vy_reg    <= unit_vy;
      x_reg     <= unit_x;
      y_reg     <= unit_y;
      base_reg  <= unit_base;
    end
  end

  assign unit_ready = (state_reg == STATE_IDLE);
  assign win_rd_en    = issue && (inside_a || inside_b);
  assign win_rd_col   = read_col;
  assign win_rd_row   = window_bank_row(window_row_a);
  assign win_rd_row_b = window_bank_row(window_row_b);

  // Follow each read to its data, two cycles later
  reg [3:0] pend_valid;
  reg [7:0] pend_row0;
  reg [7:0] pend_row1;
  reg [6:0] pend_offset0;
  reg [6:0] pend_offset1;
  // The 8x8 lanes with a vector take consecutive pairs of blocks
  reg [1:0] lane_slot;
  always @(*) begin
    lane_slot = 2'd0;
    for (k = 0; k < 3; k = k + 1) begin
      if (k < lane_reg && lanes_reg[k]) begin
        lane_slot = lane_slot + 2'd1;
      end
    end
  end
  wire [4:0] lane_base = (kind_reg == KIND_8) ? {1'b0, lane_slot, 2'd0} : 5'd0;

  // Report a unit fetched as early as its load may start. The load of a single-visit unit reads block j of
  // its footprint in cycle j of the load, and the last rows of block j land eight cycles after the first
  // read of the block plus three, so the report may come (last block - 3) cycles before the last read. A
  // multi-visit unit is reported two cycles before its last rows land.
  wire [2:0] lane_total = {2'd0, lanes_reg[0]} + {2'd0, lanes_reg[1]} + {2'd0, lanes_reg[2]} + {2'd0, lanes_reg[3]};
  wire [3:0] last_block = (kind_reg == KIND_8) ? {lane_total, 1'b0} - 4'd1 : 4'd2;
  wire [2:0] lanes_after = lane_total - {1'b0, lane_slot} - 3'd1;
  wire [5:0] reads_left = (kind_reg == KIND_8) ? {lanes_after, 3'd0} + {3'd0, 3'd7 - count_reg[2:0]}
      : 6'd11 - count_reg;
  wire single = (kind_reg == KIND_8) || (kind_reg == KIND_16);
  wire early_done = issue && single && last_block >= 4'd3 && reads_left == {2'd0, last_block} - 6'd3;
  wire unit_end = issue && last_read && !more_lanes;
  reg near_pipe;
  reg [1:0] late_pipe;
  assign unit_done = early_done || near_pipe || late_pipe[1] || end_pipe[2];
  wire [4:0] buffer_group = lane_base + count_reg[5:1];
  wire [5:0] block_sum = {1'b0, base_reg} + {2'd0, buffer_group[4:1]};
  wire [4:0] block = (block_sum >= 6'd27) ? block_sum[4:0] - 5'd27 : block_sum[4:0];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      pend_valid <= 4'd0;
      end_pipe   <= 3'd0;
      near_pipe  <= 1'b0;
      late_pipe  <= 2'd0;
    end else begin
      pend_valid <= {pend_valid[1:0], issue && inside_b, issue && inside_a};
      end_pipe   <= {end_pipe[1:0], unit_end && !single};
      near_pipe  <= unit_end && single && last_block == 4'd2;
      late_pipe  <= {late_pipe[0], unit_end && single && last_block == 4'd1};
    end
    pend_row0    <= {block, buffer_group[0], pick_a};
    pend_offset0 <= offset;
    pend_row1    <= pend_row0;
    pend_offset1 <= pend_offset0;
  end

  // Shift both rows into place in two steps, by eight samples and then by one
  reg [2*80*SW-1:0] coarse_reg;
  reg [7:0] coarse_row_reg;
  reg [2:0] coarse_fine_reg;
  reg [1:0] coarse_valid_reg;
  reg [2*ROW_W-1:0] fine_reg;
  reg [7:0] fine_row_reg;
  reg [1:0] fine_valid_reg;
  wire [1919+80*SW:0] padded_a = {{(80 * SW) {1'b0}}, win_rd_data};
  wire [1919+80*SW:0] padded_b = {{(80 * SW) {1'b0}}, win_rd_data_b};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      coarse_valid_reg <= 2'b00;
      fine_valid_reg   <= 2'b00;
    end else begin
      coarse_valid_reg <= pend_valid[3:2];
      fine_valid_reg   <= coarse_valid_reg;
    end
    coarse_reg[0+:80*SW]     <= padded_a[8*SW*pend_offset1[6:3]+:80*SW];
    coarse_reg[80*SW+:80*SW] <= padded_b[8*SW*pend_offset1[6:3]+:80*SW];
    coarse_row_reg  <= pend_row1;
    coarse_fine_reg <= pend_offset1[2:0];
    fine_reg[0+:ROW_W]       <= coarse_reg[SW*coarse_fine_reg+:ROW_W];
    fine_reg[ROW_W+:ROW_W]   <= coarse_reg[80*SW+SW*coarse_fine_reg+:ROW_W];
    fine_row_reg    <= coarse_row_reg;
  end

  // Footprint rows of the two lanes, two apart, so they always fall in different banks
  wire [7:0] fine_row_a = fine_row_reg;
  wire [7:0] fine_row_b = {fine_row_reg[7:2], ~fine_row_reg[1], fine_row_reg[0]};
  wire unused_row_b = &{1'b0, fine_row_b[7:3]};

  // Footprint buffer of 27 blocks of eight rows, row k of a block in bank k, as a ring that holds the units
  // from their fetch to their last load. The two rows of a write are two apart, so they always fall in
  // different banks.
  genvar bank;
  generate
    for (bank = 0; bank < 8; bank = bank + 1) begin : g_bank
      wire write_a = fine_valid_reg[0] && fine_row_a[2:0] == bank;
      wire write_b = fine_valid_reg[1] && fine_row_b[2:0] == bank;
      jv_ram_1r1w #(
          .WIDTH(ROW_W),
          .DEPTH(27)
      ) u_rows (
          .clk  (clk),
          .we   (write_a || write_b),
          .waddr(fine_row_a[7:3]),
          .wdata(write_b ? fine_reg[ROW_W+:ROW_W] : fine_reg[0+:ROW_W]),
          .re   (buf_re),
          .raddr(buf_addr),
          .rdata(buf_data[ROW_W*bank+:ROW_W])
      );
    end
  endgenerate

endmodule
