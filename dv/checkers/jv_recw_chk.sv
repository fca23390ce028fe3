// Recon-out writer checker

`include "jv_defs.vh"

module jv_recw_chk (
    input wire clk,
    input wire rst_n,
    input wire abort,
    input wire idle,

    input wire                      ro_ready,
    input wire                      ro_slot,
    input wire                      ro_wr_en,
    input wire                      ro_side_en,
    input wire                      ro_commit,

    input wire                      rec_aw_valid,
    input wire                      rec_aw_ready,
    input wire [    `JV_ADDR_W-1:0] rec_aw_addr,
    input wire [               3:0] rec_aw_len,
    input wire                      rec_w_valid,
    input wire                      rec_w_ready,
    input wire [`JV_AXI_DATA_W-1:0] rec_w_data,
    input wire [`JV_AXI_STRB_W-1:0] rec_w_strb,
    input wire                      rec_w_last,
    input wire                      rec_b_valid,

    input wire                      side_aw_valid,
    input wire                      side_aw_ready,
    input wire [    `JV_ADDR_W-1:0] side_aw_addr,
    input wire [               3:0] side_aw_len,
    input wire                      side_w_valid,
    input wire                      side_w_ready,
    input wire [`JV_AXI_DATA_W-1:0] side_w_data,
    input wire                      side_w_last,
    input wire                      side_b_valid,

    input wire                       rec_done_valid,
    input wire                       rec_done_ready,
    input wire [`JV_DONE_DATA_W-1:0] rec_done_data
);

  // Bursts granted and not yet answered, and beats owed, per client
  int rec_open;
  int side_open;
  int rec_beats_owed;
  int side_beats_owed;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_open <= 0;
      side_open <= 0;
      rec_beats_owed <= 0;
      side_beats_owed <= 0;
    end else begin
      rec_open <= rec_open + int'(rec_aw_valid && rec_aw_ready) - int'(rec_b_valid);
      side_open <= side_open + int'(side_aw_valid && side_aw_ready) - int'(side_b_valid);
      rec_beats_owed <= rec_beats_owed + ((rec_aw_valid && rec_aw_ready) ? int'(rec_aw_len) + 1 : 0)
                        - int'(rec_w_valid && rec_w_ready);
      side_beats_owed <= side_beats_owed + ((side_aw_valid && side_aw_ready) ? int'(side_aw_len) + 1 : 0)
                         - int'(side_w_valid && side_w_ready);
    end
  end

  // Port rules of RECON
  a_commit_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ro_commit |-> ro_ready)
  else $error("jv_recw: commit while ro_ready is low");
  a_write_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ro_wr_en || ro_side_en |-> ro_ready)
  else $error("jv_recw: slot write while ro_ready is low");
  a_abort_closed :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !ro_ready)
  else $error("jv_recw: ro_ready high during an abort");

  // Requests hold until taken
  a_rec_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rec_aw_valid && !rec_aw_ready
      |=> rec_aw_valid && $stable(rec_aw_addr) && $stable(rec_aw_len))
  else $error("jv_recw: rec AW changed before it was taken");
  a_side_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) side_aw_valid && !side_aw_ready
      |=> side_aw_valid && $stable(side_aw_addr) && $stable(side_aw_len))
  else $error("jv_recw: side AW changed before it was taken");
  a_rec_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rec_w_valid && !rec_w_ready
      |=> rec_w_valid && $stable(rec_w_data) && $stable(rec_w_strb) && $stable(rec_w_last))
  else $error("jv_recw: rec W changed before it was taken");
  a_side_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) side_w_valid && !side_w_ready
      |=> side_w_valid && $stable(side_w_data) && $stable(side_w_last))
  else $error("jv_recw: side W changed before it was taken");
  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rec_done_valid && !rec_done_ready
      |=> rec_done_valid && $stable(rec_done_data))
  else $error("jv_recw: done record changed before it was taken");

  // Legal bursts
  a_rec_burst :
  assert property (@(posedge clk) disable iff (!rst_n) rec_aw_valid
      |-> rec_aw_addr[4:0] == 5'd0 && {1'b0, rec_aw_addr[11:5]} + {4'd0, rec_aw_len} < 8'd128 && rec_aw_len < 4'd4)
  else $error("jv_recw: rec burst 0x%h len %0d misaligned, too long or across 4 KB", rec_aw_addr, rec_aw_len);
  a_side_burst :
  assert property (@(posedge clk) disable iff (!rst_n) side_aw_valid
      |-> side_aw_addr[4:0] == 5'd0 && {1'b0, side_aw_addr[11:5]} + {4'd0, side_aw_len} < 8'd128 && side_aw_len < 4'd4)
  else $error("jv_recw: side burst 0x%h len %0d misaligned, too long or across 4 KB", side_aw_addr, side_aw_len);

  // Responses never outnumber bursts, and data never runs ahead of its bursts
  a_rec_b_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rec_b_valid |-> rec_open > 0)
  else $error("jv_recw: rec response with no burst open");
  a_side_b_owed :
  assert property (@(posedge clk) disable iff (!rst_n) side_b_valid |-> side_open > 0)
  else $error("jv_recw: side response with no burst open");
  a_rec_w_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rec_beats_owed >= 0)
  else $error("jv_recw: rec data beyond its bursts");
  a_side_w_owed :
  assert property (@(posedge clk) disable iff (!rst_n) side_beats_owed >= 0)
  else $error("jv_recw: side data beyond its bursts");

  // Idle means nothing is outstanding
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle
      |-> !rec_aw_valid && !side_aw_valid && !rec_w_valid && !side_w_valid && !rec_done_valid && rec_open == 0
          && side_open == 0)
  else $error("jv_recw: idle with work outstanding");
  a_done_record :
  assert property (@(posedge clk) disable iff (!rst_n) rec_done_valid
      |-> !rec_done_data[`JV_DONE_ABORT] && rec_done_data[`JV_DONE_DATA_W-1:`JV_DONE_ERROR+1] == '0)
  else $error("jv_recw: done record with abort or reserved bits set");

  // Nothing offered in reset
  a_reset :
  assert property (@(posedge clk) !rst_n |-> !ro_ready)
  else $error("jv_recw: ro_ready high in reset");

  wire unused = &{1'b0, ro_slot};

endmodule
