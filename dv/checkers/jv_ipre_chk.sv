// Intra preselection checker

`include "jv_defs.vh"

module jv_ipre_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         abort,
    input logic                         idle,
    input logic                         in_valid,
    input logic                         in_ready,
    input logic                         out_valid,
    input logic                         out_ready,
    input logic [       `JV_DESC_W-1:0] out_desc,
    input logic [                  2:0] out_src_slot,
    input logic [                  1:0] out_cand_slot,
    input logic                         rd_en,
    input logic [                  1:0] rd_plane,
    input logic                         nb_en,
    input logic [                  2:0] nb_line,
    input logic [                  4:0] nb_group,
    input logic                         cand_release,
    input logic                         stat_valid,
    input logic [`JV_CYCLE_COUNT_W-1:0] stat_cycles,

    // Internal state
    input logic [ 1:0] state,
    input logic        commit,
    input logic        job_valid,
    input logic [ 1:0] job_kind,
    input logic [ 3:0] job_group,
    input logic [ 6:0] blocks_done,
    input logic [ 4:0] lines_done,
    input logic [15:0] p8_final,
    input logic        source_re,
    input logic [ 3:0] source_group,
    input logic [ 3:0] best_we,
    input logic [ 3:0] nxn_we
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_RUN = 2'd1;
  localparam logic [1:0] KIND_P32 = 2'd2;
  localparam logic [1:0] KIND_P4 = 2'd3;
  localparam int SLACK = 64;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The SEARCH figure of the schedule table for a CTU of w x h samples inside the picture
  function automatic int schedule(input logic [`JV_DESC_W-1:0] desc);
    int w = int'(desc[`JV_DESC_WIDTH]);
    int h = int'(desc[`JV_DESC_HEIGHT]);
    int groups = ((w + 15) / 16) * ((h + 15) / 16);
    return 35 * (4 * (w / 32) * (h / 32) + (w / 16) * (h / 16) + groups) + 3 * groups;
  endfunction

  // Handshakes
  a_out_hold :
  assert property (out_valid && !out_ready && !abort |=> out_valid && $stable(out_desc)
      && $stable(out_src_slot) && $stable(out_cand_slot))
  else $error("jv_ipre_chk: searched CTU withdrawn or changed before ready");
  a_accept_idle :
  assert property (in_valid && in_ready |-> state == STATE_IDLE)
  else $error("jv_ipre_chk: CTU accepted while another one runs");

  // Source port use: luma blocks and the luma neighbor lines, only while a CTU runs
  a_reads_running :
  assert property (rd_en || nb_en |-> state == STATE_RUN)
  else $error("jv_ipre_chk: source read with no CTU running");
  a_read_plane :
  assert property (rd_en |-> rd_plane == 2'd0)
  else $error("jv_ipre_chk: block read of plane %0d", rd_plane);
  a_line_range :
  assert property (nb_en |-> (nb_line == 3'd0 && nb_group <= 5'd16) || (nb_line == 3'd1 && nb_group <= 5'd7))
  else $error("jv_ipre_chk: neighbor read of line %0d group %0d", nb_line, nb_group);

  // Sweep order: a job reads only copied blocks, and the NxN phase only final 8x8 ranks
  a_job_copied :
  assert property (job_valid |-> int'(blocks_done) >= 4 * (int'(job_group) + 1))
  else $error("jv_ipre_chk: job on group %0d with %0d blocks copied", job_group, blocks_done);
  a_source_copied :
  assert property (source_re |-> int'(blocks_done) >= 4 * (int'(source_group) + 1))
  else $error("jv_ipre_chk: residual of group %0d with %0d blocks copied", source_group, blocks_done);
  a_large_lines :
  assert property (job_valid && job_kind != KIND_P4 && job_group != 4'd0 |-> lines_done == 5'd25)
  else $error("jv_ipre_chk: job on group %0d before the neighbor lines landed", job_group);
  a_nxn_ranked :
  assert property (job_valid && job_kind == KIND_P4 |-> p8_final[job_group])
  else $error("jv_ipre_chk: NxN job on group %0d before its 8x8 ranks are final", job_group);
  a_p32_groups :
  assert property (job_valid && job_kind == KIND_P32 |=> !job_valid || job_kind != KIND_P32
      || (job_group[3:2] == $past(job_group[3:2]) && job_group[1:0] == $past(job_group[1:0]) + 2'd1)
      || ($past(job_group[1:0]) == 2'd3 && job_group[1:0] == 2'd0 && job_group[3:2] >= $past(job_group[3:2])))
  else $error("jv_ipre_chk: 32x32 PU groups out of order");

  // Candidate words are written only for the CTU that runs
  a_writes_running :
  assert property (best_we != 4'd0 || nxn_we != 4'd0 |-> state == STATE_RUN)
  else $error("jv_ipre_chk: candidate write with no CTU running");

  // Budget: the schedule figure plus fill and drain, and the stage bound
  a_busy_schedule :
  assert property (stat_valid |-> int'(stat_cycles) >= schedule(out_desc)
      && int'(stat_cycles) <= schedule(out_desc) + SLACK)
  else $error("jv_ipre_chk: %0d busy cycles against a schedule of %0d", stat_cycles, schedule(out_desc));
  a_busy_commit :
  assert property (commit |=> stat_valid)
  else $error("jv_ipre_chk: no busy count after the commit");

  // Abort
  a_abort_ready :
  assert property (abort |-> !in_ready)
  else $error("jv_ipre_chk: CTU accepted during abort");
  a_abort_out :
  assert property (abort |=> !out_valid && state == STATE_IDLE)
  else $error("jv_ipre_chk: CTU kept through an abort");
  a_idle :
  assert property (idle |-> state == STATE_IDLE && !out_valid && !rd_en && !nb_en)
  else $error("jv_ipre_chk: idle with work outstanding");

  // Reset: no valid or ready output while in reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !in_ready && !out_valid)
  else $error("jv_ipre_chk: ready or valid during reset");

  // Coverage
  c_held : cover property (state == 2'd2);
  c_nxn_wait : cover property (state == STATE_RUN && !job_valid && lines_done == 5'd25);
  c_release_while_running : cover property (cand_release && state == STATE_RUN);

endmodule

bind jv_ipre jv_ipre_chk u_jv_ipre_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort        (abort),
    .idle         (idle),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_desc     (out_desc),
    .out_src_slot (out_src_slot),
    .out_cand_slot(out_cand_slot),
    .rd_en        (rd_en),
    .rd_plane     (rd_plane),
    .nb_en        (nb_en),
    .nb_line      (nb_line),
    .nb_group     (nb_group),
    .cand_release (cand_release),
    .stat_valid   (stat_valid),
    .stat_cycles  (stat_cycles),
    .state        (state_reg),
    .commit       (commit),
    .job_valid    (job_valid),
    .job_kind     (job_kind),
    .job_group    (job_group),
    .blocks_done  (blocks_done),
    .lines_done   (lines_done),
    .p8_final     (p8_final),
    .source_re    (tag[9][0]),
    .source_group (tag[9][6:3]),
    .best_we      (best_we),
    .nxn_we       (nxn_we)
);

bind jv_ipre jv_busy_chk #(
    .BOUND(`JV_STAGE_BOUND)
) u_jv_ipre_busy_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .stat_valid (stat_valid),
    .stat_cycles(stat_cycles)
);
