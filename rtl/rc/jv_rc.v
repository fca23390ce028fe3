// Syntax packer

`include "jv_defs.vh"

module jv_rc (
    input wire clk,
    input wire rst_n,
    // The port keeps the name of the microarchitecture, a C++ word to Verilator
    // verilator lint_off SYMRSVDWORD
    input wire abort,
    // verilator lint_on SYMRSVDWORD
    output wire idle,

    // Picture parameters
    input wire                       pic_start,
    input wire [      `JV_DIM_W-1:0] pic_width,
    input wire [      `JV_DIM_W-1:0] pic_height,
    input wire                       pic_ten_bit,
    input wire                       pic_inter,
    input wire                       pic_forced_intra,
    input wire                       pic_constrained_intra,
    input wire [`JV_PIC_INDEX_W-1:0] pic_index,
    input wire [       `JV_QP_W-1:0] pic_qp,
    input wire                       pic_refresh,
    input wire [                5:0] pic_refresh_column,
    input wire [                3:0] pic_refresh_width,
    input wire [                7:0] pic_intra_distance,
    input wire [       `JV_QP_W-1:0] pic_qp_min,
    input wire [       `JV_QP_W-1:0] pic_qp_max,
    input wire [                3:0] pic_qp_step,
    input wire                       pic_rate_control,
    input wire [               31:0] pic_bits,

    // CTUs from LOAD and on to SEARCH
    input  wire                  qp_in_valid,
    output wire                  qp_in_ready,
    input  wire [`JV_DESC_W-1:0] qp_in_desc,
    output wire                  qp_out_valid,
    input  wire                  qp_out_ready,
    output wire [`JV_DESC_W-1:0] qp_out_desc,

    // Rate estimates and bit counts
    input wire                       rctu_valid,
    input wire [     `JV_RCTU_W-1:0] rctu_value,
    input wire                       count_valid,
    input wire [               31:0] count_bits,
    input wire [ `JV_CTU_ADDR_W-1:0] count_addr,
    input wire [`JV_PIC_INDEX_W-1:0] count_pic,

    // Records from RECON
    input  wire                     se_valid,
    output wire                     se_ready,
    input  wire [`JV_SE_DATA_W-1:0] se_data,
    input  wire [`JV_SE_TYPE_W-1:0] se_type,
    input  wire                     se_last,

    // Picture-end request of an abort
    input  wire se_abort_valid,
    output wire se_abort_ready,

    // Syntax port
    output wire                     m_se_tvalid,
    input  wire                     m_se_tready,
    output wire [`JV_SE_DATA_W-1:0] m_se_tdata,
    output wire [`JV_SE_TYPE_W-1:0] m_se_tuser,
    output wire                     m_se_tlast
);

  localparam integer FIFO_DEPTH = 64;
  localparam integer RECORD_W = `JV_SE_DATA_W + `JV_SE_TYPE_W + 1;
  localparam integer CTU_LAST_BIT = 43;

  reg start_pending_reg;
  reg end_pending_reg;
  reg last_ctu_reg;
  reg [15:0] packets_reg;
  reg out_valid_reg;
  reg [`JV_SE_DATA_W-1:0] out_data_reg;
  reg [`JV_SE_TYPE_W-1:0] out_type_reg;
  reg out_last_reg;
  reg out_abort_end_reg;

  // Queue the records, dropping them during an abort
  wire fifo_full;
  wire fifo_empty;
  wire head_valid;
  wire [RECORD_W-1:0] head;
  wire fifo_pop;

  jv_rc_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (abort),
      .push      (se_valid && !abort),
      .push_data ({se_data, se_type, se_last}),
      .full      (fifo_full),
      .pop       (fifo_pop),
      .head_valid(head_valid),
      .head_data (head),
      .empty     (fifo_empty)
  );

  wire [`JV_SE_DATA_W-1:0] head_data = head[RECORD_W-1:`JV_SE_TYPE_W+1];
  wire [`JV_SE_TYPE_W-1:0] head_type = head[`JV_SE_TYPE_W:1];
  wire head_last = head[0];

  // Choose the next record: picture start, picture end, abort end, then RECON's records
  wire out_free = !out_valid_reg || m_se_tready;
  wire load_start = out_free && start_pending_reg;
  wire load_end = out_free && !start_pending_reg && end_pending_reg;
  wire load_abort_end = out_free && !start_pending_reg && !end_pending_reg && se_abort_valid &&
                        !out_abort_end_reg;
  assign fifo_pop = out_free && !start_pending_reg && !end_pending_reg && !se_abort_valid && head_valid &&
                    !abort;

  // Follow the CTU packets of the picture
  wire head_ctu_start = head_type == `JV_SE_CTU_START;
  wire head_in_last_ctu = head_ctu_start ? head_data[CTU_LAST_BIT] : last_ctu_reg;
  wire packet_end = fifo_pop && head_last && head_type != `JV_SE_PIC_START && head_type != `JV_SE_PIC_END;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_pending_reg <= 1'b0;
      end_pending_reg   <= 1'b0;
      last_ctu_reg      <= 1'b0;
      packets_reg       <= 16'd0;
    end else begin
      if (load_start) begin
        start_pending_reg <= 1'b0;
      end
      if (load_end || abort) begin
        end_pending_reg <= 1'b0;
      end
      if (fifo_pop && head_ctu_start) begin
        last_ctu_reg <= head_data[CTU_LAST_BIT];
      end
      if (packet_end) begin
        packets_reg <= packets_reg + 1'b1;
        if (head_in_last_ctu && !abort) begin
          end_pending_reg <= 1'b1;
        end
      end
      if (pic_start) begin
        start_pending_reg <= 1'b1;
        end_pending_reg   <= 1'b0;
        last_ctu_reg      <= 1'b0;
        packets_reg       <= 16'd0;
      end
    end
  end

  // Build the picture records
  reg [`JV_SE_DATA_W-1:0] start_record;
  reg [`JV_SE_DATA_W-1:0] end_record;

  always @(*) begin
    start_record        = {`JV_SE_DATA_W{1'b0}};
    start_record[`JV_SE_START_WIDTH]       = pic_width;
    start_record[`JV_SE_START_HEIGHT]      = pic_height;
    start_record[`JV_SE_START_TEN_BIT]     = pic_ten_bit;
    start_record[`JV_SE_START_INTER]       = pic_inter;
    start_record[`JV_SE_START_FORCED]      = pic_forced_intra;
    start_record[`JV_SE_START_CONSTRAINED] = pic_constrained_intra;
    start_record[`JV_SE_START_PIC]         = pic_index;
    start_record[`JV_SE_START_QP]          = pic_qp;
    start_record[`JV_SE_START_REFRESH]     = pic_refresh;
    start_record[`JV_SE_START_REF_COLUMN]  = pic_refresh_column;
    start_record[`JV_SE_START_REF_WIDTH]   = pic_refresh_width;
    start_record[`JV_SE_START_DISTANCE]    = pic_intra_distance;
  end

  always @(*) begin
    end_record       = {`JV_SE_DATA_W{1'b0}};
    end_record[`JV_SE_END_PIC]     = pic_index;
    end_record[`JV_SE_END_ABORT]   = load_abort_end;
    end_record[`JV_SE_END_PACKETS] = packets_reg;
  end

  // Hold the presented record until the sink takes it
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg     <= 1'b0;
      out_abort_end_reg <= 1'b0;
    end else if (load_start || load_end || load_abort_end || fifo_pop) begin
      out_valid_reg     <= 1'b1;
      out_abort_end_reg <= load_abort_end;
    end else if (m_se_tready) begin
      out_valid_reg     <= 1'b0;
      out_abort_end_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_last_reg <= 1'b0;
    end else if (load_start || load_end || load_abort_end) begin
      out_last_reg <= 1'b1;
    end else if (fifo_pop) begin
      out_last_reg <= head_last;
    end
  end

  always @(posedge clk) begin
    if (load_start) begin
      out_data_reg <= start_record;
      out_type_reg <= `JV_SE_PIC_START;
    end else if (load_end || load_abort_end) begin
      out_data_reg <= end_record;
      out_type_reg <= `JV_SE_PIC_END;
    end else if (fifo_pop) begin
      out_data_reg <= head_data;
      out_type_reg <= head_type;
    end
  end

  assign se_ready       = (abort || !fifo_full) && rst_n;
  assign se_abort_ready = out_valid_reg && m_se_tready && out_abort_end_reg;
  assign m_se_tvalid    = out_valid_reg && rst_n;
  assign m_se_tdata     = out_data_reg;
  assign m_se_tuser     = out_type_reg;
  assign m_se_tlast     = out_last_reg;
  assign idle           = !out_valid_reg && fifo_empty && !start_pending_reg && !end_pending_reg;

  // Choose the QP of every CTU before SEARCH
  jv_rc_qp u_qp (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (abort),
      .pic_start       (pic_start),
      .pic_width       (pic_width),
      .pic_height      (pic_height),
      .pic_index       (pic_index),
      .pic_qp          (pic_qp),
      .pic_qp_min      (pic_qp_min),
      .pic_qp_max      (pic_qp_max),
      .pic_qp_step     (pic_qp_step),
      .pic_rate_control(pic_rate_control),
      .pic_bits        (pic_bits),
      .in_valid        (qp_in_valid),
      .in_ready        (qp_in_ready),
      .in_desc         (qp_in_desc),
      .out_valid       (qp_out_valid),
      .out_ready       (qp_out_ready),
      .out_desc        (qp_out_desc),
      .rctu_valid      (rctu_valid),
      .rctu_value      (rctu_value),
      .count_valid     (count_valid),
      .count_bits      (count_bits),
      .count_addr      (count_addr),
      .count_pic       (count_pic)
  );

endmodule
