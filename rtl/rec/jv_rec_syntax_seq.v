// Record sequencer: coding quadtree, CU, transform tree and residual walk

`include "jv_defs.vh"

module jv_rec_syntax_seq (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      flush,
    output wire                      idle,

    // Events in decoding order
    input  wire                      ev_push,
    input  wire                      ev_start,
    input  wire [`JV_DESC_W-1:0]     ev_desc,
    input  wire [`JV_QP_W-1:0]       ev_qp_pred,
    input  wire [`JV_QP_W-1:0]       ev_delta,
    input  wire [2:0]                ev_x8,
    input  wire [2:0]                ev_y8,
    input  wire [2:0]                ev_log2,
    input  wire [2:0]                ev_pred,
    input  wire                      ev_split,
    input  wire [23:0]               ev_modes,
    input  wire [15:0]               ev_cbf_y,
    input  wire [15:0]               ev_cbf_cb,
    input  wire [15:0]               ev_cbf_cr,
    input  wire [`JV_QP_W-1:0]       ev_qp,
    input  wire [3:0]                ev_prev,
    input  wire [7:0]                ev_mpm_idx,
    input  wire [19:0]               ev_rem,
    input  wire                      ev_last,
    output wire                      ev_full,

    // Coding of an inter CU, two cycles after its event
    input  wire                      ev_merge_hit,
    input  wire [1:0]                ev_merge_idx,
    input  wire                      ev_mvp_flag,
    input  wire [`JV_MV_W-1:0]       ev_mvd_x,
    input  wire [`JV_MV_W-1:0]       ev_mvd_y,

    // Level flags of the bank in use and level reads
    output wire                      bank,
    input  wire [255:0]              flags_y,
    input  wire [63:0]               flags_cb,
    input  wire [63:0]               flags_cr,
    output wire                      rd_en,
    output wire [1:0]                rd_comp,
    output wire [3:0]                rd_x4,
    output wire [3:0]                rd_y4,

    // Commands to the forming stage
    input  wire                      issue_ok,
    output wire                      cmd_valid,
    output reg  [1:0]                cmd_kind,
    output reg  [`JV_SE_TYPE_W-1:0]  cmd_type,
    output reg  [`JV_SE_DATA_W-1:0]  cmd_data,
    output wire [1:0]                cmd_scan,
    output wire                      cmd_last,
    output wire                      release_bank
);

  localparam [1:0] KIND_DIRECT   = 2'd0;
  localparam [1:0] KIND_RESIDUAL = 2'd1;
  localparam [1:0] KIND_LOW      = 2'd2;
  localparam [1:0] KIND_HIGH     = 2'd3;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_CQT  = 3'd1;
  localparam [2:0] S_CU   = 3'd2;
  localparam [2:0] S_TT   = 3'd3;
  localparam [2:0] S_RES  = 3'd4;
  localparam [2:0] S_GRP  = 3'd5;

  localparam [1:0] SCAN_DIAGONAL   = 2'd0;
  localparam [1:0] SCAN_HORIZONTAL = 2'd1;
  localparam [1:0] SCAN_VERTICAL   = 2'd2;

  // Event entry layout
  localparam EV_W     = 162;
  localparam F_DESC   = 1;
  localparam F_PRED_Q = 65;
  localparam F_DELTA  = 72;
  localparam F_X8     = 1;
  localparam F_Y8     = 4;
  localparam F_LOG2   = 7;
  localparam F_PRED   = 10;
  localparam F_SPLIT  = 13;
  localparam F_MODES  = 14;
  localparam F_CBF_Y  = 38;
  localparam F_CBF_CB = 54;
  localparam F_CBF_CR = 70;
  localparam F_QP     = 86;
  localparam F_PREV   = 93;
  localparam F_IDX    = 97;
  localparam F_REM    = 105;
  localparam F_LAST   = 125;
  localparam F_HIT    = 126;
  localparam F_MIDX   = 127;
  localparam F_MVP    = 129;
  localparam F_MVD_X  = 130;
  localparam F_MVD_Y  = 146;

  // Up-right diagonal scan of an 8x8 grid, {y, x} per index
  function [383:0] diag_table;
    input integer size;
    integer sum, row, column, count;
    begin
      diag_table = 384'd0;
      count = 0;
      for (sum = 0; sum < 2 * size - 1; sum = sum + 1) begin
        for (row = 7; row >= 0; row = row - 1) begin
          column = sum - row;
          if (row <= sum && row < size && column < size) begin
            diag_table[6*count+:6] = {row[2:0], column[2:0]};
            count = count + 1;
          end
        end
      end
    end
  endfunction

  localparam [383:0] DIAG8 = diag_table(8);
  localparam [383:0] DIAG4 = diag_table(4);

  // Scan index of clause 7.4.9.11
  function [1:0] scan_of;
    input       luma;
    input [2:0] log2;
    input       intra;
    input [5:0] mode;
    begin
      scan_of = SCAN_DIAGONAL;
      if (intra && (log2 == 3'd2 || (log2 == 3'd3 && luma))) begin
        if (mode >= 6'd6 && mode <= 6'd14) begin
          scan_of = SCAN_VERTICAL;
        end else if (mode >= 6'd22 && mode <= 6'd30) begin
          scan_of = SCAN_HORIZONTAL;
        end
      end
    end
  endfunction

  // Position {y, x} of group g in a block
  function [5:0] group_of;
    input [2:0] log2;
    input [1:0] scan;
    input [5:0] g;
    begin
      case (log2)
        3'd2: group_of = 6'd0;
        3'd3: group_of = (scan == SCAN_HORIZONTAL) ? {2'b00, g[1], 2'b00, g[0]} : {2'b00, g[0], 2'b00, g[1]};
        3'd4: group_of = DIAG4[6*g[3:0]+:6];
        default: group_of = DIAG8[6*g+:6];
      endcase
    end
  endfunction

  // Event queue
  reg  [EV_W-1:0] ev_entry;
  wire [EV_W-1:0] head;
  wire            ev_empty;
  wire            ev_pop;
  wire [3:0]      ev_count;

  // Pack a CTU start or a CU, which share the entry
  always @(*) begin
    ev_entry    = {EV_W{1'b0}};
    ev_entry[0] = ev_start;
    if (ev_start) begin
      ev_entry[F_DESC+:`JV_DESC_W] = ev_desc;
      ev_entry[F_PRED_Q+:`JV_QP_W] = ev_qp_pred;
      ev_entry[F_DELTA+:`JV_QP_W]  = ev_delta;
    end else begin
      ev_entry[F_X8+:3]      = ev_x8;
      ev_entry[F_Y8+:3]      = ev_y8;
      ev_entry[F_LOG2+:3]    = ev_log2;
      ev_entry[F_PRED+:3]    = ev_pred;
      ev_entry[F_SPLIT]      = ev_split;
      ev_entry[F_MODES+:24]  = ev_modes;
      ev_entry[F_CBF_Y+:16]  = ev_cbf_y;
      ev_entry[F_CBF_CB+:16] = ev_cbf_cb;
      ev_entry[F_CBF_CR+:16] = ev_cbf_cr;
      ev_entry[F_QP+:7]      = ev_qp;
      ev_entry[F_PREV+:4]    = ev_prev;
      ev_entry[F_IDX+:8]     = ev_mpm_idx;
      ev_entry[F_REM+:20]    = ev_rem;
      ev_entry[F_LAST]       = ev_last;
    end
  end

  // Delay every event by two cycles, so that the coding of an inter CU joins its entry
  reg            delay1_valid_reg;
  reg            delay2_valid_reg;
  reg [EV_W-1:0] delay1_reg;
  reg [EV_W-1:0] delay2_reg;
  reg [EV_W-1:0] queue_entry;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      delay1_valid_reg <= 1'b0;
      delay2_valid_reg <= 1'b0;
    end else begin
      delay1_valid_reg <= ev_push;
      delay2_valid_reg <= delay1_valid_reg;
    end
    if (ev_push) begin
      delay1_reg <= ev_entry;
    end
    if (delay1_valid_reg) begin
      delay2_reg <= delay1_reg;
    end
  end

  always @(*) begin
    queue_entry = delay2_reg;
    if (!delay2_reg[0]) begin
      queue_entry[F_HIT]          = ev_merge_hit;
      queue_entry[F_MIDX+:2]      = ev_merge_idx;
      queue_entry[F_MVP]          = ev_mvp_flag;
      queue_entry[F_MVD_X+:`JV_MV_W] = ev_mvd_x;
      queue_entry[F_MVD_Y+:`JV_MV_W] = ev_mvd_y;
    end
  end

  wire unused_full;

  jv_rec_syntax_fifo #(
      .WIDTH(EV_W),
      .DEPTH(8)
  ) u_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .keep_head(1'b0),
      .push     (delay2_valid_reg),
      .push_data(queue_entry),
      .pop      (ev_pop),
      .head     (head),
      .empty    (ev_empty),
      .full     (unused_full),
      .count    (ev_count)
  );

  // Keep room for the events in the delay
  assign ev_full = (ev_count + {3'b000, delay1_valid_reg} + {3'b000, delay2_valid_reg}) >= 4'd8;

  // CTU registers
  reg [2:0]               state_reg;
  reg                     bank_reg;
  reg [`JV_CTU_COL_W-1:0] col_reg;
  reg [`JV_CTU_ROW_W-1:0] row_reg;
  reg [3:0]               w8_reg;
  reg [3:0]               h8_reg;
  reg [`JV_QP_W-1:0]      delta_reg;
  reg                     delta_done_reg;

  // CU registers
  reg [2:0]  x8_reg;
  reg [2:0]  y8_reg;
  reg [2:0]  log2_reg;
  reg [2:0]  pred_reg;
  reg        split_reg;
  reg [23:0] modes_reg;
  reg [15:0] cbf_y_reg;
  reg [15:0] cbf_cb_reg;
  reg [15:0] cbf_cr_reg;
  reg [6:0]  qp_reg;
  reg [3:0]  prev_reg;
  reg [7:0]  mpm_idx_reg;
  reg [19:0] rem_reg;
  reg        last_cu_reg;
  reg [2:0]  level_reg;
  reg        hit_reg;
  reg [1:0]  merge_idx_reg;
  reg        mvp_reg;
  reg [`JV_MV_W-1:0] mvd_x_reg;
  reg [`JV_MV_W-1:0] mvd_y_reg;

  // Transform tree and block walk registers
  reg [1:0]  depth_reg;
  reg [1:0]  c1_reg;
  reg [1:0]  c2_reg;
  reg [63:0] order_reg [0:2];
  reg [5:0]  lastg_reg [0:2];
  reg [2:1]  coded_reg;
  reg [3:0]  bx_reg [0:2];
  reg [3:0]  by_reg [0:2];
  reg [2:0]  blog2_reg [0:2];
  reg [1:0]  bscan_reg [0:2];
  reg [1:0]  comp_reg;
  reg [5:0]  group_reg;
  reg        half_reg;

  // Head event fields
  wire        head_start = head[0];
  wire [2:0]  head_x8 = head[F_X8+:3];
  wire [2:0]  head_y8 = head[F_Y8+:3];
  wire [2:0]  head_log2 = head[F_LOG2+:3];
  wire [2:0]  head_or = head_x8 | head_y8;
  wire [2:0]  head_level = head_or[0] ? 3'd3 : head_or[1] ? 3'd4 : head_or[2] ? 3'd5 : 3'd6;

  wire [`JV_DESC_W-1:0]     head_desc   = head[F_DESC+:`JV_DESC_W];
  wire [6:0]                head_width  = head_desc[`JV_DESC_WIDTH];
  wire [6:0]                head_height = head_desc[`JV_DESC_HEIGHT];
  wire [`JV_CTU_ADDR_W-1:0] head_addr   = head_desc[`JV_DESC_ADDR];
  wire                      unused_head = &{1'b0, head_desc[`JV_DESC_W-1:`JV_DESC_ROW_FIRST], head_desc[`JV_DESC_INTRA],
                                          head_desc[`JV_DESC_FIRST], head_width[2:0], head_height[2:0],
                                          head_addr[`JV_CTU_ADDR_W-1:1]};

  // CU properties
  wire       intra = (pred_reg == `JV_PRED_INTRA) || (pred_reg == `JV_PRED_INTRA_NXN);
  wire       nxn = (pred_reg == `JV_PRED_INTRA_NXN);
  wire       has_res = (|cbf_y_reg) || (|cbf_cb_reg) || (|cbf_cr_reg);
  wire       merge_pred = (pred_reg == `JV_PRED_SKIP) || (pred_reg == `JV_PRED_MERGE);
  wire       skip_coded = !intra && hit_reg && merge_pred && !has_res;
  wire       merge_coded = !intra && hit_reg && (pred_reg == `JV_PRED_MERGE) && has_res;
  wire       amvp_coded = !intra && !skip_coded && !merge_coded;
  wire       root_cbf = merge_coded || (amvp_coded && has_res);
  wire       has_tree = intra || root_cbf;
  wire [2:0] largest = (log2_reg == 3'd6) ? 3'd5 : log2_reg;
  wire [2:0] leaf_log2 = nxn ? 3'd2 : largest - {2'b00, split_reg};
  wire [2:0] leaf_depth3 = log2_reg - leaf_log2;
  wire [1:0] leaf_depth = leaf_depth3[1:0];
  wire       unused_depth = leaf_depth3[2];
  wire [1:0] max_depth = nxn ? 2'd3 : 2'd2;

  // Current transform node
  wire [2:0] node_log2 = log2_reg - {1'b0, depth_reg};
  wire [3:0] step1 = 4'd1 << (log2_reg - 3'd3);
  wire [3:0] step2 = 4'd1 << (log2_reg - 3'd4);
  wire [3:0] node_x4 = {x8_reg, 1'b0} + ((depth_reg != 2'd0 && c1_reg[0]) ? step1 : 4'd0)
                       + ((depth_reg == 2'd2 && c2_reg[0]) ? step2 : 4'd0);
  wire [3:0] node_y4 = {y8_reg, 1'b0} + ((depth_reg != 2'd0 && c1_reg[1]) ? step1 : 4'd0)
                       + ((depth_reg == 2'd2 && c2_reg[1]) ? step2 : 4'd0);
  wire       is_leaf = (depth_reg == leaf_depth);
  wire [1:0] blk_idx = (depth_reg == 2'd2) ? c2_reg : (depth_reg == 2'd1) ? c1_reg : 2'd0;
  wire [3:0] leaf_index = (leaf_depth == 2'd2) ? {c1_reg, c2_reg} : (leaf_depth == 2'd1) ? {2'b00, c1_reg} : 4'd0;
  wire       chroma_tu4 = (leaf_log2 == 3'd2);
  wire [3:0] chroma_index = chroma_tu4 ? 4'd0 : leaf_index;

  // Chroma flags of the node and of its parent
  wire cb_root = |cbf_cb_reg;
  wire cr_root = |cbf_cr_reg;
  wire cb_mid = chroma_tu4 ? cbf_cb_reg[0] : (leaf_depth == 2'd1) ? cbf_cb_reg[{2'b00, c1_reg}] :
                |cbf_cb_reg[4*c1_reg+:4];
  wire cr_mid = chroma_tu4 ? cbf_cr_reg[0] : (leaf_depth == 2'd1) ? cbf_cr_reg[{2'b00, c1_reg}] :
                |cbf_cr_reg[4*c1_reg+:4];
  wire cb_low = cbf_cb_reg[{c1_reg, c2_reg}];
  wire cr_low = cbf_cr_reg[{c1_reg, c2_reg}];
  wire cb_node = (depth_reg == 2'd0) ? cb_root : (depth_reg == 2'd1) ? cb_mid : cb_low;
  wire cr_node = (depth_reg == 2'd0) ? cr_root : (depth_reg == 2'd1) ? cr_mid : cr_low;
  wire cb_parent = (depth_reg == 2'd2) ? cb_mid : cb_root;
  wire cr_parent = (depth_reg == 2'd2) ? cr_mid : cr_root;

  wire chroma_node = (node_log2 > 3'd2);
  wire cb_coded = chroma_node && ((depth_reg == 2'd0) || cb_parent);
  wire cr_coded = chroma_node && ((depth_reg == 2'd0) || cr_parent);
  wire cb_value = chroma_node ? (cb_coded && cb_node) : cb_parent;
  wire cr_value = chroma_node ? (cr_coded && cr_node) : cr_parent;
  wire luma_cbf = cbf_y_reg[leaf_index];
  wire luma_coded = intra || (depth_reg != 2'd0) || cb_value || cr_value;
  wire split_coded = (node_log2 <= 3'd5) && (node_log2 > 3'd2) && ({1'b0, depth_reg} < {1'b0, max_depth})
                     && !(nxn && depth_reg == 2'd0);
  wire mark_delta = is_leaf && !delta_done_reg && (luma_cbf || cb_value || cr_value);

  // Blocks of the leaf
  wire [5:0] luma_mode = nxn ? modes_reg[6*blk_idx+:6] : modes_reg[5:0];
  wire       has_chroma = chroma_node || (blk_idx == 2'd3);
  wire [3:0] chroma_x4 = chroma_node ? {1'b0, node_x4[3:1]} : {1'b0, x8_reg};
  wire [3:0] chroma_y4 = chroma_node ? {1'b0, node_y4[3:1]} : {1'b0, y8_reg};
  wire [2:0] chroma_log2 = chroma_node ? node_log2 - 3'd1 : 3'd2;
  wire [1:0] luma_scan = scan_of(1'b1, node_log2, intra, luma_mode);
  wire [1:0] chroma_scan = scan_of(1'b0, chroma_log2, intra, modes_reg[5:0]);
  wire [2:0] leaf_coded = {has_chroma && cbf_cr_reg[chroma_index], has_chroma && cbf_cb_reg[chroma_index],
                           luma_cbf};

  wire [63:0] order_y;
  wire [63:0] order_cb;
  wire [63:0] order_cr;
  wire [5:0]  last_y;
  wire [5:0]  last_cb;
  wire [5:0]  last_cr;
  wire [2:0]  unused_any;

  jv_rec_syntax_gather #(
      .SIDE(16)
  ) u_gather_y (
      .flags(flags_y),
      .x4   (node_x4),
      .y4   (node_y4),
      .log2 (node_log2),
      .scan (luma_scan),
      .order(order_y),
      .last (last_y),
      .any  (unused_any[0])
  );

  jv_rec_syntax_gather #(
      .SIDE(8)
  ) u_gather_cb (
      .flags(flags_cb),
      .x4   (chroma_x4),
      .y4   (chroma_y4),
      .log2 (chroma_log2),
      .scan (chroma_scan),
      .order(order_cb),
      .last (last_cb),
      .any  (unused_any[1])
  );

  jv_rec_syntax_gather #(
      .SIDE(8)
  ) u_gather_cr (
      .flags(flags_cr),
      .x4   (chroma_x4),
      .y4   (chroma_y4),
      .log2 (chroma_log2),
      .scan (chroma_scan),
      .order(order_cr),
      .last (last_cr),
      .any  (unused_any[2])
  );

  // Next node of the transform tree in parse order
  wire tree_end = (depth_reg == 2'd0) || (depth_reg == 2'd1 && c1_reg == 2'd3)
                  || (depth_reg == 2'd2 && c2_reg == 2'd3 && c1_reg == 2'd3);

  // Next coded block of the leaf
  wire [1:0] first_comp = leaf_coded[0] ? 2'd0 : leaf_coded[1] ? 2'd1 : 2'd2;
  wire [1:0] next_comp = (comp_reg == 2'd0 && coded_reg[1]) ? 2'd1 : 2'd2;
  wire       more_comp = (comp_reg == 2'd0 && (coded_reg[1] || coded_reg[2])) || (comp_reg == 2'd1 && coded_reg[2]);

  // Current group of the block walk
  wire [63:0] order_now = order_reg[comp_reg];
  wire        group_coded = order_now[group_reg];
  wire [5:0]  last_group = lastg_reg[comp_reg];
  wire [5:0]  group_at = group_of(blog2_reg[comp_reg], bscan_reg[comp_reg],
                                  (state_reg == S_RES) ? last_group : group_reg);
  wire        block_end = (state_reg == S_GRP) && (group_reg == 6'd0) && (half_reg || !group_coded);

  // Issue one command a cycle
  wire go = issue_ok && ((state_reg != S_IDLE) || !ev_empty);
  wire cu_final = ((state_reg == S_CU) && !has_tree)
                  || ((state_reg == S_TT) && is_leaf && tree_end && (leaf_coded == 3'b000))
                  || (block_end && !more_comp && tree_end);

  assign ev_pop = go && (state_reg == S_IDLE);

  always @(*) begin
    cmd_kind = KIND_DIRECT;
    cmd_type = `JV_SE_CQT;
    cmd_data = {`JV_SE_DATA_W{1'b0}};
    case (state_reg)
      S_IDLE: begin
        if (head_start) begin
          cmd_type = `JV_SE_CTU_START;
          cmd_data[`JV_SE_CTU_ADDR]    = head_desc[`JV_DESC_ADDR];
          cmd_data[`JV_SE_CTU_COL]     = head_desc[`JV_DESC_COL];
          cmd_data[`JV_SE_CTU_ROW]     = head_desc[`JV_DESC_ROW];
          cmd_data[`JV_SE_CTU_QP]      = head_desc[`JV_DESC_QP];
          cmd_data[`JV_SE_CTU_QP_PRED] = head[F_PRED_Q+:`JV_QP_W];
          cmd_data[`JV_SE_CTU_REFRESH] = head_desc[`JV_DESC_REFRESH];
          cmd_data[`JV_SE_CTU_LAST]    = head_desc[`JV_DESC_LAST];
          cmd_data[`JV_SE_CTU_PIC]     = head_desc[`JV_DESC_PIC];
        end else begin
          cmd_type = `JV_SE_CQT;
          cmd_data[`JV_SE_CQT_X0]    = {col_reg, head_x8};
          cmd_data[`JV_SE_CQT_Y0]    = {row_reg, head_y8};
          cmd_data[`JV_SE_CQT_LOG2]  = head_level;
          cmd_data[`JV_SE_CQT_SPLIT] = (head_level != head_log2);
          cmd_data[`JV_SE_CQT_CODED] = (head_level != 3'd3) && ({1'b0, head_x8} + (4'd1 << (head_level - 3'd3)) <= w8_reg)
                                       && ({1'b0, head_y8} + (4'd1 << (head_level - 3'd3)) <= h8_reg);
        end
      end
      S_CQT: begin
        cmd_type = `JV_SE_CQT;
        cmd_data[`JV_SE_CQT_X0]    = {col_reg, x8_reg};
        cmd_data[`JV_SE_CQT_Y0]    = {row_reg, y8_reg};
        cmd_data[`JV_SE_CQT_LOG2]  = level_reg;
        cmd_data[`JV_SE_CQT_SPLIT] = (level_reg != log2_reg);
        cmd_data[`JV_SE_CQT_CODED] = (level_reg != 3'd3) && ({1'b0, x8_reg} + (4'd1 << (level_reg - 3'd3)) <= w8_reg)
                                     && ({1'b0, y8_reg} + (4'd1 << (level_reg - 3'd3)) <= h8_reg);
      end
      S_CU: begin
        cmd_type = `JV_SE_CU;
        cmd_data[`JV_SE_CU_X0]    = {col_reg, x8_reg};
        cmd_data[`JV_SE_CU_Y0]    = {row_reg, y8_reg};
        cmd_data[`JV_SE_CU_LOG2]  = log2_reg;
        cmd_data[`JV_SE_CU_SKIP]  = skip_coded;
        cmd_data[`JV_SE_CU_INTRA] = intra;
        cmd_data[`JV_SE_CU_PART]  = nxn;
        cmd_data[`JV_SE_CU_MERGE] = skip_coded || merge_coded;
        if (skip_coded || merge_coded) begin
          cmd_data[`JV_SE_CU_MERGE_IDX] = merge_idx_reg;
        end
        if (amvp_coded) begin
          cmd_data[`JV_SE_CU_MVP]   = mvp_reg;
          cmd_data[`JV_SE_CU_MVD_X] = mvd_x_reg;
          cmd_data[`JV_SE_CU_MVD_Y] = mvd_y_reg;
        end
        if (intra) begin
          cmd_data[`JV_SE_CU_PREV]        = nxn ? prev_reg : {3'b000, prev_reg[0]};
          cmd_data[`JV_SE_CU_MPM_IDX]     = nxn ? mpm_idx_reg : {6'd0, mpm_idx_reg[1:0]};
          cmd_data[`JV_SE_CU_REM]         = nxn ? rem_reg : {15'd0, rem_reg[4:0]};
          cmd_data[`JV_SE_CU_CHROMA_MODE] = 3'd4;
          cmd_data[`JV_SE_CU_MODES]       = nxn ? modes_reg : {18'd0, modes_reg[5:0]};
        end
        cmd_data[`JV_SE_CU_ROOT_CBF] = root_cbf;
        cmd_data[`JV_SE_CU_QP]       = qp_reg;
      end
      S_TT: begin
        cmd_type = `JV_SE_TT;
        cmd_data[`JV_SE_TT_X0]          = {col_reg, node_x4};
        cmd_data[`JV_SE_TT_Y0]          = {row_reg, node_y4};
        cmd_data[`JV_SE_TT_LOG2]        = node_log2;
        cmd_data[`JV_SE_TT_DEPTH]       = {1'b0, depth_reg};
        cmd_data[`JV_SE_TT_SPLIT]       = !is_leaf;
        cmd_data[`JV_SE_TT_SPLIT_CODED] = split_coded;
        cmd_data[`JV_SE_TT_CBF_CB]      = cb_value;
        cmd_data[`JV_SE_TT_CB_CODED]    = cb_coded;
        cmd_data[`JV_SE_TT_CBF_CR]      = cr_value;
        cmd_data[`JV_SE_TT_CR_CODED]    = cr_coded;
        cmd_data[`JV_SE_TT_CBF_LUMA]    = is_leaf && luma_cbf;
        cmd_data[`JV_SE_TT_LUMA_CODED]  = is_leaf && luma_coded;
        cmd_data[`JV_SE_TT_DELTA_CODED] = mark_delta;
        cmd_data[`JV_SE_TT_DELTA]       = mark_delta ? delta_reg : 7'd0;
        cmd_data[`JV_SE_TT_LEAF]        = is_leaf;
        cmd_data[`JV_SE_TT_CHROMA_HERE] = is_leaf && (node_log2 == 3'd2) && (blk_idx == 2'd3);
      end
      S_RES: begin
        cmd_kind = KIND_RESIDUAL;
        cmd_type = `JV_SE_RESIDUAL;
        cmd_data[`JV_SE_RES_CIDX]   = comp_reg;
        cmd_data[`JV_SE_RES_LOG2]   = blog2_reg[comp_reg];
        cmd_data[`JV_SE_RES_SCAN]   = bscan_reg[comp_reg];
        cmd_data[`JV_SE_RES_LAST_X] = {group_at[2:0], 2'b00};
        cmd_data[`JV_SE_RES_LAST_Y] = {group_at[5:3], 2'b00};
        cmd_data[`JV_SE_RES_GROUPS] = {1'b0, last_group} + 7'd1;
      end
      default: begin
        if (!group_coded) begin
          cmd_type = `JV_SE_CG_ZERO;
          cmd_data[`JV_SE_ZERO_X] = {1'b0, group_at[2:0]};
          cmd_data[`JV_SE_ZERO_Y] = {1'b0, group_at[5:3]};
        end else if (!half_reg) begin
          cmd_kind = KIND_LOW;
          cmd_type = `JV_SE_CG_LOW;
        end else begin
          cmd_kind = KIND_HIGH;
          cmd_type = `JV_SE_CG_HIGH;
        end
      end
    endcase
  end

  // Walk the states
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg <= S_IDLE;
    end else if (go) begin
      case (state_reg)
        S_IDLE: begin
          if (!head_start) begin
            state_reg <= (head_level == head_log2) ? S_CU : S_CQT;
          end
        end
        S_CQT: begin
          if (level_reg == log2_reg) begin
            state_reg <= S_CU;
          end
        end
        S_CU: state_reg <= has_tree ? S_TT : S_IDLE;
        S_TT: begin
          if (is_leaf && leaf_coded != 3'b000) begin
            state_reg <= S_RES;
          end else if (is_leaf && tree_end) begin
            state_reg <= S_IDLE;
          end
        end
        S_RES: state_reg <= S_GRP;
        default: begin
          if (block_end) begin
            state_reg <= more_comp ? S_RES : tree_end ? S_IDLE : S_TT;
          end
        end
      endcase
    end
  end

  // Load the CTU and the CU
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      delta_done_reg <= 1'b0;
    end else if (go && state_reg == S_IDLE && head_start) begin
      delta_done_reg <= 1'b0;
    end else if (go && state_reg == S_TT && mark_delta) begin
      delta_done_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (go && state_reg == S_IDLE) begin
      if (head_start) begin
        bank_reg  <= head_addr[0];
        col_reg   <= head_desc[`JV_DESC_COL];
        row_reg   <= head_desc[`JV_DESC_ROW];
        w8_reg    <= head_width[6:3];
        h8_reg    <= head_height[6:3];
        delta_reg <= head[F_DELTA+:`JV_QP_W];
      end else begin
        x8_reg      <= head_x8;
        y8_reg      <= head_y8;
        log2_reg    <= head_log2;
        pred_reg    <= head[F_PRED+:3];
        split_reg   <= head[F_SPLIT];
        modes_reg   <= head[F_MODES+:24];
        cbf_y_reg   <= head[F_CBF_Y+:16];
        cbf_cb_reg  <= head[F_CBF_CB+:16];
        cbf_cr_reg  <= head[F_CBF_CR+:16];
        qp_reg      <= head[F_QP+:7];
        prev_reg    <= head[F_PREV+:4];
        mpm_idx_reg <= head[F_IDX+:8];
        rem_reg     <= head[F_REM+:20];
        last_cu_reg <= head[F_LAST];
        hit_reg       <= head[F_HIT];
        merge_idx_reg <= head[F_MIDX+:2];
        mvp_reg       <= head[F_MVP];
        mvd_x_reg     <= head[F_MVD_X+:`JV_MV_W];
        mvd_y_reg     <= head[F_MVD_Y+:`JV_MV_W];
        level_reg   <= head_level - 3'd1;
      end
    end else if (go && state_reg == S_CQT) begin
      level_reg <= level_reg - 3'd1;
    end
  end

  // Step through the transform tree
  always @(posedge clk) begin
    if (go && state_reg == S_CU) begin
      depth_reg <= 2'd0;
      c1_reg    <= 2'd0;
      c2_reg    <= 2'd0;
    end else if (go && ((state_reg == S_TT && !(is_leaf && leaf_coded != 3'b000)) || (block_end && !more_comp))) begin
      if (!is_leaf) begin
        depth_reg <= depth_reg + 2'd1;
        if (depth_reg == 2'd0) begin
          c1_reg <= 2'd0;
        end else begin
          c2_reg <= 2'd0;
        end
      end else if (depth_reg == 2'd1) begin
        c1_reg <= c1_reg + 2'd1;
      end else if (depth_reg == 2'd2) begin
        if (c2_reg != 2'd3) begin
          c2_reg <= c2_reg + 2'd1;
        end else begin
          depth_reg <= 2'd1;
          c1_reg    <= c1_reg + 2'd1;
        end
      end
    end
  end

  // Keep the blocks of a leaf
  integer comp;
  always @(posedge clk) begin
    if (go && state_reg == S_TT && is_leaf) begin
      coded_reg    <= leaf_coded[2:1];
      order_reg[0] <= order_y;
      order_reg[1] <= order_cb;
      order_reg[2] <= order_cr;
      lastg_reg[0] <= last_y;
      lastg_reg[1] <= last_cb;
      lastg_reg[2] <= last_cr;
      bx_reg[0]    <= node_x4;
      by_reg[0]    <= node_y4;
      blog2_reg[0] <= node_log2;
      bscan_reg[0] <= luma_scan;
      for (comp = 1; comp < 3; comp = comp + 1) begin
        bx_reg[comp]    <= chroma_x4;
        by_reg[comp]    <= chroma_y4;
        blog2_reg[comp] <= chroma_log2;
        bscan_reg[comp] <= chroma_scan;
      end
    end
  end

  // Walk the groups of a block
  always @(posedge clk) begin
    if (go && state_reg == S_TT) begin
      comp_reg <= first_comp;
    end else if (go && state_reg == S_RES) begin
      group_reg <= last_group;
      half_reg  <= 1'b0;
    end else if (go && state_reg == S_GRP) begin
      if (group_coded && !half_reg) begin
        half_reg <= 1'b1;
      end else begin
        half_reg  <= 1'b0;
        group_reg <= group_reg - 6'd1;
        if (block_end) begin
          comp_reg <= next_comp;
        end
      end
    end
  end

  // Outputs
  wire reading = (state_reg == S_RES) || ((state_reg == S_GRP) && group_coded);

  assign idle         = (state_reg == S_IDLE) && ev_empty && !delay1_valid_reg && !delay2_valid_reg;
  assign bank         = bank_reg;
  assign rd_en        = go && reading;
  assign rd_comp      = comp_reg;
  assign rd_x4        = bx_reg[comp_reg] + {1'b0, group_at[2:0]};
  assign rd_y4        = by_reg[comp_reg] + {1'b0, group_at[5:3]};
  assign cmd_valid    = go;
  assign cmd_scan     = bscan_reg[comp_reg];
  assign cmd_last     = last_cu_reg && cu_final && (state_reg != S_IDLE);
  assign release_bank = go && cmd_last;

endmodule
