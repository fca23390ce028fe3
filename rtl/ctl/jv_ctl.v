// Control unit

`include "jv_defs.vh"

module jv_ctl #(
    parameter STREAM_BUILD = 0
) (
    input wire clk,
    input wire rst_n,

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
    output wire                      irq,

    // Picture parameters
    output wire                       pic_start,
    output wire [      `JV_DIM_W-1:0] pic_width,
    output wire [      `JV_DIM_W-1:0] pic_height,
    output wire                       pic_ten_bit,
    output wire                       pic_inter,
    output wire                       pic_forced_intra,
    output wire                       pic_constrained_intra,
    output wire [`JV_PIC_INDEX_W-1:0] pic_index,
    output wire [                7:0] pic_intra_distance,
    output wire [       `JV_QP_W-1:0] pic_qp,
    output wire [               11:0] pic_md_budget,
    output wire [       `JV_QP_W-1:0] pic_qp_min,
    output wire [       `JV_QP_W-1:0] pic_qp_max,
    output wire [                3:0] pic_qp_step,
    output wire                       pic_rate_control,
    output wire [               31:0] pic_bits,
    output wire                       pic_ref_complete,
    output wire                       pic_refresh,
    output wire [                5:0] pic_refresh_column,
    output wire [                3:0] pic_refresh_width,
    output wire [     `JV_ADDR_W-1:0] pic_src_luma,
    output wire [     `JV_ADDR_W-1:0] pic_src_chroma,
    output wire [     `JV_ADDR_W-1:0] pic_ref_luma,
    output wire [     `JV_ADDR_W-1:0] pic_ref_chroma,
    output wire [     `JV_ADDR_W-1:0] pic_rec_luma,
    output wire [     `JV_ADDR_W-1:0] pic_rec_chroma,
    output wire [     `JV_ADDR_W-1:0] pic_side,
    output wire [   `JV_STRIDE_W-1:0] pic_src_luma_stride,
    output wire [   `JV_STRIDE_W-1:0] pic_src_chroma_stride,
    output wire [   `JV_STRIDE_W-1:0] pic_ref_luma_stride,
    output wire [   `JV_STRIDE_W-1:0] pic_ref_chroma_stride,
    output wire [   `JV_STRIDE_W-1:0] pic_rec_luma_stride,
    output wire [   `JV_STRIDE_W-1:0] pic_rec_chroma_stride,

    // CTU issue
    output wire                  ctu_valid,
    input  wire                  ctu_ready,
    output wire [`JV_DESC_W-1:0] ctu_desc,

    // Abort
    output wire abort_units,
    input  wire units_idle,

    // Stage statistics
    input wire [                  `JV_STAGES-1:0] stat_valid,
    input wire [`JV_STAGES*`JV_CYCLE_COUNT_W-1:0] stat_cycles,
    input wire                                    md_passes_valid,
    input wire [                            29:0] md_passes,

    // Error reports
    input wire                  axi_err_valid,
    input wire                  axi_err_write,
    input wire [`JV_ADDR_W-1:0] axi_err_addr,
    input wire                  stream_err_line,
    input wire                  stream_err_sof,

    // Geometry of the picture on the stream, and its first beat taken
    input  wire                 stream_sof,
    output wire [`JV_DIM_W-1:0] stream_width,
    output wire [`JV_DIM_W-1:0] stream_height,
    output wire                 stream_ten_bit,

    // CTU done records from RECON
    input  wire                       rec_done_valid,
    output wire                       rec_done_ready,
    input  wire [`JV_DONE_DATA_W-1:0] rec_done_data,

    // Done port
    output wire                       m_done_tvalid,
    input  wire                       m_done_tready,
    output wire [`JV_DONE_DATA_W-1:0] m_done_tdata,

    // Syntax port monitor and abort end record
    input  wire                     se_mon_tvalid,
    input  wire                     se_mon_tready,
    input  wire [`JV_SE_TYPE_W-1:0] se_mon_tuser,
    input  wire [`JV_SE_DATA_W-1:0] se_mon_tdata,
    output wire                     se_abort_valid,
    input  wire                     se_abort_ready,

    // Bit counts
    input  wire                       s_bits_tvalid,
    output wire                       s_bits_tready,
    input  wire [`JV_BITS_DATA_W-1:0] s_bits_tdata,
    output wire                       rc_count_valid,
    output wire [               31:0] rc_count_bits,
    output wire [ `JV_CTU_ADDR_W-1:0] rc_count_addr,
    output wire [`JV_PIC_INDEX_W-1:0] rc_count_pic,

    // Reference progress
    input  wire                      s_ref_tvalid,
    output wire                      s_ref_tready,
    input  wire [`JV_REF_DATA_W-1:0] s_ref_tdata,
    output wire [   `JV_CTU_ROW_W:0] ref_rows,
    output wire                      ref_last
);

  localparam DW = `JV_DIM_W;
  localparam AW = `JV_ADDR_W;
  localparam SW = `JV_STRIDE_W;

  // Frame command entry of the queue
  localparam C_WIDTH             = 0;
  localparam C_HEIGHT            = C_WIDTH + DW;
  localparam C_INTER             = C_HEIGHT + DW;
  localparam C_TEN_BIT           = C_INTER + 1;
  localparam C_REF_COMPLETE      = C_TEN_BIT + 1;
  localparam C_REFRESH           = C_REF_COMPLETE + 1;
  localparam C_RATE_CONTROL      = C_REFRESH + 1;
  localparam C_REFRESH_COLUMN    = C_RATE_CONTROL + 1;
  localparam C_REFRESH_WIDTH     = C_REFRESH_COLUMN + 6;
  localparam C_QP                = C_REFRESH_WIDTH + 4;
  localparam C_BITS              = C_QP + `JV_QP_W;
  localparam C_SRC_LUMA          = C_BITS + 32;
  localparam C_SRC_CHROMA        = C_SRC_LUMA + AW;
  localparam C_REF_LUMA          = C_SRC_CHROMA + AW;
  localparam C_REF_CHROMA        = C_REF_LUMA + AW;
  localparam C_REC_LUMA          = C_REF_CHROMA + AW;
  localparam C_REC_CHROMA        = C_REC_LUMA + AW;
  localparam C_SIDE              = C_REC_CHROMA + AW;
  localparam C_SRC_LUMA_STRIDE   = C_SIDE + AW;
  localparam C_SRC_CHROMA_STRIDE = C_SRC_LUMA_STRIDE + SW;
  localparam C_REF_LUMA_STRIDE   = C_SRC_CHROMA_STRIDE + SW;
  localparam C_REF_CHROMA_STRIDE = C_REF_LUMA_STRIDE + SW;
  localparam C_REC_LUMA_STRIDE   = C_REF_CHROMA_STRIDE + SW;
  localparam C_REC_CHROMA_STRIDE = C_REC_LUMA_STRIDE + SW;
  localparam CMD_W               = C_REC_CHROMA_STRIDE + SW;

  // Frame registers
  wire [DW-1:0] frame_width;
  wire [DW-1:0] frame_height;
  wire frame_inter;
  wire frame_ten_bit;
  wire frame_ref_complete;
  wire frame_refresh;
  wire frame_rate_control;
  wire [5:0] frame_refresh_column;
  wire [3:0] frame_refresh_width;
  wire [`JV_QP_W-1:0] frame_qp;
  wire [31:0] frame_bits;
  wire [AW-1:0] frame_src_luma;
  wire [AW-1:0] frame_src_chroma;
  wire [AW-1:0] frame_ref_luma;
  wire [AW-1:0] frame_ref_chroma;
  wire [AW-1:0] frame_rec_luma;
  wire [AW-1:0] frame_rec_chroma;
  wire [AW-1:0] frame_side;
  wire [SW-1:0] frame_src_luma_stride;
  wire [SW-1:0] frame_src_chroma_stride;
  wire [SW-1:0] frame_ref_luma_stride;
  wire [SW-1:0] frame_ref_chroma_stride;
  wire [SW-1:0] frame_rec_luma_stride;
  wire [SW-1:0] frame_rec_chroma_stride;

  // Oldest queued command
  wire [DW-1:0] cmd_width;
  wire [DW-1:0] cmd_height;
  wire cmd_inter;
  wire cmd_ten_bit;
  wire cmd_ref_complete;
  wire cmd_refresh;
  wire cmd_rate_control;
  wire [5:0] cmd_refresh_column;
  wire [3:0] cmd_refresh_width;
  wire [`JV_QP_W-1:0] cmd_qp;
  wire [31:0] cmd_bits;
  wire [AW-1:0] cmd_src_luma;
  wire [AW-1:0] cmd_src_chroma;
  wire [AW-1:0] cmd_ref_luma;
  wire [AW-1:0] cmd_ref_chroma;
  wire [AW-1:0] cmd_rec_luma;
  wire [AW-1:0] cmd_rec_chroma;
  wire [AW-1:0] cmd_side;
  wire [SW-1:0] cmd_src_luma_stride;
  wire [SW-1:0] cmd_src_chroma_stride;
  wire [SW-1:0] cmd_ref_luma_stride;
  wire [SW-1:0] cmd_ref_chroma_stride;
  wire [SW-1:0] cmd_rec_luma_stride;
  wire [SW-1:0] cmd_rec_chroma_stride;

  wire [CMD_W-1:0] push_data;
  wire [CMD_W-1:0] head_data;
  wire [CMD_W-1:0] next_data;
  wire [CMD_W-1:0] third_data;
  reg  [CMD_W-1:0] stream_data;

  // Control wires
  wire cmd_push;
  wire cmd_valid;
  wire cmd_accept;
  wire abort_request;
  wire queue_pop;
  wire queue_clear;
  wire queue_empty;
  wire queue_full;
  wire [2:0] queue_level;
  wire [11:0] md_budget;
  wire [`JV_QP_W-1:0] rc_qp_min;
  wire [`JV_QP_W-1:0] rc_qp_max;
  wire [3:0] rc_qp_step;
  wire status_busy;
  wire status_aborting;
  wire status_ref_valid;
  wire frame_done;
  wire abort_done;
  wire [31:0] pic_done_count;
  wire [15:0] ctu_done_count;
  wire abort_record;
  wire abort_record_sent;
  wire done_sent;
  wire [`JV_DONE_DATA_W-1:0] done_sent_data;
  wire done_empty;
  wire bits_err;

  // Decode the syntax port
  wire se_fire = se_mon_tvalid && se_mon_tready;
  wire se_ctu_start = se_fire && se_mon_tuser == `JV_SE_CTU_START;
  wire se_pic_end = se_fire && se_mon_tuser == `JV_SE_PIC_END && !se_mon_tdata[`JV_SE_END_ABORT];

  // Mark the monitor bits and the protection type as unused
  wire unused_inputs = &{
    1'b0,
    s_apb_pprot,
    se_mon_tdata,
    stream_data,
    done_sent_data[`JV_DONE_DATA_W-1:`JV_DONE_ERROR],
    done_sent_data[`JV_DONE_ROW],
    done_sent_data[`JV_DONE_COL],
    done_sent_data[`JV_DONE_ADDR]
  };

  // Accept a command only if it is valid and the queue can take it
  assign cmd_accept = cmd_valid && !queue_full && !status_aborting;

  // Pack the command into the queue entry, and unpack the oldest
  assign push_data[C_WIDTH+:DW]             = frame_width;
  assign push_data[C_HEIGHT+:DW]            = frame_height;
  assign push_data[C_INTER]                 = frame_inter;
  assign push_data[C_TEN_BIT]               = frame_ten_bit;
  assign push_data[C_REF_COMPLETE]          = frame_ref_complete;
  assign push_data[C_REFRESH]               = frame_refresh;
  assign push_data[C_RATE_CONTROL]          = frame_rate_control;
  assign push_data[C_REFRESH_COLUMN+:6]     = frame_refresh_column;
  assign push_data[C_REFRESH_WIDTH+:4]      = frame_refresh_width;
  assign push_data[C_QP+:`JV_QP_W]          = frame_qp;
  assign push_data[C_BITS+:32]              = frame_bits;
  assign push_data[C_SRC_LUMA+:AW]          = frame_src_luma;
  assign push_data[C_SRC_CHROMA+:AW]        = frame_src_chroma;
  assign push_data[C_REF_LUMA+:AW]          = frame_ref_luma;
  assign push_data[C_REF_CHROMA+:AW]        = frame_ref_chroma;
  assign push_data[C_REC_LUMA+:AW]          = frame_rec_luma;
  assign push_data[C_REC_CHROMA+:AW]        = frame_rec_chroma;
  assign push_data[C_SIDE+:AW]              = frame_side;
  assign push_data[C_SRC_LUMA_STRIDE+:SW]   = frame_src_luma_stride;
  assign push_data[C_SRC_CHROMA_STRIDE+:SW] = frame_src_chroma_stride;
  assign push_data[C_REF_LUMA_STRIDE+:SW]   = frame_ref_luma_stride;
  assign push_data[C_REF_CHROMA_STRIDE+:SW] = frame_ref_chroma_stride;
  assign push_data[C_REC_LUMA_STRIDE+:SW]   = frame_rec_luma_stride;
  assign push_data[C_REC_CHROMA_STRIDE+:SW] = frame_rec_chroma_stride;

  assign cmd_width             = head_data[C_WIDTH+:DW];
  assign cmd_height            = head_data[C_HEIGHT+:DW];
  assign cmd_inter             = head_data[C_INTER];
  assign cmd_ten_bit           = head_data[C_TEN_BIT];
  assign cmd_ref_complete      = head_data[C_REF_COMPLETE];
  assign cmd_refresh           = head_data[C_REFRESH];
  assign cmd_rate_control      = head_data[C_RATE_CONTROL];
  assign cmd_refresh_column    = head_data[C_REFRESH_COLUMN+:6];
  assign cmd_refresh_width     = head_data[C_REFRESH_WIDTH+:4];
  assign cmd_qp                = head_data[C_QP+:`JV_QP_W];
  assign cmd_bits              = head_data[C_BITS+:32];
  assign cmd_src_luma          = head_data[C_SRC_LUMA+:AW];
  assign cmd_src_chroma        = head_data[C_SRC_CHROMA+:AW];
  assign cmd_ref_luma          = head_data[C_REF_LUMA+:AW];
  assign cmd_ref_chroma        = head_data[C_REF_CHROMA+:AW];
  assign cmd_rec_luma          = head_data[C_REC_LUMA+:AW];
  assign cmd_rec_chroma        = head_data[C_REC_CHROMA+:AW];
  assign cmd_side              = head_data[C_SIDE+:AW];
  assign cmd_src_luma_stride   = head_data[C_SRC_LUMA_STRIDE+:SW];
  assign cmd_src_chroma_stride = head_data[C_SRC_CHROMA_STRIDE+:SW];
  assign cmd_ref_luma_stride   = head_data[C_REF_LUMA_STRIDE+:SW];
  assign cmd_ref_chroma_stride = head_data[C_REF_CHROMA_STRIDE+:SW];
  assign cmd_rec_luma_stride   = head_data[C_REC_LUMA_STRIDE+:SW];
  assign cmd_rec_chroma_stride = head_data[C_REC_CHROMA_STRIDE+:SW];

  jv_ctl_regs #(
      .STREAM_BUILD(STREAM_BUILD)
  ) u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_apb_psel             (s_apb_psel),
      .s_apb_penable          (s_apb_penable),
      .s_apb_pwrite           (s_apb_pwrite),
      .s_apb_paddr            (s_apb_paddr),
      .s_apb_pwdata           (s_apb_pwdata),
      .s_apb_pstrb            (s_apb_pstrb),
      .s_apb_prdata           (s_apb_prdata),
      .s_apb_pready           (s_apb_pready),
      .s_apb_pslverr          (s_apb_pslverr),
      .irq                    (irq),
      .cmd_push               (cmd_push),
      .cmd_accept             (cmd_accept),
      .abort_request          (abort_request),
      .status_busy            (status_busy),
      .status_aborting        (status_aborting),
      .status_ref_valid       (status_ref_valid),
      .status_forced_intra    (pic_forced_intra),
      .status_queue_level     (queue_level),
      .status_pic_index       (pic_index),
      .pic_done_count         (pic_done_count),
      .ctu_done_count         (ctu_done_count),
      .frame_done             (frame_done),
      .abort_done             (abort_done),
      .axi_err_valid          (axi_err_valid),
      .axi_err_write          (axi_err_write),
      .axi_err_addr           (axi_err_addr),
      .stream_err_line        (stream_err_line),
      .stream_err_sof         (stream_err_sof),
      .bits_err               (bits_err),
      .stat_valid             (stat_valid),
      .stat_cycles            (stat_cycles),
      .md_passes_valid        (md_passes_valid),
      .md_passes              (md_passes),
      .md_budget              (md_budget),
      .rc_qp_min              (rc_qp_min),
      .rc_qp_max              (rc_qp_max),
      .rc_qp_step             (rc_qp_step),
      .frame_width            (frame_width),
      .frame_height           (frame_height),
      .frame_inter            (frame_inter),
      .frame_ten_bit          (frame_ten_bit),
      .frame_ref_complete     (frame_ref_complete),
      .frame_refresh          (frame_refresh),
      .frame_rate_control     (frame_rate_control),
      .frame_refresh_column   (frame_refresh_column),
      .frame_refresh_width    (frame_refresh_width),
      .frame_qp               (frame_qp),
      .frame_bits             (frame_bits),
      .frame_src_luma         (frame_src_luma),
      .frame_src_chroma       (frame_src_chroma),
      .frame_ref_luma         (frame_ref_luma),
      .frame_ref_chroma       (frame_ref_chroma),
      .frame_rec_luma         (frame_rec_luma),
      .frame_rec_chroma       (frame_rec_chroma),
      .frame_side             (frame_side),
      .frame_src_luma_stride  (frame_src_luma_stride),
      .frame_src_chroma_stride(frame_src_chroma_stride),
      .frame_ref_luma_stride  (frame_ref_luma_stride),
      .frame_ref_chroma_stride(frame_ref_chroma_stride),
      .frame_rec_luma_stride  (frame_rec_luma_stride),
      .frame_rec_chroma_stride(frame_rec_chroma_stride)
  );

  jv_ctl_check u_check (
      .width            (frame_width),
      .height           (frame_height),
      .inter            (frame_inter),
      .ten_bit          (frame_ten_bit),
      .refresh          (frame_refresh),
      .refresh_column   (frame_refresh_column),
      .refresh_width    (frame_refresh_width),
      .qp               (frame_qp),
      .src_luma_low     (frame_src_luma[4:0]),
      .src_chroma_low   (frame_src_chroma[4:0]),
      .ref_luma_low     (frame_ref_luma[4:0]),
      .ref_chroma_low   (frame_ref_chroma[4:0]),
      .rec_luma_low     (frame_rec_luma[4:0]),
      .rec_chroma_low   (frame_rec_chroma[4:0]),
      .side_low         (frame_side[4:0]),
      .src_luma_stride  (frame_src_luma_stride),
      .src_chroma_stride(frame_src_chroma_stride),
      .ref_luma_stride  (frame_ref_luma_stride),
      .ref_chroma_stride(frame_ref_chroma_stride),
      .rec_luma_stride  (frame_rec_luma_stride),
      .rec_chroma_stride(frame_rec_chroma_stride),
      .valid            (cmd_valid)
  );

  jv_ctl_queue #(
      .WIDTH    (CMD_W),
      .DEPTH    (`JV_QUEUE_DEPTH),
      .POINTER_W(2),
      .LEVEL_W  (3)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cmd_push && cmd_accept),
      .push_data(push_data),
      .pop      (queue_pop),
      .clear    (queue_clear),
      .head_data(head_data),
      .next_data(next_data),
      .third_data(third_data),
      .level    (queue_level),
      .empty    (queue_empty),
      .full     (queue_full)
  );

  jv_ctl_seq u_seq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .queue_empty          (queue_empty),
      .queue_pop            (queue_pop),
      .queue_clear          (queue_clear),
      .cmd_width            (cmd_width),
      .cmd_height           (cmd_height),
      .cmd_inter            (cmd_inter),
      .cmd_ten_bit          (cmd_ten_bit),
      .cmd_ref_complete     (cmd_ref_complete),
      .cmd_refresh          (cmd_refresh),
      .cmd_rate_control     (cmd_rate_control),
      .cmd_refresh_column   (cmd_refresh_column),
      .cmd_refresh_width    (cmd_refresh_width),
      .cmd_qp               (cmd_qp),
      .cmd_bits             (cmd_bits),
      .cmd_src_luma         (cmd_src_luma),
      .cmd_src_chroma       (cmd_src_chroma),
      .cmd_ref_luma         (cmd_ref_luma),
      .cmd_ref_chroma       (cmd_ref_chroma),
      .cmd_rec_luma         (cmd_rec_luma),
      .cmd_rec_chroma       (cmd_rec_chroma),
      .cmd_side             (cmd_side),
      .cmd_src_luma_stride  (cmd_src_luma_stride),
      .cmd_src_chroma_stride(cmd_src_chroma_stride),
      .cmd_ref_luma_stride  (cmd_ref_luma_stride),
      .cmd_ref_chroma_stride(cmd_ref_chroma_stride),
      .cmd_rec_luma_stride  (cmd_rec_luma_stride),
      .cmd_rec_chroma_stride(cmd_rec_chroma_stride),
      .md_budget            (md_budget),
      .rc_qp_min            (rc_qp_min),
      .rc_qp_max            (rc_qp_max),
      .rc_qp_step           (rc_qp_step),
      .abort_request        (abort_request),
      .units_idle           (units_idle && done_empty),
      .abort_units          (abort_units),
      .done_sent            (done_sent),
      .done_sent_last       (done_sent_data[`JV_DONE_LAST]),
      .done_sent_abort      (done_sent_data[`JV_DONE_ABORT]),
      .done_sent_pic        (done_sent_data[`JV_DONE_PIC]),
      .abort_record         (abort_record),
      .abort_record_sent    (abort_record_sent),
      .se_pic_end           (se_pic_end),
      .se_pic_end_pic       (se_mon_tdata[`JV_SE_END_PIC]),
      .se_abort_valid       (se_abort_valid),
      .se_abort_ready       (se_abort_ready),
      .ctu_valid            (ctu_valid),
      .ctu_ready            (ctu_ready),
      .ctu_desc             (ctu_desc),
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
      .busy                 (status_busy),
      .aborting             (status_aborting),
      .ref_valid            (status_ref_valid),
      .frame_done           (frame_done),
      .abort_done           (abort_done),
      .pic_done_count       (pic_done_count),
      .ctu_done_count       (ctu_done_count)
  );

  jv_ctl_done u_done (
      .clk              (clk),
      .rst_n            (rst_n),
      .rec_done_valid   (rec_done_valid),
      .rec_done_ready   (rec_done_ready),
      .rec_done_data    (rec_done_data),
      .abort_record     (abort_record),
      .abort_pic        (pic_index),
      .abort_record_sent(abort_record_sent),
      .m_done_tvalid    (m_done_tvalid),
      .m_done_tready    (m_done_tready),
      .m_done_tdata     (m_done_tdata),
      .sent             (done_sent),
      .sent_data        (done_sent_data),
      .empty            (done_empty)
  );

  // Mark the aborted picture's run at abort_done. BUSY is still high then only if the abort caught a running
  // picture, and pic_index still holds its index.
  jv_ctl_bits u_bits (
      .clk          (clk),
      .rst_n        (rst_n),
      .sent         (se_ctu_start),
      .sent_pic     (se_mon_tdata[`JV_SE_CTU_PIC]),
      .sent_addr    (se_mon_tdata[`JV_SE_CTU_ADDR]),
      .s_bits_tvalid(s_bits_tvalid),
      .s_bits_tready(s_bits_tready),
      .s_bits_tdata (s_bits_tdata),
      .aborted_valid(status_busy),
      .aborted_pic  (pic_index),
      .purge        (abort_done),
      .matched_valid(rc_count_valid),
      .matched_bits (rc_count_bits),
      .matched_addr (rc_count_addr),
      .matched_pic  (rc_count_pic),
      .error        (bits_err)
  );

  // Follow the picture on the stream, which may be the running one or one of the three oldest queued commands
  localparam [1:0] STREAM_RUNNING = 2'd0;
  localparam [1:0] STREAM_HEAD = 2'd1;
  localparam [1:0] STREAM_NEXT = 2'd2;
  localparam [1:0] STREAM_THIRD = 2'd3;

  reg [1:0] stream_lead_reg;

  // Hold at both ends rather than wrap. Neither is passed in use, because only two landed pictures can wait for
  // LOAD, one row-store half each, and a picture cannot end before its own first beat.
  always @(posedge clk) begin
    if (!rst_n || queue_clear) begin
      stream_lead_reg <= STREAM_HEAD;
    end else if (stream_sof && !queue_pop && stream_lead_reg != STREAM_THIRD) begin
      stream_lead_reg <= stream_lead_reg + 2'd1;
    end else if (queue_pop && !stream_sof && stream_lead_reg != STREAM_RUNNING) begin
      stream_lead_reg <= stream_lead_reg - 2'd1;
    end
  end

  // Select the geometry of the picture on the stream
  always @(*) begin
    case (stream_lead_reg)
      STREAM_NEXT:  stream_data = next_data;
      STREAM_THIRD: stream_data = third_data;
      default:      stream_data = head_data;
    endcase
  end

  assign stream_width   = stream_lead_reg == STREAM_RUNNING ? pic_width : stream_data[C_WIDTH+:DW];
  assign stream_height  = stream_lead_reg == STREAM_RUNNING ? pic_height : stream_data[C_HEIGHT+:DW];
  assign stream_ten_bit = stream_lead_reg == STREAM_RUNNING ? pic_ten_bit : stream_data[C_TEN_BIT];

  jv_ctl_refp u_refp (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_ref_tvalid(s_ref_tvalid),
      .s_ref_tready(s_ref_tready),
      .s_ref_tdata (s_ref_tdata),
      .pic_start   (pic_start),
      .pic_index   (pic_index),
      .drop        (abort_done),
      .ref_rows    (ref_rows),
      .ref_last    (ref_last)
  );

endmodule
