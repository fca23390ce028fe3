// Control register file

`include "jv_defs.vh"

module jv_ctl_regs #(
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
    output wire [              31:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr,
    output wire                      irq,

    // Command push
    output wire cmd_push,
    input  wire cmd_accept,
    output wire abort_request,

    // Status
    input wire                       status_busy,
    input wire                       status_aborting,
    input wire                       status_ref_valid,
    input wire                       status_forced_intra,
    input wire [                2:0] status_queue_level,
    input wire [`JV_PIC_INDEX_W-1:0] status_pic_index,
    input wire [               31:0] pic_done_count,
    input wire [               15:0] ctu_done_count,

    // Events
    input wire                  frame_done,
    input wire                  abort_done,
    input wire                  axi_err_valid,
    input wire                  axi_err_write,
    input wire [`JV_ADDR_W-1:0] axi_err_addr,
    input wire                  stream_err_line,
    input wire                  stream_err_sof,
    input wire                  bits_err,

    // Stage statistics
    input wire [                  `JV_STAGES-1:0] stat_valid,
    input wire [`JV_STAGES*`JV_CYCLE_COUNT_W-1:0] stat_cycles,
    input wire                                    md_passes_valid,
    input wire [                            29:0] md_passes,

    // Configuration registers
    output wire [        11:0] md_budget,
    output wire [`JV_QP_W-1:0] rc_qp_min,
    output wire [`JV_QP_W-1:0] rc_qp_max,
    output wire [         3:0] rc_qp_step,

    // Frame registers
    output wire [   `JV_DIM_W-1:0] frame_width,
    output wire [   `JV_DIM_W-1:0] frame_height,
    output wire                    frame_inter,
    output wire                    frame_ten_bit,
    output wire                    frame_ref_complete,
    output wire                    frame_refresh,
    output wire                    frame_rate_control,
    output wire [             5:0] frame_refresh_column,
    output wire [             3:0] frame_refresh_width,
    output wire [    `JV_QP_W-1:0] frame_qp,
    output wire [            31:0] frame_bits,
    output wire [  `JV_ADDR_W-1:0] frame_src_luma,
    output wire [  `JV_ADDR_W-1:0] frame_src_chroma,
    output wire [  `JV_ADDR_W-1:0] frame_ref_luma,
    output wire [  `JV_ADDR_W-1:0] frame_ref_chroma,
    output wire [  `JV_ADDR_W-1:0] frame_rec_luma,
    output wire [  `JV_ADDR_W-1:0] frame_rec_chroma,
    output wire [  `JV_ADDR_W-1:0] frame_side,
    output wire [`JV_STRIDE_W-1:0] frame_src_luma_stride,
    output wire [`JV_STRIDE_W-1:0] frame_src_chroma_stride,
    output wire [`JV_STRIDE_W-1:0] frame_ref_luma_stride,
    output wire [`JV_STRIDE_W-1:0] frame_ref_chroma_stride,
    output wire [`JV_STRIDE_W-1:0] frame_rec_luma_stride,
    output wire [`JV_STRIDE_W-1:0] frame_rec_chroma_stride
);

  localparam CW = `JV_CYCLE_COUNT_W;
  localparam [2:0] STAGE_COUNT = `JV_STAGES;

  // Register selects
  localparam [5:0] SEL_NONE = 6'd0;
  localparam [5:0] SEL_ID = 6'd1;
  localparam [5:0] SEL_BUILD = 6'd2;
  localparam [5:0] SEL_CTRL = 6'd3;
  localparam [5:0] SEL_STATUS = 6'd4;
  localparam [5:0] SEL_IRQ_STATUS = 6'd5;
  localparam [5:0] SEL_IRQ_ENABLE = 6'd6;
  localparam [5:0] SEL_ERR_CAUSE = 6'd7;
  localparam [5:0] SEL_ERR_ADDR_LO = 6'd8;
  localparam [5:0] SEL_ERR_ADDR_HI = 6'd9;
  localparam [5:0] SEL_MD_BUDGET = 6'd10;
  localparam [5:0] SEL_RC_LIMITS = 6'd11;
  localparam [5:0] SEL_PIC_SIZE = 6'd12;
  localparam [5:0] SEL_PIC_CTRL = 6'd13;
  localparam [5:0] SEL_PIC_QP = 6'd14;
  localparam [5:0] SEL_PIC_BITS = 6'd15;
  localparam [5:0] SEL_SRC_LUMA_LO = 6'd16;
  localparam [5:0] SEL_SRC_LUMA_HI = 6'd17;
  localparam [5:0] SEL_SRC_CHROMA_LO = 6'd18;
  localparam [5:0] SEL_SRC_CHROMA_HI = 6'd19;
  localparam [5:0] SEL_REF_LUMA_LO = 6'd20;
  localparam [5:0] SEL_REF_LUMA_HI = 6'd21;
  localparam [5:0] SEL_REF_CHROMA_LO = 6'd22;
  localparam [5:0] SEL_REF_CHROMA_HI = 6'd23;
  localparam [5:0] SEL_REC_LUMA_LO = 6'd24;
  localparam [5:0] SEL_REC_LUMA_HI = 6'd25;
  localparam [5:0] SEL_REC_CHROMA_LO = 6'd26;
  localparam [5:0] SEL_REC_CHROMA_HI = 6'd27;
  localparam [5:0] SEL_SIDE_LO = 6'd28;
  localparam [5:0] SEL_SIDE_HI = 6'd29;
  localparam [5:0] SEL_SRC_STRIDE = 6'd30;
  localparam [5:0] SEL_REF_STRIDE = 6'd31;
  localparam [5:0] SEL_REC_STRIDE = 6'd32;
  localparam [5:0] SEL_CMD = 6'd33;
  localparam [5:0] SEL_STAGE_LAST = 6'd34;
  localparam [5:0] SEL_STAGE_MAX = 6'd35;
  localparam [5:0] SEL_MD_PASSES = 6'd36;
  localparam [5:0] SEL_PIC_DONE = 6'd37;
  localparam [5:0] SEL_CTU_DONE = 6'd38;

  localparam [11:0] MD_BUDGET_RESET = `JV_MD_BUDGET_MAX;
  localparam [19:0] RC_LIMITS_RESET = 20'h23374;

  integer stage;

  // Read-only words
  reg [31:0] build_value;
  reg [31:0] status_value;

  always @(*) begin
    build_value                        = 32'd0;
    build_value[`JV_BUILD_STREAM]      = (STREAM_BUILD != 0);
    build_value[`JV_BUILD_QUEUE_DEPTH] = 8'd`JV_QUEUE_DEPTH;

    status_value                          = 32'd0;
    status_value[`JV_STATUS_BUSY]         = status_busy;
    status_value[`JV_STATUS_ABORTING]     = status_aborting;
    status_value[`JV_STATUS_REF_VALID]    = status_ref_valid;
    status_value[`JV_STATUS_FORCED_INTRA] = status_forced_intra;
    status_value[`JV_STATUS_QUEUE_LEVEL]  = status_queue_level;
    status_value[`JV_STATUS_PIC_INDEX]    = status_pic_index;
  end

  // APB access state
  reg ready_reg;
  reg [5:0] select_reg;
  reg error_reg;
  reg push_reg;
  reg [31:0] rdata_reg;

  // Global registers
  reg [2:0] irq_status_reg;
  reg [2:0] irq_status_next;
  reg [2:0] irq_enable_reg;
  reg [4:0] err_cause_reg;
  reg [4:0] err_cause_next;
  reg [`JV_ADDR_W-1:0] err_addr_reg;

  // Configuration registers
  reg [11:0] md_budget_reg;
  reg [19:0] rc_limits_reg;

  // Frame registers
  reg [27:0] pic_size_reg;
  reg [27:0] pic_ctrl_reg;
  reg [`JV_QP_W-1:0] pic_qp_reg;
  reg [31:0] pic_bits_reg;
  reg [`JV_ADDR_W-1:0] src_luma_reg;
  reg [`JV_ADDR_W-1:0] src_chroma_reg;
  reg [`JV_ADDR_W-1:0] ref_luma_reg;
  reg [`JV_ADDR_W-1:0] ref_chroma_reg;
  reg [`JV_ADDR_W-1:0] rec_luma_reg;
  reg [`JV_ADDR_W-1:0] rec_chroma_reg;
  reg [`JV_ADDR_W-1:0] side_reg;
  reg [31:0] src_stride_reg;
  reg [31:0] ref_stride_reg;
  reg [31:0] rec_stride_reg;

  // Status registers
  reg [CW-1:0] stage_last_reg[0:`JV_STAGES-1];
  reg [CW-1:0] stage_max_reg[0:`JV_STAGES-1];
  reg [29:0] md_passes_reg;

  // Decode and read mux
  reg [5:0] decode_select;
  reg [2:0] decode_stage;
  reg [31:0] read_value;
  reg decode_error;

  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable && ready_reg && rst_n;
  wire write = access && s_apb_pwrite && !error_reg;

  wire write_ctrl = write && select_reg == SEL_CTRL;
  wire write_irq_status = write && select_reg == SEL_IRQ_STATUS;
  wire write_err_cause = write && select_reg == SEL_ERR_CAUSE;
  wire stats_clear = write_ctrl && s_apb_pwdata[`JV_CTRL_STATS_CLEAR];

  wire error_event = axi_err_valid || stream_err_line || stream_err_sof || bits_err;

  // Decode the address
  always @(*) begin
    decode_select = SEL_NONE;
    decode_stage  = 3'd0;
    case (s_apb_paddr)
      `JV_REG_ID:             decode_select = SEL_ID;
      `JV_REG_BUILD:          decode_select = SEL_BUILD;
      `JV_REG_CTRL:           decode_select = SEL_CTRL;
      `JV_REG_STATUS:         decode_select = SEL_STATUS;
      `JV_REG_IRQ_STATUS:     decode_select = SEL_IRQ_STATUS;
      `JV_REG_IRQ_ENABLE:     decode_select = SEL_IRQ_ENABLE;
      `JV_REG_ERR_CAUSE:      decode_select = SEL_ERR_CAUSE;
      `JV_REG_ERR_ADDR_LO:    decode_select = SEL_ERR_ADDR_LO;
      `JV_REG_ERR_ADDR_HI:    decode_select = SEL_ERR_ADDR_HI;
      `JV_REG_MD_BUDGET:      decode_select = SEL_MD_BUDGET;
      `JV_REG_RC_LIMITS:      decode_select = SEL_RC_LIMITS;
      `JV_REG_PIC_SIZE:       decode_select = SEL_PIC_SIZE;
      `JV_REG_PIC_CTRL:       decode_select = SEL_PIC_CTRL;
      `JV_REG_PIC_QP:         decode_select = SEL_PIC_QP;
      `JV_REG_PIC_BITS:       decode_select = SEL_PIC_BITS;
      `JV_REG_SRC_LUMA_LO:    decode_select = SEL_SRC_LUMA_LO;
      `JV_REG_SRC_LUMA_HI:    decode_select = SEL_SRC_LUMA_HI;
      `JV_REG_SRC_CHROMA_LO:  decode_select = SEL_SRC_CHROMA_LO;
      `JV_REG_SRC_CHROMA_HI:  decode_select = SEL_SRC_CHROMA_HI;
      `JV_REG_REF_LUMA_LO:    decode_select = SEL_REF_LUMA_LO;
      `JV_REG_REF_LUMA_HI:    decode_select = SEL_REF_LUMA_HI;
      `JV_REG_REF_CHROMA_LO:  decode_select = SEL_REF_CHROMA_LO;
      `JV_REG_REF_CHROMA_HI:  decode_select = SEL_REF_CHROMA_HI;
      `JV_REG_REC_LUMA_LO:    decode_select = SEL_REC_LUMA_LO;
      `JV_REG_REC_LUMA_HI:    decode_select = SEL_REC_LUMA_HI;
      `JV_REG_REC_CHROMA_LO:  decode_select = SEL_REC_CHROMA_LO;
      `JV_REG_REC_CHROMA_HI:  decode_select = SEL_REC_CHROMA_HI;
      `JV_REG_SIDE_LO:        decode_select = SEL_SIDE_LO;
      `JV_REG_SIDE_HI:        decode_select = SEL_SIDE_HI;
      `JV_REG_SRC_STRIDE:     decode_select = SEL_SRC_STRIDE;
      `JV_REG_REF_STRIDE:     decode_select = SEL_REF_STRIDE;
      `JV_REG_REC_STRIDE:     decode_select = SEL_REC_STRIDE;
      `JV_REG_CMD:            decode_select = SEL_CMD;
      `JV_REG_MD_PASSES:      decode_select = SEL_MD_PASSES;
      `JV_REG_PIC_DONE_COUNT: decode_select = SEL_PIC_DONE;
      `JV_REG_CTU_DONE_COUNT: decode_select = SEL_CTU_DONE;
      default: begin
        if (s_apb_paddr[11:5] == 7'h06 && s_apb_paddr[1:0] == 2'b00 && s_apb_paddr[4:2] < STAGE_COUNT) begin
          decode_select = SEL_STAGE_LAST;
          decode_stage  = s_apb_paddr[4:2];
        end
        if (s_apb_paddr[11:5] == 7'h07 && s_apb_paddr[1:0] == 2'b00 && s_apb_paddr[4:2] < STAGE_COUNT) begin
          decode_select = SEL_STAGE_MAX;
          decode_stage  = s_apb_paddr[4:2];
        end
      end
    endcase
  end

  // Select the read value
  always @(*) begin
    read_value = 32'd0;
    case (decode_select)
      SEL_ID: read_value = `JV_ID_VALUE;
      SEL_BUILD: read_value = build_value;
      SEL_CTRL: read_value = {31'd0, status_aborting};
      SEL_STATUS: read_value = status_value;
      SEL_IRQ_STATUS: read_value = {29'd0, irq_status_reg};
      SEL_IRQ_ENABLE: read_value = {29'd0, irq_enable_reg};
      SEL_ERR_CAUSE: read_value = {27'd0, err_cause_reg};
      SEL_ERR_ADDR_LO: read_value = err_addr_reg[31:0];
      SEL_ERR_ADDR_HI: read_value = {24'd0, err_addr_reg[39:32]};
      SEL_MD_BUDGET: read_value = {20'd0, md_budget_reg};
      SEL_RC_LIMITS: read_value = {12'd0, rc_limits_reg};
      SEL_PIC_SIZE: read_value = {4'd0, pic_size_reg};
      SEL_PIC_CTRL: read_value = {4'd0, pic_ctrl_reg};
      SEL_PIC_QP: read_value = {25'd0, pic_qp_reg};
      SEL_PIC_BITS: read_value = pic_bits_reg;
      SEL_SRC_LUMA_LO: read_value = src_luma_reg[31:0];
      SEL_SRC_LUMA_HI: read_value = {24'd0, src_luma_reg[39:32]};
      SEL_SRC_CHROMA_LO: read_value = src_chroma_reg[31:0];
      SEL_SRC_CHROMA_HI: read_value = {24'd0, src_chroma_reg[39:32]};
      SEL_REF_LUMA_LO: read_value = ref_luma_reg[31:0];
      SEL_REF_LUMA_HI: read_value = {24'd0, ref_luma_reg[39:32]};
      SEL_REF_CHROMA_LO: read_value = ref_chroma_reg[31:0];
      SEL_REF_CHROMA_HI: read_value = {24'd0, ref_chroma_reg[39:32]};
      SEL_REC_LUMA_LO: read_value = rec_luma_reg[31:0];
      SEL_REC_LUMA_HI: read_value = {24'd0, rec_luma_reg[39:32]};
      SEL_REC_CHROMA_LO: read_value = rec_chroma_reg[31:0];
      SEL_REC_CHROMA_HI: read_value = {24'd0, rec_chroma_reg[39:32]};
      SEL_SIDE_LO: read_value = side_reg[31:0];
      SEL_SIDE_HI: read_value = {24'd0, side_reg[39:32]};
      SEL_SRC_STRIDE: read_value = src_stride_reg;
      SEL_REF_STRIDE: read_value = ref_stride_reg;
      SEL_REC_STRIDE: read_value = rec_stride_reg;
      SEL_STAGE_LAST: read_value = {{(32 - CW) {1'b0}}, stage_last_reg[decode_stage]};
      SEL_STAGE_MAX: read_value = {{(32 - CW) {1'b0}}, stage_max_reg[decode_stage]};
      SEL_MD_PASSES: read_value = {2'd0, md_passes_reg};
      SEL_PIC_DONE: read_value = pic_done_count;
      SEL_CTU_DONE: read_value = {16'd0, ctu_done_count};
      default: read_value = 32'd0;
    endcase
  end

  // Flag accesses answered with PSLVERR
  always @(*) begin
    decode_error = 1'b0;
    if (decode_select == SEL_NONE) begin
      decode_error = 1'b1;
    end
    if (s_apb_pwrite && s_apb_pstrb != 4'b1111) begin
      decode_error = 1'b1;
    end
    if (s_apb_pwrite && decode_select == SEL_MD_BUDGET &&
        (s_apb_pwdata < `JV_MD_BUDGET_MIN || s_apb_pwdata > `JV_MD_BUDGET_MAX)) begin
      decode_error = 1'b1;
    end
  end

  // Capture the setup phase
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg  <= 1'b0;
      select_reg <= SEL_NONE;
      error_reg  <= 1'b0;
      push_reg   <= 1'b0;
      rdata_reg  <= 32'd0;
    end else begin
      ready_reg <= 1'b1;
      if (setup) begin
        select_reg <= decode_select;
        error_reg  <= decode_error;
        push_reg   <= s_apb_pwrite && !decode_error && decode_select == SEL_CMD && s_apb_pwdata[`JV_CMD_PUSH];
        rdata_reg  <= (s_apb_pwrite || decode_error) ? 32'd0 : read_value;
      end
    end
  end

  assign cmd_push      = access && push_reg;
  assign abort_request = write_ctrl && s_apb_pwdata[`JV_CTRL_ABORT] && !status_aborting;

  assign s_apb_pready  = ready_reg && rst_n;
  assign s_apb_prdata  = access ? rdata_reg : 32'd0;
  assign s_apb_pslverr = access && (error_reg || (push_reg && !cmd_accept));

  // Write the configuration and frame registers
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg <= 3'd0;
      md_budget_reg  <= MD_BUDGET_RESET;
      rc_limits_reg  <= RC_LIMITS_RESET;
      pic_size_reg   <= 28'd0;
      pic_ctrl_reg   <= 28'd0;
      pic_qp_reg     <= {`JV_QP_W{1'b0}};
      pic_bits_reg   <= 32'd0;
      src_luma_reg   <= {`JV_ADDR_W{1'b0}};
      src_chroma_reg <= {`JV_ADDR_W{1'b0}};
      ref_luma_reg   <= {`JV_ADDR_W{1'b0}};
      ref_chroma_reg <= {`JV_ADDR_W{1'b0}};
      rec_luma_reg   <= {`JV_ADDR_W{1'b0}};
      rec_chroma_reg <= {`JV_ADDR_W{1'b0}};
      side_reg       <= {`JV_ADDR_W{1'b0}};
      src_stride_reg <= 32'd0;
      ref_stride_reg <= 32'd0;
      rec_stride_reg <= 32'd0;
    end else if (write) begin
      case (select_reg)
        SEL_IRQ_ENABLE:    irq_enable_reg <= s_apb_pwdata[2:0];
        SEL_MD_BUDGET:     md_budget_reg <= s_apb_pwdata[`JV_MD_BUDGET_CYCLES];
        SEL_RC_LIMITS:     rc_limits_reg <= s_apb_pwdata[19:0] & 20'hF7F7F;
        SEL_PIC_SIZE:      pic_size_reg <= s_apb_pwdata[27:0] & 28'hFFF0FFF;
        SEL_PIC_CTRL:      pic_ctrl_reg <= s_apb_pwdata[27:0] & 28'hF3F001F;
        SEL_PIC_QP:        pic_qp_reg <= s_apb_pwdata[`JV_QP_W-1:0];
        SEL_PIC_BITS:      pic_bits_reg <= s_apb_pwdata;
        SEL_SRC_LUMA_LO:   src_luma_reg[31:0] <= s_apb_pwdata;
        SEL_SRC_LUMA_HI:   src_luma_reg[39:32] <= s_apb_pwdata[7:0];
        SEL_SRC_CHROMA_LO: src_chroma_reg[31:0] <= s_apb_pwdata;
        SEL_SRC_CHROMA_HI: src_chroma_reg[39:32] <= s_apb_pwdata[7:0];
        SEL_REF_LUMA_LO:   ref_luma_reg[31:0] <= s_apb_pwdata;
        SEL_REF_LUMA_HI:   ref_luma_reg[39:32] <= s_apb_pwdata[7:0];
        SEL_REF_CHROMA_LO: ref_chroma_reg[31:0] <= s_apb_pwdata;
        SEL_REF_CHROMA_HI: ref_chroma_reg[39:32] <= s_apb_pwdata[7:0];
        SEL_REC_LUMA_LO:   rec_luma_reg[31:0] <= s_apb_pwdata;
        SEL_REC_LUMA_HI:   rec_luma_reg[39:32] <= s_apb_pwdata[7:0];
        SEL_REC_CHROMA_LO: rec_chroma_reg[31:0] <= s_apb_pwdata;
        SEL_REC_CHROMA_HI: rec_chroma_reg[39:32] <= s_apb_pwdata[7:0];
        SEL_SIDE_LO:       side_reg[31:0] <= s_apb_pwdata;
        SEL_SIDE_HI:       side_reg[39:32] <= s_apb_pwdata[7:0];
        SEL_SRC_STRIDE:    src_stride_reg <= s_apb_pwdata;
        SEL_REF_STRIDE:    ref_stride_reg <= s_apb_pwdata;
        SEL_REC_STRIDE:    rec_stride_reg <= s_apb_pwdata;
        default: begin
        end
      endcase
    end
  end

  // Update the interrupt and error status, a hardware set wins over a clear
  always @(*) begin
    irq_status_next = irq_status_reg;
    err_cause_next  = err_cause_reg;

    if (write_irq_status) begin
      irq_status_next = irq_status_next & ~s_apb_pwdata[2:0];
    end
    if (write_err_cause) begin
      err_cause_next = err_cause_next & ~s_apb_pwdata[4:0];
    end

    if (axi_err_valid && !axi_err_write) begin
      err_cause_next[`JV_ERR_AXI_READ] = 1'b1;
    end
    if (axi_err_valid && axi_err_write) begin
      err_cause_next[`JV_ERR_AXI_WRITE] = 1'b1;
    end
    if (stream_err_line) begin
      err_cause_next[`JV_ERR_LINE_LENGTH] = 1'b1;
    end
    if (stream_err_sof) begin
      err_cause_next[`JV_ERR_EARLY_SOF] = 1'b1;
    end
    if (bits_err) begin
      err_cause_next[`JV_ERR_BITS] = 1'b1;
    end

    if (frame_done) begin
      irq_status_next[`JV_IRQ_FRAME_DONE] = 1'b1;
    end
    if (error_event) begin
      irq_status_next[`JV_IRQ_ERROR] = 1'b1;
    end
    if (abort_done) begin
      irq_status_next[`JV_IRQ_ABORT_DONE] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= 3'd0;
      err_cause_reg  <= 5'd0;
      err_addr_reg   <= {`JV_ADDR_W{1'b0}};
    end else begin
      irq_status_reg <= irq_status_next;
      err_cause_reg  <= err_cause_next;

      // Load the first error address, zero for an error without one
      if (error_event && err_cause_reg == 5'd0) begin
        err_addr_reg <= axi_err_valid ? axi_err_addr : {`JV_ADDR_W{1'b0}};
      end
    end
  end

  assign irq = rst_n && (irq_status_reg & irq_enable_reg) != 3'd0;

  // Keep the stage statistics
  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < `JV_STAGES; stage = stage + 1) begin
        stage_last_reg[stage] <= {CW{1'b0}};
        stage_max_reg[stage]  <= {CW{1'b0}};
      end
      md_passes_reg <= 30'd0;
    end else begin
      for (stage = 0; stage < `JV_STAGES; stage = stage + 1) begin
        if (stat_valid[stage]) begin
          stage_last_reg[stage] <= stat_cycles[stage*CW+:CW];
        end
        if (stats_clear) begin
          stage_max_reg[stage] <= stat_valid[stage] ? stat_cycles[stage*CW+:CW] : {CW{1'b0}};
        end else if (stat_valid[stage] && stat_cycles[stage*CW+:CW] > stage_max_reg[stage]) begin
          stage_max_reg[stage] <= stat_cycles[stage*CW+:CW];
        end
      end
      if (md_passes_valid) begin
        md_passes_reg <= md_passes;
      end
    end
  end

  // Drive the register fields
  assign md_budget               = md_budget_reg;
  assign rc_qp_min               = rc_limits_reg[`JV_RC_LIMITS_QP_MIN];
  assign rc_qp_max               = rc_limits_reg[`JV_RC_LIMITS_QP_MAX];
  assign rc_qp_step              = rc_limits_reg[`JV_RC_LIMITS_QP_STEP];

  assign frame_width             = pic_size_reg[`JV_PIC_SIZE_WIDTH];
  assign frame_height            = pic_size_reg[`JV_PIC_SIZE_HEIGHT];
  assign frame_inter             = pic_ctrl_reg[`JV_PIC_CTRL_TYPE];
  assign frame_ten_bit           = pic_ctrl_reg[`JV_PIC_CTRL_TEN_BIT];
  assign frame_ref_complete      = pic_ctrl_reg[`JV_PIC_CTRL_REF_COMPLETE];
  assign frame_refresh           = pic_ctrl_reg[`JV_PIC_CTRL_REFRESH];
  assign frame_rate_control      = pic_ctrl_reg[`JV_PIC_CTRL_RATE_CONTROL];
  assign frame_refresh_column    = pic_ctrl_reg[`JV_PIC_CTRL_REF_COLUMN];
  assign frame_refresh_width     = pic_ctrl_reg[`JV_PIC_CTRL_REF_WIDTH];
  assign frame_qp                = pic_qp_reg;
  assign frame_bits              = pic_bits_reg;
  assign frame_src_luma          = src_luma_reg;
  assign frame_src_chroma        = src_chroma_reg;
  assign frame_ref_luma          = ref_luma_reg;
  assign frame_ref_chroma        = ref_chroma_reg;
  assign frame_rec_luma          = rec_luma_reg;
  assign frame_rec_chroma        = rec_chroma_reg;
  assign frame_side              = side_reg;
  assign frame_src_luma_stride   = src_stride_reg[`JV_STRIDE_LUMA];
  assign frame_src_chroma_stride = src_stride_reg[`JV_STRIDE_CHROMA];
  assign frame_ref_luma_stride   = ref_stride_reg[`JV_STRIDE_LUMA];
  assign frame_ref_chroma_stride = ref_stride_reg[`JV_STRIDE_CHROMA];
  assign frame_rec_luma_stride   = rec_stride_reg[`JV_STRIDE_LUMA];
  assign frame_rec_chroma_stride = rec_stride_reg[`JV_STRIDE_CHROMA];

endmodule
