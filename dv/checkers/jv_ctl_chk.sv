// Control unit checker

module jv_ctl_chk (
    input logic clk,
    input logic rst_n,

    // Command queue
    input logic [2:0] queue_level,
    input logic       queue_empty,
    input logic       queue_full,
    input logic       queue_pop,
    input logic       queue_clear,
    input logic       cmd_push,
    input logic       cmd_accept,

    // Sequencing and abort
    input logic abort_request,
    input logic abort_units,
    input logic units_idle,
    input logic abort_done,
    input logic status_aborting,
    input logic status_busy,
    input logic status_ref_valid,
    input logic pic_start,

    // Interrupt
    input logic [2:0] irq_status,
    input logic [2:0] irq_enable,
    input logic       irq,

    // Handshakes
    input logic        s_apb_pready,
    input logic        ctu_valid,
    input logic        ctu_ready,
    input logic [63:0] ctu_desc,
    input logic        rec_done_ready,
    input logic        m_done_tvalid,
    input logic        m_done_tready,
    input logic [63:0] m_done_tdata,
    input logic        se_abort_valid,
    input logic        s_bits_tready,
    input logic        s_ref_tready,

    // Picture on the stream
    input logic       stream_sof,
    input logic [1:0] stream_lead_reg
);

  // Queue level stays within the depth
  assert property (@(posedge clk) disable iff (!rst_n) queue_level <= 3'd4)
  else $error("jv_ctl_chk: queue level %0d above 4", queue_level);

  assert property (@(posedge clk) disable iff (!rst_n) queue_empty == (queue_level == 3'd0) &&
                   queue_full == (queue_level == 3'd4))
  else $error("jv_ctl_chk: queue flags disagree with level %0d", queue_level);

  // Never pop an empty queue
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> !queue_empty)
  else $error("jv_ctl_chk: pop from an empty queue");

  // Take the level step from push and pop
  assert property (@(posedge clk) disable iff (!rst_n)
                   !queue_clear && cmd_push && cmd_accept && !queue_pop |=> queue_level == $past(
      queue_level
  ) + 3'd1)
  else $error("jv_ctl_chk: accepted push did not raise the level");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !queue_clear && queue_pop && !(cmd_push && cmd_accept) |=> queue_level == $past(
      queue_level
  ) - 3'd1)
  else $error("jv_ctl_chk: pop did not lower the level");

  assert property (@(posedge clk) disable iff (!rst_n)
                   !queue_clear && !queue_pop && !(cmd_push && cmd_accept) |=> queue_level == $past(
      queue_level
  ))
  else $error("jv_ctl_chk: queue level moved without push or pop");

  // Refuse pushes when full or aborting
  assert property (@(posedge clk) disable iff (!rst_n) (queue_full || status_aborting) |-> !cmd_accept)
  else $error("jv_ctl_chk: command accepted while full or aborting");

  // Keep the pipeline quiet during an abort
  assert property (@(posedge clk) disable iff (!rst_n) status_aborting |-> !ctu_valid && !queue_pop && !pic_start)
  else $error("jv_ctl_chk: CTU issue or pop during an abort");

  assert property (@(posedge clk) disable iff (!rst_n) abort_units |-> status_aborting)
  else $error("jv_ctl_chk: abort level outside an abort");

  assert property (@(posedge clk) disable iff (!rst_n) abort_request && !status_aborting |=> abort_units)
  else $error("jv_ctl_chk: abort write did not raise the abort level");

  assert property (@(posedge clk) disable iff (!rst_n) abort_units && !$past(
      abort_units
  ) |=> abort_units)
  else $error("jv_ctl_chk: abort level shorter than two cycles");

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      abort_units
  ) && !abort_units |-> $past(
      units_idle
  ))
  else $error("jv_ctl_chk: abort level dropped before every unit was idle");

  assert property (@(posedge clk) disable iff (!rst_n) abort_done |-> status_aborting && !abort_units)
  else $error("jv_ctl_chk: abort done outside the record phase");

  assert property (@(posedge clk) disable iff (!rst_n)
                   abort_done |=> queue_level == 3'd0 && !status_ref_valid && !status_aborting && !status_busy &&
                                  irq_status[2])
  else $error("jv_ctl_chk: state after abort done");

  // Interrupt follows the enabled status
  assert property (@(posedge clk) irq == (rst_n && (irq_status & irq_enable) != 3'd0))
  else $error("jv_ctl_chk: irq %0d with status %b enable %b", irq, irq_status, irq_enable);

  // Hold every valid and ready low in reset
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready && !ctu_valid && !rec_done_ready && !m_done_tvalid &&
                   !se_abort_valid && !s_bits_tready && !s_ref_tready && !irq)
  else $error("jv_ctl_chk: valid or ready high in reset");

  // Keep the stream picture within the running picture and three queued commands, as two row-store halves allow
  assert property (@(posedge clk) disable iff (!rst_n) stream_sof && !queue_pop && !queue_clear |->
                   stream_lead_reg != 2'd3)
  else $error("jv_ctl_chk: first beat of a picture beyond the third queued command");

  // Check the low end only in a build that has seen a stream, as the frame build has none
  logic stream_seen;
  always_ff @(posedge clk) begin
    if (!rst_n) stream_seen <= 1'b0;
    else if (stream_sof) stream_seen <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) stream_seen && queue_pop && !stream_sof && !queue_clear |->
                   stream_lead_reg != 2'd0)
  else $error("jv_ctl_chk: pop while the running picture has not started on the stream");

  // Hold a descriptor until taken, unless an abort withdraws it
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctu_valid && !ctu_ready && !abort_request |=> ctu_valid && $stable(
      ctu_desc
  ))
  else $error("jv_ctl_chk: CTU descriptor dropped or changed before it was taken");

  // Hold a done record until taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_done_tvalid && !m_done_tready |=> m_done_tvalid && $stable(
      m_done_tdata
  ))
  else $error("jv_ctl_chk: done record dropped or changed before it was taken");

