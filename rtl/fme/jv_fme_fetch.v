// Reference fetch into the footprint buffer

module jv_fme_fetch (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // CTU column and the granted window
    input wire [5:0] ctu_col,
    input wire       run,

    // Unit to fetch: kind, lane vectors and the PU position word_inside the CTU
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

    // Window lanes 0, 2 and 4 as lanes 0 to 2 of this unit
    output wire [   2:0] lane_rd_en,
    output wire [  29:0] lane_rd_x,
    output wire [  20:0] lane_rd_word,
    input  wire [4319:0] lane_rd_data,
    input  wire [   2:0] win_phase,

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

  // Footprint of the current lane: S + 8 rows from the top window row, 72 samples from the left sample
  reg [5:0] reads;
  wire [8:0] lane_vx = vx_reg[9*lane_reg+:9];
  wire [6:0] lane_vy = vy_reg[7*lane_reg+:7];
  wire [5:0] lane_x = x_reg[6*lane_reg+:6];
  wire [5:0] lane_y = y_reg[6*lane_reg+:6];
  wire signed [9:0] top_row = $signed({4'd0, lane_y}) + $signed({{3{lane_vy[6]}}, lane_vy}) + 10'sd47;
  wire signed [9:0] left_x = $signed({4'd0, lane_x}) + $signed({lane_vx[8], lane_vx}) - 10'sd4;

  always @(*) begin
    case (kind_reg)
      KIND_8: reads = 6'd8;
      KIND_16: reads = 6'd12;
      KIND_32: reads = 6'd20;
      default: reads = 6'd36;
    endcase
  end

  // Read words one a cycle from the word of the top row, one more word when the top row is odd. Block j of a
  // footprint is then complete four reads before block j + 1, and the last block with the last read.
  wire [5:0] lane_reads = reads + {5'd0, top_row[0]};
  wire signed [9:0] word = $signed({top_row[9], top_row[9:1]}) + $signed({4'd0, count_reg});
  wire signed [9:0] row_low = $signed({3'd0, count_reg, 1'b0}) - $signed({9'd0, top_row[0]});
  wire word_inside = (word >= 0) && (word <= 10'sd82);

  // Start or continue only in a cycle where the word falls to lane 0, 2 or 4 of the window
  wire [2:0] turn = word[2:0] - win_phase - 3'd2;
  wire aligned = !turn[0] && (turn != 3'd6);
  wire issue = (state_reg == STATE_RUN) && run && aligned;
  wire last_read = (count_reg == lane_reads - 6'd1);
  wire unused_word = &{1'b0, word[9:7]};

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

  // Drive the one lane that the phase gives this word
  genvar lane;
  generate
    for (lane = 0; lane < 3; lane = lane + 1) begin : g_lane
      assign lane_rd_en[lane] = issue && word_inside && (turn[2:1] == lane);
      assign lane_rd_x[10*lane+:10] = left_x;
      assign lane_rd_word[7*lane+:7] = word[6:0];
    end
  endgenerate

  // Follow each read to its data, two cycles later
  reg [3:0] pend_valid;
  reg [1:0] pend_lane0;
  reg [1:0] pend_lane1;
  reg [2:0] pend_row0;
  reg [2:0] pend_row1;
  reg [9:0] pend_block0;
  reg [9:0] pend_block1;
  reg [1:0] pend_keep0;
  reg [1:0] pend_keep1;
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
  wire [5:0] reads_left = (kind_reg == KIND_8) ? {lanes_after, 3'd0} + (lane_reads - 6'd1 - count_reg)
      : lane_reads - 6'd1 - count_reg;
  wire single = (kind_reg == KIND_8) || (kind_reg == KIND_16);
  wire early_done = issue && single && last_block >= 4'd3 &&
      reads_left == {2'd0, last_block} - 6'd3;
  wire unit_end = issue && last_read && !more_lanes;
  reg near_pipe;
  reg [1:0] late_pipe;
  assign unit_done = early_done || near_pipe || late_pipe[1] || end_pipe[2];
  // Place both rows of the word in the footprint: row g of the unit is row g mod 8 of block base + g / 8
  wire [7:0] unit_row = {1'b0, lane_base, 2'd0} + row_low[7:0];
  wire [6:0] unit_row_b = unit_row[6:0] + 7'd1;

  // Blocks of both rows at the read, the second row possibly in the next block
  wire [5:0] block_sum_a = {1'b0, base_reg} + {2'd0, unit_row[6:3]};
  wire [5:0] block_sum_b = {1'b0, base_reg} + {2'd0, unit_row_b[6:3]};
  wire [4:0] block_a = (block_sum_a >= 6'd27) ? block_sum_a[4:0] - 5'd27 : block_sum_a[4:0];
  wire [4:0] block_b = (block_sum_b >= 6'd27) ? block_sum_b[4:0] - 5'd27 : block_sum_b[4:0];
  wire signed [9:0] footprint_rows = $signed({3'd0, reads, 1'b0});
  wire [1:0] keep = {(row_low + 10'sd1) >= 0 && (row_low + 10'sd1) < footprint_rows,
                     row_low >= 0 && row_low < footprint_rows};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      pend_valid <= 4'd0;
      end_pipe   <= 3'd0;
      near_pipe  <= 1'b0;
      late_pipe  <= 2'd0;
    end else begin
      pend_valid <= {pend_valid[2:0], issue && word_inside && (keep != 2'b00)};
      end_pipe   <= {end_pipe[1:0], unit_end && !single};
      near_pipe  <= unit_end && single && last_block == 4'd2;
      late_pipe  <= {late_pipe[0], unit_end && single && last_block == 4'd1};
    end
    pend_lane0 <= turn[2:1];
    pend_lane1 <= pend_lane0;
    pend_row0   <= unit_row[2:0];
    pend_row1   <= pend_row0;
    pend_block0 <= {block_b, block_a};
    pend_block1 <= pend_block0;
    pend_keep0 <= keep;
    pend_keep1 <= pend_keep0;
  end

  // Take the lane's rows two cycles after the read and write them one cycle later, as the row shifts did
  reg [2*ROW_W-1:0] take_reg;
  reg [2:0] take_row_reg;
  reg [9:0] take_block_reg;
  reg [1:0] take_keep_reg;
  reg [2*ROW_W-1:0] fine_reg;
  reg [2:0] fine_row_reg;
  reg [9:0] fine_block_reg;
  reg [1:0] fine_keep_reg;

  always @(posedge clk) begin
    take_reg      <= lane_rd_data[{30'd0, pend_lane1}*2*ROW_W+:2*ROW_W];
    take_row_reg  <= pend_row1;
    take_block_reg <= pend_block1;
    fine_block_reg <= take_block_reg;
    take_keep_reg <= pend_keep1;
    fine_reg      <= take_reg;
    fine_row_reg  <= take_row_reg;
    fine_keep_reg <= take_keep_reg;
  end

  wire [2:0] fine_row_b = fine_row_reg + 3'd1;
  wire write_a_on = pend_valid[3] && fine_keep_reg[0];
  wire write_b_on = pend_valid[3] && fine_keep_reg[1];
  wire unused_sum = &{1'b0, block_sum_a[5], block_sum_b[5], unit_row[7], unit_row_b[2:0], ctu_col};

  // Footprint buffer of 27 blocks of eight rows, row k of a block in bank k, as a ring that holds the units
  // from their fetch to their last load. The two rows of a write are consecutive, so they always fall in
  // different banks.
  genvar bank;
  generate
    for (bank = 0; bank < 8; bank = bank + 1) begin : g_bank
      wire write_a = write_a_on && fine_row_reg[2:0] == bank;
      wire write_b = write_b_on && fine_row_b[2:0] == bank;
      jv_ram_1r1w #(
          .WIDTH(ROW_W),
          .DEPTH(27)
      ) u_rows (
          .clk  (clk),
          .we   (write_a || write_b),
          .waddr(write_b ? fine_block_reg[5+:5] : fine_block_reg[0+:5]),
          .wdata(write_b ? fine_reg[ROW_W+:ROW_W] : fine_reg[0+:ROW_W]),
          .re   (buf_re),
          .raddr(buf_addr),
          .rdata(buf_data[ROW_W*bank+:ROW_W])
      );
    end
  endgenerate

endmodule
