// Ring ownership checker

module jv_ring_chk #(
    parameter SLOTS   = 2,
    parameter SLOT_W  = 1,
    parameter COUNT_W = 2
) (
    input wire               clk,
    input wire               rst_n,
    input wire               prod_ready,
    input wire [ SLOT_W-1:0] prod_slot,
    input wire               prod_commit,
    input wire               cons_valid,
    input wire [ SLOT_W-1:0] cons_slot,
    input wire               cons_release,
    input wire               flush,
    input wire [COUNT_W-1:0] count
);

  // Shadow of the filled slots
  reg [SLOTS-1:0] held;
  reg             started;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      held <= '0;
    end else begin
      if (prod_commit && prod_ready) begin
        held[prod_slot] <= 1'b1;
      end
      if (cons_release && cons_valid) begin
        held[cons_slot] <= 1'b0;
      end
    end
    started <= rst_n;
  end

  function automatic int ring_add(input int slot, input int step);
    return (slot + step) % SLOTS;
  endfunction

  // Handshake rules of the producer and the consumer
  a_commit_ready :
  assert property (@(posedge clk) disable iff (!rst_n) prod_commit |-> prod_ready)
  else $error("jv_ring: commit while no slot is free");
  a_release_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cons_release |-> cons_valid)
  else $error("jv_ring: release while no slot is filled");

  // Count agrees with the flags and moves by the pulses
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= SLOTS)
  else $error("jv_ring: count %0d above %0d", count, SLOTS);
  a_ready_count :
  assert property (@(posedge clk) disable iff (!rst_n) prod_ready == (count < SLOTS))
  else $error("jv_ring: prod_ready disagrees with count");
  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) cons_valid == (count != 0))
  else $error("jv_ring: cons_valid disagrees with count");
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) started && !flush |=> count == $past(
      count
  ) + ($past(
      prod_commit
  ) ? 1 : 0) - ($past(
      cons_release
  ) ? 1 : 0))
  else $error("jv_ring: count did not follow commit and release");
  a_count_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> count == $countones(held))
  else $error("jv_ring: count %0d but %0d slots held", count, $countones(held));

  // No slot goes to the producer while it is held, and the consumer sees a held slot
  a_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) started && prod_ready |-> !held[prod_slot])
  else $error("jv_ring: slot %0d offered while held", prod_slot);
  a_held_slot :
  assert property (@(posedge clk) disable iff (!rst_n) started && cons_valid |-> held[cons_slot])
  else $error("jv_ring: slot %0d offered to the consumer but not filled", cons_slot);
  a_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n) prod_slot == ring_add(cons_slot, count))
  else $error("jv_ring: slots not filled in ring order");

  // Flush returns every slot
  a_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> count == 0 && prod_ready && !cons_valid)
  else $error("jv_ring: flush left slots held");

endmodule

bind jv_ring jv_ring_chk #(
    .SLOTS  (SLOTS),
    .SLOT_W (SLOT_W),
    .COUNT_W(COUNT_W)
) u_jv_ring_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .prod_ready  (prod_ready),
    .prod_slot   (prod_slot),
    .prod_commit (prod_commit),
    .cons_valid  (cons_valid),
    .cons_slot   (cons_slot),
    .cons_release(cons_release),
    .flush       (flush),
    .count       (count)
);
