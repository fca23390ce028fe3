// RECON stage

`include "jv_defs.vh"

module jv_rec (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         aborting,
    output wire                         idle,

    // Picture parameters
    input  wire [`JV_DIM_W-1:0]         pic_width,
    input  wire [`JV_DIM_W-1:0]         pic_height,
    input  wire                         pic_ten_bit,
    input  wire                         pic_constrained_intra,
    input  wire                         pic_inter,
    input  wire [`JV_QP_W-1:0]          pic_qp,

    // CTUs from DECIDE
    input  wire                         in_valid,
    output wire                         in_ready,
    input  wire [`JV_DESC_W-1:0]        in_desc,
    input  wire [2:0]                   in_src_slot,
    input  wire                         in_dec_slot,

    // Source read port 3 and the slot release
    output wire                         src_rd_en,
    output wire [2:0]                   src_rd_slot,
    output wire [1:0]                   src_rd_plane,
    output wire [2:0]                   src_rd_block_x,
    output wire [2:0]                   src_rd_block_y,
    input  wire [639:0]                 src_rd_data,
    output wire                         src_release,

    // Window port 3
    output wire                         win_req,
    output wire [`JV_CTU_COL_W-1:0]     win_req_col,
    output wire [`JV_CTU_ROW_W-1:0]     win_req_row,
    input  wire                         win_grant,
    output wire                         win_free,
    output wire                         win_rd_en,
    output wire                         win_rd_plane,
    output wire [7:0]                   win_rd_col,
    output wire [6:0]                   win_rd_word,
    input  wire [2*192*10-1:0]          win_rd_data,
    input  wire [2:0]                   win_phase,

    // Decision words
    output wire                         dec_rd_en,
    output wire                         dec_rd_slot,
    output wire [5:0]                   dec_rd_block,
    input  wire [`JV_DEC_W-1:0]         dec_rd_data,
    output wire                         dec_release,

    // Recon-out port of jv_recw
    input  wire                         ro_ready,
    input  wire                         ro_slot,
    output wire                         ro_wr_en,
    output wire [1:0]                   ro_wr_plane,
    output wire [5:0]                   ro_wr_y,
    output wire [1:0]                   ro_wr_x16,
    output wire [15:0]                  ro_wr_mask,
    output wire [16*`JV_SAMPLE_W-1:0]   ro_wr_data,
    output wire                         ro_side_en,
    output wire [1:0]                   ro_side_beat,
    output wire [`JV_AXI_DATA_W-1:0]    ro_side_data,
    output wire                         ro_commit,
    output wire [`JV_DESC_W-1:0]        ro_desc,

    // Syntax records to jv_rc
    output wire                         se_valid,
    input  wire                         se_ready,
    output wire [`JV_SE_DATA_W-1:0]     se_data,
    output wire [`JV_SE_TYPE_W-1:0]     se_type,
    output wire                         se_last,

    // Busy cycles of the last CTU
    output wire                         stat_valid,
    output wire [`JV_CYCLE_COUNT_W-1:0] stat_cycles
);

  // Core and syntax side
  wire                       core_idle;
  wire                       syntax_idle;
  wire                       lv_wr_en;
  wire                       lv_wr_bank;
  wire [1:0]                 lv_wr_comp;
  wire [3:0]                 lv_wr_x4;
  wire [3:0]                 lv_wr_y4;
  wire [16*`JV_COEF_W-1:0]   lv_wr_data;
  wire [1:0]                 lv_bank_free;
  wire                       cu_valid;
  wire                       cu_ready;
  wire                       cu_bank;
  wire [2:0]                 cu_x8;
  wire [2:0]                 cu_y8;
  wire [2:0]                 cu_log2;
  wire [2:0]                 cu_pred;
  wire                       cu_tu_split;
  wire [23:0]                cu_modes;
  wire [15:0]                cu_cbf_y;
  wire [15:0]                cu_cbf_cb;
  wire [15:0]                cu_cbf_cr;
  wire [`JV_MV_W-1:0]        cu_mv_x;
  wire [`JV_MV_W-1:0]        cu_mv_y;
  wire                       ctu_start_valid;
  wire                       ctu_start_ready;
  wire [`JV_DESC_W-1:0]      ctu_desc;
  wire                       ctu_end_valid;
  wire                       ctu_end_ready;
  wire                       side_done;

  // Cycles in which the syntax port holds a record back are not busy
  wire external_stall = se_valid && !se_ready;

  jv_rec_core u_core (
      .clk                  (clk),
      .rst_n                (rst_n),
      .aborting             (aborting),
      .idle                 (core_idle),
      .pic_width            (pic_width),
      .pic_height           (pic_height),
      .pic_ten_bit          (pic_ten_bit),
      .pic_constrained_intra(pic_constrained_intra),
      .pic_inter            (pic_inter),
      .in_valid             (in_valid),
      .in_ready             (in_ready),
      .in_desc              (in_desc),
      .in_src_slot          (in_src_slot),
      .in_dec_slot          (in_dec_slot),
      .src_rd_en            (src_rd_en),
      .src_rd_slot          (src_rd_slot),
      .src_rd_plane         (src_rd_plane),
      .src_rd_block_x       (src_rd_block_x),
      .src_rd_block_y       (src_rd_block_y),
      .src_rd_data          (src_rd_data),
      .src_release          (src_release),
      .win_req              (win_req),
      .win_req_col          (win_req_col),
      .win_req_row          (win_req_row),
      .win_grant            (win_grant),
      .win_free             (win_free),
      .win_rd_en            (win_rd_en),
      .win_rd_plane         (win_rd_plane),
      .win_rd_col           (win_rd_col),
      .win_rd_word          (win_rd_word),
      .win_rd_data          (win_rd_data),
      .win_phase            (win_phase),
      .dec_rd_en            (dec_rd_en),
      .dec_rd_slot          (dec_rd_slot),
      .dec_rd_block         (dec_rd_block),
      .dec_rd_data          (dec_rd_data),
      .dec_release          (dec_release),
      .ro_ready             (ro_ready),
      .ro_slot              (ro_slot),
      .ro_wr_en             (ro_wr_en),
      .ro_wr_plane          (ro_wr_plane),
      .ro_wr_y              (ro_wr_y),
      .ro_wr_x16            (ro_wr_x16),
      .ro_wr_mask           (ro_wr_mask),
      .ro_wr_data           (ro_wr_data),
      .ro_commit            (ro_commit),
      .ro_desc              (ro_desc),
      .lv_wr_en             (lv_wr_en),
      .lv_wr_bank           (lv_wr_bank),
      .lv_wr_comp           (lv_wr_comp),
      .lv_wr_x4             (lv_wr_x4),
      .lv_wr_y4             (lv_wr_y4),
      .lv_wr_data           (lv_wr_data),
      .lv_bank_free         (lv_bank_free),
      .cu_valid             (cu_valid),
      .cu_ready             (cu_ready),
      .cu_bank              (cu_bank),
      .cu_x8                (cu_x8),
      .cu_y8                (cu_y8),
      .cu_log2              (cu_log2),
      .cu_pred              (cu_pred),
      .cu_tu_split          (cu_tu_split),
      .cu_modes             (cu_modes),
      .cu_cbf_y             (cu_cbf_y),
      .cu_cbf_cb            (cu_cbf_cb),
      .cu_cbf_cr            (cu_cbf_cr),
      .cu_mv_x              (cu_mv_x),
      .cu_mv_y              (cu_mv_y),
      .ctu_start_valid      (ctu_start_valid),
      .ctu_start_ready      (ctu_start_ready),
      .ctu_desc             (ctu_desc),
      .ctu_end_valid        (ctu_end_valid),
      .ctu_end_ready        (ctu_end_ready),
      .side_done            (side_done),
      .external_stall       (external_stall),
      .stat_valid           (stat_valid),
      .stat_cycles          (stat_cycles)
  );

  // The side data unit sits inside the syntax side and shares its CU events
  jv_rec_syntax u_syntax (
      .clk            (clk),
      .rst_n          (rst_n),
      .aborting       (aborting),
      .idle           (syntax_idle),
      .pic_ten_bit    (pic_ten_bit),
      .pic_qp         (pic_qp),
      .lv_wr_en       (lv_wr_en),
      .lv_wr_bank     (lv_wr_bank),
      .lv_wr_comp     (lv_wr_comp),
      .lv_wr_x4       (lv_wr_x4),
      .lv_wr_y4       (lv_wr_y4),
      .lv_wr_data     (lv_wr_data),
      .lv_bank_free   (lv_bank_free),
      .cu_valid       (cu_valid),
      .cu_ready       (cu_ready),
      .cu_bank        (cu_bank),
      .cu_x8          (cu_x8),
      .cu_y8          (cu_y8),
      .cu_log2        (cu_log2),
      .cu_pred        (cu_pred),
      .cu_tu_split    (cu_tu_split),
      .cu_modes       (cu_modes),
      .cu_cbf_y       (cu_cbf_y),
      .cu_cbf_cb      (cu_cbf_cb),
      .cu_cbf_cr      (cu_cbf_cr),
      .cu_mv_x        (cu_mv_x),
      .cu_mv_y        (cu_mv_y),
      .ctu_start_valid(ctu_start_valid),
      .ctu_start_ready(ctu_start_ready),
      .ctu_desc       (ctu_desc),
      .ctu_end_valid  (ctu_end_valid),
      .ctu_end_ready  (ctu_end_ready),
      .ro_side_en     (ro_side_en),
      .ro_side_beat   (ro_side_beat),
      .ro_side_data   (ro_side_data),
      .side_done      (side_done),
      .se_valid       (se_valid),
      .se_ready       (se_ready),
      .se_data        (se_data),
      .se_type        (se_type),
      .se_last        (se_last)
  );

  assign idle = core_idle && syntax_idle;

endmodule
