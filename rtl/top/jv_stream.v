// Stream build top level

`include "jv_defs.vh"

module jv_stream #(
    parameter MAX_WIDTH = `JV_MAX_WIDTH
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

    // Source lines
    input  wire                       s_axis_tvalid,
    output wire                       s_axis_tready,
    input  wire [`JV_AXIS_DATA_W-1:0] s_axis_tdata,
    input  wire [                0:0] s_axis_tuser,
    input  wire                       s_axis_tlast
);

  // Picture parameters and CTU issue
  wire [`JV_DIM_W-1:0] pic_width;
  wire pic_ten_bit;
  wire [`JV_ADDR_W-1:0] pic_src_luma;
  wire [`JV_ADDR_W-1:0] pic_src_chroma;
  wire [`JV_STRIDE_W-1:0] pic_src_luma_stride;
  wire [`JV_STRIDE_W-1:0] pic_src_chroma_stride;
  wire [`JV_DIM_W-1:0] stream_width;
  wire [`JV_DIM_W-1:0] stream_height;
  wire stream_ten_bit;
  wire stream_sof;
  wire stream_err_line;
  wire stream_err_sof;
  wire ctu_valid;
  wire ctu_ready;
  wire [`JV_DESC_W-1:0] ctu_desc;
  wire abort_units;
  wire src_idle;
  wire load_stat_valid;
  wire [`JV_CYCLE_COUNT_W-1:0] load_stat_cycles;

  // Source reads, which this build does not make
  wire src_ar_ready;
  wire src_r_valid;
  wire [`JV_AXI_DATA_W-1:0] src_r_data;
  wire src_r_last;
  wire src_r_error;

  // Loaded CTUs and slot reads
  wire loaded_valid;
  wire loaded_ready;
  wire [`JV_DESC_W-1:0] loaded_desc;
  wire [2:0] load_src_slot;
  wire src_release;
  wire [3:0] src_rd_en;
  wire [11:0] src_rd_slot;
  wire [7:0] src_rd_plane;
  wire [11:0] src_rd_block_x;
  wire [11:0] src_rd_block_y;
  wire [2559:0] src_rd_data;
  wire [3:0] src_nb_en;
  wire [11:0] src_nb_slot;
  wire [11:0] src_nb_line;
  wire [19:0] src_nb_group;
  wire [319:0] src_nb_data;
  wire [2:0] src_cons_slot;
  wire src_cons_valid;

  // Leave the frame build's source port idle and the slot consumer open
  wire unused = &{
    1'b0,
    pic_width,
    pic_ten_bit,
    pic_src_luma,
    pic_src_chroma,
    pic_src_luma_stride,
    pic_src_chroma_stride,
    src_ar_ready,
    src_r_valid,
    src_r_data,
    src_r_last,
    src_r_error,
    src_cons_valid,
    src_cons_slot
  };

  jv_core #(
      .STREAM_BUILD(1)
  ) u_core (
      .clk                  (clk),
      .rst_n                (rst_n),
      .irq                  (irq),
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
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awlock         (m_axi_awlock),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_awqos          (m_axi_awqos),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arlock         (m_axi_arlock),
      .m_axi_arcache        (m_axi_arcache),
      .m_axi_arprot         (m_axi_arprot),
      .m_axi_arqos          (m_axi_arqos),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .m_se_tvalid          (m_se_tvalid),
      .m_se_tready          (m_se_tready),
      .m_se_tdata           (m_se_tdata),
      .m_se_tuser           (m_se_tuser),
      .m_se_tlast           (m_se_tlast),
      .s_bits_tvalid        (s_bits_tvalid),
      .s_bits_tready        (s_bits_tready),
      .s_bits_tdata         (s_bits_tdata),
      .m_done_tvalid        (m_done_tvalid),
      .m_done_tready        (m_done_tready),
      .m_done_tdata         (m_done_tdata),
      .s_ref_tvalid         (s_ref_tvalid),
      .s_ref_tready         (s_ref_tready),
      .s_ref_tdata          (s_ref_tdata),
      .pic_width            (pic_width),
      .pic_ten_bit          (pic_ten_bit),
      .pic_src_luma         (pic_src_luma),
      .pic_src_chroma       (pic_src_chroma),
      .pic_src_luma_stride  (pic_src_luma_stride),
      .pic_src_chroma_stride(pic_src_chroma_stride),
      .stream_sof           (stream_sof),
      .stream_width         (stream_width),
      .stream_height        (stream_height),
      .stream_ten_bit       (stream_ten_bit),
      .stream_err_line      (stream_err_line),
      .stream_err_sof       (stream_err_sof),
      .ctu_valid            (ctu_valid),
      .ctu_ready            (ctu_ready),
      .ctu_desc             (ctu_desc),
      .abort_units          (abort_units),
      .src_idle             (src_idle),
      .load_stat_valid      (load_stat_valid),
      .load_stat_cycles     (load_stat_cycles),
      .src_ar_valid         (1'b0),
      .src_ar_ready         (src_ar_ready),
      .src_ar_addr          ({`JV_ADDR_W{1'b0}}),
      .src_ar_len           (4'd0),
      .src_r_valid          (src_r_valid),
      .src_r_data           (src_r_data),
      .src_r_last           (src_r_last),
      .src_r_error          (src_r_error),
      .loaded_valid         (loaded_valid),
      .loaded_ready         (loaded_ready),
      .loaded_desc          (loaded_desc),
      .load_src_slot        (load_src_slot),
      .src_release          (src_release),
      .src_rd_en            (src_rd_en),
      .src_rd_slot          (src_rd_slot),
      .src_rd_plane         (src_rd_plane),
      .src_rd_block_x       (src_rd_block_x),
      .src_rd_block_y       (src_rd_block_y),
      .src_rd_data          (src_rd_data),
      .src_nb_en            (src_nb_en),
      .src_nb_slot          (src_nb_slot),
      .src_nb_line          (src_nb_line),
      .src_nb_group         (src_nb_group),
      .src_nb_data          (src_nb_data)
  );

  // LOAD
  jv_stream_src #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_src (
      .clk           (clk),
      .rst_n         (rst_n),
      .stream_width  (stream_width),
      .stream_height (stream_height),
      .stream_ten_bit(stream_ten_bit),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tlast  (s_axis_tlast),
      .ctu_valid     (ctu_valid),
      .ctu_ready     (ctu_ready),
      .ctu_desc      (ctu_desc),
      .out_valid     (loaded_valid),
      .out_ready     (loaded_ready),
      .out_desc      (loaded_desc),
      .out_slot      (load_src_slot),
      .src_release   (src_release),
      .src_cons_valid(src_cons_valid),
      .src_cons_slot (src_cons_slot),
      .rd_en         (src_rd_en),
      .rd_slot       (src_rd_slot),
      .rd_plane      (src_rd_plane),
      .rd_block_x    (src_rd_block_x),
      .rd_block_y    (src_rd_block_y),
      .rd_data       (src_rd_data),
      .nb_en         (src_nb_en),
      .nb_slot       (src_nb_slot),
      .nb_line       (src_nb_line),
      .nb_group      (src_nb_group),
      .nb_data       (src_nb_data),
      .stat_valid    (load_stat_valid),
      .stat_cycles   (load_stat_cycles),
      .picture_start (stream_sof),
      .err_line      (stream_err_line),
      .err_sof       (stream_err_sof),
      .aborting      (abort_units),
      .idle          (src_idle)
  );

endmodule
