// Cycle watchdog
module jv_watchdog
  import jv_tb_pkg::*;
#(
  parameter string NAME = "watchdog",
  parameter longint unsigned LIMIT = 1_000_000,
  parameter longint unsigned IDLE_LIMIT = 0
) (
  input logic clk,
  input logic progress
);

  longint unsigned limit;
  longint unsigned idle_limit;
  longint unsigned report_every;
  longint unsigned cycle;
  longint unsigned idle;

  initial begin
    limit = longint'(jv_plusarg_int(NAME, int'(LIMIT)));
    idle_limit = longint'(jv_plusarg_int({NAME, "_idle"}, int'(IDLE_LIMIT)));
    report_every = longint'(jv_plusarg_int({NAME, "_report"}, 0));
    cycle = 0;
    idle = 0;
  end

  // Raise the limit, for a test that knows it needs longer
  function automatic void set_limit(longint unsigned cycles);
    limit = cycles;
  endfunction

  function automatic void set_idle_limit(longint unsigned cycles);
    idle_limit = cycles;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    idle <= progress === 1'b1 ? 0 : idle + 1;
    if (report_every != 0 && cycle != 0 && cycle % report_every == 0) begin
      $display("%s: %0d cycles", NAME, cycle);
    end
    if (cycle >= limit) begin
      $display("TEST FAILED: %s expired after %0d cycles", NAME, cycle);
      $fatal(1, "%s: cycle limit %0d reached", NAME, limit);
    end
    if (idle_limit != 0 && idle >= idle_limit) begin
      $display("TEST FAILED: %s saw no progress for %0d cycles (at cycle %0d)", NAME, idle, cycle);
      $fatal(1, "%s: idle limit %0d reached", NAME, idle_limit);
    end
  end

endmodule
