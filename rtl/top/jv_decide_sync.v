// DECIDE port schedule and CTU end

module jv_decide_sync (
    input wire clk,
    input wire rst_n,
    input wire aborting,

    input wire accept,
    input wire md_commit,
    input wire fme_done,
    input wire fme_free,
    input wire pred_idle,

    output wire fme_rd_grant,
    output wire all_lanes,
    output wire win_free,
    output wire imv_release
);

  reg  odd_reg;
  reg  md_seen_reg;
  reg  fme_seen_reg;
  reg  window_reg;

  wire md_have = md_seen_reg || md_commit;
  wire fme_have = fme_seen_reg || fme_done;
  wire window_have = window_reg || fme_free;
  wire finished = md_have && fme_have && pred_idle;

  // End the CTU when both units are done and the service has answered every request. Hold the window for the
  // service after jv_fme lets it go, and lend the service jv_fme's lanes meanwhile
  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      window_reg   <= 1'b0;
      fme_seen_reg <= 1'b0;
      md_seen_reg  <= 1'b0;
    end else begin
      md_seen_reg  <= md_have && !finished;
      fme_seen_reg <= fme_have && !finished;
      window_reg   <= window_have && !finished;
    end
  end

  assign fme_rd_grant = odd_reg && !accept;
  assign imv_release  = finished && !aborting;
  assign win_free     = finished && window_have && !aborting;
  assign all_lanes    = fme_have && !aborting;

  // Count cycle parity from the accept, the accept cycle being even
  always @(posedge clk) begin
    if (!rst_n) begin
      odd_reg <= 1'b0;
    end else begin
      odd_reg <= accept || !odd_reg;
    end
  end

endmodule
