// Picture sequencing and CTU issue

`include "jv_defs.vh"

module jv_ctl_seq (
    input wire clk,
    input wire rst_n,

    // Command queue
    input  wire queue_empty,
    output wire queue_pop,
    output wire queue_clear,

    // Oldest command
    input wire [   `JV_DIM_W-1:0] cmd_width,
    input wire [   `JV_DIM_W-1:0] cmd_height,
    input wire                    cmd_inter,
    input wire                    cmd_ten_bit,
    input wire                    cmd_ref_complete,
    input wire                    cmd_refresh,
    input wire                    cmd_rate_control,
    input wire [             5:0] cmd_refresh_column,
    input wire [             3:0] cmd_refresh_width,
    input wire [    `JV_QP_W-1:0] cmd_qp,
    input wire [            31:0] cmd_bits,
    input wire [  `JV_ADDR_W-1:0] cmd_src_luma,
    input wire [  `JV_ADDR_W-1:0] cmd_src_chroma,
    input wire [  `JV_ADDR_W-1:0] cmd_ref_luma,
    input wire [  `JV_ADDR_W-1:0] cmd_ref_chroma,
    input wire [  `JV_ADDR_W-1:0] cmd_rec_luma,
    input wire [  `JV_ADDR_W-1:0] cmd_rec_chroma,
    input wire [  `JV_ADDR_W-1:0] cmd_side,
    input wire [`JV_STRIDE_W-1:0] cmd_src_luma_stride,
    input wire [`JV_STRIDE_W-1:0] cmd_src_chroma_stride,
    input wire [`JV_STRIDE_W-1:0] cmd_ref_luma_stride,
    input wire [`JV_STRIDE_W-1:0] cmd_ref_chroma_stride,
    input wire [`JV_STRIDE_W-1:0] cmd_rec_luma_stride,
    input wire [`JV_STRIDE_W-1:0] cmd_rec_chroma_stride,

    // Configuration registers
    input wire [        11:0] md_budget,
    input wire [`JV_QP_W-1:0] rc_qp_min,
    input wire [`JV_QP_W-1:0] rc_qp_max,
    input wire [         3:0] rc_qp_step,

    // Abort
    input  wire abort_request,
    input  wire units_idle,
    output wire abort_units,

    // Done records
    input  wire                       done_sent,
    input  wire                       done_sent_last,
    input  wire                       done_sent_abort,
    input  wire [`JV_PIC_INDEX_W-1:0] done_sent_pic,
    output wire                       abort_record,
    input  wire                       abort_record_sent,

    // Syntax port
    input  wire                       se_pic_end,
    input  wire [`JV_PIC_INDEX_W-1:0] se_pic_end_pic,
    output wire                       se_abort_valid,
    input  wire                       se_abort_ready,

    // CTU issue
    output wire                  ctu_valid,
    input  wire                  ctu_ready,
    output wire [`JV_DESC_W-1:0] ctu_desc,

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

    // Status and events
    output wire        busy,
    output wire        aborting,
    output wire        ref_valid,
    output wire        frame_done,
    output wire        abort_done,
    output wire [31:0] pic_done_count,
    output wire [15:0] ctu_done_count
);

  localparam [1:0] ABORT_IDLE = 2'd0;
  localparam [1:0] ABORT_DRAIN = 2'd1;
  localparam [1:0] ABORT_RECORD = 2'd2;

  localparam [`JV_QP_W-1:0] QP_MAX = 7'sd51;
  localparam [`JV_QP_W-1:0] QP_MIN_8 = 7'sd0;
  localparam [`JV_QP_W-1:0] QP_MIN_10 = -7'sd12;

  localparam CW = `JV_CTU_COL_W;
  localparam RW = `JV_CTU_ROW_W;
  localparam AW = `JV_CTU_ADDR_W;

  // Picture state
  reg running_reg;
  reg issue_reg;
  reg end_seen_reg;
  reg last_done_reg;
  reg start_reg;
  reg [`JV_PIC_INDEX_W-1:0] next_index_reg;
  reg ref_valid_reg;
  reg [`JV_DIM_W-1:0] ref_width_reg;
  reg [`JV_DIM_W-1:0] ref_height_reg;
  reg ref_ten_bit_reg;
  reg [31:0] pic_done_count_reg;
  reg [15:0] ctu_done_count_reg;

  // Abort state
  reg [1:0] abort_state_reg;
  reg settle_reg;
  reg record_done_reg;
  reg se_abort_reg;

  // CTU position
  reg [CW-1:0] column_reg;
  reg [RW-1:0] row_reg;
  reg [AW-1:0] address_reg;

  // Picture parameters
  reg [`JV_DIM_W-1:0] width_reg;
  reg [`JV_DIM_W-1:0] height_reg;
  reg ten_bit_reg;
  reg inter_reg;
  reg forced_intra_reg;
  reg [`JV_PIC_INDEX_W-1:0] index_reg;
  reg [7:0] intra_distance_reg;
  reg [`JV_QP_W-1:0] qp_reg;
  reg [11:0] md_budget_reg;
  reg [`JV_QP_W-1:0] qp_min_reg;
  reg [`JV_QP_W-1:0] qp_max_reg;
  reg [3:0] qp_step_reg;
  reg rate_control_reg;
  reg [31:0] bits_reg;
  reg ref_complete_reg;
  reg refresh_reg;
  reg [5:0] refresh_column_reg;
  reg [3:0] refresh_width_reg;
  reg [`JV_ADDR_W-1:0] src_luma_reg;
  reg [`JV_ADDR_W-1:0] src_chroma_reg;
  reg [`JV_ADDR_W-1:0] ref_luma_reg;
  reg [`JV_ADDR_W-1:0] ref_chroma_reg;
  reg [`JV_ADDR_W-1:0] rec_luma_reg;
  reg [`JV_ADDR_W-1:0] rec_chroma_reg;
  reg [`JV_ADDR_W-1:0] side_reg;
  reg [`JV_STRIDE_W-1:0] src_luma_stride_reg;
  reg [`JV_STRIDE_W-1:0] src_chroma_stride_reg;
  reg [`JV_STRIDE_W-1:0] ref_luma_stride_reg;
  reg [`JV_STRIDE_W-1:0] ref_chroma_stride_reg;
  reg [`JV_STRIDE_W-1:0] rec_luma_stride_reg;
  reg [`JV_STRIDE_W-1:0] rec_chroma_stride_reg;

  reg [`JV_QP_W-1:0] clip_min;
  reg [`JV_QP_W-1:0] clip_max;
  reg [`JV_DESC_W-1:0] descriptor;

  wire abort_idle = abort_state_reg == ABORT_IDLE;

  // Pop a command once the previous picture is complete
  wire pop = !running_reg && !queue_empty && abort_idle && !abort_request;

  // Apply the forcing rule
  wire same_geometry = cmd_width == ref_width_reg && cmd_height == ref_height_reg &&
                       cmd_ten_bit == ref_ten_bit_reg;
  wire forced = cmd_inter && !(ref_valid_reg && same_geometry);
  wire start_inter = cmd_inter && !forced;

  // Clip the rate-control limits to the bit depth's range
  wire [`JV_QP_W-1:0] qp_low = cmd_ten_bit ? QP_MIN_10 : QP_MIN_8;

  always @(*) begin
    clip_min = rc_qp_min;
    if ($signed(rc_qp_min) < $signed(qp_low)) begin
      clip_min = qp_low;
    end else if ($signed(rc_qp_min) > $signed(QP_MAX)) begin
      clip_min = QP_MAX;
    end
    clip_max = rc_qp_max;
    if ($signed(rc_qp_max) < $signed(qp_low)) begin
      clip_max = qp_low;
    end else if ($signed(rc_qp_max) > $signed(QP_MAX)) begin
      clip_max = QP_MAX;
    end
  end

  // Find the CTU geometry
  wire [`JV_DIM_W-1:0] width_m1 = width_reg - 1'b1;
  wire [`JV_DIM_W-1:0] height_m1 = height_reg - 1'b1;
  wire [CW-1:0] columns_m1 = width_m1[11:6];
  wire [RW-1:0] rows_m1 = height_m1[11:6];
  wire last_column = column_reg == columns_m1;
  wire last_row = row_reg == rows_m1;
  wire last_ctu = last_column && last_row;
  wire [6:0] ctu_width = last_column ? {1'b0, width_m1[5:0]} + 1'b1 : 7'd64;
  wire [6:0] ctu_height = last_row ? {1'b0, height_m1[5:0]} + 1'b1 : 7'd64;

  wire [6:0] refresh_end = {1'b0, refresh_column_reg} + {3'd0, refresh_width_reg};
  wire       in_refresh  = inter_reg && refresh_reg && column_reg >= refresh_column_reg &&
                           {1'b0, column_reg} < refresh_end;

  // Build the descriptor
  always @(*) begin
    descriptor                     = {`JV_DESC_W{1'b0}};
    descriptor[`JV_DESC_ADDR]      = address_reg;
    descriptor[`JV_DESC_COL]       = column_reg;
    descriptor[`JV_DESC_ROW]       = row_reg;
    descriptor[`JV_DESC_QP]        = qp_reg;
    descriptor[`JV_DESC_WIDTH]     = ctu_width;
    descriptor[`JV_DESC_HEIGHT]    = ctu_height;
    descriptor[`JV_DESC_PIC]       = index_reg;
    descriptor[`JV_DESC_FIRST]     = address_reg == {AW{1'b0}};
    descriptor[`JV_DESC_LAST]      = last_ctu;
    descriptor[`JV_DESC_INTRA]     = !inter_reg || in_refresh;
    descriptor[`JV_DESC_REFRESH]   = in_refresh;
    descriptor[`JV_DESC_ROW_FIRST] = column_reg == {CW{1'b0}};
    descriptor[`JV_DESC_ROW_LAST]  = last_column;
  end

  wire issue_fire = issue_reg && abort_idle && ctu_ready;

  // Detect the end of the picture on both ports
  wire last_done_event = done_sent && done_sent_last && !done_sent_abort &&
                         done_sent_pic == index_reg;
  wire end_event = se_pic_end && se_pic_end_pic == index_reg;
  wire last_done_now = last_done_reg || last_done_event;
  wire end_now = end_seen_reg || end_event;
  wire complete = running_reg && !issue_reg && abort_idle && last_done_now && end_now;

  // Run the abort sequence
  wire abort_start = abort_request && abort_idle;
  wire drain_done = abort_state_reg == ABORT_DRAIN && settle_reg && units_idle;
  wire record_now = record_done_reg || abort_record_sent;
  wire se_now = !se_abort_reg || se_abort_ready;
  wire finish = abort_state_reg == ABORT_RECORD && record_now && se_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_state_reg <= ABORT_IDLE;
      settle_reg      <= 1'b0;
      record_done_reg <= 1'b0;
      se_abort_reg    <= 1'b0;
    end else begin
      case (abort_state_reg)
        ABORT_IDLE: begin
          if (abort_start) begin
            abort_state_reg <= ABORT_DRAIN;
            settle_reg      <= 1'b0;
          end
        end
        ABORT_DRAIN: begin
          settle_reg <= 1'b1;
          if (drain_done) begin
            abort_state_reg <= ABORT_RECORD;
            record_done_reg <= 1'b0;
            se_abort_reg    <= running_reg && !end_now;
          end
        end
        ABORT_RECORD: begin
          if (abort_record_sent) begin
            record_done_reg <= 1'b1;
          end
          if (se_abort_reg && se_abort_ready) begin
            se_abort_reg <= 1'b0;
          end
          if (finish) begin
            abort_state_reg <= ABORT_IDLE;
          end
        end
        default: begin
          abort_state_reg <= ABORT_IDLE;
        end
      endcase
    end
  end

  // Sequence the pictures
  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg        <= 1'b0;
      issue_reg          <= 1'b0;
      end_seen_reg       <= 1'b0;
      last_done_reg      <= 1'b0;
      start_reg          <= 1'b0;
      next_index_reg     <= {`JV_PIC_INDEX_W{1'b0}};
      ref_valid_reg      <= 1'b0;
      ref_width_reg      <= {`JV_DIM_W{1'b0}};
      ref_height_reg     <= {`JV_DIM_W{1'b0}};
      ref_ten_bit_reg    <= 1'b0;
      pic_done_count_reg <= 32'd0;
      ctu_done_count_reg <= 16'd0;
      column_reg         <= {CW{1'b0}};
      row_reg            <= {RW{1'b0}};
      address_reg        <= {AW{1'b0}};
    end else begin
      start_reg <= pop;

      if (pop) begin
        running_reg        <= 1'b1;
        issue_reg          <= 1'b1;
        end_seen_reg       <= 1'b0;
        last_done_reg      <= 1'b0;
        next_index_reg     <= next_index_reg + 1'b1;
        ctu_done_count_reg <= 16'd0;
        column_reg         <= {CW{1'b0}};
        row_reg            <= {RW{1'b0}};
        address_reg        <= {AW{1'b0}};
      end else begin
        if (last_done_event) begin
          last_done_reg <= 1'b1;
        end
        if (end_event) begin
          end_seen_reg <= 1'b1;
        end
        if (done_sent && !done_sent_abort) begin
          ctu_done_count_reg <= ctu_done_count_reg + 1'b1;
        end
      end

      // Step through the CTUs in raster order
      if (issue_fire) begin
        address_reg <= address_reg + 1'b1;
        if (last_column) begin
          column_reg <= {CW{1'b0}};
          row_reg    <= row_reg + 1'b1;
        end else begin
          column_reg <= column_reg + 1'b1;
        end
        if (last_ctu) begin
          issue_reg <= 1'b0;
        end
      end

      if (complete) begin
        running_reg        <= 1'b0;
        ref_valid_reg      <= 1'b1;
        ref_width_reg      <= width_reg;
        ref_height_reg     <= height_reg;
        ref_ten_bit_reg    <= ten_bit_reg;
        pic_done_count_reg <= pic_done_count_reg + 1'b1;
      end

      if (abort_start) begin
        issue_reg <= 1'b0;
      end
      if (finish) begin
        running_reg   <= 1'b0;
        issue_reg     <= 1'b0;
        ref_valid_reg <= 1'b0;
      end
    end
  end

  // Latch the picture parameters
  always @(posedge clk) begin
    if (!rst_n) begin
      width_reg             <= {`JV_DIM_W{1'b0}};
      height_reg            <= {`JV_DIM_W{1'b0}};
      ten_bit_reg           <= 1'b0;
      inter_reg             <= 1'b0;
      forced_intra_reg      <= 1'b0;
      index_reg             <= {`JV_PIC_INDEX_W{1'b0}};
      intra_distance_reg    <= 8'd0;
      qp_reg                <= {`JV_QP_W{1'b0}};
      md_budget_reg         <= 12'd0;
      qp_min_reg            <= {`JV_QP_W{1'b0}};
      qp_max_reg            <= {`JV_QP_W{1'b0}};
      qp_step_reg           <= 4'd0;
      rate_control_reg      <= 1'b0;
      bits_reg              <= 32'd0;
      ref_complete_reg      <= 1'b0;
      refresh_reg           <= 1'b0;
      refresh_column_reg    <= 6'd0;
      refresh_width_reg     <= 4'd0;
      src_luma_reg          <= {`JV_ADDR_W{1'b0}};
      src_chroma_reg        <= {`JV_ADDR_W{1'b0}};
      ref_luma_reg          <= {`JV_ADDR_W{1'b0}};
      ref_chroma_reg        <= {`JV_ADDR_W{1'b0}};
      rec_luma_reg          <= {`JV_ADDR_W{1'b0}};
      rec_chroma_reg        <= {`JV_ADDR_W{1'b0}};
      side_reg              <= {`JV_ADDR_W{1'b0}};
      src_luma_stride_reg   <= {`JV_STRIDE_W{1'b0}};
      src_chroma_stride_reg <= {`JV_STRIDE_W{1'b0}};
      ref_luma_stride_reg   <= {`JV_STRIDE_W{1'b0}};
      ref_chroma_stride_reg <= {`JV_STRIDE_W{1'b0}};
      rec_luma_stride_reg   <= {`JV_STRIDE_W{1'b0}};
      rec_chroma_stride_reg <= {`JV_STRIDE_W{1'b0}};
    end else if (pop) begin
      width_reg <= cmd_width;
      height_reg <= cmd_height;
      ten_bit_reg <= cmd_ten_bit;
      inter_reg <= start_inter;
      forced_intra_reg <= forced;
      index_reg <= next_index_reg;
      intra_distance_reg    <= !start_inter ? 8'd0 :
                               intra_distance_reg == 8'hFF ? 8'hFF : intra_distance_reg + 1'b1;
      qp_reg <= cmd_qp;
      md_budget_reg <= md_budget;
      qp_min_reg <= clip_min;
      qp_max_reg <= clip_max;
      qp_step_reg <= rc_qp_step;
      rate_control_reg <= cmd_rate_control;
      bits_reg <= cmd_bits;
      ref_complete_reg <= cmd_ref_complete;
      refresh_reg <= cmd_refresh;
      refresh_column_reg <= cmd_refresh_column;
      refresh_width_reg <= cmd_refresh_width;
      src_luma_reg <= cmd_src_luma;
      src_chroma_reg <= cmd_src_chroma;
      ref_luma_reg <= cmd_ref_luma;
      ref_chroma_reg <= cmd_ref_chroma;
      rec_luma_reg <= cmd_rec_luma;
      rec_chroma_reg <= cmd_rec_chroma;
      side_reg <= cmd_side;
      src_luma_stride_reg <= cmd_src_luma_stride;
      src_chroma_stride_reg <= cmd_src_chroma_stride;
      ref_luma_stride_reg <= cmd_ref_luma_stride;
      ref_chroma_stride_reg <= cmd_ref_chroma_stride;
      rec_luma_stride_reg <= cmd_rec_luma_stride;
      rec_chroma_stride_reg <= cmd_rec_chroma_stride;
    end
  end

  assign queue_pop             = pop;
  assign queue_clear           = finish;

  assign abort_units           = abort_state_reg == ABORT_DRAIN;
  assign abort_record          = abort_state_reg == ABORT_RECORD && !record_done_reg;
  assign se_abort_valid        = abort_state_reg == ABORT_RECORD && se_abort_reg && rst_n;

  assign ctu_valid             = issue_reg && abort_idle && rst_n;
  assign ctu_desc              = descriptor;

  assign pic_start             = start_reg;
  assign pic_width             = width_reg;
  assign pic_height            = height_reg;
  assign pic_ten_bit           = ten_bit_reg;
  assign pic_inter             = inter_reg;
  assign pic_forced_intra      = forced_intra_reg;
  assign pic_constrained_intra = inter_reg && refresh_reg;
  assign pic_index             = index_reg;
  assign pic_intra_distance    = intra_distance_reg;
  assign pic_qp                = qp_reg;
  assign pic_md_budget         = md_budget_reg;
  assign pic_qp_min            = qp_min_reg;
  assign pic_qp_max            = qp_max_reg;
  assign pic_qp_step           = qp_step_reg;
  assign pic_rate_control      = rate_control_reg;
  assign pic_bits              = bits_reg;
  assign pic_ref_complete      = ref_complete_reg;
  assign pic_refresh           = refresh_reg;
  assign pic_refresh_column    = refresh_column_reg;
  assign pic_refresh_width     = refresh_width_reg;
  assign pic_src_luma          = src_luma_reg;
  assign pic_src_chroma        = src_chroma_reg;
  assign pic_ref_luma          = ref_luma_reg;
  assign pic_ref_chroma        = ref_chroma_reg;
  assign pic_rec_luma          = rec_luma_reg;
  assign pic_rec_chroma        = rec_chroma_reg;
  assign pic_side              = side_reg;
  assign pic_src_luma_stride   = src_luma_stride_reg;
  assign pic_src_chroma_stride = src_chroma_stride_reg;
  assign pic_ref_luma_stride   = ref_luma_stride_reg;
  assign pic_ref_chroma_stride = ref_chroma_stride_reg;
  assign pic_rec_luma_stride   = rec_luma_stride_reg;
  assign pic_rec_chroma_stride = rec_chroma_stride_reg;

  assign busy                  = running_reg;
  assign aborting              = !abort_idle;
  assign ref_valid             = ref_valid_reg;
  assign frame_done            = complete;
  assign abort_done            = finish;
  assign pic_done_count        = pic_done_count_reg;
  assign ctu_done_count        = ctu_done_count_reg;

endmodule
