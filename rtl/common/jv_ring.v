// Ring slot ownership

module jv_ring #(
    parameter SLOTS   = 2,
    parameter SLOT_W  = (SLOTS > 2) ? $clog2(SLOTS) : 1,
    parameter COUNT_W = $clog2(SLOTS + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    output wire               prod_ready,
    output wire [ SLOT_W-1:0] prod_slot,
    input  wire               prod_commit,
    output wire               cons_valid,
    output wire [ SLOT_W-1:0] cons_slot,
    input  wire               cons_release,
    input  wire               flush,
    output wire [COUNT_W-1:0] count
);

  localparam integer LAST_INDEX = SLOTS - 1;
  localparam integer FULL_COUNT = SLOTS;
  localparam [SLOT_W-1:0] SLOT_LAST = LAST_INDEX[SLOT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_FULL = FULL_COUNT[COUNT_W-1:0];

  reg [SLOT_W-1:0] write_slot_reg;
  reg [SLOT_W-1:0] read_slot_reg;
  reg [COUNT_W-1:0] count_reg;

  // Ignore pulses that break the handshake rules
  wire commit = prod_commit && count_reg != COUNT_FULL;
  wire retire = cons_release && count_reg != {COUNT_W{1'b0}};

  // Advance the ring pointers
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_slot_reg <= {SLOT_W{1'b0}};
      read_slot_reg  <= {SLOT_W{1'b0}};
      count_reg      <= {COUNT_W{1'b0}};
    end else begin
      if (commit) begin
        write_slot_reg <= (write_slot_reg == SLOT_LAST) ? {SLOT_W{1'b0}} : write_slot_reg + 1'b1;
      end
      if (retire) begin
        read_slot_reg <= (read_slot_reg == SLOT_LAST) ? {SLOT_W{1'b0}} : read_slot_reg + 1'b1;
      end
      if (commit && !retire) begin
        count_reg <= count_reg + 1'b1;
      end else if (retire && !commit) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  assign prod_ready = count_reg != COUNT_FULL;
  assign prod_slot  = write_slot_reg;
  assign cons_valid = count_reg != {COUNT_W{1'b0}};
  assign cons_slot  = read_slot_reg;
  assign count      = count_reg;

endmodule
