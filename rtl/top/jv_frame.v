// Frame build top level

`include "jv_defs.vh"

module jv_frame (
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
    input  wire [`JV_REF_DATA_W-1:0] s_ref_tdata
);

  localparam CW = `JV_CYCLE_COUNT_W;

  // Picture parameters
  wire                       pic_start;
  wire [      `JV_DIM_W-1:0] pic_width;
  wire [      `JV_DIM_W-1:0] pic_height;
  wire                       pic_ten_bit;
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
  wire [     `JV_ADDR_W-1:0] pic_src_luma;
  wire [     `JV_ADDR_W-1:0] pic_src_chroma;
  wire [     `JV_ADDR_W-1:0] pic_ref_luma;
  wire [     `JV_ADDR_W-1:0] pic_ref_chroma;
  wire [     `JV_ADDR_W-1:0] pic_rec_luma;
  wire [     `JV_ADDR_W-1:0] pic_rec_chroma;
  wire [     `JV_ADDR_W-1:0] pic_side;
  wire [   `JV_STRIDE_W-1:0] pic_src_luma_stride;
  wire [   `JV_STRIDE_W-1:0] pic_src_chroma_stride;
  wire [   `JV_STRIDE_W-1:0] pic_ref_luma_stride;
  wire [   `JV_STRIDE_W-1:0] pic_ref_chroma_stride;
  wire [   `JV_STRIDE_W-1:0] pic_rec_luma_stride;
  wire [   `JV_STRIDE_W-1:0] pic_rec_chroma_stride;

  // CTU issue and abort
  wire                       ctu_valid;
  wire                       ctu_ready;
  wire [     `JV_DESC_W-1:0] ctu_desc;
  wire                       abort_units;
  wire                       axi_idle;
  wire                       src_idle;

  // Statistics and errors
  wire [     `JV_STAGES-1:0] stat_valid;
  wire [  `JV_STAGES*CW-1:0] stat_cycles;
  wire                       load_stat_valid;
  wire [             CW-1:0] load_stat_cycles;
  wire                       axi_err_valid;
  wire                       axi_err_write;
  wire [     `JV_ADDR_W-1:0] axi_err_addr;

  // Source reads
  wire                       src_ar_valid;
  wire                       src_ar_ready;
  wire [     `JV_ADDR_W-1:0] src_ar_addr;
  wire [                3:0] src_ar_len;
  wire                       src_r_valid;
  wire [ `JV_AXI_DATA_W-1:0] src_r_data;
  wire                       src_r_last;
  wire                       src_r_error;

  // LOAD outputs without a consumer yet
  wire                       load_out_valid;
  wire [     `JV_DESC_W-1:0] load_out_desc;
  wire [                2:0] load_out_slot;
  wire                       src_cons_valid;
  wire [                2:0] src_cons_slot;
  wire [             2559:0] src_rd_data;
  wire [              319:0] src_nb_data;

  // Clients without a unit yet
  wire                       ref_ar_ready;
  wire                       ref_r_valid;
  wire [ `JV_AXI_DATA_W-1:0] ref_r_data;
  wire                       ref_r_last;
  wire                       ref_r_error;
  wire                       rec_aw_ready;
  wire                       rec_w_ready;
  wire                       rec_b_valid;
  wire                       rec_b_error;
  wire                       side_aw_ready;
  wire                       side_w_ready;
  wire                       side_b_valid;
  wire                       side_b_error;
  wire                       rec_done_ready;
  wire                       se_abort_valid;
  wire [    `JV_CTU_ROW_W:0] ref_rows;
  wire                       ref_last;

  // Hold the syntax port idle until the packer exists
  assign m_se_tvalid = 1'b0;
  assign m_se_tdata  = {`JV_SE_DATA_W{1'b0}};
  assign m_se_tuser  = {`JV_SE_TYPE_W{1'b0}};
  assign m_se_tlast  = 1'b0;

  // Report LOAD only, the other stages have no counter yet
  assign stat_valid  = {{(`JV_STAGES - 1) {1'b0}}, load_stat_valid};
  assign stat_cycles = {{((`JV_STAGES - 1) * CW) {1'b0}}, load_stat_cycles};

  // Collect the outputs that no unit consumes yet
  wire unused_outputs = &{1'b0, pic_start, pic_inter, pic_forced_intra, pic_constrained_intra, pic_index,
                          pic_intra_distance, pic_qp, pic_md_budget, pic_qp_min, pic_qp_max, pic_qp_step,
                          pic_rate_control, pic_bits, pic_ref_complete, pic_refresh, pic_refresh_column,
                          pic_refresh_width, pic_ref_luma, pic_ref_chroma, pic_rec_luma, pic_rec_chroma,
                          pic_side, pic_ref_luma_stride, pic_ref_chroma_stride, pic_rec_luma_stride,
                          pic_rec_chroma_stride, ref_ar_ready, ref_r_valid, ref_r_data, ref_r_last,
                          ref_r_error, rec_aw_ready, rec_w_ready, rec_b_valid, rec_b_error, side_aw_ready,
                          side_w_ready, side_b_valid, side_b_error, rec_done_ready, se_abort_valid, ref_rows,
                          ref_last, m_se_tready, load_out_valid, load_out_desc, load_out_slot,
                          src_cons_valid, src_cons_slot, src_rd_data, src_nb_data, pic_height};

  jv_ctl #(
      .STREAM_BUILD(0)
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
      .units_idle           (axi_idle && src_idle),
      .stat_valid           (stat_valid),
      .stat_cycles          (stat_cycles),
      .md_passes_valid      (1'b0),
      .md_passes            (30'd0),
      .axi_err_valid        (axi_err_valid),
      .axi_err_write        (axi_err_write),
      .axi_err_addr         (axi_err_addr),
      .stream_err_line      (1'b0),
      .stream_err_sof       (1'b0),
      .rec_done_valid       (1'b0),
      .rec_done_ready       (rec_done_ready),
      .rec_done_data        ({`JV_DONE_DATA_W{1'b0}}),
      .m_done_tvalid        (m_done_tvalid),
      .m_done_tready        (m_done_tready),
      .m_done_tdata         (m_done_tdata),
      .se_mon_tvalid        (m_se_tvalid),
      .se_mon_tready        (m_se_tready),
      .se_mon_tuser         (m_se_tuser),
      .se_mon_tdata         (m_se_tdata),
      .se_abort_valid       (se_abort_valid),
      .se_abort_ready       (1'b1),
      .s_bits_tvalid        (s_bits_tvalid),
      .s_bits_tready        (s_bits_tready),
      .s_bits_tdata         (s_bits_tdata),
      .s_ref_tvalid         (s_ref_tvalid),
      .s_ref_tready         (s_ref_tready),
      .s_ref_tdata          (s_ref_tdata),
      .ref_rows             (ref_rows),
      .ref_last             (ref_last)
  );

  jv_axi u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .ref_ar_valid (1'b0),
      .ref_ar_ready (ref_ar_ready),
      .ref_ar_addr  ({`JV_ADDR_W{1'b0}}),
      .ref_ar_len   (4'd0),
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
      .rec_aw_valid (1'b0),
      .rec_aw_ready (rec_aw_ready),
      .rec_aw_addr  ({`JV_ADDR_W{1'b0}}),
      .rec_aw_len   (4'd0),
      .rec_w_valid  (1'b0),
      .rec_w_ready  (rec_w_ready),
      .rec_w_data   ({`JV_AXI_DATA_W{1'b0}}),
      .rec_w_strb   ({`JV_AXI_STRB_W{1'b0}}),
      .rec_w_last   (1'b0),
      .rec_b_valid  (rec_b_valid),
      .rec_b_error  (rec_b_error),
      .side_aw_valid(1'b0),
      .side_aw_ready(side_aw_ready),
      .side_aw_addr ({`JV_ADDR_W{1'b0}}),
      .side_aw_len  (4'd0),
      .side_w_valid (1'b0),
      .side_w_ready (side_w_ready),
      .side_w_data  ({`JV_AXI_DATA_W{1'b0}}),
      .side_w_strb  ({`JV_AXI_STRB_W{1'b0}}),
      .side_w_last  (1'b0),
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

  // Consume LOAD output until SEARCH exists, so LOAD runs until its six source slots are full
  jv_src u_src (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pic_width            (pic_width),
      .pic_ten_bit          (pic_ten_bit),
      .pic_src_luma         (pic_src_luma),
      .pic_src_chroma       (pic_src_chroma),
      .pic_src_luma_stride  (pic_src_luma_stride),
      .pic_src_chroma_stride(pic_src_chroma_stride),
      .ctu_valid            (ctu_valid),
      .ctu_ready            (ctu_ready),
      .ctu_desc             (ctu_desc),
      .out_valid            (load_out_valid),
      .out_ready            (1'b1),
      .out_desc             (load_out_desc),
      .out_slot             (load_out_slot),
      .src_release          (1'b0),
      .src_cons_valid       (src_cons_valid),
      .src_cons_slot        (src_cons_slot),
      .src_ar_valid         (src_ar_valid),
      .src_ar_ready         (src_ar_ready),
      .src_ar_addr          (src_ar_addr),
      .src_ar_len           (src_ar_len),
      .src_r_valid          (src_r_valid),
      .src_r_data           (src_r_data),
      .src_r_last           (src_r_last),
      .src_r_error          (src_r_error),
      .rd_en                (4'd0),
      .rd_slot              (12'd0),
      .rd_plane             (8'd0),
      .rd_block_x           (12'd0),
      .rd_block_y           (12'd0),
      .rd_data              (src_rd_data),
      .nb_en                (4'd0),
      .nb_slot              (12'd0),
      .nb_line              (12'd0),
      .nb_group             (20'd0),
      .nb_data              (src_nb_data),
      .stat_valid           (load_stat_valid),
      .stat_cycles          (load_stat_cycles),
      .aborting             (abort_units),
      .idle                 (src_idle)
  );

endmodule
