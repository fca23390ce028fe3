// Stage budget checker

module jv_busy_chk #(
    parameter int BOUND = 3000
) (
    input logic        clk,
    input logic        rst_n,
    input logic        stat_valid,
    input logic [15:0] stat_cycles
);

  // Keep every CTU within the stage budget
  assert property (@(posedge clk) disable iff (!rst_n) stat_valid |-> stat_cycles <= BOUND)
  else $error("jv_busy_chk: %m stage took %0d busy cycles, above %0d", stat_cycles, BOUND);

endmodule
