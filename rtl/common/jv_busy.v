// Stage busy counter

`include "jv_defs.vh"

module jv_busy (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         start,
    input  wire                         busy,
    input  wire                         done,
    output wire                         stat_valid,
    output wire [`JV_CYCLE_COUNT_W-1:0] stat_cycles
);

  localparam [`JV_CYCLE_COUNT_W-1:0] COUNT_MAX = {`JV_CYCLE_COUNT_W{1'b1}};

  reg                         active_reg;
  reg                         active_next;
  reg [`JV_CYCLE_COUNT_W-1:0] count_reg;
  reg [`JV_CYCLE_COUNT_W-1:0] count_next;
  reg                         stat_valid_reg;
  reg [`JV_CYCLE_COUNT_W-1:0] stat_cycles_reg;
  reg [`JV_CYCLE_COUNT_W-1:0] base;
  reg [`JV_CYCLE_COUNT_W-1:0] total;

  // Count this cycle, saturating
  always @(*) begin
    base = start ? {`JV_CYCLE_COUNT_W{1'b0}} : count_reg;
    if (busy && (start || active_reg) && base != COUNT_MAX) begin
      total = base + 1'b1;
    end else begin
      total = base;
    end
  end

  // Track the CTU in progress
  always @(*) begin
    active_next = active_reg;
    count_next  = count_reg;
    if (start || active_reg) begin
      count_next = total;
    end
    if (start) begin
      active_next = 1'b1;
    end
    if (done) begin
      active_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg      <= 1'b0;
      count_reg       <= {`JV_CYCLE_COUNT_W{1'b0}};
      stat_valid_reg  <= 1'b0;
      stat_cycles_reg <= {`JV_CYCLE_COUNT_W{1'b0}};
    end else begin
      active_reg     <= active_next;
      count_reg      <= count_next;
      stat_valid_reg <= done && (start || active_reg);
      if (done && (start || active_reg)) begin
        stat_cycles_reg <= total;
      end
    end
  end

  assign stat_valid  = stat_valid_reg;
  assign stat_cycles = stat_cycles_reg;

endmodule
