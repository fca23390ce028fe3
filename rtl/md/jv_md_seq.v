// Pass sequencer and time counter

`include "jv_defs.vh"

module jv_md_seq (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire                       start,
    input  wire [11:0]                budget_eff,
    input  wire [6:0]                 ctu_cus,
    input  wire [12:0]                pass1_cycles,

    // Pass lists of the ranking
    input  wire [6:0]                 post_count,
    input  wire [`JV_MD_SIZES_W-1:0]  size_counts,
    output wire [6:0]                 post_index,
    input  wire [6:0]                 post_pu,
    output wire [6:0]                 size_index,
    input  wire [6:0]                 size_pu,

    // Rank and vector tables
    output wire [6:0]                 walk_pu,
    input  wire [`JV_MD_RANK_W-1:0]   walk_info,
    input  wire [17:0]                walk_modes,
    input  wire [23:0]                walk_nxn,
    input  wire [4*`JV_MD_VEC_W-1:0]  walk_vectors,

    // Evaluations in issue order
    output wire                       eval_push,
    output wire [`JV_MD_EVAL_W-1:0]   eval_data,
    input  wire                       eval_full,

    // Prediction requests of the inter evaluations
    output wire                       sample_push,
    input  wire                       sample_full,

    output wire                       done,
    output wire [`JV_MD_PASSES_W-1:0] pass_counts,
    output wire [12:0]                time_count,
    output wire [8:0]                 evals_issued
);

  localparam [12:0] T_LEAD  = 13'd240;
  localparam [12:0] T_CLOSE = 13'd96;

  localparam [1:0] PASS_1 = 2'd1;
  localparam [1:0] PASS_2 = 2'd2;
  localparam [1:0] PASS_3 = 2'd3;

  // Engine cycles of one evaluation with chroma (passes 1 and 3) or luma only (pass 2)
  function [12:0] pass_cycles(input [1:0] pass, input [1:0] level);
    begin
      case (level)
        2'd0: pass_cycles = (pass == PASS_2) ? 13'd4 : `JV_MD_CYCLES_8;
        2'd1: pass_cycles = (pass == PASS_2) ? 13'd16 : `JV_MD_CYCLES_16;
        2'd2: pass_cycles = (pass == PASS_2) ? 13'd64 : `JV_MD_CYCLES_32;
        default: pass_cycles = (pass == PASS_2) ? 13'd256 : `JV_MD_CYCLES_64;
      endcase
    end
  endfunction

  // Prediction fetch charged to an evaluation with new inter samples
  function [12:0] fetch_cycles(input [1:0] level);
    begin
      case (level)
        2'd0: fetch_cycles = `JV_MD_FETCH_8;
        2'd1: fetch_cycles = `JV_MD_FETCH_16;
        2'd2: fetch_cycles = `JV_MD_FETCH_32;
        default: fetch_cycles = `JV_MD_FETCH_64;
      endcase
    end
  endfunction

  // Coded split_transform_flag bins
  function [2:0] tree_bits(input [1:0] level, input split, input nxn);
    begin
      case (level)
        2'd0: tree_bits = nxn ? 3'd0 : 3'd1;
        2'd1, 2'd2: tree_bits = split ? 3'd5 : 3'd1;
        default: tree_bits = 3'd4;
      endcase
    end
  endfunction

  reg        active_reg;
  reg        sizes_reg;
  reg        second_reg;
  reg        stopped_reg;
  reg [1:0]  level_reg;
  reg [6:0]  index_reg;
  reg [12:0] time_reg;
  reg [9:0]  count1_reg;
  reg [9:0]  count2_reg;
  reg [9:0]  count3_reg;
  reg [8:0]  issued_reg;

  // Fetch: the next CU in post-order for passes 1 and 2, then by size in z-order for pass 3
  wire [6:0] level_count = (level_reg == 2'd0) ? size_counts[`JV_MD_SIZES_8] :
                           (level_reg == 2'd1) ? {2'd0, size_counts[`JV_MD_SIZES_16]} :
                           (level_reg == 2'd2) ? {4'd0, size_counts[`JV_MD_SIZES_32]} :
                           {6'd0, size_counts[`JV_MD_SIZES_64]};
  wire [6:0] level_base  = (level_reg == 2'd0) ? 7'd0 : (level_reg == 2'd1) ? 7'd64 :
                           (level_reg == 2'd2) ? 7'd80 : 7'd84;
  wire [6:0] list_count  = sizes_reg ? level_count : post_count;
  wire [6:0] list_pu     = sizes_reg ? size_pu : post_pu;
  wire       list_more   = (index_reg < list_count);
  wire       list_done   = sizes_reg ? !list_more : (index_reg == ctu_cus);

  assign post_index  = index_reg;
  assign size_index  = level_base + index_reg;

  reg                      entry_valid_reg;
  reg [6:0]                entry_pu_reg;
  reg [`JV_MD_RANK_W-1:0]  entry_info_reg;
  reg [17:0]               entry_modes_reg;
  reg [23:0]               entry_nxn_reg;
  reg [4*`JV_MD_VEC_W-1:0] entry_vectors_reg;

  wire consume;
  wire stop;
  wire fetch = active_reg && !stop && list_more && (!entry_valid_reg || consume);
  wire list_end = active_reg && list_done && !entry_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      entry_valid_reg <= 1'b0;
    end else if (fetch) begin
      entry_valid_reg <= 1'b1;
    end else if (consume || stop) begin
      entry_valid_reg <= 1'b0;
    end
    if (fetch) begin
      entry_pu_reg      <= list_pu;
      entry_info_reg    <= walk_info;
      entry_modes_reg   <= walk_modes;
      entry_nxn_reg     <= walk_nxn;
      entry_vectors_reg <= walk_vectors;
    end
  end

  // Decide: level and position of the CU from its PU index
  wire [6:0] pu    = entry_pu_reg;
  wire [1:0] level = (pu < 7'd1) ? 2'd3 : (pu < 7'd5) ? 2'd2 : (pu < 7'd21) ? 2'd1 : 2'd0;
  wire [6:0] z     = (level == 2'd0) ? pu - 7'd21 : (level == 2'd1) ? pu - 7'd5 : (level == 2'd2) ? pu - 7'd1 : 7'd0;
  wire [2:0] x8    = (level == 2'd0) ? {z[4], z[2], z[0]} : (level == 2'd1) ? {z[2], z[0], 1'b0} :
                     (level == 2'd2) ? {z[0], 2'b00} : 3'd0;
  wire [2:0] y8    = (level == 2'd0) ? {z[5], z[3], z[1]} : (level == 2'd1) ? {z[3], z[1], 1'b0} :
                     (level == 2'd2) ? {z[1], 2'b00} : 3'd0;
  wire       unused_ok = &{1'b0, z[6]};

  // Pass of this evaluation: 1 then 2 for each CU in post-order, 3 by size
  wire [1:0]  pass   = sizes_reg ? PASS_3 : second_reg ? PASS_2 : PASS_1;
  wire [2:0]  rank1  = entry_info_reg[`JV_MD_RANK_FIRST];
  wire [2:0]  rank2  = entry_info_reg[`JV_MD_RANK_SECOND];
  wire [2:0]  choice = (pass == PASS_3) ? rank2 : rank1;
  wire [5:0]  header = (pass == PASS_3) ? entry_info_reg[`JV_MD_RANK_HDR_SECOND] :
                                          entry_info_reg[`JV_MD_RANK_HDR_FIRST];
  wire        inter  = !choice[2];
  wire        nxn    = (choice == `JV_MD_CAND_NXN);
  wire        split  = (pass == PASS_2);
  wire [5:0]  mode   = entry_modes_reg[6*choice[1:0]+:6];
  wire [19:0] vector = entry_vectors_reg[`JV_MD_VEC_W*choice[1:0]+:`JV_MD_VEC_W];
  wire [23:0] modes  = inter ? {4'd0, vector} : nxn ? entry_nxn_reg : {4{mode}};
  wire [5:0]  header_tree = header + {3'b000, tree_bits(level, split, nxn)};

  // The time counter starts with every pass 1 evaluation already counted, so the pass 2 check of a CU can be
  // made right after its pass 1 evaluation; the checks and the counter equal those of the pass order
  wire [12:0] cycles2 = pass_cycles(PASS_2, level);
  wire [12:0] cycles  = pass_cycles(pass, level) + ((inter && pass == PASS_3) ? fetch_cycles(level) : 13'd0);
  wire        fits    = (time_reg + cycles + T_CLOSE <= {1'b0, budget_eff});
  wire        follows = !stopped_reg && !nxn && (time_reg + cycles2 + T_CLOSE <= {1'b0, budget_eff});
  wire        step    = active_reg && entry_valid_reg && !eval_full && !(inter && !split && sample_full);
  wire        issue   = step && ((pass == PASS_1) || fits);

  // A pass 2 evaluation reuses the prediction copy of the CU's pass 1 evaluation
  wire        keep    = inter && (pass == PASS_1) && follows;

  assign stop    = step && !issue && sizes_reg;
  assign consume = (issue && !(pass == PASS_1 && follows)) || (step && !issue && !sizes_reg);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg  <= 1'b0;
      sizes_reg   <= 1'b0;
      second_reg  <= 1'b0;
      stopped_reg <= 1'b0;
      level_reg   <= 2'd0;
      index_reg   <= 7'd0;
      time_reg    <= T_LEAD;
      count1_reg  <= 10'd0;
      count2_reg  <= 10'd0;
      count3_reg  <= 10'd0;
      issued_reg  <= 9'd0;
    end else if (start) begin
      active_reg  <= 1'b1;
      sizes_reg   <= 1'b0;
      second_reg  <= 1'b0;
      stopped_reg <= 1'b0;
      level_reg   <= 2'd0;
      index_reg   <= 7'd0;
      time_reg    <= T_LEAD + pass1_cycles;
      count1_reg  <= 10'd0;
      count2_reg  <= 10'd0;
      count3_reg  <= 10'd0;
      issued_reg  <= 9'd0;
    end else if (stop) begin
      active_reg <= 1'b0;
    end else begin
      if (fetch) begin
        index_reg <= index_reg + 7'd1;
      end

      // Pass 1 issues and, when pass 2 follows, stays on the entry; a failed pass 2 check stops passes 2 and 3
      if (step && pass == PASS_1) begin
        second_reg <= follows;
        if (!stopped_reg && !nxn && !follows) begin
          stopped_reg <= 1'b1;
        end
      end else if (step && pass == PASS_2) begin
        second_reg <= 1'b0;
      end
      if (issue) begin
        issued_reg <= issued_reg + 9'd1;
        case (pass)
          PASS_1:  count1_reg <= count1_reg + 10'd1;
          PASS_2: begin
            count2_reg <= count2_reg + 10'd1;
            time_reg   <= time_reg + cycles;
          end
          default: begin
            count3_reg <= count3_reg + 10'd1;
            time_reg   <= time_reg + cycles;
          end
        endcase
      end
      if (list_end) begin
        index_reg <= 7'd0;
        if (!sizes_reg) begin
          sizes_reg <= 1'b1;
          if (stopped_reg) begin
            active_reg <= 1'b0;
          end
        end else if (level_reg != 2'd3) begin
          level_reg <= level_reg + 2'd1;
        end else begin
          active_reg <= 1'b0;
        end
      end
    end
  end

  assign walk_pu      = list_pu;
  assign eval_push    = issue;
  assign sample_push  = issue && inter && !split;
  assign done         = !active_reg;
  assign time_count   = time_reg;
  assign evals_issued = issued_reg;

  // Pack the evaluation; an inter evaluation carries its vector in the mode field
  assign eval_data[`JV_MD_EVAL_PU]     = pu;
  assign eval_data[`JV_MD_EVAL_LEVEL]  = level;
  assign eval_data[`JV_MD_EVAL_X8]     = x8;
  assign eval_data[`JV_MD_EVAL_Y8]     = y8;
  assign eval_data[`JV_MD_EVAL_NXN]    = nxn;
  assign eval_data[`JV_MD_EVAL_SPLIT]  = split;
  assign eval_data[`JV_MD_EVAL_CHROMA] = !split;
  assign eval_data[`JV_MD_EVAL_MODES]  = modes;
  assign eval_data[`JV_MD_EVAL_CAND]   = choice;
  assign eval_data[`JV_MD_EVAL_HEADER] = header_tree;
  assign eval_data[`JV_MD_EVAL_PASS]   = pass;
  assign eval_data[`JV_MD_EVAL_INTER]  = inter;
  assign eval_data[`JV_MD_EVAL_KEEP]   = keep;

  assign pass_counts[`JV_MD_PASSES_1] = count1_reg;
  assign pass_counts[`JV_MD_PASSES_2] = count2_reg;
  assign pass_counts[`JV_MD_PASSES_3] = count3_reg;

endmodule
