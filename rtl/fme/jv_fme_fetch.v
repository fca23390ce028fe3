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
  localparam integer WORDS = 37;
  localparam [5:0] NONE = 6'd63;

  reg [1:0] state_reg;
  reg [1:0] kind_reg;
  reg [3:0] lanes_reg;
  reg [35:0] vx_reg;
  reg [27:0] vy_reg;
  reg [23:0] x_reg;
  reg [23:0] y_reg;
  reg [4:0] base_reg;
  reg [1:0] lane_reg;
  reg fresh_reg;
  reg [WORDS-1:0] pending_reg;
  reg [2:0] end_pipe;
  reg end_next_reg;
  reg [1:0] early_pipe;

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

  // Words of the footprint still to read, one more word when the top row is odd
  wire [5:0] lane_reads = reads + {5'd0, top_row[0]};
  wire signed [9:0] first_word = $signed({top_row[9], top_row[9:1]});
  wire [WORDS-1:0] all_words = ~({WORDS{1'b1}} << lane_reads);
  wire [WORDS-1:0] unread = fresh_reg ? all_words : pending_reg;

  // Lowest unread word that each window lane may read in this cycle. Lane l takes the words whose footprint
  // index is congruent to win_phase + 2 + 2 * l - first_word modulo 8.
  wire [39:0] unread_padded = {{(40 - WORDS) {1'b0}}, unread};
  reg [17:0] candidates;
  reg [2:0] residue;
  reg [4:0] class_words;
  integer l;
  integer k;
  always @(*) begin
    for (l = 0; l < 3; l = l + 1) begin
      residue = win_phase + 3'd2 + {l[1:0], 1'b0} - first_word[2:0];
      for (k = 0; k < 5; k = k + 1) begin
        class_words[k] = |(unread_padded[8*k+:8] & (8'd1 << residue));
      end
      candidates[6*l+:6] = NONE;
      for (k = 4; k >= 0; k = k - 1) begin
        if (class_words[k]) begin
          candidates[6*l+:6] = {k[2:0], residue};
        end
      end
    end
  end

  // Read on lane 1 and one neighbor, never on lanes 0 and 2 together, because their words are four apart and
  // would write the same banks. Take the neighbor pair that reads more words. On a tie a single-visit unit
  // takes lane 0, whose word next comes around in four cycles, which reads an 8x8 footprint in four cycles at
  // any phase. A larger footprint takes the pair with the lowest word, which keeps it within two cycles of
  // half its words.
  wire [5:0] candidate0 = candidates[0+:6];
  wire [5:0] candidate1 = candidates[6+:6];
  wire [5:0] candidate2 = candidates[12+:6];
  wire valid0 = candidate0 != NONE;
  wire valid1 = candidate1 != NONE;
  wire valid2 = candidate2 != NONE;
  wire [5:0] lowest_low = (candidate0 < candidate1) ? candidate0 : candidate1;
  wire [5:0] lowest_high = (candidate2 < candidate1) ? candidate2 : candidate1;
  wire single = (kind_reg == KIND_8) || (kind_reg == KIND_16);
  wire low_pair = (valid0 && !valid2) || ((valid0 || !valid2) && (single || lowest_low <= lowest_high));
  wire [5:0] index_a = candidate1;
  wire [5:0] index_b = low_pair ? candidate0 : candidate2;
  wire read_a = valid1;
  wire read_b = low_pair ? valid0 : valid2;
  wire [1:0] lane_a = 2'd1;
  wire [1:0] lane_b = low_pair ? 2'd0 : 2'd2;

  // Words and rows of both reads
  wire signed [9:0] word_a = first_word + $signed({4'd0, index_a});
  wire signed [9:0] word_b = first_word + $signed({4'd0, index_b});
  wire signed [9:0] row_low_a = $signed({3'd0, index_a, 1'b0}) - $signed({9'd0, top_row[0]});
  wire signed [9:0] row_low_b = $signed({3'd0, index_b, 1'b0}) - $signed({9'd0, top_row[0]});
  wire inside_a = read_a && (word_a >= 0) && (word_a <= 10'sd82);
  wire inside_b = read_b && (word_b >= 0) && (word_b <= 10'sd82);
  wire unused_word = &{1'b0, word_a[9:7], word_b[9:7]};

  reg [WORDS-1:0] taken;
  always @(*) begin
    for (k = 0; k < WORDS; k = k + 1) begin
      taken[k] = (read_a && index_a == k[5:0]) || (read_b && index_b == k[5:0]);
    end
  end
  wire [WORDS-1:0] remaining = unread & ~taken;

  wire issue = (state_reg == STATE_RUN) && run;
  wire last_read = (remaining == {WORDS{1'b0}});

  // Next lane with a vector, after the current one
  reg [1:0] next_lane;
  reg       more_lanes;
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
      fresh_reg <= 1'b0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (unit_valid) begin
            state_reg <= STATE_RUN;
            lane_reg  <= (unit_kind == KIND_8) ? first_lane : 2'd0;
            fresh_reg <= 1'b1;
          end
        end
        STATE_RUN: begin
          if (issue) begin
            fresh_reg <= 1'b0;
            if (last_read) begin
              fresh_reg <= 1'b1;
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

  always @(posedge clk) begin
    if (issue) begin
      pending_reg <= remaining;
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

  // Drive the lanes of the two reads
  genvar lane;
  generate
    for (lane = 0; lane < 3; lane = lane + 1) begin : g_lane
      wire take_b = (lane_b == lane);
      assign lane_rd_en[lane] = issue && ((inside_a && lane_a == lane) || (inside_b && take_b));
      assign lane_rd_x[10*lane+:10] = left_x;
      assign lane_rd_word[7*lane+:7] = take_b ? word_b[6:0] : word_a[6:0];
    end
  endgenerate

  // Follow each read to its data, two cycles later
  reg [3:0] pend_valid_a;
  reg [3:0] pend_valid_b;
  reg [3:0] pend_lane0;
  reg [3:0] pend_lane1;
  reg [5:0] pend_row0;
  reg [5:0] pend_row1;
  reg [19:0] pend_block0;
  reg [19:0] pend_block1;
  reg [3:0] pend_keep0;
  reg [3:0] pend_keep1;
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

  // Report a unit fetched two cycles before its last rows land, so that a load started at once reads them.
  // The load of an 8x8 unit reads the blocks of its last PU last, two blocks a PU from its third cycle, so an
  // 8x8 unit of three PUs is reported at its last read and one of two PUs a cycle later. One of four PUs is
  // reported two cycles into its last footprint, which takes at most six cycles.
  wire unit_end = issue && last_read && !more_lanes;
  wire [2:0] lane_total = {2'd0, lanes_reg[0]} + {2'd0, lanes_reg[1]} + {2'd0, lanes_reg[2]} + {2'd0, lanes_reg[3]};
  wire end_early = (kind_reg == KIND_8) && lane_total == 3'd4;
  wire end_now = (kind_reg == KIND_8) && lane_total == 3'd3;
  wire end_next = (kind_reg == KIND_8) && lane_total == 3'd2;
  wire last_start = issue && fresh_reg && !more_lanes && end_early;
  assign unit_done = early_pipe[1] || (unit_end && end_now) || end_next_reg || end_pipe[2];
  // Place the rows of both words in the footprint: row g of the unit is row g mod 8 of block base + g / 8
  wire [7:0] row_base = {1'b0, lane_base, 2'd0};
  wire [6:0] unit_rows [0:3];
  assign unit_rows[0] = row_base[6:0] + row_low_a[6:0];
  assign unit_rows[1] = row_base[6:0] + row_low_a[6:0] + 7'd1;
  assign unit_rows[2] = row_base[6:0] + row_low_b[6:0];
  assign unit_rows[3] = row_base[6:0] + row_low_b[6:0] + 7'd1;

  // Blocks of the four rows at the read
  reg [19:0] blocks;
  reg [5:0] block_sum;
  integer row_index;
  always @(*) begin
    for (row_index = 0; row_index < 4; row_index = row_index + 1) begin
      block_sum = {1'b0, base_reg} + {2'd0, unit_rows[row_index][6:3]};
      blocks[5*row_index+:5] = (block_sum >= 6'd27) ? block_sum[4:0] - 5'd27 : block_sum[4:0];
    end
  end

  wire signed [9:0] footprint_rows = $signed({3'd0, reads, 1'b0});
  wire [1:0] keep_a = {(row_low_a + 10'sd1) >= 0 && (row_low_a + 10'sd1) < footprint_rows,
                       row_low_a >= 0 && row_low_a < footprint_rows};
  wire [1:0] keep_b = {(row_low_b + 10'sd1) >= 0 && (row_low_b + 10'sd1) < footprint_rows,
                       row_low_b >= 0 && row_low_b < footprint_rows};
  wire unused_rows = &{1'b0, unit_rows[1][2:0], unit_rows[3][2:0], row_base[7], block_sum[5], ctu_col};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      pend_valid_a <= 4'd0;
      pend_valid_b <= 4'd0;
      end_pipe     <= 3'd0;
      end_next_reg <= 1'b0;
      early_pipe   <= 2'b00;
    end else begin
      pend_valid_a <= {pend_valid_a[2:0], issue && inside_a && (keep_a != 2'b00)};
      pend_valid_b <= {pend_valid_b[2:0], issue && inside_b && (keep_b != 2'b00)};
      end_pipe     <= {end_pipe[1:0], unit_end && !end_early && !end_now && !end_next};
      end_next_reg <= unit_end && end_next;
      early_pipe   <= {early_pipe[0], last_start};
    end
    pend_lane0  <= {lane_b, lane_a};
    pend_lane1  <= pend_lane0;
    pend_row0   <= {unit_rows[2][2:0], unit_rows[0][2:0]};
    pend_row1   <= pend_row0;
    pend_block0 <= blocks;
    pend_block1 <= pend_block0;
    pend_keep0  <= {keep_b, keep_a};
    pend_keep1  <= pend_keep0;
  end

  function [2*ROW_W-1:0] lane_word;
    input [3*2*ROW_W-1:0] data;
    input [1:0] lane_index;
    begin
      case (lane_index)
        2'd0: lane_word = data[0+:2*ROW_W];
        2'd1: lane_word = data[2*ROW_W+:2*ROW_W];
        default: lane_word = data[4*ROW_W+:2*ROW_W];
      endcase
    end
  endfunction

  // Take the lanes' rows two cycles after the read and write them one cycle later, as the row shifts did
  reg [4*ROW_W-1:0] take_reg;
  reg [5:0] take_row_reg;
  reg [19:0] take_block_reg;
  reg [3:0] take_keep_reg;
  reg [4*ROW_W-1:0] fine_reg;
  reg [5:0] fine_row_reg;
  reg [19:0] fine_block_reg;
  reg [3:0] fine_keep_reg;

  always @(posedge clk) begin
    take_reg       <= {lane_word(lane_rd_data, pend_lane1[3:2]), lane_word(lane_rd_data, pend_lane1[1:0])};
    take_row_reg   <= pend_row1;
    take_block_reg <= pend_block1;
    take_keep_reg  <= pend_keep1;
    fine_reg       <= take_reg;
    fine_row_reg   <= take_row_reg;
    fine_block_reg <= take_block_reg;
    fine_keep_reg  <= take_keep_reg;
  end

  // Banks and enables of the four rows, the rows of a word consecutive and the pair's words two apart
  wire [2:0] fine_bank [0:3];
  assign fine_bank[0] = fine_row_reg[2:0];
  assign fine_bank[1] = fine_row_reg[2:0] + 3'd1;
  assign fine_bank[2] = fine_row_reg[5:3];
  assign fine_bank[3] = fine_row_reg[5:3] + 3'd1;
  wire [3:0] fine_on = {{2{pend_valid_b[3]}} & fine_keep_reg[3:2], {2{pend_valid_a[3]}} & fine_keep_reg[1:0]};

  // Footprint buffer of 27 blocks of eight rows, row k of a block in bank k, as a ring that holds the units
  // from their fetch to their last load. The four rows of a write are consecutive pairs four apart, so they
  // always fall in different banks.
  genvar bank;
  generate
    for (bank = 0; bank < 8; bank = bank + 1) begin : g_bank
      reg write;
      reg [4:0] write_block;
      reg [ROW_W-1:0] write_data;
      integer candidate;
      always @(*) begin
        write = 1'b0;
        write_block = fine_block_reg[0+:5];
        write_data = fine_reg[0+:ROW_W];
        for (candidate = 0; candidate < 4; candidate = candidate + 1) begin
          if (fine_on[candidate] && fine_bank[candidate] == bank) begin
            write = 1'b1;
            write_block = fine_block_reg[5*candidate+:5];
            write_data = fine_reg[ROW_W*candidate+:ROW_W];
          end
        end
      end

      jv_ram_1r1w #(
          .WIDTH(ROW_W),
          .DEPTH(27)
      ) u_rows (
          .clk  (clk),
          .we   (write),
          .waddr(write_block),
          .wdata(write_data),
          .re   (buf_re),
          .raddr(buf_addr),
          .rdata(buf_data[ROW_W*bank+:ROW_W])
      );
    end
  endgenerate

endmodule
