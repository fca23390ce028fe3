// DECIDE fractional motion refinement

`include "jv_defs.vh"

module jv_fme (
    input  wire clk,
    input  wire rst_n,
    input  wire aborting,
    output wire idle,

    // Picture parameters
    input wire       pic_inter,
    input wire       pic_ten_bit,
    input wire       pic_refresh,
    input wire [5:0] pic_refresh_column,

    // The DECIDE CTU
    input  wire                  in_valid,
    output wire                  in_ready,
    input  wire [`JV_DESC_W-1:0] in_desc,
    input  wire [           2:0] in_src_slot,
    input  wire                  in_imv_slot,

    // Integer-motion words
    output wire                 imv_rd_en,
    output wire                 imv_rd_slot,
    output wire [`JV_PU_W-1:0]  imv_rd_pu,
    input  wire [`JV_IMV_W-1:0] imv_rd_data,

    // Source slot block port 2, in granted cycles only
    input  wire         fme_rd_grant,
    output wire         rd_en,
    output wire [  2:0] rd_slot,
    output wire [  1:0] rd_plane,
    output wire [  2:0] rd_block_x,
    output wire [  2:0] rd_block_y,
    input  wire [639:0] rd_data,

    // Reference window port 2
    output wire                     win_req,
    output wire [              5:0] win_req_col,
    output wire [              5:0] win_req_row,
    input  wire                     win_grant,
    output wire                     win_free,
    output wire [                        2:0] win_lane_rd_en,
    output wire [                        2:0] win_lane_rd_plane,
    output wire [    3*`JV_WIN_LANE_X_W-1:0] win_lane_rd_x,
    output wire [      3*`JV_WIN_WORD_W-1:0] win_lane_rd_word,
    input  wire [3*`JV_WIN_LANE_DATA_W-1:0] win_lane_rd_data,
    input  wire [       `JV_WIN_PHASE_W-1:0] win_phase,

    // Fractional-motion words for mode decision
    input  wire                 fmv_rd_en,
    input  wire [`JV_PU_W-1:0]  fmv_rd_pu,
    output wire [`JV_FMV_W-1:0] fmv_rd_data,
    output wire [          6:0] fmv_count,
    output wire                 done,

    // Busy cycles of the last CTU
    output wire                         stat_valid,
    output wire [`JV_CYCLE_COUNT_W-1:0] stat_cycles
);

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_GRANT = 3'd1;
  localparam [2:0] STATE_RUN = 3'd2;
  localparam [2:0] STATE_FINISH = 3'd3;

  reg [2:0] state_reg;
  reg [`JV_DESC_W-1:0] desc_reg;
  reg [2:0] src_slot_reg;
  reg imv_slot_reg;
  reg window_reg;
  reg intra_reg;
  reg start_reg;
  reg done_reg;
  reg free_reg;
  reg [6:0] count_reg;

  wire accept = in_valid && in_ready;
  wire clear = aborting;
  wire writer_idle;
  wire finished = (state_reg == STATE_RUN) && (intra_reg || (count_reg == 7'd85 && writer_idle));

  // CTU sequence: window grant, work, free
  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      state_reg  <= STATE_IDLE;
      window_reg <= 1'b0;
      start_reg  <= 1'b0;
      done_reg   <= 1'b0;
      free_reg   <= 1'b0;
      intra_reg  <= 1'b0;
    end else begin
      start_reg <= 1'b0;
      done_reg  <= 1'b0;
      free_reg  <= 1'b0;
      case (state_reg)
        STATE_IDLE: begin
          if (accept) begin
            intra_reg  <= in_desc[`JV_DESC_INTRA] || !pic_inter;
            window_reg <= pic_inter;
            state_reg  <= pic_inter ? STATE_GRANT : STATE_RUN;
          end
        end
        STATE_GRANT: begin
          if (win_grant) begin
            state_reg <= STATE_RUN;
            start_reg <= !intra_reg;
          end
        end
        STATE_RUN: begin
          if (finished) begin
            state_reg <= STATE_FINISH;
          end
        end
        default: begin
          state_reg  <= STATE_IDLE;
          done_reg   <= 1'b1;
          free_reg   <= window_reg;
          window_reg <= 1'b0;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      desc_reg     <= in_desc;
      src_slot_reg <= in_src_slot;
      imv_slot_reg <= in_imv_slot;
    end
  end

  assign in_ready = rst_n && (state_reg == STATE_IDLE) && !aborting;
  assign idle = (state_reg == STATE_IDLE);
  assign win_req = (state_reg == STATE_GRANT);
  assign win_req_col = desc_reg[`JV_DESC_COL];
  assign win_req_row = desc_reg[`JV_DESC_ROW];
  assign win_free = free_reg;
  assign win_lane_rd_plane = 3'b000;
  assign done = done_reg;

  // CTU parameters
  wire [5:0] ctu_col = desc_reg[`JV_DESC_COL];
  wire [11:0] ctu_x = {ctu_col, 6'd0};
  wire clean = pic_refresh && (ctu_col < pic_refresh_column);
  wire [12:0] clean_x = {1'b0, pic_refresh_column, 6'd0};
  wire [28:0] lambda_sse;
  wire [22:0] lambda_satd;

  jv_md_lambda u_lambda (
      .qp         (desc_reg[`JV_DESC_QP]),
      .lambda_sse (lambda_sse),
      .lambda_satd(lambda_satd)
  );

  // Source copy
  wire copied;
  wire [4:0] groups_ready;
  wire source_write;
  wire group_re;
  wire [3:0] group_addr;
  wire [2559:0] group_data;

  jv_fme_src u_src (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .start     (start_reg),
      .slot      (src_slot_reg),
      .width     (desc_reg[`JV_DESC_WIDTH]),
      .height    (desc_reg[`JV_DESC_HEIGHT]),
      .grant     (fme_rd_grant),
      .rd_en     (rd_en),
      .rd_slot   (rd_slot),
      .rd_plane  (rd_plane),
      .rd_block_x(rd_block_x),
      .rd_block_y(rd_block_y),
      .rd_data   (rd_data),
      .copied    (copied),
      .groups_ready(groups_ready),
      .source_write(source_write),
      .group_re  (group_re),
      .group_addr(group_addr),
      .group_data(group_data)
  );

  // Sequencer, fetch and evaluation
  wire [10:0] pmvx;
  wire [8:0] pmvy;
  wire fetch_valid;
  wire fetch_ready;
  wire fetch_done;
  wire [1:0] unit_kind;
  wire [3:0] unit_lanes;
  wire [35:0] unit_vx;
  wire [27:0] unit_vy;
  wire [23:0] unit_x;
  wire [23:0] unit_y;
  wire [4:0] unit_base;
  wire queue_valid;
  wire queue_release;
  wire [109:0] queue_unit;

  jv_fme_seq u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .start        (start_reg),
      .slot         (imv_slot_reg),
      .width        (desc_reg[`JV_DESC_WIDTH]),
      .height       (desc_reg[`JV_DESC_HEIGHT]),
      .imv_rd_en    (imv_rd_en),
      .imv_rd_slot  (imv_rd_slot),
      .imv_rd_pu    (imv_rd_pu),
      .imv_rd_data  (imv_rd_data),
      .pmvx         (pmvx),
      .pmvy         (pmvy),
      .fetch_valid  (fetch_valid),
      .fetch_ready  (fetch_ready),
      .fetch_done   (fetch_done),
      .unit_kind    (unit_kind),
      .unit_lanes   (unit_lanes),
      .unit_vx      (unit_vx),
      .unit_vy      (unit_vy),
      .unit_x       (unit_x),
      .unit_y       (unit_y),
      .unit_base    (unit_base),
      .queue_valid  (queue_valid),
      .queue_release(queue_release),
      .queue_unit   (queue_unit)
  );

  wire buf_re;
  wire [4:0] buf_addr;
  wire [5759:0] buf_data;

  jv_fme_fetch u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .ctu_col    (ctu_col),
      .run        (state_reg == STATE_RUN),
      .unit_valid (fetch_valid),
      .unit_ready (fetch_ready),
      .unit_kind  (unit_kind),
      .unit_lanes (unit_lanes),
      .unit_vx    (unit_vx),
      .unit_vy    (unit_vy),
      .unit_x     (unit_x),
      .unit_y     (unit_y),
      .unit_base  (unit_base),
      .unit_done  (fetch_done),
      .lane_rd_en  (win_lane_rd_en),
      .lane_rd_x   (win_lane_rd_x),
      .lane_rd_word(win_lane_rd_word),
      .lane_rd_data(win_lane_rd_data),
      .win_phase   (win_phase),
      .buf_re     (buf_re),
      .buf_addr   (buf_addr),
      .buf_data   (buf_data)
  );

  wire push_valid;
  wire push_four;
  wire [6:0] push_pu;
  wire [195:0] push_words;
  wire eval_busy;

  jv_fme_eval u_eval (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .ten_bit     (pic_ten_bit),
      .ctu_x       (ctu_x),
      .pmvx        (pmvx),
      .pmvy        (pmvy),
      .lambda      (lambda_satd),
      .clean       (clean),
      .clean_x     (clean_x),
      .unit_valid  (queue_valid),
      .unit_release(queue_release),
      .unit_kind   (queue_unit[1:0]),
      .unit_lanes  (queue_unit[5:2]),
      .unit_vx     (queue_unit[41:6]),
      .unit_vy     (queue_unit[69:42]),
      .unit_x      (queue_unit[93:70]),
      .unit_pu     (queue_unit[100:94]),
      .unit_group  (queue_unit[104:101]),
      .unit_base   (queue_unit[109:105]),
      .buf_re      (buf_re),
      .buf_addr    (buf_addr),
      .buf_data    (buf_data),
      .copied      (copied),
      .groups_ready(groups_ready),
      .source_write(source_write),
      .group_re    (group_re),
      .group_addr  (group_addr),
      .group_data  (group_data),
      .push_valid  (push_valid),
      .push_four   (push_four),
      .push_pu     (push_pu),
      .push_words  (push_words),
      .busy        (eval_busy)
  );

  // Result writer, one word a cycle in post-order. A unit whose words are all zero is only counted, after
  // the words before it, and reads of a word not written in this CTU return zero.
  reg [195:0] words_reg;
  reg [2:0] pending_reg;
  reg [6:0] pu_reg;
  reg [6:0] deferred_reg;
  reg [`JV_PU_COUNT-1:0] written_reg;
  wire writing = (pending_reg != 3'd0);
  wire push_empty = push_valid && ~|push_words;
  wire [2:0] push_size = push_four ? 3'd4 : 3'd1;

  always @(posedge clk) begin
    if (!rst_n || clear || accept) begin
      pending_reg  <= 3'd0;
      count_reg    <= 7'd0;
      deferred_reg <= 7'd0;
      written_reg  <= {`JV_PU_COUNT{1'b0}};
    end else begin
      if (writing) begin
        pending_reg <= pending_reg - 3'd1;
        pu_reg      <= pu_reg + 7'd1;
        words_reg   <= {49'd0, words_reg[195:49]};
        written_reg[pu_reg] <= 1'b1;
      end
      if (push_valid && !push_empty) begin
        pending_reg <= push_size;
        pu_reg      <= push_pu;
        words_reg   <= push_words;
      end
      count_reg    <= count_reg + (writing ? 7'd1 : deferred_reg);
      deferred_reg <= (writing ? deferred_reg : 7'd0) + (push_empty ? push_pu : 7'd0);
    end
  end

  assign writer_idle = !writing && !push_valid && (deferred_reg == 7'd0);
  assign fmv_count = intra_reg ? 7'd85 : count_reg;

  // Result store
  reg written_read_reg;
  reg fmv_valid_reg;
  reg [`JV_FMV_W-1:0] fmv_data_reg;
  wire [`JV_FMV_W-1:0] store_data;

  jv_ram_1r1w #(
      .WIDTH(`JV_FMV_W),
      .DEPTH(`JV_PU_COUNT)
  ) u_store (
      .clk  (clk),
      .we   (writing),
      .waddr(pu_reg),
      .wdata(words_reg[`JV_FMV_W-1:0]),
      .re   (fmv_rd_en),
      .raddr(fmv_rd_pu),
      .rdata(store_data)
  );

  always @(posedge clk) begin
    fmv_valid_reg <= fmv_rd_en;
    if (fmv_rd_en) begin
      written_read_reg <= written_reg[fmv_rd_pu] && !intra_reg;
    end
    if (fmv_valid_reg) begin
      fmv_data_reg <= written_read_reg ? store_data : {`JV_FMV_W{1'b0}};
    end
  end

  assign fmv_rd_data = fmv_data_reg;

  // Descriptor fields and outputs that this unit does not use
  wire unused_inputs = &{1'b0, desc_reg[63:49], desc_reg[15:0], lambda_sse, eval_busy};

  // Busy cycles, without the wait for the window grant
  jv_busy u_busy (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (accept),
      .busy       (state_reg != STATE_IDLE && state_reg != STATE_GRANT),
      .done       (done_reg || aborting),
      .stat_valid (stat_valid),
      .stat_cycles(stat_cycles)
  );

endmodule
