// Done record merge

`include "jv_defs.vh"

module jv_ctl_done (
    input wire clk,
    input wire rst_n,

    // CTU records from RECON
    input  wire                       rec_done_valid,
    output wire                       rec_done_ready,
    input  wire [`JV_DONE_DATA_W-1:0] rec_done_data,

    // Abort record request
    input  wire                       abort_record,
    input  wire [`JV_PIC_INDEX_W-1:0] abort_pic,
    output wire                       abort_record_sent,

    // Done port
    output wire                       m_done_tvalid,
    input  wire                       m_done_tready,
    output wire [`JV_DONE_DATA_W-1:0] m_done_tdata,

    // Sent record
    output wire                       sent,
    output wire [`JV_DONE_DATA_W-1:0] sent_data,
    output wire                       empty
);

  reg valid_reg;
  reg [`JV_DONE_DATA_W-1:0] data_reg;
  reg is_abort_reg;
  reg abort_loaded_reg;
  reg [`JV_DONE_DATA_W-1:0] abort_data;

  wire out_valid = valid_reg && rst_n;
  wire transfer = out_valid && m_done_tready;
  wire out_free = !valid_reg || m_done_tready;

  // RECON records go first, the abort record only once RECON has none
  wire take_rec = rec_done_valid && out_free;
  wire take_abort = abort_record && !abort_loaded_reg && !rec_done_valid && out_free;

  // Build the abort record
  always @(*) begin
    abort_data = {`JV_DONE_DATA_W{1'b0}};
    abort_data[`JV_DONE_PIC] = abort_pic;
    abort_data[`JV_DONE_ABORT] = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg        <= 1'b0;
      data_reg         <= {`JV_DONE_DATA_W{1'b0}};
      is_abort_reg     <= 1'b0;
      abort_loaded_reg <= 1'b0;
    end else begin
      if (take_rec) begin
        valid_reg    <= 1'b1;
        data_reg     <= rec_done_data;
        is_abort_reg <= 1'b0;
      end else if (take_abort) begin
        valid_reg    <= 1'b1;
        data_reg     <= abort_data;
        is_abort_reg <= 1'b1;
      end else if (transfer) begin
        valid_reg <= 1'b0;
      end

      if (take_abort) begin
        abort_loaded_reg <= 1'b1;
      end else if (transfer && is_abort_reg) begin
        abort_loaded_reg <= 1'b0;
      end
    end
  end

  assign rec_done_ready    = out_free && rst_n;
  assign m_done_tvalid     = out_valid;
  assign m_done_tdata      = data_reg;
  assign abort_record_sent = transfer && is_abort_reg;
  assign sent              = transfer;
  assign sent_data         = data_reg;
  assign empty             = !valid_reg;

endmodule
