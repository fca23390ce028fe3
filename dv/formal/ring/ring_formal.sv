// Ring ownership proof harness

module ring_formal (
    input wire clk,
    input wire rst_n,
    input wire prod_commit,
    input wire cons_release,
    input wire flush
);

  localparam integer SLOTS = 3;

  wire       prod_ready;
  wire [1:0] prod_slot;
  wire       cons_valid;
  wire [1:0] cons_slot;
  wire [1:0] count;

  jv_ring #(
      .SLOTS(SLOTS)
  ) dut (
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

  // Start in reset
  reg started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Keep to the handshake rules
  always @(*) begin
    if (prod_commit) begin
      assume (prod_ready);
    end
    if (cons_release) begin
      assume (cons_valid);
    end
  end

  // Shadow model: the filled slots in fill order, oldest first
  reg     [1:0] held       [0:SLOTS-1];
  reg     [1:0] held_count;
  reg           flushed;

  integer       i;
  always @(posedge clk) begin
    flushed <= !rst_n || flush;
    if (!rst_n || flush) begin
      held_count <= 2'd0;
    end else begin
      if (cons_release) begin
        for (i = 0; i < SLOTS - 1; i = i + 1) begin
          held[i] <= held[i+1];
        end
      end
      if (prod_commit) begin
        held[held_count-{1'b0, cons_release}] <= prod_slot;
      end
      held_count <= held_count + {1'b0, prod_commit} - {1'b0, cons_release};
    end
  end

  // Membership of the producer slot in the shadow
  reg prod_slot_held;
  always @(*) begin
    prod_slot_held = 1'b0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (i < held_count && held[i] == prod_slot) begin
        prod_slot_held = 1'b1;
      end
    end
  end

  // Ring position of each held slot
  function [1:0] ring_add(input [1:0] slot, input [1:0] step);
    reg [2:0] sum;
    begin
      sum = {1'b0, slot} + {1'b0, step};
      ring_add = (sum >= SLOTS) ? sum - SLOTS : sum[1:0];
    end
  endfunction

  always @(posedge clk) begin
    if (started && rst_n) begin
      // Slot numbers stay inside the ring
      assert (prod_slot < SLOTS);
      assert (cons_slot < SLOTS);
      assert (held_count <= SLOTS);

      // No slot goes to the producer while a consumer holds it
      if (prod_ready) begin
        assert (!prod_slot_held);
      end

      // A free slot is always offered, so none is lost
      assert (prod_ready == (held_count < SLOTS));

      // The consumer sees the oldest filled slot
      assert (cons_valid == (held_count != 2'd0));
      if (cons_valid) begin
        assert (cons_slot == held[0]);
      end
      assert (count == held_count);

      // Slots are filled in ring order, each held once
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (i < held_count) begin
          assert (held[i] == ring_add(cons_slot, i[1:0]));
        end
      end
      assert (prod_slot == ring_add(cons_slot, count));

      // Flush returns every slot
      if (flushed) begin
        assert (count == 2'd0);
        assert (prod_ready);
        assert (!cons_valid);
      end
    end
  end

endmodule
