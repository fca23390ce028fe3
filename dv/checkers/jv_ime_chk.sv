// Integer motion search checker

`include "jv_defs.vh"

module jv_ime_chk (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          abort,
    input logic                          idle,
    input logic                          srch_valid,
    input logic                          srch_ready,
    input logic                          srch_done_valid,
    input logic                          srch_done_ready,
    input logic                          srch_rd_en,
    input logic [                   1:0] srch_rd_plane,
    input logic                          srch_win_req,
    input logic                          srch_win_grant,
    input logic                          srch_win_free,
    input logic                          srch_win_rd_en,
    input logic [     `JV_WIN_ROW_W-1:0] srch_win_rd_row,
    input logic                          refine_valid,
    input logic                          refine_ready,
    input logic                          refine_rd_en,
    input logic                          refine_win_req,
    input logic [                   5:0] refine_win_req_col,
    input logic [                   5:0] refine_win_req_row,
    input logic                          refine_win_grant,
    input logic                          refine_win_free,
    input logic                          refine_win_rd_en,
    input logic                          refine_win_rd_plane,
    input logic [     `JV_WIN_ROW_W-1:0] refine_win_rd_row,
    input logic [    `JV_WIN_PHASE_W-1:0] win_phase,
    input logic                          win_frame,
    input logic                          out_valid,
    input logic                          out_ready,
    input logic [        `JV_DESC_W-1:0] out_desc,
    input logic [                   2:0] out_src_slot,
    input logic [                   1:0] out_cand_slot,
    input logic                          out_imv_slot,
    input logic                          imv_rd_en,
    input logic [         `JV_PU_W-1:0] imv_rd_pu,
    input logic                          stat_search_valid,
    input logic [`JV_CYCLE_COUNT_W-1:0] stat_search_cycles,
    input logic                          stat_refine_valid,
    input logic [`JV_CYCLE_COUNT_W-1:0] stat_refine_cycles,

    // Internal state
    input logic [1:0] search_state,
    input logic [6:0] search_cycle,
    input logic [1:0] refine_state,
    input logic       search_granted,
    input logic       refine_granted
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_RUN = 2'd1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || abort);

  // Output handshakes hold until they are taken
  a_done_hold :
  assert property (srch_done_valid && !srch_done_ready |=> srch_done_valid)
  else $error("jv_ime_chk: search done dropped before it was taken");

  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_desc) && $stable(out_src_slot) &&
                   $stable(out_cand_slot) && $stable(out_imv_slot))
  else $error("jv_ime_chk: REFINE output changed before it was taken");

  // Window requests hold until the grant, and reads stay between the grant and the free
  a_search_req_hold :
  assert property (srch_win_req && !srch_win_grant |=> srch_win_req)
  else $error("jv_ime_chk: window port 0 request dropped before the grant");

  a_refine_req_hold :
  assert property (refine_win_req && !refine_win_grant |=> refine_win_req && $stable(refine_win_req_col) &&
                   $stable(refine_win_req_row))
  else $error("jv_ime_chk: window port 1 request dropped or changed before the grant");

  a_search_read_granted :
  assert property (srch_win_rd_en |-> search_granted && srch_win_rd_row < `JV_WIN_DEC_ROWS)
  else $error("jv_ime_chk: window port 0 read outside its grant or rows");

  a_refine_read_granted :
  assert property (refine_win_rd_en |-> refine_granted && refine_win_rd_row < `JV_WIN_LUMA_WORDS &&
                   !refine_win_rd_plane)
  else $error("jv_ime_chk: window port 1 read outside its grant or rows");

  a_free_granted :
  assert property ((srch_win_free |-> search_granted) and (refine_win_free |-> refine_granted))
  else $error("jv_ime_chk: window freed without a grant");

  // Phase rule of window port 1: reader 0, frame 1
  a_refine_phase :
  assert property (refine_win_rd_en |-> 3'(refine_win_rd_row[2:0] - win_phase) == 3'd0 && win_frame)
  else $error("jv_ime_chk: window port 1 reads word %0d in phase %0d, frame %0d", refine_win_rd_row, win_phase,
              win_frame);

  // Block port 0 only in its four cycles after jv_ipre's copy, and only the decimated plane
  a_search_read_cycles :
  assert property (srch_rd_en |-> search_state == STATE_RUN && search_cycle >= 7'd65 && search_cycle <= 7'd68 &&
                   srch_rd_plane == 2'd3)
  else $error("jv_ime_chk: block port 0 read in cycle %0d after the accept", search_cycle);

  a_refine_read_running :
  assert property (refine_rd_en |-> refine_state == STATE_RUN)
  else $error("jv_ime_chk: block port 1 read outside a CTU");

  a_imv_pu :
  assert property (imv_rd_en |-> imv_rd_pu <= `JV_IMV_CTU)
  else $error("jv_ime_chk: integer-motion read of PU %0d", imv_rd_pu);

  // Busy bounds
  a_search_bound :
  assert property (stat_search_valid |-> stat_search_cycles <= `JV_STAGE_BOUND)
  else $error("jv_ime_chk: SEARCH took %0d busy cycles", stat_search_cycles);

  a_refine_bound :
  assert property (stat_refine_valid |-> stat_refine_cycles <= `JV_STAGE_BOUND)
  else $error("jv_ime_chk: REFINE took %0d busy cycles", stat_refine_cycles);

  // Idle means nothing in progress
  a_idle :
  assert property (idle |-> search_state == STATE_IDLE && refine_state == STATE_IDLE && !srch_done_valid &&
                   !out_valid && !srch_rd_en && !refine_rd_en)
  else $error("jv_ime_chk: idle with work outstanding");

  // Reset: no valid or ready output while in reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !srch_ready && !refine_ready && !out_valid &&
                   !srch_done_valid)
  else $error("jv_ime_chk: ready or valid during reset");

  // Coverage
  c_out_stall : cover property (out_valid && !out_ready);
  c_refine_waits_grant : cover property (refine_win_req && !refine_win_grant && refine_state == STATE_RUN);
  c_search_waits_grant : cover property (srch_win_req && !srch_win_grant && search_cycle > 7'd70);
  c_both_busy : cover property (search_state == STATE_RUN && refine_state == STATE_RUN);
  c_refine_offered : cover property (refine_valid && !refine_ready);
  c_search_offered : cover property (srch_valid && !srch_ready);

endmodule

bind jv_ime jv_ime_chk u_jv_ime_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .abort              (abort),
    .idle               (idle),
    .srch_valid         (srch_valid),
    .srch_ready         (srch_ready),
    .srch_done_valid    (srch_done_valid),
    .srch_done_ready    (srch_done_ready),
    .srch_rd_en         (srch_rd_en),
    .srch_rd_plane      (srch_rd_plane),
    .srch_win_req       (srch_win_req),
    .srch_win_grant     (srch_win_grant),
    .srch_win_free      (srch_win_free),
    .srch_win_rd_en     (srch_win_rd_en),
    .srch_win_rd_row    (srch_win_rd_row),
    .refine_valid       (refine_valid),
    .refine_ready       (refine_ready),
    .refine_rd_en       (refine_rd_en),
    .refine_win_req     (refine_win_req),
    .refine_win_req_col (refine_win_req_col),
    .refine_win_req_row (refine_win_req_row),
    .refine_win_grant   (refine_win_grant),
    .refine_win_free    (refine_win_free),
    .refine_win_rd_en   (refine_win_rd_en),
    .refine_win_rd_plane(refine_win_rd_plane),
    .refine_win_rd_row  (refine_win_rd_row),
    .win_phase          (win_phase),
    .win_frame          (win_frame),
    .out_valid          (out_valid),
    .out_ready          (out_ready),
    .out_desc           (out_desc),
    .out_src_slot       (out_src_slot),
    .out_cand_slot      (out_cand_slot),
    .out_imv_slot       (out_imv_slot),
    .imv_rd_en          (imv_rd_en),
    .imv_rd_pu          (imv_rd_pu),
    .stat_search_valid  (stat_search_valid),
    .stat_search_cycles (stat_search_cycles),
    .stat_refine_valid  (stat_refine_valid),
    .stat_refine_cycles (stat_refine_cycles),
    .search_state       (u_coarse.state_reg),
    .search_cycle       (u_coarse.cycle_reg),
    .refine_state       (u_refine.state_reg),
    .search_granted     (u_coarse.granted_reg),
    .refine_granted     (u_refine.granted_reg)
);
