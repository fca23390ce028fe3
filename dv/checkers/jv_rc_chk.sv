// Syntax packer checker

`include "jv_defs.vh"

module jv_rc_chk (
    input wire clk,
    input wire rst_n,
    input wire abort,
    input wire idle,

    input wire                     pic_start,
    input wire                     se_valid,
    input wire                     se_ready,
    input wire                     se_abort_valid,
    input wire                     se_abort_ready,

    input wire                     m_se_tvalid,
    input wire                     m_se_tready,
    input wire [`JV_SE_DATA_W-1:0] m_se_tdata,
    input wire [`JV_SE_TYPE_W-1:0] m_se_tuser,
    input wire                     m_se_tlast
);

  // Packet state on the output
  logic in_packet;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
    end else if (m_se_tvalid && m_se_tready) begin
      in_packet <= !m_se_tlast;
    end
  end

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_se_tvalid && !m_se_tready
      |=> m_se_tvalid && $stable(m_se_tdata) && $stable(m_se_tuser) && $stable(m_se_tlast))
  else $error("jv_rc: record changed before it was taken");
  a_type_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_se_tvalid |-> m_se_tuser <= `JV_SE_PIC_END)
  else $error("jv_rc: record type %0d", m_se_tuser);
  a_picture_alone :
  assert property (@(posedge clk) disable iff (!rst_n) m_se_tvalid && m_se_tuser == `JV_SE_PIC_START
      |-> m_se_tlast && !in_packet)
  else $error("jv_rc: PIC_START not alone in its packet");
  a_end_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_se_tvalid && m_se_tuser == `JV_SE_PIC_END |-> m_se_tlast)
  else $error("jv_rc: PIC_END without tlast");
  a_end_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_se_tvalid && m_se_tuser == `JV_SE_PIC_END && !m_se_tdata[8] |-> !in_packet)
  else $error("jv_rc: PIC_END inside a CTU packet");
  a_abort_end :
  assert property (@(posedge clk) disable iff (!rst_n) se_abort_ready |-> se_abort_valid && m_se_tvalid
      && m_se_tready && m_se_tuser == `JV_SE_PIC_END && m_se_tdata[8])
  else $error("jv_rc: se_abort_ready without the abort PIC_END");
  a_abort_drop :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> se_ready)
  else $error("jv_rc: RECON stalled during an abort");
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !m_se_tvalid)
  else $error("jv_rc: idle while a record is presented");
  a_reset :
  assert property (@(posedge clk) !rst_n |-> !m_se_tvalid && !se_ready)
  else $error("jv_rc: valid or ready high in reset");

  wire unused = &{1'b0, pic_start, se_valid};

endmodule
