// Closing decision, decision words and R_ctu

`include "jv_defs.vh"

module jv_md_close (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        flush,
    input  wire                        start,
    input  wire [3:0]                  ctu_width8,
    input  wire [3:0]                  ctu_height8,
    input  wire [28:0]                 lambda_sse,

    // Best option of every CU
    input  wire [85*40-1:0]            best_j,
    input  wire [85*`JV_MD_KEY_W-1:0]  best_key,
    input  wire [85*20-1:0]            best_rate,

    // Modes of the leaf CUs
    output wire [4*`JV_PU_W-1:0]       word_pu,
    input  wire [4*`JV_MD_WORD_W-1:0]  word_modes,
    input  wire [85*4*`JV_MD_VEC_W-1:0] best_vectors,

    // Decision words, four 8x8 blocks a row
    output wire                        dec_wr_en,
    output wire [3:0]                  dec_wr_row,
    output wire [4*`JV_DEC_W-1:0]      dec_wr_data,

    // Final decisions for the next CTUs
    output wire                        left_wr_en,
    output wire [3:0]                  left_wr_unit,
    output wire [4*`JV_MD_LEFT_W-1:0]  left_wr_data,
    output wire                        above_wr_en,
    output wire [1:0]                  above_wr_group,
    output wire [2*`JV_MD_ABOVE_W-1:0] above_wr_data,

    output wire                        done,
    output wire [`JV_RCTU_W-1:0]       rctu
);

  localparam [39:0] SAT40 = 40'hFF_FFFF_FFFF;
  localparam [1:0]  KIND_NONE  = 2'd0;
  localparam [1:0]  KIND_INTRA = 2'd1;
  localparam [1:0]  KIND_INTER = 2'd2;
  localparam        KEY_W      = `JV_MD_KEY_W;
  localparam        VECTORS_W  = 4 * `JV_MD_VEC_W;

  function [39:0] sat40(input [42:0] value);
    begin
      sat40 = (value > {3'b000, SAT40}) ? SAT40 : value[39:0];
    end
  endfunction

  // Flag cost rnd(lambda_sse, 1)
  wire [13:0] flag_cost = {1'b0, lambda_sse[28:16]} + {13'd0, lambda_sse[15]};
  wire        unused_ok = &{1'b0, lambda_sse[14:0]};

  // Node geometry in 8x8 units: it exists when its top-left lies in the picture, and is whole when all of it does
  function node_exists(input [2:0] x8, input [2:0] y8, input [3:0] width8, input [3:0] height8);
    begin
      node_exists = ({1'b0, x8} < width8) && ({1'b0, y8} < height8);
    end
  endfunction

  function node_inside(input [2:0] x8, input [2:0] y8, input [3:0] span, input [3:0] width8,
                       input [3:0] height8);
    begin
      node_inside = ({1'b0, x8} + span <= width8) && ({1'b0, y8} + span <= height8);
    end
  endfunction

  // Phase A: close the 16x16 nodes, then the 32x32 nodes, then the 64x64 node
  reg        close_active_reg;
  reg [4:0]  node_reg;
  reg [4:0]  written_reg;
  reg [39:0] star16_reg[0:15];
  reg [39:0] star32_reg[0:3];
  reg [15:0] split16_reg;
  reg [3:0]  split32_reg;
  reg        split64_reg;

  wire at16 = (node_reg < 5'd16);
  wire at32 = (node_reg >= 5'd16) && (node_reg < 5'd20);
  wire node_ready = at16 || (at32 && written_reg >= 5'd16) || (node_reg == 5'd20 && written_reg >= 5'd20);
  wire node_issue = close_active_reg && node_ready;

  wire [3:0] g16 = node_reg[3:0];
  wire [1:0] q32 = node_reg[1:0];

  // Options of the node and its four children, each read once from the table of its size
  wire [4*40-1:0]  j32       = best_j[40*1+:4*40];
  wire [16*40-1:0] j16       = best_j[40*5+:16*40];
  wire [64*40-1:0] j8        = best_j[40*21+:64*40];
  wire [4*40-1:0]  j8_group  = j8[4*40*g16+:4*40];

  reg  [39:0]  own;
  reg  [159:0] children;
  reg          whole;
  integer      k;

  always @(*) begin
    children = 160'd0;
    if (at16) begin
      own    = j16[40*g16+:40];
      whole  = node_inside({g16[2], g16[0], 1'b0}, {g16[3], g16[1], 1'b0}, 4'd2, ctu_width8, ctu_height8);
      for (k = 0; k < 4; k = k + 1) begin
        if (node_exists({g16[2], g16[0], k[0]}, {g16[3], g16[1], k[1]}, ctu_width8, ctu_height8)) begin
          children[40*k+:40] = j8_group[40*k+:40];
        end
      end
    end else if (at32) begin
      own    = j32[40*q32+:40];
      whole  = node_inside({q32[0], 2'b00}, {q32[1], 2'b00}, 4'd4, ctu_width8, ctu_height8);
      for (k = 0; k < 4; k = k + 1) begin
        if (node_exists({q32[0], k[0], 1'b0}, {q32[1], k[1], 1'b0}, ctu_width8, ctu_height8)) begin
          children[40*k+:40] = star16_reg[4*q32+k];
        end
      end
    end else begin
      own    = best_j[39:0];
      whole  = (ctu_width8 == 4'd8) && (ctu_height8 == 4'd8);
      for (k = 0; k < 4; k = k + 1) begin
        if (node_exists({k[0], 2'b00}, {k[1], 2'b00}, ctu_width8, ctu_height8)) begin
          children[40*k+:40] = star32_reg[k];
        end
      end
    end
  end

  reg        c1_valid_reg;
  reg [4:0]  c1_node_reg;
  reg        c1_inside_reg;
  reg [40:0] c1_pair_low_reg;
  reg [40:0] c1_pair_high_reg;
  reg [40:0] c1_leaf_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      c1_valid_reg <= 1'b0;
    end else begin
      c1_valid_reg <= node_issue;
    end
    c1_node_reg      <= node_reg;
    c1_inside_reg    <= whole;
    c1_pair_low_reg  <= {1'b0, children[39:0]} + {1'b0, children[79:40]};
    c1_pair_high_reg <= {1'b0, children[119:80]} + {1'b0, children[159:120]};
    c1_leaf_reg      <= {1'b0, own} + {27'd0, flag_cost};
  end

  reg        c2_valid_reg;
  reg [4:0]  c2_node_reg;
  reg        c2_inside_reg;
  reg [42:0] c2_split_reg;
  reg [40:0] c2_leaf_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      c2_valid_reg <= 1'b0;
    end else begin
      c2_valid_reg <= c1_valid_reg;
    end
    c2_node_reg   <= c1_node_reg;
    c2_inside_reg <= c1_inside_reg;
    c2_split_reg  <= {2'b00, c1_pair_low_reg} + {2'b00, c1_pair_high_reg}
                     + (c1_inside_reg ? {29'd0, flag_cost} : 43'd0);
    c2_leaf_reg   <= c1_leaf_reg;
  end

  // Split when J_split < J_leaf; a node not wholly in the picture is split without a flag
  wire [39:0] split_cost = sat40(c2_split_reg);
  wire [39:0] leaf_cost  = sat40({2'b00, c2_leaf_reg});
  wire        split_now  = !c2_inside_reg || (split_cost < leaf_cost);
  wire [39:0] star_now   = split_now ? split_cost : leaf_cost;

  always @(posedge clk) begin
    if (c2_valid_reg) begin
      if (c2_node_reg < 5'd16) begin
        star16_reg[c2_node_reg[3:0]]  <= star_now;
        split16_reg[c2_node_reg[3:0]] <= split_now;
      end else if (c2_node_reg < 5'd20) begin
        star32_reg[c2_node_reg[1:0]]  <= star_now;
        split32_reg[c2_node_reg[1:0]] <= split_now;
      end else begin
        split64_reg <= split_now;
      end
    end
  end

  wire close_end = c2_valid_reg && (c2_node_reg == 5'd20);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      close_active_reg <= 1'b0;
      node_reg         <= 5'd0;
      written_reg      <= 5'd0;
    end else if (start) begin
      close_active_reg <= 1'b1;
      node_reg         <= 5'd0;
      written_reg      <= 5'd0;
    end else begin
      if (node_issue) begin
        node_reg <= node_reg + 5'd1;
        if (node_reg == 5'd20) begin
          close_active_reg <= 1'b0;
        end
      end
      if (c2_valid_reg) begin
        written_reg <= written_reg + 5'd1;
      end
    end
  end

  // Phase B: one 16x16 group of four decision words a cycle
  reg       word_active_reg;
  reg [3:0] group_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      word_active_reg <= 1'b0;
      group_reg       <= 4'd0;
    end else if (close_end) begin
      word_active_reg <= 1'b1;
      group_reg       <= 4'd0;
    end else if (word_active_reg) begin
      group_reg <= group_reg + 4'd1;
      if (group_reg == 4'd15) begin
        word_active_reg <= 1'b0;
      end
    end
  end

  wire [1:0]                quad = group_reg[3:2];
  wire [`JV_DEC_W-1:0]      words[0:3];
  wire [`JV_MD_LEFT_W-1:0]  unit_top[0:3];
  wire [`JV_MD_LEFT_W-1:0]  unit_bottom[0:3];
  wire [`JV_MD_ABOVE_W-1:0] above_entry[0:3];
  wire [21:0]               rate_term[0:3];

  // Size of the leaf CUs of the group, the same for its four blocks
  reg [1:0] level;

  always @(*) begin
    if (!split64_reg) begin
      level = 2'd3;
    end else if (!split32_reg[quad]) begin
      level = 2'd2;
    end else if (!split16_reg[group_reg]) begin
      level = 2'd1;
    end else begin
      level = 2'd0;
    end
  end

  // Read the options of the group's leaves once: one 64x64, 32x32 or 16x16 CU, or four 8x8 CUs in a row
  wire [4*KEY_W-1:0]          keys32    = best_key[KEY_W*1+:4*KEY_W];
  wire [16*KEY_W-1:0]         keys16    = best_key[KEY_W*5+:16*KEY_W];
  wire [64*KEY_W-1:0]         keys8     = best_key[KEY_W*21+:64*KEY_W];
  wire [4*20-1:0]             rates32   = best_rate[20*1+:4*20];
  wire [16*20-1:0]            rates16   = best_rate[20*5+:16*20];
  wire [64*20-1:0]            rates8    = best_rate[20*21+:64*20];
  wire [4*VECTORS_W-1:0]      vectors32 = best_vectors[VECTORS_W*1+:4*VECTORS_W];
  wire [16*VECTORS_W-1:0]     vectors16 = best_vectors[VECTORS_W*5+:16*VECTORS_W];
  wire [64*VECTORS_W-1:0]     vectors8  = best_vectors[VECTORS_W*21+:64*VECTORS_W];

  reg [KEY_W-1:0]     wide_key;
  reg [19:0]          wide_rate;
  reg [VECTORS_W-1:0] wide_vectors;

  always @(*) begin
    case (level)
      2'd3: begin
        wide_key     = best_key[0+:KEY_W];
        wide_rate    = best_rate[0+:20];
        wide_vectors = best_vectors[0+:VECTORS_W];
      end
      2'd2: begin
        wide_key     = keys32[KEY_W*quad+:KEY_W];
        wide_rate    = rates32[20*quad+:20];
        wide_vectors = vectors32[VECTORS_W*quad+:VECTORS_W];
      end
      default: begin
        wide_key     = keys16[KEY_W*group_reg+:KEY_W];
        wide_rate    = rates16[20*group_reg+:20];
        wide_vectors = vectors16[VECTORS_W*group_reg+:VECTORS_W];
      end
    endcase
  end

  wire [4*KEY_W-1:0]     group_keys    = keys8[4*KEY_W*group_reg+:4*KEY_W];
  wire [4*20-1:0]        group_rates   = rates8[4*20*group_reg+:4*20];
  wire [4*VECTORS_W-1:0] group_vectors = vectors8[4*VECTORS_W*group_reg+:4*VECTORS_W];

  genvar block;
  generate
    for (block = 0; block < 4; block = block + 1) begin : g_word
      wire [5:0] z  = {group_reg, block[1:0]};
      wire [2:0] x8 = {z[4], z[2], z[0]};
      wire [2:0] y8 = {z[5], z[3], z[1]};
      wire present = node_exists(x8, y8, ctu_width8, ctu_height8);

      // Leaf CU that covers the block
      wire [6:0] leaf = (level == 2'd3) ? 7'd0 : (level == 2'd2) ? 7'd1 + {5'd0, quad} :
                        (level == 2'd1) ? 7'd5 + {3'd0, group_reg} : 7'd21 + {1'b0, z};
      wire       four_leaves = (level == 2'd0);

      wire [KEY_W-1:0]         key        = four_leaves ? group_keys[KEY_W*block+:KEY_W] : wide_key;
      wire [19:0]              rate       = four_leaves ? group_rates[20*block+:20] : wide_rate;
      wire [VECTORS_W-1:0]     vectors    = four_leaves ? group_vectors[VECTORS_W*block+:VECTORS_W] : wide_vectors;
      wire [`JV_MD_CAND_W-1:0] candidate  = key[`JV_MD_KEY_CAND];
      wire                     nxn        = (candidate == `JV_MD_CAND_NXN);
      wire                     inter      = !candidate[2];
      wire                     skip       = (key[`JV_MD_KEY_VARIANT] == `JV_MD_VARIANT_SKIP);
      wire [`JV_MD_WORD_W-1:0] modes      = word_modes[`JV_MD_WORD_W*block+:`JV_MD_WORD_W];
      wire [17:0]              rank_modes = modes[`JV_MD_WORD_RANKS];
      wire [23:0]              nxn_modes  = modes[`JV_MD_WORD_NXN];
      wire [5:0]               mode_2nx2n = inter ? 6'd0 : rank_modes[`JV_MODE_W*candidate[1:0]+:`JV_MODE_W];
      wire [23:0]              pu_modes   = nxn ? nxn_modes : {18'd0, mode_2nx2n};
      wire [2:0]               prediction = nxn ? `JV_PRED_INTRA_NXN : !inter ? `JV_PRED_INTRA :
                                            skip ? `JV_PRED_SKIP :
                                            (candidate == `JV_MD_CAND_AMVP) ? `JV_PRED_AMVP : `JV_PRED_MERGE;
      wire [`JV_MD_VEC_W-1:0]  vector     = vectors[`JV_MD_VEC_W*candidate[1:0]+:`JV_MD_VEC_W];
      wire [15:0]              mv_x       = inter ? {{5{vector[10]}}, vector[`JV_MD_VEC_X]} : 16'd0;
      wire [15:0]              mv_y       = inter ? {{7{vector[19]}}, vector[`JV_MD_VEC_Y]} : 16'd0;
      wire [`JV_DEC_W-1:0]     word;

      assign word[`JV_DEC_SIZE]      = level;
      assign word[`JV_DEC_PRED]      = prediction;
      assign word[`JV_DEC_TU_SPLIT]  = (key[`JV_MD_KEY_VARIANT] == `JV_MD_VARIANT_SPLIT);
      assign word[`JV_DEC_MERGE_IDX] = (inter && candidate != `JV_MD_CAND_AMVP) ? candidate[1:0] : 2'd0;
      assign word[`JV_DEC_MV_X]      = mv_x;
      assign word[`JV_DEC_MV_Y]      = mv_y;
      assign word[`JV_DEC_MODE0]     = pu_modes[0+:`JV_MODE_W];
      assign word[`JV_DEC_MODE1]     = pu_modes[`JV_MODE_W+:`JV_MODE_W];
      assign word[`JV_DEC_MODE2]     = pu_modes[2*`JV_MODE_W+:`JV_MODE_W];
      assign word[`JV_DEC_MODE3]     = pu_modes[3*`JV_MODE_W+:`JV_MODE_W];

      assign word_pu[`JV_PU_W*block+:`JV_PU_W] = leaf;
      assign words[block] = present ? word : {`JV_DEC_W{1'b0}};

      // Modes along the right column and the bottom row, for the neighbor buffers
      wire [5:0] mode_top_right = nxn ? nxn_modes[`JV_MODE_W+:`JV_MODE_W] : mode_2nx2n;
      wire [5:0] mode_bottom_left = nxn ? nxn_modes[2*`JV_MODE_W+:`JV_MODE_W] : mode_2nx2n;
      wire [5:0] mode_bottom_right = nxn ? nxn_modes[3*`JV_MODE_W+:`JV_MODE_W] : mode_2nx2n;
      wire [1:0] kind = !present ? KIND_NONE : inter ? KIND_INTER : KIND_INTRA;

      assign unit_top[block][`JV_MD_LEFT_MODE]    = mode_top_right;
      assign unit_top[block][`JV_MD_LEFT_KIND]    = kind;
      assign unit_top[block][`JV_MD_LEFT_MV]      = {mv_y, mv_x};
      assign unit_bottom[block][`JV_MD_LEFT_MODE] = mode_bottom_right;
      assign unit_bottom[block][`JV_MD_LEFT_KIND] = kind;
      assign unit_bottom[block][`JV_MD_LEFT_MV]   = {mv_y, mv_x};

      assign above_entry[block][`JV_MD_ABOVE_MODE_RIGHT] = mode_bottom_right;
      assign above_entry[block][`JV_MD_ABOVE_MODE_LEFT]  = mode_bottom_left;
      assign above_entry[block][`JV_MD_ABOVE_KIND]       = kind;
      assign above_entry[block][`JV_MD_ABOVE_MV]         = {mv_y, mv_x};

      // Rate of the leaf, counted at its first block, and the coded split_cu_flag of each node reached
      wire [5:0] leaf_blocks = (level == 2'd3) ? 6'd63 : (level == 2'd2) ? 6'd15 : (level == 2'd1) ? 6'd3 : 6'd0;
      wire       leaf_first  = ((z & leaf_blocks) == 6'd0);
      wire [2:0] flags = {2'b00, z == 6'd0 && ctu_width8 == 4'd8 && ctu_height8 == 4'd8}
                         + {2'b00, z[3:0] == 4'd0 && split64_reg
                                   && node_inside({z[4], 2'b00}, {z[5], 2'b00}, 4'd4, ctu_width8, ctu_height8)}
                         + {2'b00, z[1:0] == 2'd0 && split64_reg && split32_reg[quad]
                                   && node_inside({z[4], z[2], 1'b0}, {z[5], z[3], 1'b0}, 4'd2, ctu_width8,
                                                  ctu_height8)};
      assign rate_term[block] = {19'd0, flags} + ((present && leaf_first) ? {2'd0, rate} : 22'd0);
    end
  endgenerate

  // Write the row, then add its rates
  reg                   w1_valid_reg;
  reg                   w1_last_reg;
  reg [3:0]             w1_group_reg;
  reg [4*`JV_DEC_W-1:0] w1_words_reg;
  reg [87:0]            w1_rates_reg;
  reg [`JV_RCTU_W-1:0]  rctu_reg;
  reg                   done_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      w1_valid_reg <= 1'b0;
      w1_last_reg  <= 1'b0;
      done_reg     <= 1'b0;
    end else begin
      w1_valid_reg <= word_active_reg;
      w1_last_reg  <= word_active_reg && (group_reg == 4'd15);
      done_reg     <= w1_last_reg;
    end
    w1_group_reg <= group_reg;
    w1_words_reg <= {words[3], words[2], words[1], words[0]};
    w1_rates_reg <= {rate_term[3], rate_term[2], rate_term[1], rate_term[0]};
  end

  always @(posedge clk) begin
    if (start) begin
      rctu_reg <= {`JV_RCTU_W{1'b0}};
    end else if (w1_valid_reg) begin
      rctu_reg <= rctu_reg + {2'd0, w1_rates_reg[21:0]} + {2'd0, w1_rates_reg[43:22]} + {2'd0, w1_rates_reg[65:44]}
                  + {2'd0, w1_rates_reg[87:66]};
    end
  end

  // Blocks 1 and 3 of the groups in the right column hold the CTU's last 4x4 column
  assign left_wr_en   = word_active_reg && group_reg[2] && group_reg[0];
  assign left_wr_unit = {group_reg[3], group_reg[1], 2'b00};
  assign left_wr_data = {unit_bottom[3], unit_top[3], unit_bottom[1], unit_top[1]};

  assign dec_wr_en      = w1_valid_reg;
  assign dec_wr_row     = w1_group_reg;
  assign dec_wr_data    = w1_words_reg;
  assign above_wr_en    = word_active_reg && group_reg[3] && group_reg[1];
  assign above_wr_group = {group_reg[2], group_reg[0]};
  assign above_wr_data  = {above_entry[3], above_entry[2]};
  assign done           = done_reg;
  assign rctu           = rctu_reg;

endmodule
