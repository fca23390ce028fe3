// AXI4-Stream port checker
module jv_axis_chk #(
  parameter int DATA_W = 64,
  parameter int USER_W = 1,
  parameter bit READY_ALWAYS = 1'b0,
  parameter bit QUIET = 1'b0
) (
  input logic              clk,
  input logic              rst_n,
  input logic              tvalid,
  input logic              tready,
  input logic [DATA_W-1:0] tdata,
  input logic [USER_W-1:0] tuser,
  input logic              tlast
);

  // Failure counts, one per property
  int failures = 0;
  int fail_hold = 0;
  int fail_known = 0;
  int fail_reset = 0;
  int fail_ready = 0;

  // Transfers seen
  longint unsigned transfers = 0;
  longint unsigned packets = 0;

  `define JV_AXIS_CHK_FAIL(counter, text) \
    begin \
      counter++; \
      failures++; \
      if (!QUIET) $error text; \
    end

  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      transfers++;
      if (tlast) packets++;
    end
  end

  hold: assert property (@(posedge clk) disable iff (!rst_n)
    tvalid && !tready |=> tvalid && $stable({tdata, tuser, tlast}))
    else `JV_AXIS_CHK_FAIL(fail_hold, ("TVALID dropped or payload changed before TREADY"))

  // Two-state simulators never see X, so this property fires only in four-state simulation
  known: assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({tvalid, tready}))
    else `JV_AXIS_CHK_FAIL(fail_known, ("unknown TVALID or TREADY out of reset"))

  reset_quiet: assert property (@(posedge clk) !rst_n |-> !tvalid && !tready)
    else `JV_AXIS_CHK_FAIL(fail_reset, ("TVALID or TREADY high during reset"))

  generate
    if (READY_ALWAYS) begin : g_ready
      ready_always: assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> tready)
        else `JV_AXIS_CHK_FAIL(fail_ready, ("TREADY low while TVALID is high"))
    end
  endgenerate

  `undef JV_AXIS_CHK_FAIL

endmodule