endmodule

// Bit count run invariants
module jv_ctl_bits_chk #(
    parameter RUNS      = 4,
    parameter POINTER_W = 2,
    parameter LEVEL_W   = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [POINTER_W-1:0] head_reg,
    input logic [POINTER_W-1:0] tail_reg,
    input logic [  LEVEL_W-1:0] level_reg,
    input logic [     RUNS-1:0] held,
    input logic [     RUNS-1:0] aborted,
    input logic [     RUNS-1:0] packets_held,
    input logic                 count_fire,
    input logic                 live_hit,
    input logic                 aborted_hit,
    input logic                 push,
    input logic                 matched_valid,
    input logic                 error
);

  // Keep the level within the runs and in step with the pointers
  assert property (@(posedge clk) disable iff (!rst_n) level_reg <= LEVEL_W'(RUNS))
  else $error("jv_ctl_bits_chk: level %0d above %0d runs", level_reg, RUNS);

  assert property (@(posedge clk) disable iff (!rst_n) POINTER_W'(tail_reg - head_reg) == POINTER_W'(level_reg))
  else $error("jv_ctl_bits_chk: level %0d, pointers %0d %0d", level_reg, head_reg, tail_reg);

  // Hold at least one packet in every run that is not aborted
  assert property (@(posedge clk) disable iff (!rst_n) (held & ~aborted & ~packets_held) == '0)
  else $error("jv_ctl_bits_chk: live run without packets, held %b aborted %b", held, aborted);

  // Take no count from an empty table, and flag every count that arrives then
  assert property (@(posedge clk) disable iff (!rst_n) live_hit |-> level_reg != '0)
  else $error("jv_ctl_bits_chk: count matched while no run is held");

  assert property (@(posedge clk) disable iff (!rst_n) count_fire && level_reg == '0 |=> error)
  else $error("jv_ctl_bits_chk: count with no run held did not raise the error");

  // Give every count one outcome
  assert property (@(posedge clk) disable iff (!rst_n) count_fire |=> $onehot(
      {matched_valid, error, $past(aborted_hit && !live_hit)}
  ))
  else $error("jv_ctl_bits_chk: count matched, dropped and flagged at once");

  assert property (@(posedge clk) disable iff (!rst_n) !count_fire |=> !matched_valid && !error)
  else $error("jv_ctl_bits_chk: match or error without a count");

  // Drop the oldest run for a new one when the table is full
  assert property (@(posedge clk) disable iff (!rst_n)
                   push && !live_hit && level_reg == LEVEL_W'(RUNS) |=> level_reg == LEVEL_W'(RUNS))
  else $error("jv_ctl_bits_chk: full table did not drop a run for the new one");

endmodule

bind jv_ctl_bits jv_ctl_bits_chk #(
    .RUNS     (RUNS),
    .POINTER_W(POINTER_W),
    .LEVEL_W  (LEVEL_W)
) u_jv_ctl_bits_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .head_reg     (head_reg),
    .tail_reg     (tail_reg),
    .level_reg    (level_reg),
    .held         (held),
    .aborted      (aborted),
    .packets_held (packets_held),
    .count_fire   (count_fire),
    .live_hit     (live_hit),
    .aborted_hit  (aborted_hit),
    .push         (push),
    .matched_valid(matched_valid),
    .error        (error)
);
