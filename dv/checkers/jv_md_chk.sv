// Mode decision checker

module jv_md_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        abort,
    input logic        idle,
    input logic        in_valid,
    input logic        in_ready,
    input logic [63:0] in_desc,
    input logic [2:0]  in_src_slot,
    input logic [1:0]  in_cand_slot,
    input logic        out_valid,
    input logic        out_ready,
    input logic [63:0] out_desc,
    input logic [2:0]  out_src_slot,
    input logic        out_dec_slot,
    input logic        rd_en,
    input logic        cand_release,
    input logic        rctu_valid,
    input logic        stat_valid,
    input logic [15:0] stat_cycles,
    input logic        accept,
    input logic        commit,
    input logic [12:0] time_count,
    input logic [11:0] budget_eff,
    input logic        ring_ready,
    input logic        dec_wr_en,
    input logic        xfm_valid,
    input logic        xfm_ready,
    input logic        seq_done,
    input logic        eval_empty,
    input logic        tugen_idle,
    input logic        ref_valid,
    input logic        pred_idle,
    input logic        eval_push,
    input logic        eval_full,
    input logic        info_push,
    input logic        info_full,
    input logic [6:0]  blocks,
    input logic        ctu_motion,
    input logic        sample_push,
    input logic        sample_full,
    input logic        pred_valid,
    input logic        pred_release,
    input logic        skip_valid,
    input logic        skip_full,
    input logic        score_valid,
    input logic        score_full
);

  import jv_tb_pkg::JV_MD_CLOSE_CYCLES;
  import jv_tb_pkg::JV_STAGE_DRAIN;

  // Keep every CTU within the stage bound
  jv_busy_chk #(
      .BOUND(3000)
  ) u_busy_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .stat_valid (stat_valid),
      .stat_cycles(stat_cycles)
  );

  // Handshakes: a valid is held with its payload until the transfer
  a_in_held: assert property (@(posedge clk) disable iff (!rst_n || abort)
    in_valid && !in_ready |=> in_valid && $stable({in_desc, in_src_slot, in_cand_slot}))
    else $error("jv_md_chk: in_valid or its payload changed before in_ready");
  a_out_held: assert property (@(posedge clk) disable iff (!rst_n || abort)
    out_valid && !out_ready |=> out_valid && $stable({out_desc, out_src_slot, out_dec_slot}))
    else $error("jv_md_chk: out_valid or its payload changed before out_ready");
  a_no_accept_in_abort: assert property (@(posedge clk) disable iff (!rst_n) abort |-> !in_ready)
    else $error("jv_md_chk: in_ready during abort");
  a_accept_with_slot: assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> ring_ready)
    else $error("jv_md_chk: CTU accepted without a free decision slot");

  // Source reads take every second cycle at most, leaving the other half of the port to jv_fme
  a_reads_alternate: assert property (@(posedge clk) disable iff (!rst_n) rd_en |=> !rd_en)
    else $error("jv_md_chk: source reads in two consecutive cycles");

  // One slot release, one rate and one commit per CTU
  a_release_with_rate: assert property (@(posedge clk) disable iff (!rst_n) cand_release == rctu_valid)
    else $error("jv_md_chk: candidate slot release without the CTU's rate");
  a_rate_after_commit: assert property (@(posedge clk) disable iff (!rst_n || abort) commit |=> rctu_valid)
    else $error("jv_md_chk: no rate after a commit");
  a_words_to_free_slot: assert property (@(posedge clk) disable iff (!rst_n) dec_wr_en |-> ring_ready)
    else $error("jv_md_chk: decision words written without a free slot");

  // The time counter ends within the effective budget, which pass 1 always fits
  a_budget_kept: assert property (@(posedge clk) disable iff (!rst_n) commit |-> (time_count + 13'(JV_MD_CLOSE_CYCLES) <= {1'b0, budget_eff}))
    else $error("jv_md_chk: time counter %0d ended above B_eff %0d - T_close", time_count, budget_eff);

  // The budget raised for pass 1 of a CTU with motion stays within the largest MD_BUDGET
  a_budget_ceiling: assert property (@(posedge clk) disable iff (!rst_n) commit |-> (budget_eff <= 12'd2900))
    else $error("jv_md_chk: B_eff %0d above 2900", budget_eff);

  // DECIDE ends within 64 cycles of t + T_close
  logic [12:0] time_at_commit;

  always_ff @(posedge clk) begin
    if (commit) time_at_commit <= time_count;
  end

  a_end_bound: assert property (@(posedge clk) disable iff (!rst_n) stat_valid |-> (int'(stat_cycles) <= int'(time_at_commit) + JV_MD_CLOSE_CYCLES + JV_STAGE_DRAIN))
    else $error("jv_md_chk: %0d busy cycles, above t_end %0d + T_close + 64", stat_cycles, time_at_commit);

  // Engine A takes a beat in every row cycle from the CTU's first beat while beats remain to be sent
  logic beats_started;
  wire  more_beats = !(seq_done && eval_empty && tugen_idle && !ref_valid && pred_idle);

  always_ff @(posedge clk) begin
    if (!rst_n || abort || accept) beats_started <= 1'b0;
    else if (xfm_valid && xfm_ready) beats_started <= 1'b1;
  end

  // Inter evaluations wait for their predictions, so a CTU with motion is held only to the busy bound
  a_engine_fed: assert property (@(posedge clk) disable iff (!rst_n || abort || ctu_motion)
    beats_started && more_beats && xfm_ready |-> xfm_valid)
    else $error("jv_md_chk: engine A idle in a row cycle while beats remain");

  // Queues never overflow
  a_eval_room: assert property (@(posedge clk) disable iff (!rst_n) eval_push |-> !eval_full)
    else $error("jv_md_chk: evaluation pushed into a full queue");
  a_info_room: assert property (@(posedge clk) disable iff (!rst_n) info_push |-> !info_full)
    else $error("jv_md_chk: evaluation record pushed into a full queue");
  a_blocks_bounded: assert property (@(posedge clk) disable iff (!rst_n) blocks < 7'd64)
    else $error("jv_md_chk: %0d blocks in engine A and its quantizer", blocks);

  a_sample_room: assert property (@(posedge clk) disable iff (!rst_n) sample_push |-> !sample_full)
    else $error("jv_md_chk: sample request pushed into a full queue");
  a_skip_room: assert property (@(posedge clk) disable iff (!rst_n) skip_valid |-> !skip_full)
    else $error("jv_md_chk: skip option pushed into a full queue");
  a_score_room: assert property (@(posedge clk) disable iff (!rst_n) score_valid |-> !score_full)
    else $error("jv_md_chk: inter costs pushed into a full queue");
  a_release_valid: assert property (@(posedge clk) disable iff (!rst_n || abort) pred_release |-> pred_valid)
    else $error("jv_md_chk: prediction slot released while pred_valid is low");

  // Idle means nothing left in the engine
  a_idle_empty: assert property (@(posedge clk) disable iff (!rst_n) idle |-> (blocks == 7'd0 && pred_idle))
    else $error("jv_md_chk: idle with blocks in flight");

  c_abort_mid_ctu: cover property (@(posedge clk) disable iff (!rst_n) abort && !idle);
  c_output_stalled: cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready);

endmodule

// Residual feed checker
module jv_md_pred_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       push,
    input logic       fifo_full,
    input logic [2:0] inflight,
    input logic [2:0] fifo_count
);

  a_beat_room: assert property (@(posedge clk) disable iff (!rst_n) push |-> !fifo_full)
    else $error("jv_md_pred_chk: beat pushed into a full FIFO");
  a_credit: assert property (@(posedge clk) disable iff (!rst_n) (4'(inflight) + 4'(fifo_count)) <= 4'd6)
    else $error("jv_md_pred_chk: %0d beats reserved, above the FIFO depth", inflight + fifo_count);

endmodule

bind jv_md jv_md_chk u_jv_md_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort        (abort),
    .idle         (idle),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .in_desc      (in_desc),
    .in_src_slot  (in_src_slot),
    .in_cand_slot (in_cand_slot),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_desc     (out_desc),
    .out_src_slot (out_src_slot),
    .out_dec_slot (out_dec_slot),
    .rd_en        (rd_en),
    .cand_release (cand_release),
    .rctu_valid   (rctu_valid),
    .stat_valid   (stat_valid),
    .stat_cycles  (stat_cycles),
    .accept       (accept),
    .commit       (commit),
    .time_count   (time_count),
    .budget_eff   (budget_eff_reg),
    .ring_ready   (ring_ready),
    .dec_wr_en    (dec_wr_en),
    .xfm_valid    (xfm_in_valid),
    .xfm_ready    (xfm_in_ready),
    .seq_done     (seq_done),
    .eval_empty   (eval_empty),
    .tugen_idle   (tugen_idle),
    .ref_valid    (ref_valid),
    .pred_idle    (pred_idle),
    .eval_push    (eval_push),
    .eval_full    (eval_full),
    .info_push    (info_push),
    .info_full    (info_full),
    .blocks       (blocks_reg),
    .ctu_motion   (ctu_motion),
    .sample_push  (sample_push),
    .sample_full  (sample_full),
    .pred_valid   (pred_valid),
    .pred_release (pred_release),
    .skip_valid   (skip_valid),
    .skip_full    (u_eval.skip_full),
    .score_valid  (score_valid),
    .score_full   (u_rank.score_full)
);

bind jv_md_pred jv_md_pred_chk u_jv_md_pred_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .fifo_full (fifo_full),
    .inflight  (inflight_reg),
    .fifo_count(fifo_count)
);

// Merge candidate scores
module jv_md_score_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       start,
    input logic       cu_valid,
    input logic [2:0] fill,
    input logic [2:0] pending,
    input logic       req_valid,
    input logic       req_ready,
    input logic [7:0] req_fields,
    input logic [19:0] req_vector,
    input logic       score_valid,
    input logic       score_ready
);

  a_request_held: assert property (@(posedge clk) disable iff (!rst_n || flush || start)
    req_valid && !req_ready |=> req_valid && $stable({req_fields, req_vector}))
    else $error("jv_md_score_chk: score request withdrawn or changed before pred_req_ready");
  a_queue_room: assert property (@(posedge clk) disable iff (!rst_n) cu_valid |-> fill < 3'd4)
    else $error("jv_md_score_chk: CU pushed into a full queue");
  a_pending_within_fill: assert property (@(posedge clk) disable iff (!rst_n) pending <= fill)
    else $error("jv_md_score_chk: %0d CUs issued of %0d queued", pending, fill);
  a_score_taken_when_valid: assert property (@(posedge clk) disable iff (!rst_n) score_ready |-> score_valid)
    else $error("jv_md_score_chk: score taken without pred_score_valid");

endmodule

bind jv_md_score jv_md_score_chk u_jv_md_score_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .start      (start),
    .cu_valid   (cu_valid),
    .fill       (fill_reg),
    .pending    (pending_reg),
    .req_valid  (pred_req_valid),
    .req_ready  (pred_req_ready),
    .req_fields ({pred_req_x, pred_req_y, pred_req_size}),
    .req_vector ({pred_req_mvx, pred_req_mvy}),
    .score_valid(pred_score_valid),
    .score_ready(pred_score_ready)
);

module jv_md_service_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        abort,
    input logic        req_valid,
    input logic        req_ready,
    input logic        req_score,
    input logic [63:0] req_payload
);

  // Hold a service request and its payload until the service takes it
  a_service_held: assert property (@(posedge clk) disable iff (!rst_n || abort)
    req_valid && !req_ready |=> req_valid && $stable({req_score, req_payload}))
    else $error("jv_md_service_chk: service request withdrawn or changed before pred_req_ready");

endmodule

bind jv_md jv_md_service_chk u_jv_md_service_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .abort      (abort),
    .req_valid  (pred_req_valid),
    .req_ready  (pred_req_ready),
    .req_score  (pred_req_score),
    .req_payload(64'({pred_req_x, pred_req_y, pred_req_size, pred_req_mvx, pred_req_mvy}))
);
