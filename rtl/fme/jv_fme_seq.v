// PU sequencer in post-order

`include "jv_defs.vh"

module jv_fme_seq (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // Start of a CTU with the integer-motion slot, and the CTU size inside the picture
    input wire       start,
    input wire       slot,
    input wire [6:0] width,
    input wire [6:0] height,

    // Integer-motion words
    output wire                 imv_rd_en,
    output wire                 imv_rd_slot,
    output wire [`JV_PU_W-1:0]  imv_rd_pu,
    input  wire [`JV_IMV_W-1:0] imv_rd_data,

    // Search predictor 4 * c2
    output wire [10:0] pmvx,
    output wire [ 8:0] pmvy,

    // Unit to the fetch
    output wire        fetch_valid,
    input  wire        fetch_ready,
    input  wire        fetch_done,
    output wire [ 1:0] unit_kind,
    output wire [ 3:0] unit_lanes,
    output wire [35:0] unit_vx,
    output wire [27:0] unit_vy,
    output wire [23:0] unit_x,
    output wire [23:0] unit_y,
    output wire [ 4:0] unit_base,

    // Fetched units to the evaluation, oldest first
    output wire         queue_valid,
    input  wire         queue_release,
    output wire [109:0] queue_unit
);

  localparam [1:0] KIND_8 = 2'd0;
  localparam [1:0] KIND_16 = 2'd1;
  localparam [1:0] KIND_32 = 2'd2;
  localparam [1:0] KIND_64 = 2'd3;
  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_WALK = 2'd1;

  // Load the words in post-order, after the predictor, so that each unit's words land just before its turn
  reg        load_active_reg;
  reg  [6:0] load_issued_reg;
  reg  [6:0] load_landed_reg;
  reg  [1:0] load_pend;
  reg  [6:0] load_step0;
  reg  [6:0] load_step1;
  reg  [6:0] load_pu0;
  reg  [6:0] load_pu1;
  reg  [6:0] load_pu;
  reg  [2:0] word_pu8_reg;
  reg  [2:0] word_quad16_reg;
  reg  [2:0] word_quad32_reg;
  reg        slot_reg;

  // Word 4 of a group is its 16x16 PU, group 4 of a quadrant its 32x32 PU and quadrant 4 the 64x64 PU
  always @(*) begin
    if (load_issued_reg == 7'd0) begin
      load_pu = 7'd85;
    end else if (word_quad32_reg == 3'd4) begin
      load_pu = 7'd0;
    end else if (word_quad16_reg == 3'd4) begin
      load_pu = 7'd1 + {5'd0, word_quad32_reg[1:0]};
    end else if (word_pu8_reg == 3'd4) begin
      load_pu = 7'd5 + {3'd0, word_quad32_reg[1:0], word_quad16_reg[1:0]};
    end else begin
      load_pu = 7'd21 + {1'b0, word_quad32_reg[1:0], word_quad16_reg[1:0], word_pu8_reg[1:0]};
    end
  end

  // Pass over a quadrant or a group that lies outside the picture in one step, since its words are zero
  wire [6:0] quadrant_x = {1'b0, word_quad32_reg[0], 5'd0};
  wire [6:0] quadrant_y = {1'b0, word_quad32_reg[1], 5'd0};
  wire [6:0] word_x = quadrant_x + {2'd0, word_quad16_reg[0], 4'd0};
  wire [6:0] word_y = quadrant_y + {2'd0, word_quad16_reg[1], 4'd0};
  wire word_start = load_issued_reg != 7'd0 && word_pu8_reg == 3'd0 && word_quad32_reg != 3'd4;
  wire skip_quadrant = word_start && word_quad16_reg == 3'd0 && (quadrant_x >= width || quadrant_y >= height);
  wire skip_group = word_start && word_quad16_reg != 3'd4 && (word_x >= width || word_y >= height);
  wire load_walk = load_active_reg && load_issued_reg <= 7'd85;
  wire load_issue = load_walk && !skip_group;
  wire [6:0] load_step = skip_quadrant ? 7'd21 : skip_group ? 7'd5 : 7'd1;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      load_active_reg <= 1'b0;
      load_issued_reg <= 7'd0;
      load_landed_reg <= 7'd0;
      load_pend       <= 2'b00;
      load_step0      <= 7'd0;
      load_step1      <= 7'd0;
      word_pu8_reg    <= 3'd0;
      word_quad16_reg <= 3'd0;
      word_quad32_reg <= 3'd0;
    end else begin
      load_pend <= {load_pend[0], load_issue};
      load_step0 <= load_walk ? load_step : 7'd0;
      load_step1 <= load_step0;
      if (start) begin
        load_active_reg <= 1'b1;
        load_issued_reg <= 7'd0;
        load_landed_reg <= 7'd0;
        word_pu8_reg    <= 3'd0;
        word_quad16_reg <= 3'd0;
        word_quad32_reg <= 3'd0;
      end else begin
        if (load_walk) begin
          load_issued_reg <= load_issued_reg + load_step;
          if (skip_quadrant) begin
            word_quad32_reg <= word_quad32_reg + 3'd1;
          end else if (skip_group) begin
            word_quad16_reg <= word_quad16_reg + 3'd1;
          end else if (load_issued_reg != 7'd0) begin
            if (word_quad16_reg == 3'd4) begin
              word_quad16_reg <= 3'd0;
              word_quad32_reg <= word_quad32_reg + 3'd1;
            end else if (word_pu8_reg == 3'd4) begin
              word_pu8_reg    <= 3'd0;
              word_quad16_reg <= word_quad16_reg + 3'd1;
            end else begin
              word_pu8_reg <= word_pu8_reg + 3'd1;
            end
          end
        end
        load_landed_reg <= load_landed_reg + load_step1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      slot_reg <= slot;
    end
    load_pu0 <= load_pu;
    load_pu1 <= load_pu0;
  end

  assign imv_rd_en   = load_issue;
  assign imv_rd_slot = slot_reg;
  assign imv_rd_pu   = load_pu;

  // Vectors by PU index, and the predictor
  reg [16:0] vector_mem[0:`JV_PU_COUNT-1];
  reg [15:0] c2_reg;
  always @(posedge clk) begin
    if (load_pend[1]) begin
      if (load_pu1 == 7'd85) begin
        c2_reg <= imv_rd_data[16:1];
      end else begin
        vector_mem[load_pu1] <= imv_rd_data[16:0];
      end
    end
  end

  wire unused_sad = &{1'b0, imv_rd_data[38:17]};
  assign pmvx = {c2_reg[8:0], 2'b00};
  assign pmvy = {c2_reg[15:9], 2'b00};

  // Walk the units: four 8x8 PUs and their 16x16 PU per group, then the 32x32 PU, the 64x64 PU last
  reg [1:0] state_reg;
  reg [1:0] kind_reg;
  reg [1:0] quad32_reg;
  reg [1:0] quad16_reg;
  reg [4:0] base_reg;
  reg [4:0] used_reg;

  wire [3:0] group = {quad32_reg, quad16_reg};
  wire [1:0] group_x = {quad32_reg[0], quad16_reg[0]};
  wire [1:0] group_y = {quad32_reg[1], quad16_reg[1]};
  reg  [6:0] pu;
  reg  [6:0] last_sequence;
  wire [6:0] quadrant_base = {quad32_reg, 4'd0} + {2'd0, quad32_reg, 2'd0} + {5'd0, quad32_reg};
  wire [6:0] group_base = quadrant_base + {3'd0, quad16_reg, 2'd0} + {5'd0, quad16_reg};
  always @(*) begin
    case (kind_reg)
      KIND_8: begin
        pu = 7'd21 + {1'b0, group, 2'b00};
        last_sequence = group_base + 7'd4;
      end
      KIND_16: begin
        pu = 7'd5 + {3'd0, group};
        last_sequence = group_base + 7'd5;
      end
      KIND_32: begin
        pu = 7'd1 + {5'd0, quad32_reg};
        last_sequence = quadrant_base + 7'd21;
      end
      default: begin
        pu = 7'd0;
        last_sequence = 7'd85;
      end
    endcase
  end

  // Larger PUs take part only when inside the picture, because the words of PUs passed over are not read
  reg  [7:0] unit_left;
  reg  [7:0] unit_top;
  reg  [7:0] unit_size;
  always @(*) begin
    case (kind_reg)
      KIND_16: begin
        unit_left = {2'd0, group_x, 4'd0};
        unit_top  = {2'd0, group_y, 4'd0};
        unit_size = 8'd16;
      end
      KIND_32: begin
        unit_left = {2'd0, quad32_reg[0], 5'd0};
        unit_top  = {2'd0, quad32_reg[1], 5'd0};
        unit_size = 8'd32;
      end
      default: begin
        unit_left = 8'd0;
        unit_top  = 8'd0;
        unit_size = 8'd64;
      end
    endcase
  end
  wire unit_inside = unit_left + unit_size <= {1'b0, width} && unit_top + unit_size <= {1'b0, height};

  // Lanes of the unit
  reg [ 3:0] lanes;
  reg [35:0] lane_vx;
  reg [27:0] lane_vy;
  reg [23:0] lane_x;
  reg [23:0] lane_y;
  reg [16:0] word;
  integer k;
  always @(*) begin
    lanes   = 4'd0;
    lane_vx = 36'd0;
    lane_vy = 28'd0;
    lane_x  = 24'd0;
    lane_y  = 24'd0;
    for (k = 0; k < 4; k = k + 1) begin
      if (kind_reg == KIND_8) begin
        word = vector_mem[pu+k[6:0]];
        lanes[k] = word[0] && {1'b0, group_x, k[0], 3'd0} < width && {1'b0, group_y, k[1], 3'd0} < height;
        lane_x[6*k+:6] = {group_x, k[0], 3'd0};
        lane_y[6*k+:6] = {group_y, k[1], 3'd0};
      end else begin
        word = vector_mem[pu];
        lanes[k] = (k == 0) && word[0] && unit_inside;
        case (kind_reg)
          KIND_16: begin
            lane_x[6*k+:6] = {group_x, 4'd0};
            lane_y[6*k+:6] = {group_y, 4'd0};
          end
          KIND_32: begin
            lane_x[6*k+:6] = {quad32_reg[0], 5'd0};
            lane_y[6*k+:6] = {quad32_reg[1], 5'd0};
          end
          default: begin
            lane_x[6*k+:6] = 6'd0;
            lane_y[6*k+:6] = 6'd0;
          end
        endcase
      end
      lane_vx[9*k+:9] = word[9:1];
      lane_vy[7*k+:7] = word[16:10];
    end
  end

  wire loaded = load_landed_reg > last_sequence;
  // Footprint blocks of eight rows: 2 for each 8x8 PU with a vector, 3, 5 and 9 for the larger PUs
  function [4:0] blocks;
    input [1:0] kind;
    input [3:0] vectors;
    begin
      if (vectors == 4'd0) begin
        blocks = 5'd0;
      end else begin
        case (kind)
          KIND_8: blocks = {1'b0, {2'd0, vectors[0]} + {2'd0, vectors[1]} + {2'd0, vectors[2]} + {2'd0, vectors[3]}, 1'b0};
          KIND_16: blocks = 5'd3;
          KIND_32: blocks = 5'd5;
          default: blocks = 5'd9;
        endcase
      end
    end
  endfunction

  wire [4:0] need = blocks(kind_reg, lanes);
  wire [4:0] freed = queue_release ? blocks(queue_unit[1:0], queue_unit[5:2]) : 5'd0;
  wire [5:0] base_sum = {1'b0, base_reg} + {1'b0, need};
  wire [4:0] base_next = (base_sum >= 6'd27) ? base_sum[4:0] - 5'd27 : base_sum[4:0];
  wire room = {1'b0, used_reg} + {1'b0, need} <= 6'd27;
  // Count a run of units without a vector into one marker. Queue entries are taken in post-order and a
  // unit's entry is complete once its fetch is, so a marker needs no wait.
  reg  [6:0] empty_count_reg;
  reg  [3:0] count_reg;
  wire walk = (state_reg == STATE_WALK) && loaded;
  wire empty = lanes == 4'd0;
  wire [6:0] unit_pus = (kind_reg == KIND_8) ? 7'd4 : 7'd1;
  wire queue_room = count_reg != 4'd8;
  wire count_empty = walk && empty && kind_reg != KIND_64;
  wire marker = walk && queue_room && ((empty && kind_reg == KIND_64) || (!empty && empty_count_reg != 7'd0));
  wire take_unit = walk && !empty && empty_count_reg == 7'd0 && queue_room && room && fetch_ready;
  wire take = count_empty || take_unit || (marker && empty);
  wire push = marker || take_unit;
  wire [6:0] marker_count = empty_count_reg + (empty ? unit_pus : 7'd0);
  wire last_unit = (kind_reg == KIND_64);
  wire [3:0] unit_group = (kind_reg == KIND_32) ? {2'd0, quad32_reg} : (kind_reg == KIND_64) ? 4'd0 : group;

  // Step to the next unit in post-order
  task advance;
    begin
      case (kind_reg)
        KIND_8: kind_reg <= KIND_16;
        KIND_16: begin
          quad16_reg <= quad16_reg + 2'd1;
          kind_reg   <= (quad16_reg == 2'd3) ? KIND_32 : KIND_8;
        end
        KIND_32: begin
          quad32_reg <= quad32_reg + 2'd1;
          kind_reg   <= (quad32_reg == 2'd3) ? KIND_64 : KIND_8;
        end
        default: kind_reg <= KIND_8;
      endcase
      state_reg <= last_unit ? STATE_IDLE : STATE_WALK;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg    <= STATE_IDLE;
      kind_reg     <= KIND_8;
      quad32_reg   <= 2'd0;
      quad16_reg   <= 2'd0;
      empty_count_reg <= 7'd0;
      base_reg     <= 5'd0;
      used_reg     <= 5'd0;
    end else begin
      used_reg     <= used_reg + (take_unit ? need : 5'd0) - freed;
      if (marker) begin
        empty_count_reg <= 7'd0;
      end else if (count_empty) begin
        empty_count_reg <= empty_count_reg + unit_pus;
      end
      if (start) begin
        state_reg  <= STATE_WALK;
        kind_reg   <= KIND_8;
        quad32_reg <= 2'd0;
        quad16_reg <= 2'd0;
        empty_count_reg <= 7'd0;
      end else if (take) begin
        if (take_unit) begin
          base_reg <= base_next;
        end
        advance;
      end
    end
  end

  wire [109:0] record = {base_reg, unit_group, pu, lane_x, lane_vy, lane_vx, lanes, kind_reg};

  assign fetch_valid = take_unit;
  assign unit_kind   = kind_reg;
  assign unit_lanes  = lanes;
  assign unit_vx     = lane_vx;
  assign unit_vy     = lane_vy;
  assign unit_x      = lane_x;
  assign unit_y      = lane_y;
  assign unit_base   = base_reg;

  // Queue of up to eight units in post-order, each complete once fetched, markers at once
  reg [109:0] entry_mem[0:7];
  reg [7:0] complete_reg;
  reg [2:0] head_reg;
  reg [2:0] tail_reg;
  reg [5:0] fetch_entry_reg;
  reg fetch_head_reg;
  reg fetch_tail_reg;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      count_reg      <= 4'd0;
      head_reg       <= 3'd0;
      tail_reg       <= 3'd0;
      complete_reg   <= 8'd0;
      fetch_head_reg <= 1'b0;
      fetch_tail_reg <= 1'b0;
    end else begin
      count_reg <= count_reg + (push ? 4'd1 : 4'd0) - (queue_release ? 4'd1 : 4'd0);
      if (push) begin
        tail_reg <= tail_reg + 3'd1;
      end
      if (queue_release) begin
        head_reg <= head_reg + 3'd1;
        complete_reg[head_reg] <= 1'b0;
      end
      if (marker) begin
        complete_reg[tail_reg] <= 1'b1;
      end
      if (take_unit) begin
        fetch_tail_reg <= !fetch_tail_reg;
      end
      if (fetch_done) begin
        fetch_head_reg <= !fetch_head_reg;
        complete_reg[fetch_entry_reg[3*fetch_head_reg+:3]] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_unit) begin
      entry_mem[tail_reg] <= record;
      fetch_entry_reg[3*fetch_tail_reg+:3] <= tail_reg;
    end
    if (marker) begin
      entry_mem[tail_reg] <= {record[109:101], marker_count, record[93:6], 4'd0, record[1:0]};
    end
  end

  assign queue_valid = complete_reg[head_reg];
  assign queue_unit  = entry_mem[head_reg];

endmodule
