// Stages shared by both builds

`include "jv_defs.vh"

module jv_core #(
    parameter STREAM_BUILD = 0
) (
    input  wire clk,
    input  wire rst_n,
    output wire irq,

    // APB4 slave
    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [`JV_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [              31:0] s_apb_pwdata,
    input  wire [               3:0] s_apb_pstrb,
    input  wire [               2:0] s_apb_pprot,
    output wire [              31:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr,

    // AXI4 master
    output wire [  `JV_AXI_ID_W-1:0] m_axi_awid,
    output wire [    `JV_ADDR_W-1:0] m_axi_awaddr,
    output wire [ `JV_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [               2:0] m_axi_awsize,
    output wire [               1:0] m_axi_awburst,
    output wire                      m_axi_awlock,
    output wire [               3:0] m_axi_awcache,
    output wire [               2:0] m_axi_awprot,
    output wire [               3:0] m_axi_awqos,
    output wire                      m_axi_awvalid,
    input  wire                      m_axi_awready,
    output wire [`JV_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`JV_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                      m_axi_wlast,
    output wire                      m_axi_wvalid,
    input  wire                      m_axi_wready,
    input  wire [  `JV_AXI_ID_W-1:0] m_axi_bid,
    input  wire [               1:0] m_axi_bresp,
    input  wire                      m_axi_bvalid,
    output wire                      m_axi_bready,
    output wire [  `JV_AXI_ID_W-1:0] m_axi_arid,
    output wire [    `JV_ADDR_W-1:0] m_axi_araddr,
    output wire [ `JV_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [               2:0] m_axi_arsize,
    output wire [               1:0] m_axi_arburst,
    output wire                      m_axi_arlock,
    output wire [               3:0] m_axi_arcache,
    output wire [               2:0] m_axi_arprot,
    output wire [               3:0] m_axi_arqos,
    output wire                      m_axi_arvalid,
    input  wire                      m_axi_arready,
    input  wire [  `JV_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`JV_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [               1:0] m_axi_rresp,
    input  wire                      m_axi_rlast,
    input  wire                      m_axi_rvalid,
    output wire                      m_axi_rready,

    // Syntax-element records
    output wire                     m_se_tvalid,
    input  wire                     m_se_tready,
    output wire [`JV_SE_DATA_W-1:0] m_se_tdata,
    output wire [`JV_SE_TYPE_W-1:0] m_se_tuser,
    output wire                     m_se_tlast,

    // Bit counts
    input  wire                       s_bits_tvalid,
    output wire                       s_bits_tready,
    input  wire [`JV_BITS_DATA_W-1:0] s_bits_tdata,

    // Done records
    output wire                       m_done_tvalid,
    input  wire                       m_done_tready,
    output wire [`JV_DONE_DATA_W-1:0] m_done_tdata,

    // Reference progress
    input  wire                      s_ref_tvalid,
    output wire                      s_ref_tready,
    input  wire [`JV_REF_DATA_W-1:0] s_ref_tdata,

    // Picture parameters of LOAD
    output wire [   `JV_DIM_W-1:0] pic_width,
    output wire                    pic_ten_bit,
    output wire [  `JV_ADDR_W-1:0] pic_src_luma,
    output wire [  `JV_ADDR_W-1:0] pic_src_chroma,
    output wire [`JV_STRIDE_W-1:0] pic_src_luma_stride,
    output wire [`JV_STRIDE_W-1:0] pic_src_chroma_stride,

    // Picture on the stream
    input  wire                 stream_sof,
    output wire [`JV_DIM_W-1:0] stream_width,
    output wire [`JV_DIM_W-1:0] stream_height,
    output wire                 stream_ten_bit,
    input  wire                 stream_err_line,
    input  wire                 stream_err_sof,

    // CTU issue, abort and LOAD status
    output wire                         ctu_valid,
    input  wire                         ctu_ready,
    output wire [       `JV_DESC_W-1:0] ctu_desc,
    output wire                         abort_units,
    input  wire                         src_idle,
    input  wire                         load_stat_valid,
    input  wire [`JV_CYCLE_COUNT_W-1:0] load_stat_cycles,

    // Source reads of the frame build
    input  wire                      src_ar_valid,
    output wire                      src_ar_ready,
    input  wire [    `JV_ADDR_W-1:0] src_ar_addr,
    input  wire [               3:0] src_ar_len,
    output wire                      src_r_valid,
    output wire [`JV_AXI_DATA_W-1:0] src_r_data,
    output wire                      src_r_last,
    output wire                      src_r_error,

    // Loaded CTUs
    input  wire                  loaded_valid,
    output wire                  loaded_ready,
    input  wire [`JV_DESC_W-1:0] loaded_desc,
    input  wire [           2:0] load_src_slot,
    output wire                  src_release,

    // Source slot reads
    output wire [   3:0] src_rd_en,
    output wire [  11:0] src_rd_slot,
    output wire [   7:0] src_rd_plane,
    output wire [  11:0] src_rd_block_x,
    output wire [  11:0] src_rd_block_y,
    input  wire [2559:0] src_rd_data,
    output wire [   3:0] src_nb_en,
    output wire [  11:0] src_nb_slot,
    output wire [  11:0] src_nb_line,
    output wire [  19:0] src_nb_group,
    input  wire [ 319:0] src_nb_data
);

  localparam CW = `JV_CYCLE_COUNT_W;

  // Picture parameters
  wire                       pic_start;
  wire [      `JV_DIM_W-1:0] pic_height;
  wire                       pic_inter;
  wire                       pic_forced_intra;
  wire                       pic_constrained_intra;
  wire [`JV_PIC_INDEX_W-1:0] pic_index;
  wire [                7:0] pic_intra_distance;
  wire [       `JV_QP_W-1:0] pic_qp;
  wire [               11:0] pic_md_budget;
  wire [       `JV_QP_W-1:0] pic_qp_min;
  wire [       `JV_QP_W-1:0] pic_qp_max;
  wire [                3:0] pic_qp_step;
  wire                       pic_rate_control;
  wire [               31:0] pic_bits;
  wire                       pic_ref_complete;
  wire                       pic_refresh;
  wire [                5:0] pic_refresh_column;
  wire [                3:0] pic_refresh_width;
  wire [     `JV_ADDR_W-1:0] pic_ref_luma;
  wire [     `JV_ADDR_W-1:0] pic_ref_chroma;
  wire [     `JV_ADDR_W-1:0] pic_rec_luma;
  wire [     `JV_ADDR_W-1:0] pic_rec_chroma;
  wire [     `JV_ADDR_W-1:0] pic_side;
  wire [   `JV_STRIDE_W-1:0] pic_ref_luma_stride;
  wire [   `JV_STRIDE_W-1:0] pic_ref_chroma_stride;
  wire [   `JV_STRIDE_W-1:0] pic_rec_luma_stride;
  wire [   `JV_STRIDE_W-1:0] pic_rec_chroma_stride;

  // CTU issue and abort
  wire                       axi_idle;
  wire                       units_idle;

  // Statistics and errors
  wire [     `JV_STAGES-1:0] stat_valid;
  wire [  `JV_STAGES*CW-1:0] stat_cycles;
  wire                       axi_err_valid;
  wire                       axi_err_write;
  wire [     `JV_ADDR_W-1:0] axi_err_addr;

  // LOAD to rate control to SEARCH
  wire                       load_valid;
  wire                       load_ready;
  wire [     `JV_DESC_W-1:0] load_desc;

  // SEARCH
  wire                       ipre_in_ready;
  wire                       srch_ready;
  wire                       ipre_out_valid;
  wire                       ipre_out_ready;
  wire [     `JV_DESC_W-1:0] search_desc;
  wire [                2:0] search_src_slot;
  wire [                1:0] search_cand_slot;
  wire                       srch_done_valid;
  wire                       srch_done_ready;
  wire                       ipre_stat_valid;
  wire [             CW-1:0] ipre_stat_cycles;
  wire                       coarse_stat_valid;
  wire [             CW-1:0] coarse_stat_cycles;
  wire                       search_stat_valid;
  wire [             CW-1:0] search_stat_cycles;
  wire                       ipre_idle;
  wire                       ipre_rd_en;
  wire [                2:0] ipre_rd_slot;
  wire [                1:0] ipre_rd_plane;
  wire [                2:0] ipre_rd_block_x;
  wire [                2:0] ipre_rd_block_y;
  wire                       coarse_rd_en;
  wire [                2:0] coarse_rd_slot;
  wire [                1:0] coarse_rd_plane;
  wire [                2:0] coarse_rd_block_x;
  wire [                2:0] coarse_rd_block_y;

  // REFINE
  wire                       refine_valid;
  wire                       refine_ready;
  wire                       refine_out_valid;
  wire                       refine_out_ready;
  wire [     `JV_DESC_W-1:0] refine_desc;
  wire [                2:0] refine_src_slot;
  wire [                1:0] refine_cand_slot;
  wire                       refine_imv_slot;
  wire                       refine_stat_valid;
  wire [             CW-1:0] refine_stat_cycles;
  wire                       ime_idle;

  // Integer-motion words
  wire                       imv_rd_en;
  wire                       imv_rd_slot;
  wire [       `JV_PU_W-1:0] imv_rd_pu;
  wire [      `JV_IMV_W-1:0] imv_rd_data;
  wire                       imv_release;

  // DECIDE
  wire                       md_in_ready;
  wire                       fme_in_ready;
  wire                       decide_accept;
  wire                       md_stat_valid;
  wire [             CW-1:0] md_stat_cycles;
  wire                       fme_stat_valid;
  wire [             CW-1:0] fme_stat_cycles;
  wire                       fme_done;
  wire                       fme_idle;
  wire                       fme_rd_grant;
  wire                       md_rd_en;
  wire [                2:0] md_rd_slot;
  wire [                1:0] md_rd_plane;
  wire [                2:0] md_rd_block_x;
  wire [                2:0] md_rd_block_y;
  wire                       fme_rd_en;
  wire [                2:0] fme_rd_slot;
  wire [                1:0] fme_rd_plane;
  wire [                2:0] fme_rd_block_x;
  wire [                2:0] fme_rd_block_y;
  wire [      `JV_FMV_W-1:0] fmv_rd_data;
  wire [                6:0] fmv_count;
  wire                       fmv_rd_en;
  wire [       `JV_PU_W-1:0] fmv_rd_pu;

  // Prediction service
  wire                         pred_req_valid;
  wire                         pred_req_ready;
  wire [  `JV_PRED_POS_W-1:0]  pred_req_x;
  wire [  `JV_PRED_POS_W-1:0]  pred_req_y;
  wire [ `JV_PRED_SIZE_W-1:0]  pred_req_size;
  wire [  `JV_PRED_MVX_W-1:0]  pred_req_mvx;
  wire [  `JV_PRED_MVY_W-1:0]  pred_req_mvy;
  wire                         pred_req_score;
  wire                         pred_score_valid;
  wire                         pred_score_ready;
  wire [ `JV_PRED_SATD_W-1:0]  pred_score_satd;
  wire [  `JV_PRED_SSE_W-1:0]  pred_score_sse_y;
  wire [  `JV_PRED_SSE_W-1:0]  pred_score_sse_cb;
  wire [  `JV_PRED_SSE_W-1:0]  pred_score_sse_cr;
  wire                         pred_valid;
  wire                         pred_slot;
  wire                         pred_rd_en;
  wire                         pred_rd_slot;
  wire [`JV_PRED_PLANE_W-1:0]  pred_rd_plane;
  wire [                 2:0]  pred_rd_block_x;
  wire [                 2:0]  pred_rd_block_y;
  wire [ `JV_PRED_DATA_W-1:0]  pred_rd_data;
  wire                         pred_release;
  wire                         pred_idle;
  wire                         all_lanes;

  // Window port 2 of jv_fme, which DECIDE holds for the service, and its lanes 0, 2 and 4
  wire                         fme_win_free;
  wire [                 2:0]  fme_lane_rd_en;
  wire [                 2:0]  fme_lane_rd_plane;
  wire [3*`JV_WIN_LANE_X_W-1:0] fme_lane_rd_x;
  wire [  3*`JV_WIN_WORD_W-1:0] fme_lane_rd_word;

  // DECIDE to RECON
  wire                       decide_valid;
  wire                       decide_ready;
  wire                       recon_in_valid;
  wire                       recon_in_ready;
  wire                       recon_win_rd_en;
  wire                       recon_win_rd_plane;
  wire [                7:0] recon_win_rd_col;
  wire [                6:0] recon_win_rd_word;
  wire [     `JV_DESC_W-1:0] decide_desc;
  wire [                2:0] decide_src_slot;
  wire                       decide_dec_slot;
  wire                       decide_stat_valid;
  wire [             CW-1:0] decide_stat_cycles;
  wire                       rctu_valid;
  wire [     `JV_RCTU_W-1:0] rctu_value;
  wire [               29:0] md_passes;
  wire                       md_idle;

  // Source slot ports: 0 SEARCH, 1 REFINE, 2 DECIDE, 3 RECON

  // Intra candidates
  wire                       cand_rd_en;
  wire [                1:0] cand_rd_slot;
  wire [       `JV_PU_W-1:0] cand_rd_pu;
  wire [     `JV_CAND_W-1:0] cand_rd_data;
  wire                       cand_release;

  // Decision words
  wire                       dec_rd_en;
  wire                       dec_rd_slot;
  wire [                5:0] dec_rd_block;
  wire [      `JV_DEC_W-1:0] dec_rd_data;
  wire                       dec_release;

  // RECON
  wire                       recon_stat_valid;
  wire [             CW-1:0] recon_stat_cycles;
  wire                       rec_idle;
  wire                       ro_ready;
  wire                       ro_slot;
  wire                       ro_wr_en;
  wire [                1:0] ro_wr_plane;
  wire [                5:0] ro_wr_y;
  wire [                1:0] ro_wr_x16;
  wire [               15:0] ro_wr_mask;
  wire [16*`JV_SAMPLE_W-1:0] ro_wr_data;
  wire                       ro_side_en;
  wire [                1:0] ro_side_beat;
  wire [ `JV_AXI_DATA_W-1:0] ro_side_data;
  wire                       ro_commit;
  wire [     `JV_DESC_W-1:0] ro_desc;
  wire                       se_valid;
  wire                       se_ready;
  wire [  `JV_SE_DATA_W-1:0] se_data;
  wire [  `JV_SE_TYPE_W-1:0] se_type;
  wire                       se_last;

  // Writer, packer and done records
  wire                       recw_idle;
  wire                       rc_idle;
  wire                       rec_done_valid;
  wire                       rec_done_ready;
  wire [`JV_DONE_DATA_W-1:0] rec_done_data;
  wire                       se_abort_valid;
  wire                       se_abort_ready;
  wire                       rc_count_valid;
  wire [               31:0] rc_count_bits;
  wire [ `JV_CTU_ADDR_W-1:0] rc_count_addr;
  wire [`JV_PIC_INDEX_W-1:0] rc_count_pic;

  // Reconstruction and side-data writes
  wire                       rec_aw_valid;
  wire                       rec_aw_ready;
  wire [     `JV_ADDR_W-1:0] rec_aw_addr;
  wire [                3:0] rec_aw_len;
  wire                       rec_w_valid;
  wire                       rec_w_ready;
  wire [ `JV_AXI_DATA_W-1:0] rec_w_data;
  wire [ `JV_AXI_STRB_W-1:0] rec_w_strb;
  wire                       rec_w_last;
  wire                       rec_b_valid;
  wire                       rec_b_error;
  wire                       side_aw_valid;
  wire                       side_aw_ready;
  wire [     `JV_ADDR_W-1:0] side_aw_addr;
  wire [                3:0] side_aw_len;
  wire                       side_w_valid;
  wire                       side_w_ready;
  wire [ `JV_AXI_DATA_W-1:0] side_w_data;
  wire [ `JV_AXI_STRB_W-1:0] side_w_strb;
  wire                       side_w_last;
  wire                       side_b_valid;
  wire                       side_b_error;

  // Reference window
  wire                       ref_ar_valid;
  wire                       ref_ar_ready;
  wire [     `JV_ADDR_W-1:0] ref_ar_addr;
  wire [                3:0] ref_ar_len;
  wire                       ref_r_valid;
  wire [ `JV_AXI_DATA_W-1:0] ref_r_data;
  wire                       ref_r_last;
  wire                       ref_r_error;
  wire [    `JV_CTU_ROW_W:0] ref_rows;
  wire                       ref_last;
  wire                       refc_idle;
  wire [                3:0] win_req;
  wire [                3:0] win_grant;
  wire [                3:0] win_free;
  wire [ 4*`JV_CTU_COL_W-1:0] win_req_col;
  wire [ 4*`JV_CTU_ROW_W-1:0] win_req_row;
  wire [                3:0] win_rd_en;
  wire [                3:0] win_rd_plane;
  wire [ 4*`JV_WIN_COL_W-1:0] win_rd_col;
  wire [ 4*`JV_WIN_ROW_W-1:0] win_rd_row;
  wire [4*`JV_WIN_PAIR_DATA_W-1:0] win_rd_data;
  wire [      `JV_WIN_PHASE_W-1:0] win_phase;
  wire                             win_frame;
  wire [          `JV_WIN_LANES-1:0] win_lane_rd_en;
  wire [          `JV_WIN_LANES-1:0] win_lane_rd_plane;
  wire [`JV_WIN_LANES*`JV_WIN_LANE_X_W-1:0] win_lane_rd_x;
  wire [`JV_WIN_LANES*`JV_WIN_WORD_W-1:0] win_lane_rd_word;
  wire [`JV_WIN_LANES*`JV_WIN_LANE_DATA_W-1:0] win_lane_rd_data;

  // Abort completes when every unit is idle
  assign units_idle = axi_idle && src_idle && refc_idle && ipre_idle && ime_idle && fme_idle && md_idle && pred_idle &&
                      rec_idle && recw_idle && rc_idle;

  // Stage statistics
  assign stat_valid  = {recon_stat_valid, decide_stat_valid, refine_stat_valid, search_stat_valid, load_stat_valid};
  assign stat_cycles = {recon_stat_cycles, decide_stat_cycles, refine_stat_cycles, search_stat_cycles,
                        load_stat_cycles};

  // Join jv_ipre and the coarse search at the SEARCH accept
  assign load_ready = ipre_in_ready && srch_ready;

  // Join both SEARCH results at the REFINE accept
  assign refine_valid    = ipre_out_valid && srch_done_valid;
  assign ipre_out_ready  = refine_ready && srch_done_valid;
  assign srch_done_ready = refine_ready && ipre_out_valid;

  // Join jv_fme and jv_md at the DECIDE accept, once the service has answered the last CTU
  assign refine_out_ready = md_in_ready && fme_in_ready && pred_idle;
  assign decide_accept    = refine_out_valid && refine_out_ready;

  // Share block port 0, which jv_ipre reads in cycles 1 to 64 and the coarse search in cycles 65 to 68
  assign src_rd_en[0]        = ipre_rd_en || coarse_rd_en;
  assign src_rd_slot[2:0]    = coarse_rd_en ? coarse_rd_slot : ipre_rd_slot;
  assign src_rd_plane[1:0]   = coarse_rd_en ? coarse_rd_plane : ipre_rd_plane;
  assign src_rd_block_x[2:0] = coarse_rd_en ? coarse_rd_block_x : ipre_rd_block_x;
  assign src_rd_block_y[2:0] = coarse_rd_en ? coarse_rd_block_y : ipre_rd_block_y;

  // Share block port 2, jv_fme in the granted odd cycles and jv_md in the even ones
  assign src_rd_en[2]        = fme_rd_grant ? fme_rd_en : md_rd_en;
  assign src_rd_slot[8:6]    = fme_rd_grant ? fme_rd_slot : md_rd_slot;
  assign src_rd_plane[5:4]   = fme_rd_grant ? fme_rd_plane : md_rd_plane;
  assign src_rd_block_x[8:6] = fme_rd_grant ? fme_rd_block_x : md_rd_block_x;
  assign src_rd_block_y[8:6] = fme_rd_grant ? fme_rd_block_y : md_rd_block_y;

  // RECON holds window port 3 itself and takes a CTU once it has freed the last one
  assign recon_in_valid = decide_valid;
  assign decide_ready   = recon_in_ready;

  // REFINE reads no neighbor lines
  assign src_nb_en[1]         = 1'b0;
  assign src_nb_slot[5:3]     = 3'd0;
  assign src_nb_line[5:3]     = 3'd0;
  assign src_nb_group[9:5]    = 5'd0;

  // RECON reads no neighbor lines
  assign src_nb_en[3]         = 1'b0;
  assign src_nb_slot[11:9]    = 3'd0;
  assign src_nb_line[11:9]    = 3'd0;
  assign src_nb_group[19:15]  = 5'd0;

  // Connect RECON to port 3 and tie off the port fields of DECIDE and the plane of port 0
  assign win_rd_en[3]                       = recon_win_rd_en;
  assign win_rd_plane[3]                    = recon_win_rd_plane;
  assign win_rd_col[3*`JV_WIN_COL_W+:`JV_WIN_COL_W] = recon_win_rd_col;
  assign win_rd_row[3*`JV_WIN_ROW_W+:`JV_WIN_ROW_W] = {1'b0, recon_win_rd_word};
  assign win_rd_en[2]                       = 1'b0;
  assign win_rd_plane[2]                    = 1'b0;
  assign win_rd_col[2*`JV_WIN_COL_W+:`JV_WIN_COL_W] = {`JV_WIN_COL_W{1'b0}};
  assign win_rd_row[2*`JV_WIN_ROW_W+:`JV_WIN_ROW_W] = {`JV_WIN_ROW_W{1'b0}};
  assign win_rd_plane[0]                    = 1'b0;

  // Collect the outputs that no unit consumes yet
  wire unused_outputs = &{1'b0, ref_r_error, src_nb_data[319:240],
                          src_nb_data[159:80], win_rd_data[3*`JV_WIN_PAIR_DATA_W-1:2*`JV_WIN_PAIR_DATA_W],
                          win_rd_data[`JV_WIN_PAIR_DATA_W-1:`JV_WIN_DEC_DATA_W]};

  jv_ctl #(
      .STREAM_BUILD(STREAM_BUILD)
  ) u_ctl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_apb_psel           (s_apb_psel),
      .s_apb_penable        (s_apb_penable),
      .s_apb_pwrite         (s_apb_pwrite),
      .s_apb_paddr          (s_apb_paddr),
      .s_apb_pwdata         (s_apb_pwdata),
      .s_apb_pstrb          (s_apb_pstrb),
      .s_apb_pprot          (s_apb_pprot),
      .s_apb_prdata         (s_apb_prdata),
      .s_apb_pready         (s_apb_pready),
      .s_apb_pslverr        (s_apb_pslverr),
      .irq                  (irq),
      .pic_start            (pic_start),
      .pic_width            (pic_width),
      .pic_height           (pic_height),
      .pic_ten_bit          (pic_ten_bit),
      .pic_inter            (pic_inter),
      .pic_forced_intra     (pic_forced_intra),
      .pic_constrained_intra(pic_constrained_intra),
      .pic_index            (pic_index),
      .pic_intra_distance   (pic_intra_distance),
      .pic_qp               (pic_qp),
      .pic_md_budget        (pic_md_budget),
      .pic_qp_min           (pic_qp_min),
      .pic_qp_max           (pic_qp_max),
      .pic_qp_step          (pic_qp_step),
      .pic_rate_control     (pic_rate_control),
      .pic_bits             (pic_bits),
      .pic_ref_complete     (pic_ref_complete),
      .pic_refresh          (pic_refresh),
      .pic_refresh_column   (pic_refresh_column),
      .pic_refresh_width    (pic_refresh_width),
      .pic_src_luma         (pic_src_luma),
      .pic_src_chroma       (pic_src_chroma),
      .pic_ref_luma         (pic_ref_luma),
      .pic_ref_chroma       (pic_ref_chroma),
      .pic_rec_luma         (pic_rec_luma),
      .pic_rec_chroma       (pic_rec_chroma),
      .pic_side             (pic_side),
      .pic_src_luma_stride  (pic_src_luma_stride),
      .pic_src_chroma_stride(pic_src_chroma_stride),
      .pic_ref_luma_stride  (pic_ref_luma_stride),
      .pic_ref_chroma_stride(pic_ref_chroma_stride),
      .pic_rec_luma_stride  (pic_rec_luma_stride),
      .pic_rec_chroma_stride(pic_rec_chroma_stride),
      .ctu_valid            (ctu_valid),
      .ctu_ready            (ctu_ready),
      .ctu_desc             (ctu_desc),
      .abort_units          (abort_units),
      .units_idle           (units_idle),
      .stat_valid           (stat_valid),
      .stat_cycles          (stat_cycles),
      .md_passes_valid      (rctu_valid),
      .md_passes            (md_passes),
      .axi_err_valid        (axi_err_valid),
      .axi_err_write        (axi_err_write),
      .axi_err_addr         (axi_err_addr),
      .stream_err_line      (stream_err_line),
      .stream_err_sof       (stream_err_sof),
      .stream_sof           (stream_sof),
      .stream_width         (stream_width),
      .stream_height        (stream_height),
      .stream_ten_bit       (stream_ten_bit),
      .rec_done_valid       (rec_done_valid),
      .rec_done_ready       (rec_done_ready),
      .rec_done_data        (rec_done_data),
      .m_done_tvalid        (m_done_tvalid),
      .m_done_tready        (m_done_tready),
      .m_done_tdata         (m_done_tdata),
      .se_mon_tvalid        (m_se_tvalid),
      .se_mon_tready        (m_se_tready),
      .se_mon_tuser         (m_se_tuser),
      .se_mon_tdata         (m_se_tdata),
      .se_abort_valid       (se_abort_valid),
      .se_abort_ready       (se_abort_ready),
      .s_bits_tvalid        (s_bits_tvalid),
      .s_bits_tready        (s_bits_tready),
      .s_bits_tdata         (s_bits_tdata),
      .rc_count_valid       (rc_count_valid),
      .rc_count_bits        (rc_count_bits),
      .rc_count_addr        (rc_count_addr),
      .rc_count_pic         (rc_count_pic),
      .s_ref_tvalid         (s_ref_tvalid),
      .s_ref_tready         (s_ref_tready),
      .s_ref_tdata          (s_ref_tdata),
      .ref_rows             (ref_rows),
      .ref_last             (ref_last)
  );

  jv_axi u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .ref_ar_valid (ref_ar_valid),
      .ref_ar_ready (ref_ar_ready),
      .ref_ar_addr  (ref_ar_addr),
      .ref_ar_len   (ref_ar_len),
      .ref_r_valid  (ref_r_valid),
      .ref_r_data   (ref_r_data),
      .ref_r_last   (ref_r_last),
      .ref_r_error  (ref_r_error),
      .src_ar_valid (src_ar_valid),
      .src_ar_ready (src_ar_ready),
      .src_ar_addr  (src_ar_addr),
      .src_ar_len   (src_ar_len),
      .src_r_valid  (src_r_valid),
      .src_r_data   (src_r_data),
      .src_r_last   (src_r_last),
      .src_r_error  (src_r_error),
      .rec_aw_valid (rec_aw_valid),
      .rec_aw_ready (rec_aw_ready),
      .rec_aw_addr  (rec_aw_addr),
      .rec_aw_len   (rec_aw_len),
      .rec_w_valid  (rec_w_valid),
      .rec_w_ready  (rec_w_ready),
      .rec_w_data   (rec_w_data),
      .rec_w_strb   (rec_w_strb),
      .rec_w_last   (rec_w_last),
      .rec_b_valid  (rec_b_valid),
      .rec_b_error  (rec_b_error),
      .side_aw_valid(side_aw_valid),
      .side_aw_ready(side_aw_ready),
      .side_aw_addr (side_aw_addr),
      .side_aw_len  (side_aw_len),
      .side_w_valid (side_w_valid),
      .side_w_ready (side_w_ready),
      .side_w_data  (side_w_data),
      .side_w_strb  (side_w_strb),
      .side_w_last  (side_w_last),
      .side_b_valid (side_b_valid),
      .side_b_error (side_b_error),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .err_valid    (axi_err_valid),
      .err_write    (axi_err_write),
      .err_addr     (axi_err_addr),
      .idle         (axi_idle)
  );

  // Reference window
  jv_refc u_refc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .aborting             (abort_units),
      .pic_start            (pic_start),
      .pic_inter            (pic_inter),
      .pic_width            (pic_width),
      .pic_height           (pic_height),
      .pic_ten_bit          (pic_ten_bit),
      .pic_ref_luma         (pic_ref_luma),
      .pic_ref_chroma       (pic_ref_chroma),
      .pic_ref_luma_stride  (pic_ref_luma_stride),
      .pic_ref_chroma_stride(pic_ref_chroma_stride),
      .ref_rows             (ref_rows),
      .ref_last             (ref_last),
      .pic_ref_complete     (pic_ref_complete),
      .ref_ar_valid         (ref_ar_valid),
      .ref_ar_ready         (ref_ar_ready),
      .ref_ar_addr          (ref_ar_addr),
      .ref_ar_len           (ref_ar_len),
      .ref_r_valid          (ref_r_valid),
      .ref_r_data           (ref_r_data),
      .ref_r_last           (ref_r_last),
      .win_req              (win_req),
      .win_req_col          (win_req_col),
      .win_req_row          (win_req_row),
      .win_grant            (win_grant),
      .win_free             (win_free),
      .win_rd_en            (win_rd_en),
      .win_rd_plane         (win_rd_plane),
      .win_rd_col           (win_rd_col),
      .win_rd_row           (win_rd_row),
      .win_rd_data          (win_rd_data),
      .win_phase            (win_phase),
      .win_frame            (win_frame),
      .win_lane_rd_en       (win_lane_rd_en),
      .win_lane_rd_plane    (win_lane_rd_plane),
      .win_lane_rd_x        (win_lane_rd_x),
      .win_lane_rd_word     (win_lane_rd_word),
      .win_lane_rd_data     (win_lane_rd_data),
      .idle                 (refc_idle)
  );

  // SEARCH intra preselection
  jv_ipre u_ipre (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort_units),
      .idle         (ipre_idle),
      .pic_width    (pic_width),
      .pic_ten_bit  (pic_ten_bit),
      .in_valid     (load_valid && srch_ready),
      .in_ready     (ipre_in_ready),
      .in_desc      (load_desc),
      .in_src_slot  (load_src_slot),
      .out_valid    (ipre_out_valid),
      .out_ready    (ipre_out_ready),
      .out_desc     (search_desc),
      .out_src_slot (search_src_slot),
      .out_cand_slot(search_cand_slot),
      .rd_en        (ipre_rd_en),
      .rd_slot      (ipre_rd_slot),
      .rd_plane     (ipre_rd_plane),
      .rd_block_x   (ipre_rd_block_x),
      .rd_block_y   (ipre_rd_block_y),
      .rd_data      (src_rd_data[639:0]),
      .nb_en        (src_nb_en[0]),
      .nb_slot      (src_nb_slot[2:0]),
      .nb_line      (src_nb_line[2:0]),
      .nb_group     (src_nb_group[4:0]),
      .nb_data      (src_nb_data[79:0]),
      .cand_rd_en   (cand_rd_en),
      .cand_rd_slot (cand_rd_slot),
      .cand_rd_pu   (cand_rd_pu),
      .cand_rd_data (cand_rd_data),
      .cand_release (cand_release),
      .stat_valid   (ipre_stat_valid),
      .stat_cycles  (ipre_stat_cycles)
  );

  // SEARCH coarse search and REFINE
  jv_ime u_ime (
      .clk                (clk),
      .rst_n              (rst_n),
      .abort              (abort_units),
      .idle               (ime_idle),
      .pic_inter          (pic_inter),
      .pic_refresh        (pic_refresh),
      .pic_refresh_column (pic_refresh_column),
      .srch_valid         (load_valid && ipre_in_ready),
      .srch_ready         (srch_ready),
      .srch_desc          (load_desc),
      .srch_src_slot      (load_src_slot),
      .srch_done_valid    (srch_done_valid),
      .srch_done_ready    (srch_done_ready),
      .srch_rd_en         (coarse_rd_en),
      .srch_rd_slot       (coarse_rd_slot),
      .srch_rd_plane      (coarse_rd_plane),
      .srch_rd_block_x    (coarse_rd_block_x),
      .srch_rd_block_y    (coarse_rd_block_y),
      .srch_rd_data       (src_rd_data[639:0]),
      .srch_win_req       (win_req[0]),
      .srch_win_req_col   (win_req_col[0*`JV_CTU_COL_W+:`JV_CTU_COL_W]),
      .srch_win_req_row   (win_req_row[0*`JV_CTU_ROW_W+:`JV_CTU_ROW_W]),
      .srch_win_grant     (win_grant[0]),
      .srch_win_free      (win_free[0]),
      .srch_win_rd_en     (win_rd_en[0]),
      .srch_win_rd_col    (win_rd_col[0*`JV_WIN_COL_W+:`JV_WIN_COL_W]),
      .srch_win_rd_row    (win_rd_row[0*`JV_WIN_ROW_W+:`JV_WIN_ROW_W]),
      .srch_win_rd_data   (win_rd_data[`JV_WIN_DEC_DATA_W-1:0]),
      .refine_valid       (refine_valid),
      .refine_ready       (refine_ready),
      .refine_desc        (search_desc),
      .refine_src_slot    (search_src_slot),
      .refine_cand_slot   (search_cand_slot),
      .refine_rd_en       (src_rd_en[1]),
      .refine_rd_slot     (src_rd_slot[5:3]),
      .refine_rd_plane    (src_rd_plane[3:2]),
      .refine_rd_block_x  (src_rd_block_x[5:3]),
      .refine_rd_block_y  (src_rd_block_y[5:3]),
      .refine_rd_data     (src_rd_data[1279:640]),
      .refine_win_req     (win_req[1]),
      .refine_win_req_col (win_req_col[1*`JV_CTU_COL_W+:`JV_CTU_COL_W]),
      .refine_win_req_row (win_req_row[1*`JV_CTU_ROW_W+:`JV_CTU_ROW_W]),
      .refine_win_grant   (win_grant[1]),
      .refine_win_free    (win_free[1]),
      .refine_win_rd_en   (win_rd_en[1]),
      .refine_win_rd_plane(win_rd_plane[1]),
      .refine_win_rd_col  (win_rd_col[1*`JV_WIN_COL_W+:`JV_WIN_COL_W]),
      .refine_win_rd_row  (win_rd_row[1*`JV_WIN_ROW_W+:`JV_WIN_ROW_W]),
      .refine_win_rd_data (win_rd_data[2*`JV_WIN_PAIR_DATA_W-1:`JV_WIN_PAIR_DATA_W]),
      .win_phase          (win_phase),
      .win_frame          (win_frame),
      .out_valid          (refine_out_valid),
      .out_ready          (refine_out_ready),
      .out_desc           (refine_desc),
      .out_src_slot       (refine_src_slot),
      .out_cand_slot      (refine_cand_slot),
      .out_imv_slot       (refine_imv_slot),
      .imv_rd_en          (imv_rd_en),
      .imv_rd_slot        (imv_rd_slot),
      .imv_rd_pu          (imv_rd_pu),
      .imv_rd_data        (imv_rd_data),
      .imv_release        (imv_release),
      .stat_search_valid  (coarse_stat_valid),
      .stat_search_cycles (coarse_stat_cycles),
      .stat_refine_valid  (refine_stat_valid),
      .stat_refine_cycles (refine_stat_cycles)
  );

  // SEARCH busy cycles, the longer unit of each CTU
  jv_stat_join u_search_stat (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (abort_units),
      .a_valid    (ipre_stat_valid),
      .a_cycles   (ipre_stat_cycles),
      .b_valid    (coarse_stat_valid),
      .b_cycles   (coarse_stat_cycles),
      .stat_valid (search_stat_valid),
      .stat_cycles(search_stat_cycles)
  );

  // DECIDE fractional refinement
  jv_fme u_fme (
      .clk               (clk),
      .rst_n             (rst_n),
      .aborting          (abort_units),
      .idle              (fme_idle),
      .pic_inter         (pic_inter),
      .pic_ten_bit       (pic_ten_bit),
      .pic_refresh       (pic_refresh),
      .pic_refresh_column(pic_refresh_column),
      .in_valid          (refine_out_valid && md_in_ready && pred_idle),
      .in_ready          (fme_in_ready),
      .in_desc           (refine_desc),
      .in_src_slot       (refine_src_slot),
      .in_imv_slot       (refine_imv_slot),
      .imv_rd_en         (imv_rd_en),
      .imv_rd_slot       (imv_rd_slot),
      .imv_rd_pu         (imv_rd_pu),
      .imv_rd_data       (imv_rd_data),
      .fme_rd_grant      (fme_rd_grant),
      .rd_en             (fme_rd_en),
      .rd_slot           (fme_rd_slot),
      .rd_plane          (fme_rd_plane),
      .rd_block_x        (fme_rd_block_x),
      .rd_block_y        (fme_rd_block_y),
      .rd_data           (src_rd_data[1919:1280]),
      .win_req           (win_req[2]),
      .win_req_col       (win_req_col[2*`JV_CTU_COL_W+:`JV_CTU_COL_W]),
      .win_req_row       (win_req_row[2*`JV_CTU_ROW_W+:`JV_CTU_ROW_W]),
      .win_grant         (win_grant[2]),
      .win_free          (fme_win_free),
      .win_lane_rd_en    (fme_lane_rd_en),
      .win_lane_rd_plane (fme_lane_rd_plane),
      .win_lane_rd_x     (fme_lane_rd_x),
      .win_lane_rd_word  (fme_lane_rd_word),
      .win_lane_rd_data  ({win_lane_rd_data[4*`JV_WIN_LANE_DATA_W+:`JV_WIN_LANE_DATA_W],
                           win_lane_rd_data[2*`JV_WIN_LANE_DATA_W+:`JV_WIN_LANE_DATA_W],
                           win_lane_rd_data[0+:`JV_WIN_LANE_DATA_W]}),
      .win_phase         (win_phase),
      .fmv_rd_en         (fmv_rd_en),
      .fmv_rd_pu         (fmv_rd_pu),
      .fmv_rd_data       (fmv_rd_data),
      .fmv_count         (fmv_count),
      .done              (fme_done),
      .stat_valid        (fme_stat_valid),
      .stat_cycles       (fme_stat_cycles)
  );

  // DECIDE port schedule, window hold, lane lending and the end of the integer-motion slot
  jv_decide_sync u_decide_sync (
      .clk         (clk),
      .rst_n       (rst_n),
      .aborting    (abort_units),
      .accept      (decide_accept),
      .md_commit   (rctu_valid),
      .fme_done    (fme_done),
      .fme_free    (fme_win_free),
      .pred_idle   (pred_idle),
      .fme_rd_grant(fme_rd_grant),
      .all_lanes   (all_lanes),
      .win_free    (win_free[2]),
      .imv_release (imv_release)
  );

  // DECIDE busy cycles, the longer unit of each CTU
  jv_stat_join u_decide_stat (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (abort_units),
      .a_valid    (md_stat_valid),
      .a_cycles   (md_stat_cycles),
      .b_valid    (fme_stat_valid),
      .b_cycles   (fme_stat_cycles),
      .stat_valid (decide_stat_valid),
      .stat_cycles(decide_stat_cycles)
  );

  // DECIDE
  jv_md u_md (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort             (abort_units),
      .idle              (md_idle),
      .pic_width         (pic_width),
      .pic_height        (pic_height),
      .pic_ten_bit       (pic_ten_bit),
      .pic_md_budget     (pic_md_budget),
      .pic_inter         (pic_inter),
      .pic_refresh       (pic_refresh),
      .pic_refresh_column(pic_refresh_column),
      .in_valid          (refine_out_valid && fme_in_ready && pred_idle),
      .in_ready          (md_in_ready),
      .in_desc           (refine_desc),
      .in_src_slot       (refine_src_slot),
      .in_cand_slot      (refine_cand_slot),
      .out_valid         (decide_valid),
      .out_ready         (decide_ready),
      .out_desc          (decide_desc),
      .out_src_slot      (decide_src_slot),
      .out_dec_slot      (decide_dec_slot),
      .rd_en             (md_rd_en),
      .rd_slot           (md_rd_slot),
      .rd_plane          (md_rd_plane),
      .rd_block_x        (md_rd_block_x),
      .rd_block_y        (md_rd_block_y),
      .rd_data           (src_rd_data[1919:1280]),
      .nb_en             (src_nb_en[2]),
      .nb_slot           (src_nb_slot[8:6]),
      .nb_line           (src_nb_line[8:6]),
      .nb_group          (src_nb_group[14:10]),
      .nb_data           (src_nb_data[239:160]),
      .cand_rd_en        (cand_rd_en),
      .cand_rd_slot      (cand_rd_slot),
      .cand_rd_pu        (cand_rd_pu),
      .cand_rd_data      (cand_rd_data),
      .cand_release      (cand_release),
      .fmv_rd_en         (fmv_rd_en),
      .fmv_rd_pu         (fmv_rd_pu),
      .fmv_rd_data       (fmv_rd_data),
      .fmv_count         (fmv_count),
      .pred_req_valid    (pred_req_valid),
      .pred_req_ready    (pred_req_ready),
      .pred_req_x        (pred_req_x),
      .pred_req_y        (pred_req_y),
      .pred_req_size     (pred_req_size),
      .pred_req_mvx      (pred_req_mvx),
      .pred_req_mvy      (pred_req_mvy),
      .pred_req_score    (pred_req_score),
      .pred_score_valid  (pred_score_valid),
      .pred_score_ready  (pred_score_ready),
      .pred_score_satd   (pred_score_satd),
      .pred_score_sse_y  (pred_score_sse_y),
      .pred_score_sse_cb (pred_score_sse_cb),
      .pred_score_sse_cr (pred_score_sse_cr),
      .pred_valid        (pred_valid),
      .pred_slot         (pred_slot),
      .pred_rd_en        (pred_rd_en),
      .pred_rd_slot      (pred_rd_slot),
      .pred_rd_plane     (pred_rd_plane),
      .pred_rd_block_x   (pred_rd_block_x),
      .pred_rd_block_y   (pred_rd_block_y),
      .pred_rd_data      (pred_rd_data),
      .pred_release      (pred_release),
      .dec_rd_en         (dec_rd_en),
      .dec_rd_slot       (dec_rd_slot),
      .dec_rd_block      (dec_rd_block),
      .dec_rd_data       (dec_rd_data),
      .dec_release       (dec_release),
      .rctu_valid        (rctu_valid),
      .rctu_value        (rctu_value),
      .md_passes         (md_passes),
      .stat_valid        (md_stat_valid),
      .stat_cycles       (md_stat_cycles)
  );

  // DECIDE prediction service, its source copy from block port 2 and the six lanes
  jv_decide_pred u_decide_pred (
      .clk              (clk),
      .rst_n            (rst_n),
      .aborting         (abort_units),
      .pic_ten_bit      (pic_ten_bit),
      .idle             (pred_idle),
      .port_rd_en       (src_rd_en[2]),
      .port_rd_plane    (src_rd_plane[5:4]),
      .port_rd_block_x  (src_rd_block_x[8:6]),
      .port_rd_block_y  (src_rd_block_y[8:6]),
      .port_rd_data     (src_rd_data[1919:1280]),
      .pred_req_valid   (pred_req_valid),
      .pred_req_ready   (pred_req_ready),
      .pred_req_x       (pred_req_x),
      .pred_req_y       (pred_req_y),
      .pred_req_size    (pred_req_size),
      .pred_req_mvx     (pred_req_mvx),
      .pred_req_mvy     (pred_req_mvy),
      .pred_req_score   (pred_req_score),
      .pred_score_valid (pred_score_valid),
      .pred_score_ready (pred_score_ready),
      .pred_score_satd  (pred_score_satd),
      .pred_score_sse_y (pred_score_sse_y),
      .pred_score_sse_cb(pred_score_sse_cb),
      .pred_score_sse_cr(pred_score_sse_cr),
      .pred_valid       (pred_valid),
      .pred_slot        (pred_slot),
      .pred_rd_en       (pred_rd_en),
      .pred_rd_slot     (pred_rd_slot),
      .pred_rd_plane    (pred_rd_plane),
      .pred_rd_block_x  (pred_rd_block_x),
      .pred_rd_block_y  (pred_rd_block_y),
      .pred_rd_data     (pred_rd_data),
      .pred_release     (pred_release),
      .all_lanes        (all_lanes),
      .fme_lane_rd_en   (fme_lane_rd_en),
      .fme_lane_rd_plane(fme_lane_rd_plane),
      .fme_lane_rd_x    (fme_lane_rd_x),
      .fme_lane_rd_word (fme_lane_rd_word),
      .win_phase        (win_phase),
      .win_lane_rd_en   (win_lane_rd_en),
      .win_lane_rd_plane(win_lane_rd_plane),
      .win_lane_rd_x    (win_lane_rd_x),
      .win_lane_rd_word (win_lane_rd_word),
      .win_lane_rd_data (win_lane_rd_data)
  );

  // RECON
  jv_rec u_rec (
      .clk                  (clk),
      .rst_n                (rst_n),
      .aborting             (abort_units),
      .idle                 (rec_idle),
      .pic_width            (pic_width),
      .pic_height           (pic_height),
      .pic_ten_bit          (pic_ten_bit),
      .pic_constrained_intra(pic_constrained_intra),
      .pic_inter            (pic_inter),
      .pic_qp               (pic_qp),
      .in_valid             (recon_in_valid),
      .in_ready             (recon_in_ready),
      .in_desc              (decide_desc),
      .in_src_slot          (decide_src_slot),
      .in_dec_slot          (decide_dec_slot),
      .src_rd_en            (src_rd_en[3]),
      .src_rd_slot          (src_rd_slot[11:9]),
      .src_rd_plane         (src_rd_plane[7:6]),
      .src_rd_block_x       (src_rd_block_x[11:9]),
      .src_rd_block_y       (src_rd_block_y[11:9]),
      .src_rd_data          (src_rd_data[2559:1920]),
      .src_release          (src_release),
      .win_req              (win_req[3]),
      .win_req_col          (win_req_col[3*`JV_CTU_COL_W+:`JV_CTU_COL_W]),
      .win_req_row          (win_req_row[3*`JV_CTU_ROW_W+:`JV_CTU_ROW_W]),
      .win_grant            (win_grant[3]),
      .win_free             (win_free[3]),
      .win_rd_en            (recon_win_rd_en),
      .win_rd_plane         (recon_win_rd_plane),
      .win_rd_col           (recon_win_rd_col),
      .win_rd_word          (recon_win_rd_word),
      .win_rd_data          (win_rd_data[3*`JV_WIN_PAIR_DATA_W+:`JV_WIN_PAIR_DATA_W]),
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
      .ro_side_en           (ro_side_en),
      .ro_side_beat         (ro_side_beat),
      .ro_side_data         (ro_side_data),
      .ro_commit            (ro_commit),
      .ro_desc              (ro_desc),
      .se_valid             (se_valid),
      .se_ready             (se_ready),
      .se_data              (se_data),
      .se_type              (se_type),
      .se_last              (se_last),
      .stat_valid           (recon_stat_valid),
      .stat_cycles          (recon_stat_cycles)
  );

  // Reconstruction and side-data writer
  jv_recw u_recw (
      .clk                  (clk),
      .rst_n                (rst_n),
      .abort                (abort_units),
      .idle                 (recw_idle),
      .pic_ten_bit          (pic_ten_bit),
      .pic_rec_luma         (pic_rec_luma),
      .pic_rec_chroma       (pic_rec_chroma),
      .pic_side             (pic_side),
      .pic_rec_luma_stride  (pic_rec_luma_stride),
      .pic_rec_chroma_stride(pic_rec_chroma_stride),
      .ro_ready             (ro_ready),
      .ro_slot              (ro_slot),
      .ro_wr_en             (ro_wr_en),
      .ro_wr_plane          (ro_wr_plane),
      .ro_wr_y              (ro_wr_y),
      .ro_wr_x16            (ro_wr_x16),
      .ro_wr_mask           (ro_wr_mask),
      .ro_wr_data           (ro_wr_data),
      .ro_side_en           (ro_side_en),
      .ro_side_beat         (ro_side_beat),
      .ro_side_data         (ro_side_data),
      .ro_commit            (ro_commit),
      .ro_desc              (ro_desc),
      .rec_aw_valid         (rec_aw_valid),
      .rec_aw_ready         (rec_aw_ready),
      .rec_aw_addr          (rec_aw_addr),
      .rec_aw_len           (rec_aw_len),
      .rec_w_valid          (rec_w_valid),
      .rec_w_ready          (rec_w_ready),
      .rec_w_data           (rec_w_data),
      .rec_w_strb           (rec_w_strb),
      .rec_w_last           (rec_w_last),
      .rec_b_valid          (rec_b_valid),
      .rec_b_error          (rec_b_error),
      .side_aw_valid        (side_aw_valid),
      .side_aw_ready        (side_aw_ready),
      .side_aw_addr         (side_aw_addr),
      .side_aw_len          (side_aw_len),
      .side_w_valid         (side_w_valid),
      .side_w_ready         (side_w_ready),
      .side_w_data          (side_w_data),
      .side_w_strb          (side_w_strb),
      .side_w_last          (side_w_last),
      .side_b_valid         (side_b_valid),
      .side_b_error         (side_b_error),
      .rec_done_valid       (rec_done_valid),
      .rec_done_ready       (rec_done_ready),
      .rec_done_data        (rec_done_data)
  );

  // Syntax packer
  jv_rc u_rc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .abort                (abort_units),
      .idle                 (rc_idle),
      .pic_start            (pic_start),
      .pic_width            (pic_width),
      .pic_height           (pic_height),
      .pic_ten_bit          (pic_ten_bit),
      .pic_inter            (pic_inter),
      .pic_forced_intra     (pic_forced_intra),
      .pic_constrained_intra(pic_constrained_intra),
      .pic_index            (pic_index),
      .pic_qp               (pic_qp),
      .pic_refresh          (pic_refresh),
      .pic_refresh_column   (pic_refresh_column),
      .pic_refresh_width    (pic_refresh_width),
      .pic_intra_distance   (pic_intra_distance),
      .pic_qp_min           (pic_qp_min),
      .pic_qp_max           (pic_qp_max),
      .pic_qp_step          (pic_qp_step),
      .pic_rate_control     (pic_rate_control),
      .pic_bits             (pic_bits),
      .qp_in_valid          (loaded_valid),
      .qp_in_ready          (loaded_ready),
      .qp_in_desc           (loaded_desc),
      .qp_out_valid         (load_valid),
      .qp_out_ready         (load_ready),
      .qp_out_desc          (load_desc),
      .rctu_valid           (rctu_valid),
      .rctu_value           (rctu_value),
      .count_valid          (rc_count_valid),
      .count_bits           (rc_count_bits),
      .count_addr           (rc_count_addr),
      .count_pic            (rc_count_pic),
      .se_valid             (se_valid),
      .se_ready             (se_ready),
      .se_data              (se_data),
      .se_type              (se_type),
      .se_last              (se_last),
      .se_abort_valid       (se_abort_valid),
      .se_abort_ready       (se_abort_ready),
      .m_se_tvalid          (m_se_tvalid),
      .m_se_tready          (m_se_tready),
      .m_se_tdata           (m_se_tdata),
      .m_se_tuser           (m_se_tuser),
      .m_se_tlast           (m_se_tlast)
  );

endmodule
