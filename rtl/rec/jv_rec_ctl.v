// RECON CTU control

`include "jv_defs.vh"

module jv_rec_ctl #(
    parameter CU_SLOTS = 4
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        abort,
    output wire                        idle,

    // CTUs from DECIDE
    input  wire                        in_valid,
    output wire                        in_ready,
    input  wire [`JV_DESC_W-1:0]       in_desc,
    input  wire [2:0]                  in_src_slot,
    input  wire                        in_dec_slot,

    // Decision words
    output wire                        dec_rd_en,
    output wire                        dec_rd_slot,
    output wire [5:0]                  dec_rd_block,
    input  wire [`JV_DEC_W-1:0]        dec_rd_data,
    output wire                        dec_release,
    output wire                        src_release,

    // Recon-out slot
    input  wire                        ro_ready,
    input  wire                        ro_slot,
    output wire                        ro_commit,
    output wire [`JV_DESC_W-1:0]       ro_desc,

    // Syntax side events
    output wire                        ctu_start_valid,
    input  wire                        ctu_start_ready,
    output wire [`JV_DESC_W-1:0]       ctu_desc,
    output wire                        ctu_end_valid,
    input  wire                        ctu_end_ready,
    output wire                        cu_valid,
    input  wire                        cu_ready,
    output wire                        cu_bank,
    output wire [2:0]                  cu_x8,
    output wire [2:0]                  cu_y8,
    output wire [2:0]                  cu_log2,
    output wire [2:0]                  cu_pred,
    output wire                        cu_tu_split,
    output wire [23:0]                 cu_modes,
    output wire [15:0]                 cu_cbf_y,
    output wire [15:0]                 cu_cbf_cb,
    output wire [15:0]                 cu_cbf_cr,
    output wire [15:0]                 cu_mv_x,
    output wire [15:0]                 cu_mv_y,
    input  wire [1:0]                  lv_bank_free,
    input  wire                        side_done,

    // CTU in progress
    output wire                        run,
    output wire                        active,
    output wire                        bank,
    output wire [2:0]                  src_slot,
    output wire [`JV_QP_W-1:0]         qp,
    output wire [`JV_CTU_COL_W-1:0]    ctu_col,
    output wire [`JV_CTU_ROW_W-1:0]    ctu_row,
    output wire [6:0]                  ctu_width,
    output wire [6:0]                  ctu_height,

    // CU table for the TU generators
    output wire [CU_SLOTS*`JV_REC_CU_W-1:0] table_cu,
    output wire [CU_SLOTS*32-1:0]      table_mv,
    output wire [8:0]                  table_count,

    // Intra flags per 8x8 block, row-major in the CTU
    output wire [63:0]                 flags_ctu,
    output wire [7:0]                  flags_left,
    output wire [16:0]                 flags_above,

    // TU results and level writes per component
    input  wire [2:0]                  result_valid,
    input  wire [2:0]                  result_cbf,
    input  wire [2:0]                  written_valid,

    // Datapath and neighbor line
    input  wire                        datapath_idle,
    input  wire                        engines_idle,
    output wire                        line_load,
    output wire                        line_store,
    input  wire                        line_store_done,

    // Stage statistics
    input  wire                        external_stall,
    output wire                        stat_valid,
    output wire [`JV_CYCLE_COUNT_W-1:0] stat_cycles
);

  localparam SLOT_W = $clog2(CU_SLOTS);
  localparam [SLOT_W:0] SLOTS_FULL = CU_SLOTS;

  localparam [2:0] STATE_IDLE   = 3'd0;
  localparam [2:0] STATE_START  = 3'd1;
  localparam [2:0] STATE_RUN    = 3'd2;
  localparam [2:0] STATE_END    = 3'd3;
  localparam [2:0] STATE_COMMIT = 3'd4;
  localparam [2:0] STATE_ABORT  = 3'd5;

  localparam E_W = `JV_REC_CU_W;

  // Decision word kept per 8x8 block
  localparam WORD_SIZE  = 0;
  localparam WORD_PRED  = 2;
  localparam WORD_SPLIT = 5;
  localparam WORD_MODES = 6;

  reg [2:0]             state_reg;
  reg [`JV_DESC_W-1:0]  desc_reg;
  reg [2:0]             src_slot_reg;
  reg                   dec_slot_reg;

  wire accept = in_valid && in_ready;

  // Decisions, TUs and sources are prepared from the accept on, predictions wait for the start handshake
  wire prep = (state_reg == STATE_START) || (state_reg == STATE_RUN);
  wire [`JV_CTU_ADDR_W-1:0] desc_addr = desc_reg[`JV_DESC_ADDR];
  wire bank_now = desc_addr[0];
  wire start_go = (state_reg == STATE_START) && ro_ready && lv_bank_free[bank_now];
  wire start_take = start_go && ctu_start_ready;

  // Read the decision words, one a cycle, two cycles of latency
  reg [6:0] read_issue_reg;
  reg [6:0] read_count_reg;
  reg [1:0] read_pipe_reg;
  reg [5:0] read_block_pipe_reg [0:1];

  wire read_go = prep && !read_issue_reg[6];

  always @(posedge clk) begin
    if (!rst_n || abort || !prep) begin
      read_issue_reg <= 7'd0;
      read_count_reg <= 7'd0;
      read_pipe_reg  <= 2'b00;
    end else begin
      if (read_go) begin
        read_issue_reg <= read_issue_reg + 1'b1;
      end
      read_pipe_reg <= {read_pipe_reg[0], read_go};
      if (read_pipe_reg[1]) begin
        read_count_reg <= read_count_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    read_block_pipe_reg[0] <= read_issue_reg[5:0];
    read_block_pipe_reg[1] <= read_block_pipe_reg[0];
  end

  // Keep the fields of every word
  reg [29:0] word_reg [0:63];
  reg [63:0] intra_z_reg;

  wire [29:0] read_word;

  assign read_word[WORD_SIZE+:2]   = dec_rd_data[`JV_DEC_SIZE];
  assign read_word[WORD_PRED+:3]   = dec_rd_data[`JV_DEC_PRED];
  assign read_word[WORD_SPLIT]     = dec_rd_data[`JV_DEC_TU_SPLIT];
  assign read_word[WORD_MODES+:24] = {dec_rd_data[`JV_DEC_MODE3], dec_rd_data[`JV_DEC_MODE2],
                                      dec_rd_data[`JV_DEC_MODE1], dec_rd_data[`JV_DEC_MODE0]};

  // Keep the vector of every word
  reg [31:0] motion_reg [0:63];

  always @(posedge clk) begin
    if (read_pipe_reg[1]) begin
      word_reg[read_block_pipe_reg[1]]   <= read_word;
      motion_reg[read_block_pipe_reg[1]] <= {dec_rd_data[`JV_DEC_MV_Y], dec_rd_data[`JV_DEC_MV_X]};
    end
  end

  // Map z-order blocks to raster flags
  genvar block;
  generate
    for (block = 0; block < 64; block = block + 1) begin : g_flag
      localparam BX = (block & 1) | ((block >> 1) & 2) | ((block >> 2) & 4);
      localparam BY = ((block >> 1) & 1) | ((block >> 2) & 2) | ((block >> 3) & 4);
      assign flags_ctu[8*BY+BX] = intra_z_reg[block];
    end
  endgenerate

  // Walk the CUs in z-order
  reg  [6:0] walk_block_reg;
  reg  [8:0] alloc_count_reg;
  reg  [8:0] cum_luma_reg;
  reg  [8:0] cum_chroma_reg;
  reg  [8:0] head_count_reg;

  wire [5:0] walk_block = walk_block_reg[5:0];
  wire [2:0] walk_x8 = {walk_block[4], walk_block[2], walk_block[0]};
  wire [2:0] walk_y8 = {walk_block[5], walk_block[3], walk_block[1]};
  wire [29:0] walk_word = word_reg[walk_block];
  wire [1:0] walk_size = walk_word[WORD_SIZE+:2];
  wire [2:0] walk_pred = walk_word[WORD_PRED+:3];
  wire walk_split = walk_word[WORD_SPLIT];
  wire [23:0] walk_modes = walk_word[WORD_MODES+:24];
  wire [2:0] walk_log2 = {1'b0, walk_size} + 3'd3;
  wire walk_nxn = (walk_pred == `JV_PRED_INTRA_NXN);
  wire [2:0] walk_largest = (walk_log2 == 3'd6) ? 3'd5 : walk_log2;
  wire [2:0] walk_tu = walk_nxn ? 3'd2 : walk_largest - {2'b00, walk_split};
  wire [2:0] walk_depth = walk_log2 - walk_tu;
  wire [4:0] walk_luma = (walk_depth == 3'd0) ? 5'd1 : (walk_depth == 3'd1) ? 5'd4 : 5'd16;
  wire [4:0] walk_chroma = (walk_tu == 3'd2) ? 5'd1 : walk_luma;
  wire [6:0] walk_span = (walk_size == 2'd0) ? 7'd1 : (walk_size == 2'd1) ? 7'd4 :
                         (walk_size == 2'd2) ? 7'd16 : 7'd64;

  // Widths and heights are multiples of 8
  wire [6:0] desc_width  = desc_reg[`JV_DESC_WIDTH];
  wire [6:0] desc_height = desc_reg[`JV_DESC_HEIGHT];
  wire [3:0] ctu_w8 = desc_width[6:3];
  wire [3:0] ctu_h8 = desc_height[6:3];
  wire walk_inside = ({1'b0, walk_x8} < ctu_w8) && ({1'b0, walk_y8} < ctu_h8);
  wire walk_done = walk_block_reg[6];
  wire walk_ready = !walk_done && (read_count_reg > walk_block_reg);
  wire [SLOT_W:0] table_used = alloc_count_reg[SLOT_W:0] - head_count_reg[SLOT_W:0];
  wire walk_alloc = prep && walk_ready && walk_inside && (table_used != SLOTS_FULL);
  wire walk_skip = prep && walk_ready && !walk_inside;

  reg [E_W-1:0] entry_reg [0:CU_SLOTS-1];
  reg [8:0]     end_luma_reg [0:CU_SLOTS-1];
  reg [8:0]     end_chroma_reg [0:CU_SLOTS-1];
  reg [15:0]    cbf_reg [0:CU_SLOTS-1][0:2];
  reg [31:0]    entry_motion_reg [0:CU_SLOTS-1];

  wire [8:0] next_luma = cum_luma_reg + {4'd0, walk_luma};
  wire [8:0] next_chroma = cum_chroma_reg + {4'd0, walk_chroma};
  wire [SLOT_W-1:0] alloc_slot = alloc_count_reg[SLOT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n || abort || !prep) begin
      walk_block_reg  <= 7'd0;
      alloc_count_reg <= 9'd0;
      cum_luma_reg    <= 9'd0;
      cum_chroma_reg  <= 9'd0;
    end else if (walk_alloc) begin
      walk_block_reg  <= walk_block_reg + walk_span;
      alloc_count_reg <= alloc_count_reg + 1'b1;
      cum_luma_reg    <= next_luma;
      cum_chroma_reg  <= next_chroma;
    end else if (walk_skip) begin
      walk_block_reg <= walk_block_reg + 1'b1;
    end
  end

  // Mark every 8x8 block of a CU as the CU is walked, ahead of the reads of its later words, because the TUs
  // of a large CU look at blocks inside it
  wire walk_intra = (walk_pred == `JV_PRED_INTRA) || walk_nxn;
  integer flag;

  always @(posedge clk) begin
    for (flag = 0; flag < 64; flag = flag + 1) begin
      if (walk_alloc && flag[6:0] >= walk_block_reg && flag[6:0] < walk_block_reg + walk_span) begin
        intra_z_reg[flag] <= walk_intra;
      end
    end
  end

  // Pack the CU table entry
  wire [E_W-1:0] walk_entry;

  assign walk_entry[`JV_REC_CU_X8]    = walk_x8;
  assign walk_entry[`JV_REC_CU_Y8]    = walk_y8;
  assign walk_entry[`JV_REC_CU_LOG2]  = walk_log2;
  assign walk_entry[`JV_REC_CU_PRED]  = walk_pred;
  assign walk_entry[`JV_REC_CU_SPLIT] = walk_split;
  assign walk_entry[`JV_REC_CU_TU]    = walk_tu;
  assign walk_entry[`JV_REC_CU_MODES] = walk_modes;

  always @(posedge clk) begin
    if (walk_alloc) begin
      entry_reg[alloc_slot] <= walk_entry;
      entry_motion_reg[alloc_slot] <= motion_reg[walk_block];
      end_luma_reg[alloc_slot] <= next_luma;
      end_chroma_reg[alloc_slot] <= next_chroma;
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < CU_SLOTS; slot = slot + 1) begin : g_table
      assign table_cu[E_W*slot+:E_W] = entry_reg[slot];
      assign table_mv[32*slot+:32] = entry_motion_reg[slot];
    end
  endgenerate

  assign table_count = alloc_count_reg;

  // Collect the cbf of each TU in order, per component
  reg [8:0] result_count_reg [0:2];
  reg [8:0] written_count_reg [0:2];
  reg [8:0] result_cu_reg [0:2];
  reg [3:0] result_tu_reg [0:2];

  integer comp;
  always @(posedge clk) begin
    for (comp = 0; comp < 3; comp = comp + 1) begin
      if (!rst_n || abort || !prep) begin
        result_count_reg[comp]  <= 9'd0;
        written_count_reg[comp] <= 9'd0;
        result_cu_reg[comp]     <= 9'd0;
        result_tu_reg[comp]     <= 4'd0;
      end else begin
        if (written_valid[comp]) begin
          written_count_reg[comp] <= written_count_reg[comp] + 1'b1;
        end
        if (result_valid[comp]) begin
          result_count_reg[comp] <= result_count_reg[comp] + 1'b1;
          if ((comp == 0 && result_count_reg[comp] + 1'b1 == end_luma_reg[result_cu_reg[comp][SLOT_W-1:0]])
              || (comp != 0 && result_count_reg[comp] + 1'b1 == end_chroma_reg[result_cu_reg[comp][SLOT_W-1:0]]))
          begin
            result_cu_reg[comp] <= result_cu_reg[comp] + 1'b1;
            result_tu_reg[comp] <= 4'd0;
          end else begin
            result_tu_reg[comp] <= result_tu_reg[comp] + 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (comp = 0; comp < 3; comp = comp + 1) begin
      if (walk_alloc) begin
        cbf_reg[alloc_slot][comp] <= 16'd0;
      end
      if (result_valid[comp] && result_cbf[comp]) begin
        cbf_reg[result_cu_reg[comp][SLOT_W-1:0]][comp][result_tu_reg[comp]] <= 1'b1;
      end
    end
  end

  // Send the oldest CU once every level of it is written
  wire [SLOT_W-1:0] head_slot = head_count_reg[SLOT_W-1:0];
  wire head_present = (head_count_reg != alloc_count_reg);
  wire head_complete = head_present
      && (written_count_reg[0] >= end_luma_reg[head_slot]) && (result_count_reg[0] >= end_luma_reg[head_slot])
      && (written_count_reg[1] >= end_chroma_reg[head_slot]) && (result_count_reg[1] >= end_chroma_reg[head_slot])
      && (written_count_reg[2] >= end_chroma_reg[head_slot]) && (result_count_reg[2] >= end_chroma_reg[head_slot]);
  wire cu_go = (state_reg == STATE_RUN) && head_complete;
  wire cu_take = cu_go && cu_ready;

  always @(posedge clk) begin
    if (!rst_n || abort || !prep) begin
      head_count_reg <= 9'd0;
    end else if (cu_take) begin
      head_count_reg <= head_count_reg + 1'b1;
    end
  end

  wire [E_W-1:0] head_entry = entry_reg[head_slot];

  // Finish the CTU after its last CU and its last sample
  wire run_finished = (state_reg == STATE_RUN) && walk_done && !head_present && datapath_idle;

  reg end_sent_reg;
  reg side_seen_reg;
  reg store_started_reg;
  reg stored_reg;

  always @(posedge clk) begin
    if (!rst_n || abort || state_reg != STATE_END) begin
      end_sent_reg      <= 1'b0;
      side_seen_reg     <= 1'b0;
      store_started_reg <= 1'b0;
      stored_reg        <= 1'b0;
    end else begin
      if (ctu_end_ready) begin
        end_sent_reg <= 1'b1;
      end
      if (side_done) begin
        side_seen_reg <= 1'b1;
      end
      store_started_reg <= 1'b1;
      if (line_store_done) begin
        stored_reg <= 1'b1;
      end
    end
  end

  wire end_complete = (state_reg == STATE_END) && end_sent_reg && (side_seen_reg || side_done) && stored_reg;

  // Load the neighbor line before the first prediction
  reg load_started_reg;

  always @(posedge clk) begin
    if (!rst_n || abort || !prep) begin
      load_started_reg <= 1'b0;
    end else begin
      load_started_reg <= 1'b1;
    end
  end

  // Step the CTU states
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
    end else if (abort && state_reg != STATE_ABORT && state_reg != STATE_IDLE) begin
      state_reg <= STATE_ABORT;
    end else begin
      case (state_reg)
        STATE_IDLE:   if (accept) state_reg <= STATE_START;
        STATE_START:  if (start_take) state_reg <= STATE_RUN;
        STATE_RUN:    if (run_finished) state_reg <= STATE_END;
        STATE_END:    if (end_complete) state_reg <= STATE_COMMIT;
        STATE_COMMIT: state_reg <= STATE_IDLE;
        default:      if (engines_idle) state_reg <= STATE_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      desc_reg     <= in_desc;
      src_slot_reg <= in_src_slot;
      dec_slot_reg <= in_dec_slot;
    end
  end

  // Keep the intra flags of the neighbor CTUs
  reg [479:0] flag_line_reg;
  reg [7:0]   flags_left_reg;
  reg [16:0]  flags_above_reg;

  wire [9:0] line_base = {1'b0, desc_reg[`JV_DESC_COL], 3'b000};
  reg  [9:0] line_index;
  reg  [16:0] above_next;
  reg  [479:0] line_next;
  integer index;

  always @(*) begin
    line_next = flag_line_reg;
    for (index = 0; index < 17; index = index + 1) begin
      line_index = line_base + index[9:0] - 10'd1;
      above_next[index] = (line_index < 10'd480) && flag_line_reg[line_index[8:0]];
    end
    for (index = 0; index < 8; index = index + 1) begin
      line_index = line_base + index[9:0];
      if (line_index < 10'd480) begin
        line_next[line_index[8:0]] = flags_ctu[56+index];
      end
    end
  end

  always @(posedge clk) begin
    if (line_load) begin
      flags_above_reg <= above_next;
    end
    if (state_reg == STATE_END && !store_started_reg) begin
      flag_line_reg <= line_next;
      for (index = 0; index < 8; index = index + 1) begin
        flags_left_reg[index] <= flags_ctu[8*index+7];
      end
    end
  end

  assign flags_left  = flags_left_reg;
  assign flags_above = flags_above_reg;

  // Count busy cycles from the accept to the commit, except waits for the output slot and the level bank
  wire busy_state = (state_reg == STATE_RUN) || (state_reg == STATE_END) || (state_reg == STATE_COMMIT);

  jv_busy u_busy (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (accept),
      .busy       ((busy_state && !external_stall) || accept || start_take),
      .done       (state_reg == STATE_COMMIT),
      .stat_valid (stat_valid),
      .stat_cycles(stat_cycles)
  );

  // Outputs
  assign idle            = (state_reg == STATE_IDLE) && engines_idle;
  assign in_ready        = (state_reg == STATE_IDLE) && !abort;
  assign dec_rd_en       = read_go;
  assign dec_rd_slot     = dec_slot_reg;
  assign dec_rd_block    = read_issue_reg[5:0];
  assign dec_release     = (state_reg == STATE_COMMIT);
  assign src_release     = (state_reg == STATE_COMMIT);
  assign ro_commit       = (state_reg == STATE_COMMIT);
  assign ro_desc         = desc_reg;
  assign ctu_start_valid = start_go;
  assign ctu_desc        = desc_reg;
  assign ctu_end_valid   = (state_reg == STATE_END) && !end_sent_reg;
  assign cu_valid        = cu_go;
  assign cu_bank         = bank_now;
  assign cu_x8           = head_entry[`JV_REC_CU_X8];
  assign cu_y8           = head_entry[`JV_REC_CU_Y8];
  assign cu_log2         = head_entry[`JV_REC_CU_LOG2];
  assign cu_pred         = head_entry[`JV_REC_CU_PRED];
  assign cu_tu_split     = head_entry[`JV_REC_CU_SPLIT];
  assign cu_modes        = head_entry[`JV_REC_CU_MODES];
  assign cu_cbf_y        = cbf_reg[head_slot][0];
  assign cu_cbf_cb       = cbf_reg[head_slot][1];
  assign cu_cbf_cr       = cbf_reg[head_slot][2];
  assign cu_mv_x         = entry_motion_reg[head_slot][15:0];
  assign cu_mv_y         = entry_motion_reg[head_slot][31:16];
  assign run             = (state_reg == STATE_RUN);
  assign active          = prep;
  assign bank            = bank_now;
  assign src_slot        = src_slot_reg;
  assign qp              = desc_reg[`JV_DESC_QP];
  assign ctu_col         = desc_reg[`JV_DESC_COL];
  assign ctu_row         = desc_reg[`JV_DESC_ROW];
  assign ctu_width       = desc_reg[`JV_DESC_WIDTH];
  assign ctu_height      = desc_reg[`JV_DESC_HEIGHT];
  assign line_load       = prep && !load_started_reg;
  assign line_store      = (state_reg == STATE_END) && !store_started_reg;

  // The decided merge index is dropped, because the syntax side codes the index in the exact merge list
  wire unused_bits = &{1'b0, ro_slot, desc_addr[`JV_CTU_ADDR_W-1:1], desc_width[2:0], desc_height[2:0],
                       head_entry[`JV_REC_CU_TU], dec_rd_data[`JV_DEC_MERGE_IDX]};


endmodule
