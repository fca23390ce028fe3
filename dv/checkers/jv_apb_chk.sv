// APB4 slave port checker
module jv_apb_chk #(
  parameter int ADDR_W = 12,
  parameter bit ALWAYS_READY = 1'b0,
  parameter bit QUIET = 1'b0
) (
  input logic              clk,
  input logic              rst_n,
  input logic              psel,
  input logic              penable,
  input logic              pwrite,
  input logic [ADDR_W-1:0] paddr,
  input logic [31:0]       pwdata,
  input logic [3:0]        pstrb,
  input logic [2:0]        pprot,
  input logic [31:0]       prdata,
  input logic              pready,
  input logic              pslverr
);

  // Failure counts, one per property
  int failures = 0;
  int fail_enable = 0;
  int fail_setup = 0;
  int fail_entry = 0;
  int fail_hold = 0;
  int fail_stable = 0;
  int fail_end = 0;
  int fail_known = 0;
  int fail_reset = 0;
  int fail_ready = 0;
  int fail_read_strobe = 0;

  // Completed transfers seen
  longint unsigned transfers = 0;
  longint unsigned error_transfers = 0;

  `define JV_APB_CHK_FAIL(counter, text) \
    begin \
      counter++; \
      failures++; \
      if (!QUIET) $error text; \
    end

  always @(posedge clk) begin
    if (rst_n && psel && penable && pready) begin
      transfers++;
      if (pslverr) error_transfers++;
    end
  end

  enable_needs_select: assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
    else `JV_APB_CHK_FAIL(fail_enable, ("PENABLE without PSEL"))

  setup_then_access: assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
    else `JV_APB_CHK_FAIL(fail_setup, ("setup phase not followed by an access phase"))

  access_after_setup: assert property (@(posedge clk) disable iff (!rst_n) $rose(penable) |-> $past(psel))
    else `JV_APB_CHK_FAIL(fail_entry, ("access phase without a setup phase"))

  hold_while_waiting: assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable)
    else `JV_APB_CHK_FAIL(fail_hold, ("access dropped before PREADY"))

  stable_in_transfer: assert property (@(posedge clk) disable iff (!rst_n)
    psel && !(penable && pready) |=> $stable({pwrite, paddr, pwdata, pstrb, pprot}))
    else `JV_APB_CHK_FAIL(fail_stable, ("address, control or write data changed inside a transfer"))

  enable_falls_after_transfer: assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready |=> !penable)
    else `JV_APB_CHK_FAIL(fail_end, ("PENABLE still high after the transfer"))

  // Two-state simulators never see X, so these properties fire only in four-state simulation
  known_select: assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({psel, penable}))
    else `JV_APB_CHK_FAIL(fail_known, ("unknown PSEL or PENABLE out of reset"))

  known_response: assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable |-> !$isunknown({pready, pslverr}))
    else `JV_APB_CHK_FAIL(fail_known, ("unknown PREADY or PSLVERR in an access phase"))

  reset_quiet: assert property (@(posedge clk) !rst_n |-> !psel && !penable && !pready)
    else `JV_APB_CHK_FAIL(fail_reset, ("PSEL, PENABLE or PREADY high during reset"))

  read_strobe_zero: assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == 4'b0)
    else `JV_APB_CHK_FAIL(fail_read_strobe, ("PSTRB not zero on a read"))

  generate
    if (ALWAYS_READY) begin : g_ready
      no_wait_states: assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> pready)
        else `JV_APB_CHK_FAIL(fail_ready, ("PREADY low in an access phase"))
    end
  endgenerate

  `undef JV_APB_CHK_FAIL

endmodule
