// Stage statistics of two units

`include "jv_defs.vh"

module jv_stat_join (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire                         a_valid,
    input wire [`JV_CYCLE_COUNT_W-1:0] a_cycles,
    input wire                         b_valid,
    input wire [`JV_CYCLE_COUNT_W-1:0] b_cycles,

    output wire                         stat_valid,
    output wire [`JV_CYCLE_COUNT_W-1:0] stat_cycles
);

  localparam CW = `JV_CYCLE_COUNT_W;

  reg          a_seen_reg;
  reg [CW-1:0] a_reg;
  reg          b_seen_reg;
  reg [CW-1:0] b_reg;
  reg          stat_valid_reg;
  reg [CW-1:0] stat_cycles_reg;

  wire          a_have = a_seen_reg || a_valid;
  wire          b_have = b_seen_reg || b_valid;
  wire [CW-1:0] a_value = a_valid ? a_cycles : a_reg;
  wire [CW-1:0] b_value = b_valid ? b_cycles : b_reg;
  wire          both = a_have && b_have;

  // Hold the first report until the other unit finishes the same CTU
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      a_seen_reg     <= 1'b0;
      b_seen_reg     <= 1'b0;
      stat_valid_reg <= 1'b0;
    end else begin
      stat_valid_reg <= both;
      a_seen_reg     <= a_have && !both;
      b_seen_reg     <= b_have && !both;
    end
  end

  always @(posedge clk) begin
    if (a_valid) begin
      a_reg <= a_cycles;
    end
    if (b_valid) begin
      b_reg <= b_cycles;
    end
    if (both) begin
      stat_cycles_reg <= (a_value > b_value) ? a_value : b_value;
    end
  end

  assign stat_valid  = stat_valid_reg;
  assign stat_cycles = stat_cycles_reg;

endmodule
