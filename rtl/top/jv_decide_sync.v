// DECIDE port schedule and slot release

module jv_decide_sync (
    input wire clk,
    input wire rst_n,
    input wire aborting,

    input wire accept,
    input wire md_commit,
    input wire fme_done,

    output wire fme_rd_grant,
    output wire imv_release
);

  reg odd_reg;
  reg md_seen_reg;
  reg fme_seen_reg;

  wire md_have = md_seen_reg || md_commit;
  wire fme_have = fme_seen_reg || fme_done;
  wire finished = md_have && fme_have;

  // Count cycle parity from the accept, the accept cycle being even
  always @(posedge clk) begin
    if (!rst_n) begin
      odd_reg <= 1'b0;
    end else begin
      odd_reg <= accept || !odd_reg;
    end
  end

  // End the CTU when both units are done with the integer-motion slot
  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      md_seen_reg  <= 1'b0;
      fme_seen_reg <= 1'b0;
    end else begin
      md_seen_reg  <= md_have && !finished;
      fme_seen_reg <= fme_have && !finished;
    end
  end

  assign fme_rd_grant = odd_reg && !accept;
  assign imv_release  = finished && !aborting;

endmodule
