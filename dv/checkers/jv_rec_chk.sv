// RECON core checker

module jv_rec_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        abort,
    input logic        idle,
    input logic        in_valid,
    input logic        in_ready,
    input logic        ro_ready,
    input logic        ro_slot,
    input logic        ro_wr_en,
    input logic        ro_commit,
    input logic        lv_wr_en,
    input logic        lv_wr_bank,
    input logic [1:0]  lv_bank_free,
    input logic        cu_valid,
    input logic        cu_ready,
    input logic        cu_bank,
    input logic [84:0] cu_payload,
    input logic        ctu_start_valid,
    input logic        ctu_start_ready,
    input logic [63:0] ctu_desc,
    input logic        ctu_end_valid,
    input logic        ctu_end_ready,
    input logic        side_done,
    input logic        src_release,
    input logic        dec_release,
    input logic        dec_rd_en,
    input logic        src_rd_en,
    input logic        stat_valid,
    input logic        win_granted,
    input logic        win_rd_en,
    input logic        win_rd_plane,
    input logic [6:0]  win_rd_word,
    input logic [2:0]  win_phase,

    // Internal events
    input logic        mc_write,
    input logic        mc_write_bank,
    input logic [1:0]  mc_bank_busy,
    input logic        issue_valid,
    input logic [1:0]  issue_comp,
    input logic [2:0]  chain_free,
    input logic [2:0]  chain_busy,
    input logic        quant_valid,
    input logic        engine_ready,
    input logic        dq_push,
    input logic        dq_full,
    input logic        pred_push,
    input logic        pred_full,
    input logic        group_push,
    input logic        group_full,
    input logic        level_block_push,
    input logic        level_block_full,
    input logic        out_beat_push,
    input logic        out_beat_full,
    input logic        out_block_push,
    input logic        out_block_full
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || abort);

  // Track the CTU from its start handshake to its commit
  logic owned;
  logic ended;
  logic side_seen;
  logic owned_bank;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      owned <= 1'b0;
      ended <= 1'b0;
      side_seen <= 1'b0;
    end else begin
      if (ctu_start_valid && ctu_start_ready) begin
        owned <= 1'b1;
        ended <= 1'b0;
        side_seen <= 1'b0;
        owned_bank <= ctu_desc[0];
      end
      if (ctu_end_valid && ctu_end_ready) ended <= 1'b1;
      if (side_done) side_seen <= 1'b1;
      if (ro_commit) owned <= 1'b0;
    end
  end

  // Handshakes hold their payload until taken
  a_start_hold :
  assert property (ctu_start_valid && !ctu_start_ready |=> ctu_start_valid && $stable(ctu_desc))
  else $error("jv_rec_chk: CTU start dropped or changed before it was taken");

  a_end_hold :
  assert property (ctu_end_valid && !ctu_end_ready |=> ctu_end_valid)
  else $error("jv_rec_chk: CTU end dropped before it was taken");

  a_cu_hold :
  assert property (cu_valid && !cu_ready |=> cu_valid && $stable(cu_payload) && $stable(cu_bank))
  else $error("jv_rec_chk: CU event dropped or changed before it was taken");

  // A CTU starts only with a free recon-out slot and a free level bank
  a_start_slot :
  assert property (ctu_start_valid |-> ro_ready && lv_bank_free[ctu_desc[0]])
  else $error("jv_rec_chk: CTU start without a free recon-out slot or level bank");

  // The recon-out slot is written only while RECON owns it, and never after its commit
  a_write_owned :
  assert property (ro_wr_en |-> owned && !ended)
  else $error("jv_rec_chk: recon write outside the CTU");

  a_slot_kept :
  assert property (owned |-> ro_ready && $stable(ro_slot))
  else $error("jv_rec_chk: the recon-out slot changed while RECON filled it");

  a_commit :
  assert property (ro_commit |-> owned && ended && (side_seen || side_done) && !ro_wr_en)
  else $error("jv_rec_chk: commit before the CTU end, the side data or the last write");

  a_release :
  assert property ((src_release || dec_release) |-> ro_commit && src_release && dec_release)
  else $error("jv_rec_chk: slot release apart from the commit");

  // Levels and CU events belong to the CTU in progress and its bank
  a_level_bank :
  assert property (lv_wr_en |-> owned && !ended && lv_wr_bank == owned_bank)
  else $error("jv_rec_chk: level write outside the CTU or to the other bank");

  a_cu_bank :
  assert property (cu_valid |-> owned && !ended && cu_bank == owned_bank)
  else $error("jv_rec_chk: CU event outside the CTU or for the other bank");

  // Every CU event carries one of the five prediction codes
  a_pred_code :
  assert property (cu_valid |-> cu_payload[75:73] <= 3'd4)
  else $error("jv_rec_chk: CU event with prediction code %0d", cu_payload[75:73]);

  // Window reads only under the grant, in the bank of reader 1 and inside the rows of the plane
  a_window_grant :
  assert property (win_rd_en |-> win_granted)
  else $error("jv_rec_chk: window read without the grant");

  a_window_phase :
  assert property (win_rd_en |-> win_rd_word[2:0] - win_phase == 3'd1)
  else $error("jv_rec_chk: window word %0d read at phase %0d", win_rd_word, win_phase);

  a_window_word :
  assert property (win_rd_en |-> win_rd_word <= (win_rd_plane ? 7'd40 : 7'd82))
  else $error("jv_rec_chk: window word %0d beyond the plane", win_rd_word);

  // Interpolated rows go only into a bank that a block holds
  a_mc_bank :
  assert property (mc_write |-> mc_bank_busy[mc_write_bank])
  else $error("jv_rec_chk: interpolated rows written into free block bank %0d", mc_write_bank);

  // One TU per component in flight, so the neighbors of the next TU are final
  a_chain :
  assert property (issue_valid |-> chain_free[issue_comp])
  else $error("jv_rec_chk: TU issued while component %0d has a TU in flight", issue_comp);

  a_chain_flag :
  assert property (issue_valid |=> chain_busy[$past(issue_comp)])
  else $error("jv_rec_chk: issued TU not marked in flight");

  // Queues without backpressure never overflow
  a_dequant_room :
  assert property (dq_push |-> !dq_full)
  else $error("jv_rec_chk: dequantized beat pushed into a full queue");

  a_pred_room :
  assert property (pred_push |-> !pred_full)
  else $error("jv_rec_chk: prediction beat pushed into a full queue");

  a_group_room :
  assert property (group_push |-> !group_full)
  else $error("jv_rec_chk: level group pushed into a full queue");

  a_level_block_room :
  assert property (level_block_push |-> !level_block_full)
  else $error("jv_rec_chk: 4x4 levels pushed into a full queue");

  a_out_room :
  assert property ((out_beat_push |-> !out_beat_full) and (out_block_push |-> !out_block_full))
  else $error("jv_rec_chk: reconstruction pushed into a full queue");

  // An idle stage drives nothing
  a_idle_quiet :
  assert property (idle |-> !ro_wr_en && !lv_wr_en && !cu_valid && !ctu_start_valid && !ctu_end_valid && !ro_commit
                            && !dec_rd_en && !src_rd_en)
  else $error("jv_rec_chk: output activity while idle");

  // Statistics once per CTU, at its commit
  a_stat :
  assert property (ro_commit |=> stat_valid)
  else $error("jv_rec_chk: no busy count after the commit");

  // Coverage
  c_cu_stall : cover property (cu_valid && !cu_ready);
  c_bypass : cover property (quant_valid && engine_ready && !dq_push);
  c_dequant_wait : cover property (dq_push);
  c_chains : cover property (chain_busy == 3'b111);

endmodule

bind jv_rec_core jv_rec_chk u_jv_rec_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .abort           (aborting),
    .idle            (idle),
    .in_valid        (in_valid),
    .in_ready        (in_ready),
    .ro_ready        (ro_ready),
    .ro_slot         (ro_slot),
    .ro_wr_en        (ro_wr_en),
    .ro_commit       (ro_commit),
    .lv_wr_en        (lv_wr_en),
    .lv_wr_bank      (lv_wr_bank),
    .lv_bank_free    (lv_bank_free),
    .cu_valid        (cu_valid),
    .cu_ready        (cu_ready),
    .cu_bank         (cu_bank),
    .cu_payload      ({cu_x8, cu_y8, cu_log2, cu_pred, cu_tu_split, cu_modes, cu_cbf_y, cu_cbf_cb, cu_cbf_cr}),
    .ctu_start_valid (ctu_start_valid),
    .ctu_start_ready (ctu_start_ready),
    .ctu_desc        (ctu_desc),
    .ctu_end_valid   (ctu_end_valid),
    .ctu_end_ready   (ctu_end_ready),
    .side_done       (side_done),
    .src_release     (src_release),
    .dec_release     (dec_release),
    .dec_rd_en       (dec_rd_en),
    .src_rd_en       (src_rd_en),
    .stat_valid      (stat_valid),
    .win_granted     (u_win.granted),
    .win_rd_en       (win_rd_en),
    .win_rd_plane    (win_rd_plane),
    .win_rd_word     (win_rd_word),
    .win_phase       (win_phase),
    .mc_write        (u_mc.filter_valid),
    .mc_write_bank   (u_mc.filter_bank),
    .mc_bank_busy    (u_mc.u_buf.busy_reg),
    .issue_valid     (issue_valid),
    .issue_comp      (issue_comp),
    .chain_free      (chain_free),
    .chain_busy      (chain_busy_reg),
    .quant_valid     (u_feed.quant_valid),
    .engine_ready    (u_feed.engine_ready),
    .dq_push         (u_feed.dq_push),
    .dq_full         (u_feed.dq_full),
    .pred_push       (u_feed.take_forward),
    .pred_full       (u_feed.pred_full),
    .group_push      (u_level.push_reg),
    .group_full      (u_level.group_full),
    .level_block_push(u_level.block_valid),
    .level_block_full(u_level.u_blocks.full),
    .out_beat_push   (u_out.beat_valid),
    .out_beat_full   (u_out.u_beats.full),
    .out_block_push  (u_out.block_valid),
    .out_block_full  (u_out.u_blocks.full)
);
