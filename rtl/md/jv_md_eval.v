// Evaluation results and the best option of each CU

`include "jv_defs.vh"

module jv_md_eval (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire                       start,
    input  wire [28:0]                lambda_sse,

    // One entry per issued evaluation
    input  wire                       info_push,
    input  wire [`JV_MD_INFO_W-1:0]   info_data,
    output wire                       info_full,

    // Estimates of engine A's quantizer, one per block
    input  wire                       est_valid,
    input  wire [2*`JV_RATE_W-1:0]    est_rate,
    input  wire [2*`JV_DIST_W-1:0]    est_dist,
    input  wire [`JV_MD_USER_W-1:0]   est_user,

    // Best skip option of a CU
    input  wire                       skip_valid,
    input  wire [`JV_PU_W-1:0]        skip_pu,
    input  wire [1:0]                 skip_index,
    input  wire [39:0]                skip_j,

    // Best option of every CU: J, key and its rate
    output wire [85*40-1:0]           best_j,
    output wire [85*`JV_MD_KEY_W-1:0] best_key,
    output wire [85*20-1:0]           best_rate,
    output wire [8:0]                 evals_done,
    output wire                       idle
);

  localparam [39:0] SAT40 = 40'hFF_FFFF_FFFF;

  function [39:0] sat40(input [41:0] value);
    begin
      sat40 = (value > {2'b00, SAT40}) ? SAT40 : value[39:0];
    end
  endfunction

  wire [`JV_MD_INFO_W-1:0] info_head;
  wire [`JV_MD_INFO_W-1:0] info_head_next;
  wire [5:0]               info_count;
  wire                     info_empty;
  wire                     info_pop;

  jv_md_fifo #(
      .WIDTH(`JV_MD_INFO_W),
      .DEPTH(32)
  ) u_info (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (info_push),
      .push_data(info_data),
      .pop      (info_pop),
      .head     (info_head),
      .head_next(info_head_next),
      .empty    (info_empty),
      .full     (info_full),
      .count    (info_count)
  );

  // Stage 0: add each block to the luma or chroma sums of the evaluation
  wire        block_pair   = est_user[`JV_MD_USER_PAIR];
  wire        block_last   = est_user[`JV_MD_USER_LAST];
  wire        block_chroma = est_user[`JV_MD_USER_CHROMA];
  wire        take         = est_valid && !flush;
  wire [32:0] block_dist   = {1'b0, est_dist[31:0]} + (block_pair ? {1'b0, est_dist[63:32]} : 33'd0);
  wire [16:0] block_rate   = {1'b0, est_rate[15:0]} + (block_pair ? {1'b0, est_rate[31:16]} : 17'd0);

  reg  [39:0] luma_dist_reg;
  reg  [19:0] luma_rate_reg;
  reg  [39:0] chroma_dist_reg;
  reg  [19:0] chroma_rate_reg;

  wire [39:0] luma_dist   = block_chroma ? luma_dist_reg : sat40({2'b00, luma_dist_reg} + {9'd0, block_dist});
  wire [19:0] luma_rate   = block_chroma ? luma_rate_reg : luma_rate_reg + {3'd0, block_rate};
  wire [39:0] chroma_dist = block_chroma ? sat40({2'b00, chroma_dist_reg} + {9'd0, block_dist}) : chroma_dist_reg;
  wire [19:0] chroma_rate = block_chroma ? chroma_rate_reg + {3'd0, block_rate} : chroma_rate_reg;

  wire finish = take && block_last;

  always @(posedge clk) begin
    if (!rst_n || flush || finish) begin
      luma_dist_reg   <= 40'd0;
      luma_rate_reg   <= 20'd0;
      chroma_dist_reg <= 40'd0;
      chroma_rate_reg <= 20'd0;
    end else if (take) begin
      luma_dist_reg   <= luma_dist;
      luma_rate_reg   <= luma_rate;
      chroma_dist_reg <= chroma_dist;
      chroma_rate_reg <= chroma_rate;
    end
  end

  assign info_pop = finish;

  // Pass 1 keeps its chroma terms for the pass 2 evaluation of the same CU
  localparam SAVED_DIST = 0;
  localparam SAVED_RATE = SAVED_DIST + 40;
  localparam SAVED_W    = SAVED_RATE + 20;

  wire [6:0]         info_pu = info_head[`JV_MD_INFO_PU];
  wire [SAVED_W-1:0] chroma_saved;

  reg                     e1_valid_reg;
  reg [`JV_MD_INFO_W-1:0] e1_info_reg;
  reg [39:0]              e1_luma_dist_reg;
  reg [19:0]              e1_luma_rate_reg;
  reg [39:0]              e1_chroma_dist_reg;
  reg [19:0]              e1_chroma_rate_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      e1_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= finish;
    end
    if (finish) begin
      e1_info_reg        <= info_head;
      e1_luma_dist_reg   <= luma_dist;
      e1_luma_rate_reg   <= luma_rate;
      e1_chroma_dist_reg <= chroma_dist;
      e1_chroma_rate_reg <= chroma_rate;
    end
  end

  wire [6:0] e1_pu     = e1_info_reg[`JV_MD_INFO_PU];
  wire [1:0] e1_pass   = e1_info_reg[`JV_MD_INFO_PASS];
  wire [5:0] e1_header = e1_info_reg[`JV_MD_INFO_HEADER];
  wire       e1_reuse  = (e1_pass == 2'd2);

  wire [SAVED_W-1:0] chroma_terms;

  assign chroma_terms[SAVED_DIST+:40] = e1_chroma_dist_reg;
  assign chroma_terms[SAVED_RATE+:20] = e1_chroma_rate_reg;

  jv_ram_1r1w #(
      .WIDTH(SAVED_W),
      .DEPTH(85)
  ) u_chroma (
      .clk  (clk),
      .we   (e1_valid_reg && e1_pass == 2'd1),
      .waddr(e1_pu),
      .wdata(chroma_terms),
      .re   (finish),
      .raddr(info_pu),
      .rdata(chroma_saved)
  );

  // Stage 1: total rate and distortion, carrying the PU, split and candidate of the evaluation
  localparam ITEM_PU    = 0;
  localparam ITEM_SPLIT = ITEM_PU + `JV_PU_W;
  localparam ITEM_CAND  = ITEM_SPLIT + 1;
  localparam ITEM_W     = ITEM_CAND + `JV_MD_CAND_W;

  wire [39:0] used_chroma_dist = e1_reuse ? chroma_saved[SAVED_DIST+:40] : e1_chroma_dist_reg;
  wire [19:0] used_chroma_rate = e1_reuse ? chroma_saved[SAVED_RATE+:20] : e1_chroma_rate_reg;

  reg              e2_valid_reg;
  reg [ITEM_W-1:0] e2_info_reg;
  reg [19:0]       e2_rate_reg;
  reg [39:0]       e2_dist_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      e2_valid_reg <= 1'b0;
    end else begin
      e2_valid_reg <= e1_valid_reg;
    end
    e2_info_reg[ITEM_PU+:`JV_PU_W]        <= e1_info_reg[`JV_MD_INFO_PU];
    e2_info_reg[ITEM_SPLIT]               <= e1_info_reg[`JV_MD_INFO_SPLIT];
    e2_info_reg[ITEM_CAND+:`JV_MD_CAND_W] <= e1_info_reg[`JV_MD_INFO_CAND];
    e2_rate_reg <= {14'd0, e1_header} + e1_luma_rate_reg + used_chroma_rate;
    e2_dist_reg <= sat40({2'b00, e1_luma_dist_reg} + {2'b00, used_chroma_dist});
  end

  // Stage 2: lambda_sse times the rate, in two 10-bit halves
  reg              e3_valid_reg;
  reg [ITEM_W-1:0] e3_info_reg;
  reg [19:0]       e3_rate_reg;
  reg [39:0]       e3_dist_reg;
  reg [38:0]       e3_low_reg;
  reg [38:0]       e3_high_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      e3_valid_reg <= 1'b0;
    end else begin
      e3_valid_reg <= e2_valid_reg;
    end
    e3_info_reg <= e2_info_reg;
    e3_rate_reg <= e2_rate_reg;
    e3_dist_reg <= e2_dist_reg;
    e3_low_reg  <= {10'd0, lambda_sse} * {29'd0, e2_rate_reg[9:0]};
    e3_high_reg <= {10'd0, lambda_sse} * {29'd0, e2_rate_reg[19:10]};
  end

  // Stage 3: rnd(lambda_sse, R)
  wire [48:0] product = {10'd0, e3_low_reg} + {e3_high_reg, 10'd0};
  wire        unused_ok = &{1'b0, product[14:0], info_head_next, info_count, est_user[`JV_MD_USER_INTER]};

  reg              e4_valid_reg;
  reg [ITEM_W-1:0] e4_info_reg;
  reg [19:0]       e4_rate_reg;
  reg [39:0]       e4_dist_reg;
  reg [33:0]       e4_rounded_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      e4_valid_reg <= 1'b0;
    end else begin
      e4_valid_reg <= e3_valid_reg;
    end
    e4_info_reg    <= e3_info_reg;
    e4_rate_reg    <= e3_rate_reg;
    e4_dist_reg    <= e3_dist_reg;
    e4_rounded_reg <= {1'b0, product[48:16]} + {33'd0, product[15]};
  end

  // Stage 4: J = sat40(D + rnd(lambda_sse, R))
  reg              e5_valid_reg;
  reg [ITEM_W-1:0] e5_info_reg;
  reg [19:0]       e5_rate_reg;
  reg [39:0]       e5_j_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      e5_valid_reg <= 1'b0;
    end else begin
      e5_valid_reg <= e4_valid_reg;
    end
    e5_info_reg <= e4_info_reg;
    e5_rate_reg <= e4_rate_reg;
    e5_j_reg    <= sat40({2'b00, e4_dist_reg} + {8'd0, e4_rounded_reg});
  end

  // Skip options wait for a cycle without an evaluation result
  localparam SKIP_PU    = 0;
  localparam SKIP_INDEX = SKIP_PU + `JV_PU_W;
  localparam SKIP_J     = SKIP_INDEX + 2;
  localparam SKIP_W     = SKIP_J + 40;

  wire [SKIP_W-1:0] skip_entry = {skip_j, skip_index, skip_pu};
  wire [SKIP_W-1:0] skip_head;
  wire [SKIP_W-1:0] skip_head_next;
  wire              skip_empty;
  wire              skip_full;
  wire [3:0]        skip_count;
  wire              skip_take = !e5_valid_reg && !skip_empty;
  wire              unused_skip = &{1'b0, skip_head_next, skip_full, skip_count};

  jv_md_fifo #(
      .WIDTH(SKIP_W),
      .DEPTH(8)
  ) u_skips (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (skip_valid),
      .push_data(skip_entry),
      .pop      (skip_take),
      .head     (skip_head),
      .head_next(skip_head_next),
      .empty    (skip_empty),
      .full     (skip_full),
      .count    (skip_count)
  );

  // Stage 5: keep the option with the lowest J, ties to the smaller (candidate, variant)
  wire [1:0]              skip_index_head = skip_head[SKIP_INDEX+:2];
  wire [6:0]              e5_pu = skip_take ? skip_head[SKIP_PU+:`JV_PU_W] : e5_info_reg[ITEM_PU+:`JV_PU_W];
  wire [39:0]             e5_j = skip_take ? skip_head[SKIP_J+:40] : e5_j_reg;
  wire [19:0]             e5_rate = skip_take ? ((skip_index_head == 2'd0) ? 20'd2 : 20'd3) : e5_rate_reg;
  wire                    e5_update = e5_valid_reg || skip_take;
  wire [`JV_MD_KEY_W-1:0] e5_key;

  assign e5_key[`JV_MD_KEY_CAND]    = skip_take ? {1'b0, skip_index_head} : e5_info_reg[ITEM_CAND+:`JV_MD_CAND_W];
  assign e5_key[`JV_MD_KEY_VARIANT] = skip_take ? `JV_MD_VARIANT_SKIP :
                                      e5_info_reg[ITEM_SPLIT] ? `JV_MD_VARIANT_SPLIT : `JV_MD_VARIANT_WHOLE;

  reg [40*85-1:0] best_j_reg;
  reg [5*85-1:0]  best_key_reg;
  reg [20*85-1:0] best_rate_reg;
  reg [84:0] has_reg;
  reg [8:0]  done_reg;

  wire [39:0] old_j   = best_j_reg[40*e5_pu+:40];
  wire [4:0]  old_key = best_key_reg[5*e5_pu+:5];
  wire        better  = !has_reg[e5_pu] || (e5_j < old_j) || (e5_j == old_j && e5_key < old_key);

  always @(posedge clk) begin
    if (e5_update && better) begin
      best_j_reg[40*e5_pu+:40]    <= e5_j;
      best_key_reg[5*e5_pu+:5]    <= e5_key;
      best_rate_reg[20*e5_pu+:20] <= e5_rate;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      has_reg <= 85'd0;
    end else if (e5_update) begin
      has_reg[e5_pu] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      done_reg <= 9'd0;
    end else if (e5_valid_reg) begin
      done_reg <= done_reg + 9'd1;
    end
  end

  genvar cu;
  generate
    for (cu = 0; cu < 85; cu = cu + 1) begin : g_best
      assign best_j[40*cu+:40]    = best_j_reg[40*cu+:40];
      assign best_key[5*cu+:5]    = best_key_reg[5*cu+:5];
      assign best_rate[20*cu+:20] = best_rate_reg[20*cu+:20];
    end
  endgenerate

  assign evals_done = done_reg;
  assign idle = info_empty && skip_empty && !e1_valid_reg && !e2_valid_reg && !e3_valid_reg && !e4_valid_reg && !e5_valid_reg;

endmodule
