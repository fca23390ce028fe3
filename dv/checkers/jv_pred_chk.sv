// Prediction service checker

`include "jv_defs.vh"

module jv_pred_chk (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           aborting,
    input logic                                           idle,
    input logic                                           pred_req_valid,
    input logic                                           pred_req_ready,
    input logic [                     `JV_PRED_POS_W-1:0] pred_req_x,
    input logic [                     `JV_PRED_POS_W-1:0] pred_req_y,
    input logic [                    `JV_PRED_SIZE_W-1:0] pred_req_size,
    input logic [                     `JV_PRED_MVX_W-1:0] pred_req_mvx,
    input logic [                     `JV_PRED_MVY_W-1:0] pred_req_mvy,
    input logic                                           pred_req_score,
    input logic                                           pred_score_valid,
    input logic                                           pred_score_ready,
    input logic [                    `JV_PRED_SATD_W-1:0] pred_score_satd,
    input logic [                     `JV_PRED_SSE_W-1:0] pred_score_sse_y,
    input logic [                     `JV_PRED_SSE_W-1:0] pred_score_sse_cb,
    input logic [                     `JV_PRED_SSE_W-1:0] pred_score_sse_cr,
    input logic                                           pred_valid,
    input logic                                           pred_slot,
    input logic                                           pred_rd_en,
    input logic                                           pred_release,
    input logic                                           all_lanes,
    input logic [                   `JV_PRED_PHASE_W-1:0] win_phase,
    input logic [                     `JV_PRED_LANES-1:0] win_lane_rd_en,
    input logic [                     `JV_PRED_LANES-1:0] win_lane_rd_plane,
    input logic [   `JV_PRED_LANES*`JV_PRED_LANE_X_W-1:0] win_lane_rd_x,
    input logic [`JV_PRED_LANES*`JV_PRED_LANE_WORD_W-1:0] win_lane_rd_word
);

  localparam int LANES = `JV_PRED_LANES;
  localparam logic [LANES-1:0] LANE_SET = `JV_PRED_LANE_SET;
  localparam int X_W = `JV_PRED_LANE_X_W;
  localparam int WORD_W = `JV_PRED_LANE_WORD_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Nothing leaves while reset is asserted, from the first reset edge on
  logic reset_seen = 1'b0;
  always @(posedge clk) begin
    reset_seen <= !rst_n;
  end

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n && reset_seen |-> !pred_req_ready && !pred_score_valid
      && !pred_valid && win_lane_rd_en == '0)
  else $error("jv_pred_chk: ready, result or lane read during reset");

  // Abort drops everything and ends in idle
  a_ready_abort :
  assert property (aborting |-> !pred_req_ready && !pred_score_valid && !pred_valid)
  else $error("jv_pred_chk: request taken or result offered during abort");
  a_abort_idle :
  assert property (aborting |=> idle)
  else $error("jv_pred_chk: not idle one cycle into an abort");

  // Handshakes hold until taken
  a_request_hold :
  assert property (pred_req_valid && !pred_req_ready && !aborting |=> aborting || (pred_req_valid && $stable(
      pred_req_x
  ) && $stable(
      pred_req_y
  ) && $stable(
      pred_req_size
  ) && $stable(
      pred_req_mvx
  ) && $stable(
      pred_req_mvy
  ) && $stable(
      pred_req_score
  )))
  else $error("jv_pred_chk: request withdrawn or changed before it was taken");
  a_score_hold :
  assert property (pred_score_valid && !pred_score_ready |=> aborting || (pred_score_valid && $stable(
      pred_score_satd
  ) && $stable(
      pred_score_sse_y
  ) && $stable(
      pred_score_sse_cb
  ) && $stable(
      pred_score_sse_cr
  )))
  else $error("jv_pred_chk: score withdrawn or changed before it was taken");
  a_slot_hold :
  assert property (pred_valid && !pred_release |=> aborting || (pred_valid && $stable(pred_slot)))
  else $error("jv_pred_chk: complete slot withdrawn before its release");
  a_release_valid :
  assert property (pred_release && !aborting |-> pred_valid)
  else $error("jv_pred_chk: release without a complete slot");
  a_read_valid :
  assert property (pred_rd_en && !aborting |-> pred_valid)
  else $error("jv_pred_chk: slot read without a complete slot");

  // Lanes: the service's own, or every lane while all_lanes holds, on the bank phase, inside the window
  a_lane_set :
  assert property ((win_lane_rd_en & ~LANE_SET) != '0 |-> all_lanes)
  else $error("jv_pred_chk: read on lanes %b outside the set %b", win_lane_rd_en, LANE_SET);

  // Take the other lanes back only from an idle service, so that no block is cut short
  a_lanes_back :
  assert property (!all_lanes && $past(all_lanes) && !aborting |-> $past(idle))
  else $error("jv_pred_chk: all_lanes fell while requests were outstanding");

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [WORD_W-1:0] word = win_lane_rd_word[WORD_W*lane+:WORD_W];
      wire signed [X_W-1:0] x = win_lane_rd_x[X_W*lane+:X_W];
      wire [2:0] residue = word[2:0] - win_phase;

      a_phase :
      assert property (win_lane_rd_en[lane] |-> residue == 3'(lane + 2))
      else $error("jv_pred_chk: lane %0d read word %0d in phase %0d", lane, word, win_phase);
      a_word :
      assert property (win_lane_rd_en[lane] |-> word <= (win_lane_rd_plane[lane] ? 7'd40 : 7'd82))
      else $error("jv_pred_chk: lane %0d read word %0d of plane %0d", lane, word, win_lane_rd_plane[lane]);
      a_x :
      assert property (win_lane_rd_en[lane] |-> x >= -10'sd192 && x <= 10'sd184)
      else $error("jv_pred_chk: lane %0d read from sample %0d", lane, x);
    end
  endgenerate

endmodule
