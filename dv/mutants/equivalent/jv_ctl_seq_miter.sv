// Sequence miter of jv_ctl_seq and a mutant

`include "jv_defs.vh"

module jv_ctl_seq_miter (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       queue_empty,
    input wire       [`JV_DIM_W-1:0] cmd_width,
    input wire       [`JV_DIM_W-1:0] cmd_height,
    input wire                       cmd_inter,
    input wire                       cmd_ten_bit,
    input wire                       cmd_ref_complete,
    input wire                       cmd_refresh,
    input wire                       cmd_rate_control,
    input wire                 [5:0] cmd_refresh_column,
    input wire                 [3:0] cmd_refresh_width,
    input wire        [`JV_QP_W-1:0] cmd_qp,
    input wire                [31:0] cmd_bits,
    input wire      [`JV_ADDR_W-1:0] cmd_src_luma,
    input wire      [`JV_ADDR_W-1:0] cmd_src_chroma,
    input wire      [`JV_ADDR_W-1:0] cmd_ref_luma,
    input wire      [`JV_ADDR_W-1:0] cmd_ref_chroma,
    input wire      [`JV_ADDR_W-1:0] cmd_rec_luma,
    input wire      [`JV_ADDR_W-1:0] cmd_rec_chroma,
    input wire      [`JV_ADDR_W-1:0] cmd_side,
    input wire    [`JV_STRIDE_W-1:0] cmd_src_luma_stride,
    input wire    [`JV_STRIDE_W-1:0] cmd_src_chroma_stride,
    input wire    [`JV_STRIDE_W-1:0] cmd_ref_luma_stride,
    input wire    [`JV_STRIDE_W-1:0] cmd_ref_chroma_stride,
    input wire    [`JV_STRIDE_W-1:0] cmd_rec_luma_stride,
    input wire    [`JV_STRIDE_W-1:0] cmd_rec_chroma_stride,
    input wire                [11:0] md_budget,
    input wire        [`JV_QP_W-1:0] rc_qp_min,
    input wire        [`JV_QP_W-1:0] rc_qp_max,
    input wire                 [3:0] rc_qp_step,
    input wire                       abort_request,
    input wire                       units_idle,
    input wire                       done_sent,
    input wire                       done_sent_last,
    input wire                       done_sent_abort,
    input wire [`JV_PIC_INDEX_W-1:0] done_sent_pic,
    input wire                       abort_record_sent,
    input wire                       se_pic_end,
    input wire [`JV_PIC_INDEX_W-1:0] se_pic_end_pic,
    input wire                       se_abort_ready,
    input wire                       ctu_ready
);

  // Outputs of the design
  wire                       gold_queue_pop;
  wire                       gold_queue_clear;
  wire                       gold_abort_units;
  wire                       gold_abort_record;
  wire                       gold_se_abort_valid;
  wire                       gold_ctu_valid;
  wire      [`JV_DESC_W-1:0] gold_ctu_desc;
  wire                       gold_pic_start;
  wire       [`JV_DIM_W-1:0] gold_pic_width;
  wire       [`JV_DIM_W-1:0] gold_pic_height;
  wire                       gold_pic_ten_bit;
  wire                       gold_pic_inter;
  wire                       gold_pic_forced_intra;
  wire                       gold_pic_constrained_intra;
  wire [`JV_PIC_INDEX_W-1:0] gold_pic_index;
  wire                 [7:0] gold_pic_intra_distance;
  wire        [`JV_QP_W-1:0] gold_pic_qp;
  wire                [11:0] gold_pic_md_budget;
  wire        [`JV_QP_W-1:0] gold_pic_qp_min;
  wire        [`JV_QP_W-1:0] gold_pic_qp_max;
  wire                 [3:0] gold_pic_qp_step;
  wire                       gold_pic_rate_control;
  wire                [31:0] gold_pic_bits;
  wire                       gold_pic_ref_complete;
  wire                       gold_pic_refresh;
  wire                 [5:0] gold_pic_refresh_column;
  wire                 [3:0] gold_pic_refresh_width;
  wire      [`JV_ADDR_W-1:0] gold_pic_src_luma;
  wire      [`JV_ADDR_W-1:0] gold_pic_src_chroma;
  wire      [`JV_ADDR_W-1:0] gold_pic_ref_luma;
  wire      [`JV_ADDR_W-1:0] gold_pic_ref_chroma;
  wire      [`JV_ADDR_W-1:0] gold_pic_rec_luma;
  wire      [`JV_ADDR_W-1:0] gold_pic_rec_chroma;
  wire      [`JV_ADDR_W-1:0] gold_pic_side;
  wire    [`JV_STRIDE_W-1:0] gold_pic_src_luma_stride;
  wire    [`JV_STRIDE_W-1:0] gold_pic_src_chroma_stride;
  wire    [`JV_STRIDE_W-1:0] gold_pic_ref_luma_stride;
  wire    [`JV_STRIDE_W-1:0] gold_pic_ref_chroma_stride;
  wire    [`JV_STRIDE_W-1:0] gold_pic_rec_luma_stride;
  wire    [`JV_STRIDE_W-1:0] gold_pic_rec_chroma_stride;
  wire                       gold_busy;
  wire                       gold_aborting;
  wire                       gold_ref_valid;
  wire                       gold_frame_done;
  wire                       gold_abort_done;
  wire                [31:0] gold_pic_done_count;
  wire                [15:0] gold_ctu_done_count;

  // Outputs of the mutant
  wire                       gate_queue_pop;
  wire                       gate_queue_clear;
  wire                       gate_abort_units;
  wire                       gate_abort_record;
  wire                       gate_se_abort_valid;
  wire                       gate_ctu_valid;
  wire      [`JV_DESC_W-1:0] gate_ctu_desc;
  wire                       gate_pic_start;
  wire       [`JV_DIM_W-1:0] gate_pic_width;
  wire       [`JV_DIM_W-1:0] gate_pic_height;
  wire                       gate_pic_ten_bit;
  wire                       gate_pic_inter;
  wire                       gate_pic_forced_intra;
  wire                       gate_pic_constrained_intra;
  wire [`JV_PIC_INDEX_W-1:0] gate_pic_index;
  wire                 [7:0] gate_pic_intra_distance;
  wire        [`JV_QP_W-1:0] gate_pic_qp;
  wire                [11:0] gate_pic_md_budget;
  wire        [`JV_QP_W-1:0] gate_pic_qp_min;
  wire        [`JV_QP_W-1:0] gate_pic_qp_max;
  wire                 [3:0] gate_pic_qp_step;
  wire                       gate_pic_rate_control;
  wire                [31:0] gate_pic_bits;
  wire                       gate_pic_ref_complete;
  wire                       gate_pic_refresh;
  wire                 [5:0] gate_pic_refresh_column;
  wire                 [3:0] gate_pic_refresh_width;
  wire      [`JV_ADDR_W-1:0] gate_pic_src_luma;
  wire      [`JV_ADDR_W-1:0] gate_pic_src_chroma;
  wire      [`JV_ADDR_W-1:0] gate_pic_ref_luma;
  wire      [`JV_ADDR_W-1:0] gate_pic_ref_chroma;
  wire      [`JV_ADDR_W-1:0] gate_pic_rec_luma;
  wire      [`JV_ADDR_W-1:0] gate_pic_rec_chroma;
  wire      [`JV_ADDR_W-1:0] gate_pic_side;
  wire    [`JV_STRIDE_W-1:0] gate_pic_src_luma_stride;
  wire    [`JV_STRIDE_W-1:0] gate_pic_src_chroma_stride;
  wire    [`JV_STRIDE_W-1:0] gate_pic_ref_luma_stride;
  wire    [`JV_STRIDE_W-1:0] gate_pic_ref_chroma_stride;
  wire    [`JV_STRIDE_W-1:0] gate_pic_rec_luma_stride;
  wire    [`JV_STRIDE_W-1:0] gate_pic_rec_chroma_stride;
  wire                       gate_busy;
  wire                       gate_aborting;
  wire                       gate_ref_valid;
  wire                       gate_frame_done;
  wire                       gate_abort_done;
  wire                [31:0] gate_pic_done_count;
  wire                [15:0] gate_ctu_done_count;

  jv_ctl_seq_gold u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .queue_empty(queue_empty),
      .cmd_width(cmd_width),
      .cmd_height(cmd_height),
      .cmd_inter(cmd_inter),
      .cmd_ten_bit(cmd_ten_bit),
      .cmd_ref_complete(cmd_ref_complete),
      .cmd_refresh(cmd_refresh),
      .cmd_rate_control(cmd_rate_control),
      .cmd_refresh_column(cmd_refresh_column),
      .cmd_refresh_width(cmd_refresh_width),
      .cmd_qp(cmd_qp),
      .cmd_bits(cmd_bits),
      .cmd_src_luma(cmd_src_luma),
      .cmd_src_chroma(cmd_src_chroma),
      .cmd_ref_luma(cmd_ref_luma),
      .cmd_ref_chroma(cmd_ref_chroma),
      .cmd_rec_luma(cmd_rec_luma),
      .cmd_rec_chroma(cmd_rec_chroma),
      .cmd_side(cmd_side),
      .cmd_src_luma_stride(cmd_src_luma_stride),
      .cmd_src_chroma_stride(cmd_src_chroma_stride),
      .cmd_ref_luma_stride(cmd_ref_luma_stride),
      .cmd_ref_chroma_stride(cmd_ref_chroma_stride),
      .cmd_rec_luma_stride(cmd_rec_luma_stride),
      .cmd_rec_chroma_stride(cmd_rec_chroma_stride),
      .md_budget(md_budget),
      .rc_qp_min(rc_qp_min),
      .rc_qp_max(rc_qp_max),
      .rc_qp_step(rc_qp_step),
      .abort_request(abort_request),
      .units_idle(units_idle),
      .done_sent(done_sent),
      .done_sent_last(done_sent_last),
      .done_sent_abort(done_sent_abort),
      .done_sent_pic(done_sent_pic),
      .abort_record_sent(abort_record_sent),
      .se_pic_end(se_pic_end),
      .se_pic_end_pic(se_pic_end_pic),
      .se_abort_ready(se_abort_ready),
      .ctu_ready(ctu_ready),
      .queue_pop(gold_queue_pop),
      .queue_clear(gold_queue_clear),
      .abort_units(gold_abort_units),
      .abort_record(gold_abort_record),
      .se_abort_valid(gold_se_abort_valid),
      .ctu_valid(gold_ctu_valid),
      .ctu_desc(gold_ctu_desc),
      .pic_start(gold_pic_start),
      .pic_width(gold_pic_width),
      .pic_height(gold_pic_height),
      .pic_ten_bit(gold_pic_ten_bit),
      .pic_inter(gold_pic_inter),
      .pic_forced_intra(gold_pic_forced_intra),
      .pic_constrained_intra(gold_pic_constrained_intra),
      .pic_index(gold_pic_index),
      .pic_intra_distance(gold_pic_intra_distance),
      .pic_qp(gold_pic_qp),
      .pic_md_budget(gold_pic_md_budget),
      .pic_qp_min(gold_pic_qp_min),
      .pic_qp_max(gold_pic_qp_max),
      .pic_qp_step(gold_pic_qp_step),
      .pic_rate_control(gold_pic_rate_control),
      .pic_bits(gold_pic_bits),
      .pic_ref_complete(gold_pic_ref_complete),
      .pic_refresh(gold_pic_refresh),
      .pic_refresh_column(gold_pic_refresh_column),
      .pic_refresh_width(gold_pic_refresh_width),
      .pic_src_luma(gold_pic_src_luma),
      .pic_src_chroma(gold_pic_src_chroma),
      .pic_ref_luma(gold_pic_ref_luma),
      .pic_ref_chroma(gold_pic_ref_chroma),
      .pic_rec_luma(gold_pic_rec_luma),
      .pic_rec_chroma(gold_pic_rec_chroma),
      .pic_side(gold_pic_side),
      .pic_src_luma_stride(gold_pic_src_luma_stride),
      .pic_src_chroma_stride(gold_pic_src_chroma_stride),
      .pic_ref_luma_stride(gold_pic_ref_luma_stride),
      .pic_ref_chroma_stride(gold_pic_ref_chroma_stride),
      .pic_rec_luma_stride(gold_pic_rec_luma_stride),
      .pic_rec_chroma_stride(gold_pic_rec_chroma_stride),
      .busy(gold_busy),
      .aborting(gold_aborting),
      .ref_valid(gold_ref_valid),
      .frame_done(gold_frame_done),
      .abort_done(gold_abort_done),
      .pic_done_count(gold_pic_done_count),
      .ctu_done_count(gold_ctu_done_count)
  );

  jv_ctl_seq_gate u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .queue_empty(queue_empty),
      .cmd_width(cmd_width),
      .cmd_height(cmd_height),
      .cmd_inter(cmd_inter),
      .cmd_ten_bit(cmd_ten_bit),
      .cmd_ref_complete(cmd_ref_complete),
      .cmd_refresh(cmd_refresh),
      .cmd_rate_control(cmd_rate_control),
      .cmd_refresh_column(cmd_refresh_column),
      .cmd_refresh_width(cmd_refresh_width),
      .cmd_qp(cmd_qp),
      .cmd_bits(cmd_bits),
      .cmd_src_luma(cmd_src_luma),
      .cmd_src_chroma(cmd_src_chroma),
      .cmd_ref_luma(cmd_ref_luma),
      .cmd_ref_chroma(cmd_ref_chroma),
      .cmd_rec_luma(cmd_rec_luma),
      .cmd_rec_chroma(cmd_rec_chroma),
      .cmd_side(cmd_side),
      .cmd_src_luma_stride(cmd_src_luma_stride),
      .cmd_src_chroma_stride(cmd_src_chroma_stride),
      .cmd_ref_luma_stride(cmd_ref_luma_stride),
      .cmd_ref_chroma_stride(cmd_ref_chroma_stride),
      .cmd_rec_luma_stride(cmd_rec_luma_stride),
      .cmd_rec_chroma_stride(cmd_rec_chroma_stride),
      .md_budget(md_budget),
      .rc_qp_min(rc_qp_min),
      .rc_qp_max(rc_qp_max),
      .rc_qp_step(rc_qp_step),
      .abort_request(abort_request),
      .units_idle(units_idle),
      .done_sent(done_sent),
      .done_sent_last(done_sent_last),
      .done_sent_abort(done_sent_abort),
      .done_sent_pic(done_sent_pic),
      .abort_record_sent(abort_record_sent),
      .se_pic_end(se_pic_end),
      .se_pic_end_pic(se_pic_end_pic),
      .se_abort_ready(se_abort_ready),
      .ctu_ready(ctu_ready),
      .queue_pop(gate_queue_pop),
      .queue_clear(gate_queue_clear),
      .abort_units(gate_abort_units),
      .abort_record(gate_abort_record),
      .se_abort_valid(gate_se_abort_valid),
      .ctu_valid(gate_ctu_valid),
      .ctu_desc(gate_ctu_desc),
      .pic_start(gate_pic_start),
      .pic_width(gate_pic_width),
      .pic_height(gate_pic_height),
      .pic_ten_bit(gate_pic_ten_bit),
      .pic_inter(gate_pic_inter),
      .pic_forced_intra(gate_pic_forced_intra),
      .pic_constrained_intra(gate_pic_constrained_intra),
      .pic_index(gate_pic_index),
      .pic_intra_distance(gate_pic_intra_distance),
      .pic_qp(gate_pic_qp),
      .pic_md_budget(gate_pic_md_budget),
      .pic_qp_min(gate_pic_qp_min),
      .pic_qp_max(gate_pic_qp_max),
      .pic_qp_step(gate_pic_qp_step),
      .pic_rate_control(gate_pic_rate_control),
      .pic_bits(gate_pic_bits),
      .pic_ref_complete(gate_pic_ref_complete),
      .pic_refresh(gate_pic_refresh),
      .pic_refresh_column(gate_pic_refresh_column),
      .pic_refresh_width(gate_pic_refresh_width),
      .pic_src_luma(gate_pic_src_luma),
      .pic_src_chroma(gate_pic_src_chroma),
      .pic_ref_luma(gate_pic_ref_luma),
      .pic_ref_chroma(gate_pic_ref_chroma),
      .pic_rec_luma(gate_pic_rec_luma),
      .pic_rec_chroma(gate_pic_rec_chroma),
      .pic_side(gate_pic_side),
      .pic_src_luma_stride(gate_pic_src_luma_stride),
      .pic_src_chroma_stride(gate_pic_src_chroma_stride),
      .pic_ref_luma_stride(gate_pic_ref_luma_stride),
      .pic_ref_chroma_stride(gate_pic_ref_chroma_stride),
      .pic_rec_luma_stride(gate_pic_rec_luma_stride),
      .pic_rec_chroma_stride(gate_pic_rec_chroma_stride),
      .busy(gate_busy),
      .aborting(gate_aborting),
      .ref_valid(gate_ref_valid),
      .frame_done(gate_frame_done),
      .abort_done(gate_abort_done),
      .pic_done_count(gate_pic_done_count),
      .ctu_done_count(gate_ctu_done_count)
  );

  // Hold reset in the first cycle
  reg first_reg = 1'b1;

  always @(posedge clk) begin
    first_reg <= 1'b0;
  end

  always @(*) begin
    if (first_reg) begin
      assume (!rst_n);
    end
  end

  // Compare every output once reset has been applied
  always @(*) begin
    if (!first_reg) begin
      assert (gold_queue_pop == gate_queue_pop);
      assert (gold_queue_clear == gate_queue_clear);
      assert (gold_abort_units == gate_abort_units);
      assert (gold_abort_record == gate_abort_record);
      assert (gold_se_abort_valid == gate_se_abort_valid);
      assert (gold_ctu_valid == gate_ctu_valid);
      assert (gold_ctu_desc == gate_ctu_desc);
      assert (gold_pic_start == gate_pic_start);
      assert (gold_pic_width == gate_pic_width);
      assert (gold_pic_height == gate_pic_height);
      assert (gold_pic_ten_bit == gate_pic_ten_bit);
      assert (gold_pic_inter == gate_pic_inter);
      assert (gold_pic_forced_intra == gate_pic_forced_intra);
      assert (gold_pic_constrained_intra == gate_pic_constrained_intra);
      assert (gold_pic_index == gate_pic_index);
      assert (gold_pic_intra_distance == gate_pic_intra_distance);
      assert (gold_pic_qp == gate_pic_qp);
      assert (gold_pic_md_budget == gate_pic_md_budget);
      assert (gold_pic_qp_min == gate_pic_qp_min);
      assert (gold_pic_qp_max == gate_pic_qp_max);
      assert (gold_pic_qp_step == gate_pic_qp_step);
      assert (gold_pic_rate_control == gate_pic_rate_control);
      assert (gold_pic_bits == gate_pic_bits);
      assert (gold_pic_ref_complete == gate_pic_ref_complete);
      assert (gold_pic_refresh == gate_pic_refresh);
      assert (gold_pic_refresh_column == gate_pic_refresh_column);
      assert (gold_pic_refresh_width == gate_pic_refresh_width);
      assert (gold_pic_src_luma == gate_pic_src_luma);
      assert (gold_pic_src_chroma == gate_pic_src_chroma);
      assert (gold_pic_ref_luma == gate_pic_ref_luma);
      assert (gold_pic_ref_chroma == gate_pic_ref_chroma);
      assert (gold_pic_rec_luma == gate_pic_rec_luma);
      assert (gold_pic_rec_chroma == gate_pic_rec_chroma);
      assert (gold_pic_side == gate_pic_side);
      assert (gold_pic_src_luma_stride == gate_pic_src_luma_stride);
      assert (gold_pic_src_chroma_stride == gate_pic_src_chroma_stride);
      assert (gold_pic_ref_luma_stride == gate_pic_ref_luma_stride);
      assert (gold_pic_ref_chroma_stride == gate_pic_ref_chroma_stride);
      assert (gold_pic_rec_luma_stride == gate_pic_rec_luma_stride);
      assert (gold_pic_rec_chroma_stride == gate_pic_rec_chroma_stride);
      assert (gold_busy == gate_busy);
      assert (gold_aborting == gate_aborting);
      assert (gold_ref_valid == gate_ref_valid);
      assert (gold_frame_done == gate_frame_done);
      assert (gold_abort_done == gate_abort_done);
      assert (gold_pic_done_count == gate_pic_done_count);
      assert (gold_ctu_done_count == gate_ctu_done_count);
    end
  end

endmodule
