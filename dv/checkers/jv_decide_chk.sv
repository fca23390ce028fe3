// DECIDE stage checker

`include "jv_defs.vh"

module jv_decide_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        aborting,
    input logic                        accept,
    input logic                        md_commit,
    input logic                        pred_idle,
    input logic                        src_wr_en,
    input logic [`JV_PRED_PLANE_W-1:0] src_wr_plane,
    input logic [  `JV_PRED_POS_W-1:0] src_wr_block_x,
    input logic [  `JV_PRED_POS_W-1:0] src_wr_block_y,
    input logic                        pred_req_valid,
    input logic                        pred_req_ready,
    input logic                        pred_req_score,
    input logic [  `JV_PRED_POS_W-1:0] pred_req_x,
    input logic [  `JV_PRED_POS_W-1:0] pred_req_y,
    input logic [ `JV_PRED_SIZE_W-1:0] pred_req_size,
    input logic [                 2:0] fme_lane_en,
    input logic [   `JV_WIN_LANES-1:0] pred_lane_en
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || aborting);

  // Source blocks written since the CTU was accepted: 64 luma, then 16 Cb and 16 Cr
  logic [95:0] written;

  function automatic int block_index(logic [1:0] plane, logic [2:0] x, logic [2:0] y);
    case (plane)
      2'd0: return 8 * int'(y) + int'(x);
      2'd1: return 64 + 4 * int'(y[1:0]) + int'(x[1:0]);
      default: return 80 + 4 * int'(y[1:0]) + int'(x[1:0]);
    endcase
  endfunction

  // Mark the luma blocks of the CU and the chroma blocks that hold its chroma
  function automatic logic [95:0] cu_blocks(logic [2:0] x, logic [2:0] y, logic [1:0] size);
    logic [95:0] need = '0;
    int n = 1 << size;
    for (int j = 0; j < n; j++) begin
      for (int i = 0; i < n; i++) begin
        need[8*(int'(y)+j)+int'(x)+i] = 1'b1;
        need[64+4*((int'(y)+j)/2)+(int'(x)+i)/2] = 1'b1;
        need[80+4*((int'(y)+j)/2)+(int'(x)+i)/2] = 1'b1;
      end
    end
    return need;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || aborting || accept) begin
      written <= '0;
    end else if (src_wr_en) begin
      written[block_index(src_wr_plane, src_wr_block_x, src_wr_block_y)] <= 1'b1;
    end
  end

  // A score request finds every source block of its CU in the service's store
  logic [95:0] need;
  assign need = cu_blocks(pred_req_x, pred_req_y, pred_req_size);

  a_source_first :
  assert property (pred_req_valid && pred_req_ready && pred_req_score |-> (need & ~written) == '0)
  else
    $error(
        "jv_decide_chk: score request of the %0dx%0d CU at (%0d, %0d) before its source blocks %h were written",
        8 << pred_req_size,
        8 << pred_req_size,
        pred_req_x,
        pred_req_y,
        need & ~written
    );

  // Mode decision commits only once it has taken every result of the service
  a_commit_idle :
  assert property (md_commit |-> pred_idle)
  else $error("jv_decide_chk: mode decision committed with service requests outstanding");

  // jv_fme and the service never read one lane in the same cycle
  a_lane_owner :
  assert property (({pred_lane_en[4], pred_lane_en[2], pred_lane_en[0]} & fme_lane_en) == 3'b000)
  else $error("jv_decide_chk: lanes %b read by both jv_fme and the service", fme_lane_en);

endmodule
