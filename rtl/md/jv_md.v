// Mode decision

`include "jv_defs.vh"

module jv_md (
    input  wire                         clk,
    input  wire                         rst_n,
    // verilator lint_off SYMRSVDWORD
    // The stage interface names the abort input abort, which is also a C library name
    input  wire                         abort,
    // verilator lint_on SYMRSVDWORD
    output wire                         idle,

    // Picture parameters
    input  wire [`JV_DIM_W-1:0]         pic_width,
    input  wire [`JV_DIM_W-1:0]         pic_height,
    input  wire                         pic_ten_bit,
    input  wire [11:0]                  pic_md_budget,
    input  wire                         pic_inter,
    input  wire                         pic_refresh,
    input  wire [5:0]                   pic_refresh_column,

    // CTUs from SEARCH
    input  wire                         in_valid,
    output wire                         in_ready,
    input  wire [`JV_DESC_W-1:0]        in_desc,
    input  wire [2:0]                   in_src_slot,
    input  wire [1:0]                   in_cand_slot,

    // Decided CTUs to RECON
    output wire                         out_valid,
    input  wire                         out_ready,
    output wire [`JV_DESC_W-1:0]        out_desc,
    output wire [2:0]                   out_src_slot,
    output wire                         out_dec_slot,

    // Source slot read and neighbor ports
    output wire                         rd_en,
    output wire [2:0]                   rd_slot,
    output wire [1:0]                   rd_plane,
    output wire [2:0]                   rd_block_x,
    output wire [2:0]                   rd_block_y,
    input  wire [639:0]                 rd_data,
    output wire                         nb_en,
    output wire [2:0]                   nb_slot,
    output wire [2:0]                   nb_line,
    output wire [4:0]                   nb_group,
    input  wire [79:0]                  nb_data,

    // Intra candidates
    output wire                         cand_rd_en,
    output wire [1:0]                   cand_rd_slot,
    output wire [`JV_PU_W-1:0]          cand_rd_pu,
    input  wire [`JV_CAND_W-1:0]        cand_rd_data,
    output wire                         cand_release,

    // Motion results of jv_fme
    output wire                         fmv_rd_en,
    output wire [`JV_PU_W-1:0]          fmv_rd_pu,
    input  wire [`JV_FMV_W-1:0]         fmv_rd_data,
    input  wire [6:0]                   fmv_count,

    // Prediction service requests, scores and sample slots
    output wire                         pred_req_valid,
    input  wire                         pred_req_ready,
    output wire [`JV_PRED_POS_W-1:0]    pred_req_x,
    output wire [`JV_PRED_POS_W-1:0]    pred_req_y,
    output wire [`JV_PRED_SIZE_W-1:0]   pred_req_size,
    output wire [`JV_PRED_MVX_W-1:0]    pred_req_mvx,
    output wire [`JV_PRED_MVY_W-1:0]    pred_req_mvy,
    output wire                         pred_req_score,
    input  wire                         pred_score_valid,
    output wire                         pred_score_ready,
    input  wire [`JV_SATD_W-1:0]        pred_score_satd,
    input  wire [33:0]                  pred_score_sse_y,
    input  wire [33:0]                  pred_score_sse_cb,
    input  wire [33:0]                  pred_score_sse_cr,
    input  wire                         pred_valid,
    input  wire                         pred_slot,
    output wire                         pred_rd_en,
    output wire                         pred_rd_slot,
    output wire [`JV_PRED_PLANE_W-1:0]  pred_rd_plane,
    output wire [2:0]                   pred_rd_block_x,
    output wire [2:0]                   pred_rd_block_y,
    input  wire [`JV_PRED_DATA_W-1:0]   pred_rd_data,
    output wire                         pred_release,

    // Decision records
    input  wire                         dec_rd_en,
    input  wire                         dec_rd_slot,
    input  wire [5:0]                   dec_rd_block,
    output wire [`JV_DEC_W-1:0]         dec_rd_data,
    input  wire                         dec_release,

    // Estimated CTU rate and pass counts
    output wire                         rctu_valid,
    output wire [`JV_RCTU_W-1:0]        rctu_value,
    output wire [29:0]                  md_passes,

    // Busy cycles of the last CTU
    output wire                         stat_valid,
    output wire [`JV_CYCLE_COUNT_W-1:0] stat_cycles
);

  localparam [2:0] STATE_IDLE  = 3'd0;
  localparam [2:0] STATE_SETUP = 3'd1;
  localparam [2:0] STATE_RUN   = 3'd2;
  localparam [2:0] STATE_CLOSE = 3'd3;
  localparam [2:0] STATE_WORDS = 3'd4;
  localparam [2:0] STATE_OUT   = 3'd5;

  localparam [11:0] ALLOWANCE = 12'd336;

  reg  [2:0]             state_reg;
  reg                    running_reg;
  reg  [`JV_DESC_W-1:0]  desc_reg;
  reg  [2:0]             src_slot_reg;
  reg  [1:0]             cand_slot_reg;
  reg  [11:0]            budget_eff_reg;
  reg  [11:0]            budget_floor_reg;
  reg                    out_valid_reg;
  reg                    out_dec_slot_reg;
  reg                    rctu_valid_reg;
  reg  [`JV_RCTU_W-1:0]  rctu_reg;
  reg  [29:0]            passes_reg;
  reg  [6:0]             blocks_reg;

  wire                       ring_ready;
  wire                       ring_slot;
  wire                       seq_done;
  wire                       mvp_done;
  wire                       score_idle;
  wire [8:0]                 evals_issued;
  wire [8:0]                 evals_done;
  wire                       close_done;
  wire                       pred_idle;
  wire                       fill_idle;
  wire                       rank_done;
  wire                       eval_idle;
  wire [`JV_RCTU_W-1:0]      close_rctu;
  wire [`JV_MD_PASSES_W-1:0] pass_counts;

  // CTU geometry
  wire [5:0]  ctu_col     = desc_reg[`JV_DESC_COL];
  wire [5:0]  ctu_row     = desc_reg[`JV_DESC_ROW];
  wire [6:0]  ctu_width   = desc_reg[`JV_DESC_WIDTH];
  wire [6:0]  ctu_height  = desc_reg[`JV_DESC_HEIGHT];
  wire [`JV_QP_W-1:0] ctu_qp = desc_reg[`JV_DESC_QP];
  wire [3:0]  width8      = ctu_width[6:3];
  wire [3:0]  height8     = ctu_height[6:3];
  wire [6:0]  blocks8     = width8 * height8;
  wire [6:0]  cus16       = {4'd0, width8[3:1]} * {4'd0, height8[3:1]};
  wire [6:0]  cus32       = {5'd0, width8[3:2]} * {5'd0, height8[3:2]};
  wire        ctu_whole   = (width8 == 4'd8) && (height8 == 4'd8);
  wire [6:0]  ctu_cus     = blocks8 + cus16 + cus32 + {6'd0, ctu_whole};

  wire        ctu_motion  = pic_inter && !desc_reg[`JV_DESC_INTRA];

  // Pass 1 charges of every CU inside, with the prediction fetches on top in a CTU with motion
  wire [12:0] pass1_engine = ({6'd0, blocks8} * `JV_MD_CYCLES_8) + ({6'd0, cus16} * `JV_MD_CYCLES_16)
                             + ({6'd0, cus32} * `JV_MD_CYCLES_32) + (ctu_whole ? `JV_MD_CYCLES_64 : 13'd0);
  wire [12:0] pass1_fetch  = ({6'd0, blocks8} * `JV_MD_FETCH_8) + ({6'd0, cus16} * `JV_MD_FETCH_16)
                             + ({6'd0, cus32} * `JV_MD_FETCH_32) + (ctu_whole ? `JV_MD_FETCH_64 : 13'd0);
  wire [12:0] pass1_cycles = pass1_engine + (ctu_motion ? pass1_fetch : 13'd0);
  wire [`JV_DIM_W-1:0] ctu_x0 = {ctu_col, 6'd0};
  wire [`JV_DIM_W-1:0] ctu_y0 = {ctu_row, 6'd0};
  wire [`JV_DIM_W-1:0] width_rest = pic_width - ctu_x0;
  wire [4:0]  width_rest8 = (width_rest[11:3] > 9'd16) ? 5'd16 : width_rest[7:3];

  // Stage control
  wire accept = in_valid && in_ready;
  wire start  = (state_reg == STATE_SETUP);
  wire run_end = (state_reg == STATE_RUN) && seq_done && (evals_done == evals_issued) && mvp_done && score_idle
                 && eval_idle && fill_idle && rank_done;
  wire commit = (state_reg == STATE_WORDS) && close_done;

  assign in_ready = running_reg && (state_reg == STATE_IDLE) && ring_ready && !abort;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= STATE_IDLE;
      running_reg   <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      running_reg <= 1'b1;
      if (abort) begin
        state_reg     <= STATE_IDLE;
        out_valid_reg <= 1'b0;
      end else begin
        case (state_reg)
          STATE_IDLE:  if (accept) state_reg <= STATE_SETUP;
          STATE_SETUP: state_reg <= STATE_RUN;
          STATE_RUN:   if (run_end) state_reg <= STATE_CLOSE;
          STATE_CLOSE: state_reg <= STATE_WORDS;
          STATE_WORDS: if (close_done) state_reg <= STATE_OUT;
          default: begin
            if (out_ready) begin
              state_reg <= STATE_IDLE;
            end
          end
        endcase
        if (commit) begin
          out_valid_reg <= 1'b1;
        end else if (out_ready) begin
          out_valid_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      desc_reg      <= in_desc;
      src_slot_reg  <= in_src_slot;
      cand_slot_reg <= in_cand_slot;
    end
  end

  // Effective budget, B_eff = A + (((budget - A) * n8) >> 6)
  wire [18:0] budget_scaled = {7'd0, pic_md_budget - ALLOWANCE} * {12'd0, blocks8};

  // Raise it to the pass 1 charges of a CTU with motion one cycle later, to keep the multiplier off the compare.
  // The sequencer reads it only once the first CU is ranked, long after.
  always @(posedge clk) begin
    if (start) begin
      budget_eff_reg   <= ALLOWANCE + budget_scaled[17:6];
      budget_floor_reg <= ALLOWANCE + pass1_cycles[11:0];
    end else if (budget_floor_reg > budget_eff_reg) begin
      budget_eff_reg <= budget_floor_reg;
    end
  end

  // Results of the CTU
  always @(posedge clk) begin
    if (!rst_n) begin
      rctu_valid_reg <= 1'b0;
      rctu_reg       <= {`JV_RCTU_W{1'b0}};
      passes_reg     <= 30'd0;
    end else begin
      rctu_valid_reg <= commit && !abort;
      if (commit) begin
        rctu_reg   <= close_rctu;
        passes_reg <= pass_counts;
      end
    end
    if (commit) begin
      out_dec_slot_reg <= ring_slot;
    end
  end

  assign out_valid    = out_valid_reg;
  assign out_desc     = desc_reg;
  assign out_src_slot = src_slot_reg;
  assign out_dec_slot = out_dec_slot_reg;
  assign cand_release = rctu_valid_reg;
  assign rctu_valid   = rctu_valid_reg;
  assign rctu_value   = rctu_reg;
  assign md_passes    = passes_reg;

  // Lambdas of the CTU's QP, held from the setup cycle on
  wire [28:0] lambda_sse_table;
  wire [22:0] lambda_satd_table;
  reg  [28:0] lambda_sse;
  reg  [22:0] lambda_satd;

  jv_md_lambda u_lambda (
      .qp         (ctu_qp),
      .lambda_sse (lambda_sse_table),
      .lambda_satd(lambda_satd_table)
  );

  always @(posedge clk) begin
    if (start) begin
      lambda_sse  <= lambda_sse_table;
      lambda_satd <= lambda_satd_table;
    end
  end

  // Source and lines
  wire [3:0]                        store_wr_en;
  wire [6:0]                        store_wr_addr;
  wire [639:0]                      store_wr_data;
  wire                              store_rd_en;
  wire [6:0]                        store_rd_addr;
  wire [639:0]                      store_rd_data;
  wire [7:0]                        row_wr_en;
  wire [4:0]                        row_wr_addr;
  wire [79:0]                       row_wr_data;
  wire [7:0]                        column_wr_en;
  wire [4:0]                        column_wr_addr;
  wire [79:0]                       column_wr_data;
  wire                              line_rd_en;
  wire [4:0]                        row_rd_addr;
  wire [4:0]                        column_rd_addr;
  wire [639:0]                      row_rd_data;
  wire [639:0]                      column_rd_data;
  wire [1289:0]                     above_luma;
  wire [649:0]                      above_cb;
  wire [649:0]                      above_cr;
  wire [639:0]                      left_luma;
  wire [319:0]                      left_cb;
  wire [319:0]                      left_cr;
  wire [4:0]                        groups_loaded;
  wire [3*`JV_MD_LINES_PLANE_W-1:0] lines_loaded;
  wire [3*`JV_MD_LINES_PLANE_W-1:0] lines_last;

  jv_md_load u_load (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (abort),
      .start         (start),
      .slot          (src_slot_reg),
      .ctu_width8    (width8),
      .ctu_height8   (height8),
      .width_rest8   (width_rest8),
      .rd_en         (rd_en),
      .rd_slot       (rd_slot),
      .rd_plane      (rd_plane),
      .rd_block_x    (rd_block_x),
      .rd_block_y    (rd_block_y),
      .rd_data       (rd_data),
      .nb_en         (nb_en),
      .nb_slot       (nb_slot),
      .nb_line       (nb_line),
      .nb_group      (nb_group),
      .nb_data       (nb_data),
      .store_wr_en   (store_wr_en),
      .store_wr_addr (store_wr_addr),
      .store_wr_data (store_wr_data),
      .row_wr_en     (row_wr_en),
      .row_wr_addr   (row_wr_addr),
      .row_wr_data   (row_wr_data),
      .column_wr_en  (column_wr_en),
      .column_wr_addr(column_wr_addr),
      .column_wr_data(column_wr_data),
      .above_luma    (above_luma),
      .above_cb      (above_cb),
      .above_cr      (above_cr),
      .left_luma     (left_luma),
      .left_cb       (left_cb),
      .left_cr       (left_cr),
      .groups_loaded (groups_loaded),
      .lines_loaded  (lines_loaded),
      .lines_last    (lines_last)
  );

  jv_md_store u_store (
      .clk    (clk),
      .wr_en  (store_wr_en),
      .wr_addr(store_wr_addr),
      .wr_data(store_wr_data),
      .rd_en  (store_rd_en),
      .rd_addr(store_rd_addr),
      .rd_data(store_rd_data)
  );

  jv_md_lines u_lines (
      .clk           (clk),
      .row_wr_en     (row_wr_en),
      .row_wr_addr   (row_wr_addr),
      .row_wr_data   (row_wr_data),
      .column_wr_en  (column_wr_en),
      .column_wr_addr(column_wr_addr),
      .column_wr_data(column_wr_data),
      .rd_en         (line_rd_en),
      .row_rd_addr   (row_rd_addr),
      .column_rd_addr(column_rd_addr),
      .row_rd_data   (row_rd_data),
      .column_rd_data(column_rd_data)
  );

  // Neighbor decisions of earlier CTUs
  wire                        left_wr_en;
  wire [3:0]                  left_wr_unit;
  wire [4*`JV_MD_LEFT_W-1:0]  left_wr_data;
  wire [16*`JV_MD_LEFT_W-1:0] left_units;
  wire                        above_wr_en;
  wire [1:0]                  above_wr_group;
  wire [2*`JV_MD_ABOVE_W-1:0] above_wr_data;
  wire [2*`JV_MD_ABOVE_W-1:0] above_rd_data;
  wire                        above_rd_en;
  wire [7:0]                  above_rd_addr;

  jv_md_nbr u_nbr (
      .clk          (clk),
      .left_wr_en   (left_wr_en),
      .left_wr_unit (left_wr_unit),
      .left_wr_data (left_wr_data),
      .left_units   (left_units),
      .above_wr_en  (above_wr_en),
      .above_wr_addr({ctu_col, above_wr_group}),
      .above_wr_data(above_wr_data),
      .above_rd_en  (above_rd_en),
      .above_rd_addr(above_rd_addr),
      .above_rd_data(above_rd_data)
  );

  // The MPM estimate uses the {kind, mode} part of each left unit
  wire [16*`JV_MD_MPM_W-1:0] left_modes;

  genvar unit;
  generate
    for (unit = 0; unit < 16; unit = unit + 1) begin : g_left_modes
      wire [`JV_MD_LEFT_W-1:0] left_unit = left_units[`JV_MD_LEFT_W*unit+:`JV_MD_LEFT_W];
      wire [`JV_MD_MPM_W-1:0]  left_mode;

      assign left_mode[`JV_MD_MPM_MODE] = left_unit[`JV_MD_LEFT_MODE];
      assign left_mode[`JV_MD_MPM_KIND] = left_unit[`JV_MD_LEFT_KIND];
      assign left_modes[`JV_MD_MPM_W*unit+:`JV_MD_MPM_W] = left_mode;

      wire unused_mv = &{1'b0, left_unit[`JV_MD_LEFT_MV]};
    end
  endgenerate

  // Merge and AMVP candidates of every CU
  wire                       ctu_clean  = pic_refresh && ctu_motion && (ctu_col < pic_refresh_column);
  wire                       mvp_valid;
  wire [2:0]                 mvp_space;
  wire [`JV_PU_W-1:0]        mvp_pu;
  wire [7:0]                 mvp_place;
  wire [2:0]                 mvp_merge_exists;
  wire [3*`JV_MD_MV_W-1:0]   mvp_merge_mv;
  wire                       mvp_amvp_valid;
  wire [`JV_MD_MV_W-1:0]     mvp_amvp_mv;
  wire [`JV_SATD_W-1:0]      mvp_amvp_satd;
  wire                       mvp_idx;
  wire [5:0]                 mvp_amvp_header;

  jv_md_mvp u_mvp (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (abort),
      .start          (start),
      .active         (ctu_motion),
      .ctu_col        (ctu_col),
      .ctu_row        (ctu_row),
      .ctu_width8     (width8),
      .ctu_height8    (height8),
      .pic_width      (pic_width),
      .pic_height     (pic_height),
      .clean          (ctu_clean),
      .clean_x        ({pic_refresh_column, 6'd0}),
      .fmv_rd_en      (fmv_rd_en),
      .fmv_rd_pu      (fmv_rd_pu),
      .fmv_rd_data    (fmv_rd_data),
      .fmv_count      (fmv_count),
      .left_units     (left_units),
      .above_rd_en    (above_rd_en),
      .above_rd_addr  (above_rd_addr),
      .above_rd_data  (above_rd_data),
      .cu_valid       (mvp_valid),
      .cu_space       (mvp_space),
      .cu_pu          (mvp_pu),
      .cu_place       (mvp_place),
      .cu_merge_exists(mvp_merge_exists),
      .cu_merge_mv    (mvp_merge_mv),
      .cu_amvp_valid  (mvp_amvp_valid),
      .cu_amvp_mv     (mvp_amvp_mv),
      .cu_amvp_satd   (mvp_amvp_satd),
      .cu_mvp_idx     (mvp_idx),
      .cu_amvp_header (mvp_amvp_header),
      .done           (mvp_done)
  );

  // Vectors of the merge and AMVP candidates of every CU, in flops because five are read a cycle
  localparam VECTORS_W = 4 * `JV_MD_VEC_W;

  reg [85*VECTORS_W-1:0] vectors_reg;

  // Keep the fields of the allowed range, 11 bits of mvx and 9 of mvy
  wire [4*`JV_MD_MV_W-1:0] cu_vectors = {mvp_amvp_mv, mvp_merge_mv};
  wire [4*`JV_MD_VEC_W-1:0] cu_compact;

  genvar candidate;
  generate
    for (candidate = 0; candidate < 4; candidate = candidate + 1) begin : g_compact
      wire [`JV_MD_MV_W-1:0] mv = cu_vectors[`JV_MD_MV_W*candidate+:`JV_MD_MV_W];

      assign cu_compact[`JV_MD_VEC_W*candidate+:`JV_MD_VEC_W] = {mv[16+:9], mv[0+:11]};
      wire unused_mv = &{1'b0, mv[31:25], mv[15:11]};
    end
  endgenerate

  always @(posedge clk) begin
    if (mvp_valid) begin
      vectors_reg[VECTORS_W*mvp_pu+:VECTORS_W] <= cu_compact;
    end
  end

  // Score and sample requests share the service port; sample requests go first
  wire                        score_req_valid;
  wire                        score_req_ready;
  wire [`JV_PRED_POS_W-1:0]   score_req_x;
  wire [`JV_PRED_POS_W-1:0]   score_req_y;
  wire [`JV_PRED_SIZE_W-1:0]  score_req_size;
  wire [`JV_PRED_MVX_W-1:0]   score_req_mvx;
  wire [`JV_PRED_MVY_W-1:0]   score_req_mvy;
  wire                        sample_req_valid;
  wire [`JV_PRED_POS_W-1:0]   sample_req_x;
  wire [`JV_PRED_POS_W-1:0]   sample_req_y;
  wire [`JV_PRED_SIZE_W-1:0]  sample_req_size;
  wire [`JV_PRED_MVX_W-1:0]   sample_req_mvx;
  wire [`JV_PRED_MVY_W-1:0]   sample_req_mvy;

  // Keep a score request that the service has not taken in front of a later sample request, because a
  // presented request must stay unchanged until it is taken
  reg  score_hold_reg;
  wire sample_go = sample_req_valid && !score_hold_reg;
  wire sample_req_ready = pred_req_ready && !score_hold_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      score_hold_reg <= 1'b0;
    end else begin
      score_hold_reg <= score_req_valid && !sample_go && !pred_req_ready;
    end
  end

  assign pred_req_valid  = sample_go || score_req_valid;
  assign pred_req_score  = !sample_go;
  assign pred_req_x      = sample_go ? sample_req_x : score_req_x;
  assign pred_req_y      = sample_go ? sample_req_y : score_req_y;
  assign pred_req_size   = sample_go ? sample_req_size : score_req_size;
  assign pred_req_mvx    = sample_go ? sample_req_mvx : score_req_mvx;
  assign pred_req_mvy    = sample_go ? sample_req_mvy : score_req_mvy;
  assign score_req_ready = pred_req_ready && !sample_go;

  // J_satd and J_skip of the merge candidates from the prediction service's scores
  wire                       score_valid;
  wire [`JV_PU_W-1:0]        score_pu;
  wire [2:0]                 score_merge_exists;
  wire [3*29-1:0]            score_merge_cost;
  wire [3*40-1:0]            score_skip_cost;
  wire                       score_amvp_valid;
  wire [28:0]                score_amvp_cost;
  wire [5:0]                 score_amvp_header;

  jv_md_score u_score (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (abort),
      .start            (start),
      .lambda_satd      (lambda_satd),
      .lambda_sse       (lambda_sse),
      .cu_valid         (mvp_valid),
      .cu_pu            (mvp_pu),
      .cu_place         (mvp_place),
      .cu_merge_exists  (mvp_merge_exists),
      .cu_merge_mv      (mvp_merge_mv),
      .cu_amvp_valid    (mvp_amvp_valid),
      .cu_amvp_satd     (mvp_amvp_satd),
      .cu_amvp_header   (mvp_amvp_header),
      .cu_space         (mvp_space),
      .pred_req_valid   (score_req_valid),
      .pred_req_ready   (score_req_ready),
      .pred_req_x       (score_req_x),
      .pred_req_y       (score_req_y),
      .pred_req_size    (score_req_size),
      .pred_req_mvx     (score_req_mvx),
      .pred_req_mvy     (score_req_mvy),
      .pred_score_valid (pred_score_valid),
      .pred_score_ready (pred_score_ready),
      .pred_score_satd  (pred_score_satd),
      .pred_score_sse_y (pred_score_sse_y),
      .pred_score_sse_cb(pred_score_sse_cb),
      .pred_score_sse_cr(pred_score_sse_cr),
      .out_valid        (score_valid),
      .out_pu           (score_pu),
      .out_merge_exists (score_merge_exists),
      .out_merge_cost   (score_merge_cost),
      .out_skip_cost    (score_skip_cost),
      .out_amvp_valid   (score_amvp_valid),
      .out_amvp_cost    (score_amvp_cost),
      .out_amvp_header  (score_amvp_header),
      .idle             (score_idle)
  );

  // Best skip option of each CU, ties to the lower merge index
  wire [39:0] skip0 = score_skip_cost[0+:40];
  wire [39:0] skip1 = score_skip_cost[40+:40];
  wire [39:0] skip2 = score_skip_cost[80+:40];
  wire        skip1_wins = score_merge_exists[1] && (!score_merge_exists[0] || skip1 < skip0);
  wire [39:0] skip01 = skip1_wins ? skip1 : skip0;
  wire        skip2_wins = score_merge_exists[2] && (score_merge_exists[1:0] == 2'b00 || skip2 < skip01);
  wire [1:0]  skip_index = skip2_wins ? 2'd2 : skip1_wins ? 2'd1 : 2'd0;
  wire [39:0] skip_j = skip2_wins ? skip2 : skip01;
  wire        skip_valid = score_valid && (score_merge_exists != 3'b000);

  // Candidate ranking
  wire [6:0]                 post_count;
  wire [`JV_MD_SIZES_W-1:0]  size_counts;
  wire [6:0]                 post_index;
  wire [6:0]                 post_pu;
  wire [6:0]                 size_index;
  wire [6:0]                 size_pu;
  wire [6:0]                 walk_pu;
  wire [`JV_MD_RANK_W-1:0]   walk_info;
  wire [17:0]                walk_modes;
  wire [23:0]                walk_nxn;
  wire [27:0]                word_pu;
  wire [4*`JV_MD_WORD_W-1:0] word_modes;

  jv_md_rank u_rank (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (abort),
      .start        (start),
      .cand_slot    (cand_slot_reg),
      .ctu_width8   (width8),
      .ctu_height8  (height8),
      .ctu_left_edge(ctu_col == 6'd0),
      .inter_picture(pic_inter),
      .motion       (ctu_motion),
      .lambda_satd  (lambda_satd),
      .left_units   (left_modes),
      .score_valid       (score_valid),
      .score_pu          (score_pu),
      .score_merge_exists(score_merge_exists),
      .score_merge_cost  (score_merge_cost),
      .score_amvp_valid  (score_amvp_valid),
      .score_amvp_cost   (score_amvp_cost),
      .score_amvp_header (score_amvp_header),
      .cand_rd_en   (cand_rd_en),
      .cand_rd_slot (cand_rd_slot),
      .cand_rd_pu   (cand_rd_pu),
      .cand_rd_data (cand_rd_data),
      .rank_done    (rank_done),
      .post_count   (post_count),
      .size_counts  (size_counts),
      .post_index   (post_index),
      .post_pu      (post_pu),
      .size_index   (size_index),
      .size_pu      (size_pu),
      .walk_pu      (walk_pu),
      .walk_info    (walk_info),
      .walk_modes   (walk_modes),
      .walk_nxn     (walk_nxn),
      .word_pu      (word_pu),
      .word_modes   (word_modes)
  );

  // Passes and the time counter
  wire                     sample_push;
  wire                     sample_full;
  wire                     eval_push;
  wire [`JV_MD_EVAL_W-1:0] eval_data;
  wire                     eval_full;
  wire                     eval_empty;
  wire                     eval_pop;
  wire [`JV_MD_EVAL_W-1:0] eval_head;
  wire [`JV_MD_EVAL_W-1:0] eval_head_next;
  wire [4:0]               eval_count;
  wire [12:0]              time_count;

  jv_md_seq u_seq (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (abort),
      .start       (start),
      .budget_eff  (budget_eff_reg),
      .ctu_cus     (ctu_cus),
      .pass1_cycles(pass1_cycles),
      .post_count  (post_count),
      .size_counts (size_counts),
      .post_index  (post_index),
      .post_pu     (post_pu),
      .size_index  (size_index),
      .size_pu     (size_pu),
      .walk_pu     (walk_pu),
      .walk_info   (walk_info),
      .walk_modes  (walk_modes),
      .walk_nxn    (walk_nxn),
      .walk_vectors(vectors_reg[VECTORS_W*walk_pu+:VECTORS_W]),
      .eval_push   (eval_push),
      .eval_data   (eval_data),
      .eval_full   (eval_full),
      .sample_push (sample_push),
      .sample_full (sample_full),
      .done        (seq_done),
      .pass_counts (pass_counts),
      .time_count  (time_count),
      .evals_issued(evals_issued)
  );

  // Prediction requests of the inter evaluations and the fill of the prediction ring
  wire [6:0]    inter_units;
  wire [7:0]    copy_wr_en;
  wire [6:0]    copy_wr_addr;
  wire [1279:0] copy_wr_data;
  wire [8:0]    copies_filled;
  wire          inter_done;

  jv_md_fill u_fill (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (abort),
      .start          (start),
      .eval_push      (sample_push),
      .eval_data      (eval_data),
      .eval_full      (sample_full),
      .req_valid      (sample_req_valid),
      .req_ready      (sample_req_ready),
      .req_x          (sample_req_x),
      .req_y          (sample_req_y),
      .req_size       (sample_req_size),
      .req_mvx        (sample_req_mvx),
      .req_mvy        (sample_req_mvy),
      .pred_valid     (pred_valid),
      .pred_slot      (pred_slot),
      .pred_rd_en     (pred_rd_en),
      .pred_rd_slot   (pred_rd_slot),
      .pred_rd_plane  (pred_rd_plane),
      .pred_rd_block_x(pred_rd_block_x),
      .pred_rd_block_y(pred_rd_block_y),
      .pred_rd_data   (pred_rd_data),
      .pred_release   (pred_release),
      .copy_wr_en     (copy_wr_en),
      .copy_wr_addr   (copy_wr_addr),
      .copy_wr_data   (copy_wr_data),
      .filled         (copies_filled),
      .consumed       (inter_done),
      .consumed_units (inter_units),
      .idle           (fill_idle)
  );

  wire         copy_rd_en;
  wire [6:0]   copy_rd_addr;
  wire         copy_rd_lower;
  wire [639:0] copy_rd_data;

  jv_md_copy u_copy (
      .clk      (clk),
      .wr_en    (copy_wr_en),
      .wr_addr  (copy_wr_addr),
      .wr_data  (copy_wr_data),
      .rd_en    (copy_rd_en),
      .rd_addr  (copy_rd_addr),
      .rd_lower (copy_rd_lower),
      .rd_data  (copy_rd_data)
  );

  jv_md_fifo #(
      .WIDTH(`JV_MD_EVAL_W),
      .DEPTH(16)
  ) u_evals (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .push     (eval_push),
      .push_data(eval_data),
      .pop      (eval_pop),
      .head     (eval_head),
      .head_next(eval_head_next),
      .empty    (eval_empty),
      .full     (eval_full),
      .count    (eval_count)
  );

  // Transform units, references and residual beats
  wire                     tu_valid;
  wire                     tu_ready;
  wire [`JV_MD_TU_W-1:0]   tu_data;
  wire                     info_push;
  wire [`JV_MD_INFO_W-1:0] info_data;
  wire                     info_full;
  wire                     tugen_idle;

  jv_md_tugen u_tugen (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (abort),
      .start        (start),
      .eval_valid   (!eval_empty),
      .eval_data    (eval_head),
      .eval_pop     (eval_pop),
      .groups_loaded(groups_loaded),
      .lines_loaded (lines_loaded),
      .lines_last   (lines_last),
      .filled       (copies_filled),
      .tu_valid     (tu_valid),
      .tu_ready     (tu_ready),
      .tu_data      (tu_data),
      .info_push    (info_push),
      .info_data    (info_data),
      .info_full    (info_full),
      .idle         (tugen_idle)
  );

  wire                        ref_valid;
  wire                        ref_ready;
  wire [969:0]                ref_array;
  wire [`JV_MD_SCALARS_W-1:0] ref_scalars;
  wire [`JV_MD_TU_W-1:0]      ref_tu;

  jv_md_ref u_ref (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (abort),
      .pic_width     (pic_width),
      .pic_height    (pic_height),
      .ctu_x0        (ctu_x0),
      .ctu_y0        (ctu_y0),
      .ten_bit       (pic_ten_bit),
      .tu_valid      (tu_valid),
      .tu_ready      (tu_ready),
      .tu_data       (tu_data),
      .line_rd_en    (line_rd_en),
      .row_rd_addr   (row_rd_addr),
      .column_rd_addr(column_rd_addr),
      .row_rd_data   (row_rd_data),
      .column_rd_data(column_rd_data),
      .above_luma    (above_luma),
      .above_cb      (above_cb),
      .above_cr      (above_cr),
      .left_luma     (left_luma),
      .left_cb       (left_cb),
      .left_cr       (left_cr),
      .out_valid     (ref_valid),
      .out_ready     (ref_ready),
      .out_ref       (ref_array),
      .out_scalars   (ref_scalars),
      .out_tu        (ref_tu)
  );

  wire                      xfm_in_valid;
  wire                      xfm_in_ready;
  wire [`JV_XFM_BEAT_W-1:0] xfm_in_data;
  wire [`JV_XFM_SIZE_W-1:0] xfm_in_size;
  wire                      xfm_in_dst;
  wire                      xfm_in_last;
  wire [`JV_MD_USER_W-1:0]  xfm_in_user;

  jv_md_pred u_pred (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (abort),
      .ten_bit      (pic_ten_bit),
      .ref_valid    (ref_valid),
      .ref_ready    (ref_ready),
      .ref_array    (ref_array),
      .ref_scalars  (ref_scalars),
      .ref_tu       (ref_tu),
      .store_rd_en  (store_rd_en),
      .store_rd_addr(store_rd_addr),
      .store_rd_data(store_rd_data),
      .copy_rd_en   (copy_rd_en),
      .copy_rd_addr (copy_rd_addr),
      .copy_rd_lower(copy_rd_lower),
      .copy_rd_data (copy_rd_data),
      .inter_done   (inter_done),
      .inter_units  (inter_units),
      .xfm_valid    (xfm_in_valid),
      .xfm_ready    (xfm_in_ready),
      .xfm_data     (xfm_in_data),
      .xfm_size     (xfm_in_size),
      .xfm_dst      (xfm_in_dst),
      .xfm_last     (xfm_in_last),
      .xfm_user     (xfm_in_user),
      .idle         (pred_idle)
  );

  // Engine A and its quantizer
  wire                      xfm_out_valid;
  wire [`JV_XFM_BEAT_W-1:0] xfm_out_data;
  wire [`JV_XFM_SIZE_W-1:0] xfm_out_size;
  wire                      xfm_out_inverse;
  wire                      xfm_out_dst;
  wire                      xfm_out_ten_bit;
  wire                      xfm_out_last;
  wire [`JV_MD_USER_W-1:0]  xfm_out_user;

  jv_xfm #(
      .USER_W(`JV_MD_USER_W)
  ) u_xfm (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (xfm_in_valid),
      .s_ready  (xfm_in_ready),
      .s_data   (xfm_in_data),
      .s_size   (xfm_in_size),
      .s_inverse(1'b0),
      .s_dst    (xfm_in_dst),
      .s_ten_bit(pic_ten_bit),
      .s_last   (xfm_in_last),
      .s_user   (xfm_in_user),
      .m_valid  (xfm_out_valid),
      .m_data   (xfm_out_data),
      .m_size   (xfm_out_size),
      .m_inverse(xfm_out_inverse),
      .m_dst    (xfm_out_dst),
      .m_ten_bit(xfm_out_ten_bit),
      .m_last   (xfm_out_last),
      .m_user   (xfm_out_user)
  );

  wire                      quant_valid;
  wire [`JV_XFM_BEAT_W-1:0] quant_level;
  wire [`JV_XFM_BEAT_W-1:0] quant_dequant;
  wire                      quant_last;
  wire [`JV_XFM_SIZE_W-1:0] quant_size;
  wire [`JV_MD_USER_W-1:0]  quant_user;
  wire                      est_valid;
  wire [2*`JV_RATE_W-1:0]   est_rate;
  wire [2*`JV_DIST_W-1:0]   est_dist;
  wire [1:0]                est_nonzero;
  wire [`JV_MD_USER_W-1:0]  est_user;

  jv_quant #(
      .USER_W(`JV_MD_USER_W)
  ) u_quant (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (xfm_out_valid),
      .s_coeff      (xfm_out_data),
      .s_size       (xfm_out_size),
      .s_last       (xfm_out_last),
      .s_user       (xfm_out_user),
      .s_qp         (ctu_qp),
      .s_chroma     (xfm_out_user[`JV_MD_USER_CHROMA]),
      .s_ten_bit    (xfm_out_ten_bit),
      .s_intra      (!xfm_out_user[`JV_MD_USER_INTER]),
      .m_valid      (quant_valid),
      .m_level      (quant_level),
      .m_dequant    (quant_dequant),
      .m_last       (quant_last),
      .m_size       (quant_size),
      .m_user       (quant_user),
      .m_est_valid  (est_valid),
      .m_est_rate   (est_rate),
      .m_est_dist   (est_dist),
      .m_est_nonzero(est_nonzero),
      .m_est_user   (est_user)
  );

  // Blocks inside engine A and its quantizer
  wire block_in  = xfm_in_valid && xfm_in_ready && xfm_in_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      blocks_reg <= 7'd0;
    end else if (block_in && !est_valid) begin
      blocks_reg <= blocks_reg + 7'd1;
    end else if (est_valid && !block_in) begin
      blocks_reg <= blocks_reg - 7'd1;
    end
  end

  // Results, best options and the closing decision
  wire [85*40-1:0]           best_j;
  wire [85*`JV_MD_KEY_W-1:0] best_key;
  wire [85*20-1:0]           best_rate;

  jv_md_eval u_eval (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (abort),
      .start     (start),
      .lambda_sse(lambda_sse),
      .info_push (info_push),
      .info_data (info_data),
      .info_full (info_full),
      .est_valid (est_valid),
      .est_rate  (est_rate),
      .est_dist  (est_dist),
      .est_user  (est_user),
      .skip_valid(skip_valid),
      .skip_pu   (score_pu),
      .skip_index(skip_index),
      .skip_j    (skip_j),
      .best_j    (best_j),
      .best_key  (best_key),
      .best_rate (best_rate),
      .evals_done(evals_done),
      .idle      (eval_idle)
  );

  wire                   dec_wr_en;
  wire [3:0]             dec_wr_row;
  wire [255:0]           dec_wr_data;

  jv_md_close u_close (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (abort),
      .start         (state_reg == STATE_CLOSE),
      .ctu_width8    (width8),
      .ctu_height8   (height8),
      .lambda_sse    (lambda_sse),
      .best_j        (best_j),
      .best_key      (best_key),
      .best_rate     (best_rate),
      .word_pu       (word_pu),
      .word_modes    (word_modes),
      .best_vectors  (vectors_reg),
      .dec_wr_en     (dec_wr_en),
      .dec_wr_row    (dec_wr_row),
      .dec_wr_data   (dec_wr_data),
      .left_wr_en    (left_wr_en),
      .left_wr_unit  (left_wr_unit),
      .left_wr_data  (left_wr_data),
      .above_wr_en   (above_wr_en),
      .above_wr_group(above_wr_group),
      .above_wr_data (above_wr_data),
      .done          (close_done),
      .rctu          (close_rctu)
  );

  // Decision ring: two slots of sixteen rows of four words
  wire       ring_cons_valid;
  wire       ring_cons_slot;
  wire [1:0] ring_count;

  jv_ring #(
      .SLOTS(`JV_DEC_SLOTS)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .prod_ready  (ring_ready),
      .prod_slot   (ring_slot),
      .prod_commit (commit),
      .cons_valid  (ring_cons_valid),
      .cons_slot   (ring_cons_slot),
      .cons_release(dec_release),
      .flush       (abort),
      .count       (ring_count)
  );

  wire [255:0] dec_row;
  reg  [1:0]   dec_word_reg;
  reg  [63:0]  dec_data_reg;

  jv_ram_1r1w #(
      .WIDTH(256),
      .DEPTH(32)
  ) u_decisions (
      .clk  (clk),
      .we   (dec_wr_en),
      .waddr({ring_slot, dec_wr_row}),
      .wdata(dec_wr_data),
      .re   (dec_rd_en),
      .raddr({dec_rd_slot, dec_rd_block[5:2]}),
      .rdata(dec_row)
  );

  always @(posedge clk) begin
    dec_word_reg <= dec_rd_block[1:0];
    dec_data_reg <= dec_row[64*dec_word_reg+:64];
  end

  assign dec_rd_data = dec_data_reg;

  // Busy cycles from acceptance to the commit of the decision slot
  jv_busy u_busy (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (accept),
      .busy       (accept || (state_reg != STATE_IDLE && state_reg != STATE_OUT)),
      .done       (commit),
      .stat_valid (stat_valid),
      .stat_cycles(stat_cycles)
  );

  assign idle = running_reg && (state_reg == STATE_IDLE) && (blocks_reg == 7'd0) && pred_idle && fill_idle;

  wire unused_ok = &{1'b0, ring_cons_valid, ring_cons_slot, ring_count, quant_valid,
                     quant_level, quant_dequant, quant_last, quant_size, quant_user, est_nonzero, xfm_out_inverse,
                     xfm_out_dst, tugen_idle, time_count, eval_head_next, eval_count, ctu_width[2:0], ctu_height[2:0],
                     width_rest[2:0], budget_scaled[18], budget_scaled[5:0], pass1_cycles[12]};

endmodule
