// RECON syntax-side checker

module jv_rec_syntax_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         aborting,
    input logic         idle,
    input logic         lv_wr_en,
    input logic         lv_wr_bank,
    input logic [1:0]   lv_bank_free,
    input logic         cu_valid,
    input logic         cu_ready,
    input logic [2:0]   cu_pred,
    input logic [47:0]  cu_cbf,
    input logic         ctu_start_valid,
    input logic         ctu_start_ready,
    input logic [63:0]  ctu_desc,
    input logic         ctu_end_valid,
    input logic         ctu_end_ready,
    input logic         ro_side_en,
    input logic [1:0]   ro_side_beat,
    input logic         side_done,
    input logic         se_valid,
    input logic         se_ready,
    input logic [127:0] se_data,
    input logic [3:0]   se_type,
    input logic         se_last
);

  // Track the packet and the coefficient group on the record port
  logic in_packet;
  logic after_low;
  logic side_pending;

  always_ff @(posedge clk) begin
    if (!rst_n || aborting) begin
      in_packet    <= 1'b0;
      after_low    <= 1'b0;
      side_pending <= 1'b0;
    end else begin
      if (se_valid && se_ready) begin
        in_packet <= !se_last;
        after_low <= (se_type == 4'd6);
      end
      if (ctu_end_valid && ctu_end_ready) begin
        side_pending <= 1'b1;
      end else if (side_done) begin
        side_pending <= 1'b0;
      end
    end
  end

  // Hold a presented record until it is taken
  assert property (@(posedge clk) disable iff (!rst_n || aborting)
                   se_valid && !se_ready |=> se_valid && $stable(se_data) && $stable(se_type) && $stable(se_last))
  else $error("jv_rec_syntax_chk: record changed before it was taken");

  // Send only CTU packet records
  assert property (@(posedge clk) disable iff (!rst_n) se_valid |-> se_type >= 4'd1 && se_type <= 4'd8)
  else $error("jv_rec_syntax_chk: record type %0d in a CTU packet", se_type);

  // Open every packet with CTU_START and nothing else
  assert property (@(posedge clk) disable iff (!rst_n || aborting)
                   se_valid && se_ready |-> (se_type == 4'd1) == !in_packet)
  else $error("jv_rec_syntax_chk: CTU_START out of place (type %0d)", se_type);

  // Follow every CG_LOW with its CG_HIGH and nothing else
  assert property (@(posedge clk) disable iff (!rst_n || aborting)
                   se_valid && se_ready |-> (se_type == 4'd7) == after_low)
  else $error("jv_rec_syntax_chk: CG_HIGH out of place (type %0d)", se_type);

  // Write levels only into a bank taken by a CTU
  assert property (@(posedge clk) disable iff (!rst_n || aborting) lv_wr_en |-> !lv_bank_free[lv_wr_bank])
  else $error("jv_rec_syntax_chk: level write into free bank %0d", lv_wr_bank);

  // Start a CTU only on a free bank
  assert property (@(posedge clk) disable iff (!rst_n || aborting)
                   ctu_start_valid && ctu_start_ready |-> lv_bank_free[ctu_desc[0]])
  else $error("jv_rec_syntax_chk: CTU started on bank %0d in use", ctu_desc[0]);

  // Hold the events until they are taken
  assert property (@(posedge clk) disable iff (!rst_n || aborting) cu_valid && !cu_ready |=> cu_valid)
  else $error("jv_rec_syntax_chk: CU event dropped before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n || aborting)
                   ctu_start_valid && !ctu_start_ready |=> ctu_start_valid && $stable(ctu_desc))
  else $error("jv_rec_syntax_chk: CTU start changed before it was taken");

  // Take a CU event and a CTU start in different cycles, and a skip CU without levels
  assert property (@(posedge clk) disable iff (!rst_n || aborting)
                   cu_valid && cu_ready |-> !(ctu_start_valid && ctu_start_ready))
  else $error("jv_rec_syntax_chk: CU event and CTU start taken together");

  assert property (@(posedge clk) disable iff (!rst_n || aborting) cu_valid && cu_pred == 3'd0 |-> cu_cbf == 48'd0)
  else $error("jv_rec_syntax_chk: skip CU event with coded blocks %h", cu_cbf);

  // Write the four side beats in order after the CTU end, then report
  assert property (@(posedge clk) disable iff (!rst_n || aborting) ro_side_en |-> side_pending)
  else $error("jv_rec_syntax_chk: side data written before the CTU end");

  assert property (@(posedge clk) disable iff (!rst_n || aborting)
                   ro_side_en && ro_side_beat != 2'd3 |=> ro_side_en && ro_side_beat == $past(ro_side_beat) + 2'd1)
  else $error("jv_rec_syntax_chk: side beats out of order");

  assert property (@(posedge clk) disable iff (!rst_n || aborting) ro_side_en && ro_side_beat == 2'd3 |=> side_done)
  else $error("jv_rec_syntax_chk: side_done missing after the last beat");

  assert property (@(posedge clk) disable iff (!rst_n || aborting) side_done |-> side_pending && !ro_side_en)
  else $error("jv_rec_syntax_chk: side_done without a CTU end");

  // Keep every ready and valid output low in reset
  assert property (@(posedge clk) !rst_n |-> !se_valid && !cu_ready && !ctu_start_ready && !ctu_end_ready)
  else $error("jv_rec_syntax_chk: port active in reset");

  // Free both banks and go idle after an abort
  assert property (@(posedge clk) disable iff (!rst_n) aborting |=> lv_bank_free == 2'b11)
  else $error("jv_rec_syntax_chk: bank held after abort");

endmodule

bind jv_rec_syntax jv_rec_syntax_chk u_jv_rec_syntax_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .aborting       (aborting),
    .idle           (idle),
    .lv_wr_en       (lv_wr_en),
    .lv_wr_bank     (lv_wr_bank),
    .lv_bank_free   (lv_bank_free),
    .cu_valid       (cu_valid),
    .cu_ready       (cu_ready),
    .cu_pred        (cu_pred),
    .cu_cbf         ({cu_cbf_cr, cu_cbf_cb, cu_cbf_y}),
    .ctu_start_valid(ctu_start_valid),
    .ctu_start_ready(ctu_start_ready),
    .ctu_desc       (ctu_desc),
    .ctu_end_valid  (ctu_end_valid),
    .ctu_end_ready  (ctu_end_ready),
    .ro_side_en     (ro_side_en),
    .ro_side_beat   (ro_side_beat),
    .side_done      (side_done),
    .se_valid       (se_valid),
    .se_ready       (se_ready),
    .se_data        (se_data),
    .se_type        (se_type),
    .se_last        (se_last)
);

// Sequencer invariants
module jv_rec_syntax_seq_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic       go,
    input logic [2:0] state_reg,
    input logic       is_leaf,
    input logic       has_chroma,
    input logic [2:0] leaf_coded,
    input logic [2:0] block_any,
    input logic       delay_push,
    input logic       queue_full
);

  localparam logic [2:0] S_TT = 3'd3;

  // Match every coded block flag with the levels in the store
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   go && state_reg == S_TT && is_leaf
                   |-> leaf_coded[0] == block_any[0]
                       && leaf_coded[1] == (has_chroma && block_any[1])
                       && leaf_coded[2] == (has_chroma && block_any[2]))
  else $error("jv_rec_syntax_seq_chk: cbf %b of a leaf disagrees with its stored levels %b", leaf_coded, block_any);

  // Never push a delayed event into a full queue
  assert property (@(posedge clk) disable iff (!rst_n || flush) delay_push |-> !queue_full)
  else $error("jv_rec_syntax_seq_chk: event pushed into the full queue");

endmodule

bind jv_rec_syntax_seq jv_rec_syntax_seq_chk u_jv_rec_syntax_seq_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .go        (go),
    .state_reg (state_reg),
    .is_leaf   (is_leaf),
    .has_chroma(has_chroma),
    .leaf_coded(leaf_coded),
    .block_any (unused_any),
    .delay_push(delay2_valid_reg),
    .queue_full(unused_full)
);

// Motion neighbor invariants
module jv_rec_mv_chk (
    input logic clk,
    input logic rst_n,
    input logic aborting,
    input logic start_take,
    input logic end_take,
    input logic cu_take,
    input logic load_reg,
    input logic store_reg
);

  // Take no CU while the above motion of the CTU loads
  assert property (@(posedge clk) disable iff (!rst_n || aborting) cu_take |-> !load_reg && !start_take)
  else $error("jv_rec_mv_chk: CU taken while the CTU's above motion loads");

  // Store the CTU's bottom motion before the next CTU reads the buffer
  assert property (@(posedge clk) disable iff (!rst_n || aborting) start_take |-> !store_reg && !end_take)
  else $error("jv_rec_mv_chk: CTU start before the previous CTU's motion is stored");

endmodule

bind jv_rec_mv jv_rec_mv_chk u_jv_rec_mv_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .aborting  (aborting),
    .start_take(start_take),
    .end_take  (end_take),
    .cu_take   (cu_take),
    .load_reg  (load_reg),
    .store_reg (store_reg)
);
