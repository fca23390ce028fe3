// Integer motion search

`include "jv_defs.vh"

module jv_ime (
    input  wire clk,
    input  wire rst_n,
    // The port name matches a C library function, which Verilator only renames
    /* verilator lint_off SYMRSVDWORD */
    input  wire abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire idle,

    // Picture parameters
    input wire       pic_inter,
    input wire       pic_refresh,
    input wire [5:0] pic_refresh_column,

    // SEARCH accept, shared with jv_ipre, and the end of the coarse search
    input  wire                  srch_valid,
    output wire                  srch_ready,
    input  wire [`JV_DESC_W-1:0] srch_desc,
    input  wire [           2:0] srch_src_slot,
    output wire                  srch_done_valid,
    input  wire                  srch_done_ready,

    // Block read port 0
    output wire         srch_rd_en,
    output wire [  2:0] srch_rd_slot,
    output wire [  1:0] srch_rd_plane,
    output wire [  2:0] srch_rd_block_x,
    output wire [  2:0] srch_rd_block_y,
    input  wire [639:0] srch_rd_data,

    // Window port 0
    output wire                          srch_win_req,
    output wire [                   5:0] srch_win_req_col,
    output wire [                   5:0] srch_win_req_row,
    input  wire                          srch_win_grant,
    output wire                          srch_win_free,
    output wire                          srch_win_rd_en,
    output wire [     `JV_WIN_COL_W-1:0] srch_win_rd_col,
    output wire [     `JV_WIN_ROW_W-1:0] srch_win_rd_row,
    input  wire [`JV_WIN_DEC_DATA_W-1:0] srch_win_rd_data,

    // CTU from SEARCH to REFINE
    input  wire                  refine_valid,
    output wire                  refine_ready,
    input  wire [`JV_DESC_W-1:0] refine_desc,
    input  wire [           2:0] refine_src_slot,
    input  wire [           1:0] refine_cand_slot,

    // Block read port 1
    output wire         refine_rd_en,
    output wire [  2:0] refine_rd_slot,
    output wire [  1:0] refine_rd_plane,
    output wire [  2:0] refine_rd_block_x,
    output wire [  2:0] refine_rd_block_y,
    input  wire [639:0] refine_rd_data,

    // Window port 1
    output wire                      refine_win_req,
    output wire [               5:0] refine_win_req_col,
    output wire [               5:0] refine_win_req_row,
    input  wire                      refine_win_grant,
    output wire                      refine_win_free,
    output wire                      refine_win_rd_en,
    output wire                      refine_win_rd_plane,
    output wire [`JV_WIN_COL_W-1:0]  refine_win_rd_col,
    output wire [`JV_WIN_ROW_W-1:0]  refine_win_rd_row,
    input  wire [`JV_WIN_PAIR_DATA_W-1:0] refine_win_rd_data,
    input  wire [`JV_WIN_PHASE_W-1:0] win_phase,
    input  wire                      win_frame,

    // CTU from REFINE to DECIDE
    output wire                  out_valid,
    input  wire                  out_ready,
    output wire [`JV_DESC_W-1:0] out_desc,
    output wire [           2:0] out_src_slot,
    output wire [           1:0] out_cand_slot,
    output wire                  out_imv_slot,

    // Integer-motion read port of DECIDE
    input  wire                 imv_rd_en,
    input  wire                 imv_rd_slot,
    input  wire [`JV_PU_W-1:0]  imv_rd_pu,
    output wire [`JV_IMV_W-1:0] imv_rd_data,
    input  wire                 imv_release,

    // Busy counts of both stages
    output wire                         stat_search_valid,
    output wire [`JV_CYCLE_COUNT_W-1:0] stat_search_cycles,
    output wire                         stat_refine_valid,
    output wire [`JV_CYCLE_COUNT_W-1:0] stat_refine_cycles
);

  // ---------------------------------------------------------------------------------------------
  // Lambda of each stage's CTU
  // ---------------------------------------------------------------------------------------------

  wire [28:0] srch_lambda_sse;
  wire [22:0] srch_lambda;
  wire [28:0] refine_lambda_sse;
  wire [22:0] refine_lambda;

  jv_md_lambda u_srch_lambda (
      .qp         (srch_desc[`JV_DESC_QP]),
      .lambda_sse (srch_lambda_sse),
      .lambda_satd(srch_lambda)
  );

  jv_md_lambda u_refine_lambda (
      .qp         (refine_desc[`JV_DESC_QP]),
      .lambda_sse (refine_lambda_sse),
      .lambda_satd(refine_lambda)
  );

  // ---------------------------------------------------------------------------------------------
  // Coarse search and its ring of two results
  // ---------------------------------------------------------------------------------------------

  wire coarse_idle;
  wire coarse_ready;
  wire coarse_slot;
  wire coarse_commit;
  wire [6:0] coarse_dx;
  wire [4:0] coarse_dy;
  wire coarse_valid;
  wire coarse_read_slot;
  wire coarse_release;
  wire [1:0] coarse_count;

  jv_ime_coarse u_coarse (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (abort),
      .idle            (coarse_idle),
      .pic_inter       (pic_inter),
      .srch_valid      (srch_valid),
      .srch_ready      (srch_ready),
      .srch_desc       (srch_desc),
      .srch_src_slot   (srch_src_slot),
      .srch_lambda     (srch_lambda),
      .srch_done_valid (srch_done_valid),
      .srch_done_ready (srch_done_ready),
      .rd_en           (srch_rd_en),
      .rd_slot         (srch_rd_slot),
      .rd_plane        (srch_rd_plane),
      .rd_block_x      (srch_rd_block_x),
      .rd_block_y      (srch_rd_block_y),
      .rd_data         (srch_rd_data),
      .win_req         (srch_win_req),
      .win_req_col     (srch_win_req_col),
      .win_req_row     (srch_win_req_row),
      .win_grant       (srch_win_grant),
      .win_free        (srch_win_free),
      .win_rd_en       (srch_win_rd_en),
      .win_rd_col      (srch_win_rd_col),
      .win_rd_row      (srch_win_rd_row),
      .win_rd_data     (srch_win_rd_data),
      .ring_ready      (coarse_ready),
      .ring_commit     (coarse_commit),
      .result_dx       (coarse_dx),
      .result_dy       (coarse_dy),
      .stat_valid      (stat_search_valid),
      .stat_cycles     (stat_search_cycles)
  );

  jv_ring #(
      .SLOTS(2)
  ) u_coarse_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .prod_ready  (coarse_ready),
      .prod_slot   (coarse_slot),
      .prod_commit (coarse_commit),
      .cons_valid  (coarse_valid),
      .cons_slot   (coarse_read_slot),
      .cons_release(coarse_release),
      .flush       (abort),
      .count       (coarse_count)
  );

  reg [11:0] coarse_result_reg[0:1];
  always @(posedge clk) begin
    if (coarse_commit) begin
      coarse_result_reg[coarse_slot] <= {coarse_dy, coarse_dx};
    end
  end

  wire [11:0] coarse_result = coarse_result_reg[coarse_read_slot];

  // ---------------------------------------------------------------------------------------------
  // Refinement and the integer-motion ring
  // ---------------------------------------------------------------------------------------------

  wire refine_idle;
  wire imv_ready;
  wire imv_slot;
  wire imv_commit;
  wire [(`JV_PU_COUNT+1)*`JV_IMV_W-1:0] imv_words;
  wire imv_valid;
  wire imv_oldest;

  jv_ime_refine u_refine (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort             (abort),
      .idle              (refine_idle),
      .pic_inter         (pic_inter),
      .pic_refresh       (pic_refresh),
      .pic_refresh_column(pic_refresh_column),
      .in_valid          (refine_valid),
      .in_ready          (refine_ready),
      .in_desc           (refine_desc),
      .in_src_slot       (refine_src_slot),
      .in_cand_slot      (refine_cand_slot),
      .in_lambda         (refine_lambda),
      .coarse_valid      (coarse_valid),
      .coarse_dx         (coarse_result[6:0]),
      .coarse_dy         (coarse_result[11:7]),
      .coarse_release    (coarse_release),
      .rd_en             (refine_rd_en),
      .rd_slot           (refine_rd_slot),
      .rd_plane          (refine_rd_plane),
      .rd_block_x        (refine_rd_block_x),
      .rd_block_y        (refine_rd_block_y),
      .rd_data           (refine_rd_data),
      .win_req           (refine_win_req),
      .win_req_col       (refine_win_req_col),
      .win_req_row       (refine_win_req_row),
      .win_grant         (refine_win_grant),
      .win_free          (refine_win_free),
      .win_rd_en         (refine_win_rd_en),
      .win_rd_plane      (refine_win_rd_plane),
      .win_rd_col        (refine_win_rd_col),
      .win_rd_row        (refine_win_rd_row),
      .win_rd_data       (refine_win_rd_data),
      .win_phase         (win_phase),
      .win_frame         (win_frame),
      .imv_ready         (imv_ready),
      .imv_slot          (imv_slot),
      .imv_commit        (imv_commit),
      .imv_words         (imv_words),
      .out_valid         (out_valid),
      .out_ready         (out_ready),
      .out_desc          (out_desc),
      .out_src_slot      (out_src_slot),
      .out_cand_slot     (out_cand_slot),
      .out_imv_slot      (out_imv_slot),
      .stat_valid        (stat_refine_valid),
      .stat_cycles       (stat_refine_cycles)
  );

  jv_ime_imv u_imv (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (abort),
      .prod_ready  (imv_ready),
      .prod_slot   (imv_slot),
      .prod_commit (imv_commit),
      .prod_words  (imv_words),
      .rd_en       (imv_rd_en),
      .rd_slot     (imv_rd_slot),
      .rd_pu       (imv_rd_pu),
      .rd_data     (imv_rd_data),
      .release_slot(imv_release),
      .cons_valid  (imv_valid),
      .cons_slot   (imv_oldest)
  );

  assign idle = coarse_idle && refine_idle;

  // The SSE lambdas, the ring counts and the oldest slot are not used here
  wire unused_ok = &{1'b0, srch_lambda_sse, refine_lambda_sse, coarse_count, imv_valid, imv_oldest};

endmodule
