// Fractional refinement checker

`include "jv_defs.vh"

module jv_fme_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         aborting,
    input logic                         idle,
    input logic                         pic_inter,
    input logic                         in_valid,
    input logic                         in_ready,
    input logic [       `JV_DESC_W-1:0] in_desc,
    input logic                         imv_rd_en,
    input logic [       `JV_PU_W-1:0] imv_rd_pu,
    input logic                         fme_rd_grant,
    input logic                         rd_en,
    input logic [                  1:0] rd_plane,
    input logic                         win_req,
    input logic [                  5:0] win_req_col,
    input logic [                  5:0] win_req_row,
    input logic                         win_grant,
    input logic                         win_free,
    input logic [                  2:0] win_lane_rd_en,
    input logic [                  2:0] win_lane_rd_plane,
    input logic [ 3*`JV_WIN_LANE_X_W-1:0] win_lane_rd_x,
    input logic [   3*`JV_WIN_WORD_W-1:0] win_lane_rd_word,
    input logic [    `JV_WIN_PHASE_W-1:0] win_phase,
    input logic [                  6:0] fmv_count,
    input logic                         done,
    input logic                         stat_valid,
    input logic [`JV_CYCLE_COUNT_W-1:0] stat_cycles,

    // Internal state
    input logic [2:0] state_reg
);

  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_GRANT = 3'd1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Nothing leaves while reset is asserted, from the first reset edge on
  logic reset_seen = 1'b0;
  always @(posedge clk) begin
    reset_seen <= !rst_n;
  end

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n && reset_seen |-> !in_ready && !imv_rd_en && !rd_en && !win_req && win_lane_rd_en == 3'b000
      && !win_free && !done)
  else $error("jv_fme_chk: request or ready during reset");

  // Handshakes
  a_req_hold :
  assert property (win_req && !win_grant && !aborting |=> win_req && $stable(win_req_col) && $stable(win_req_row))
  else $error("jv_fme_chk: window request withdrawn or changed before the grant");
  a_accept_idle :
  assert property (in_valid && in_ready |-> state_reg == STATE_IDLE)
  else $error("jv_fme_chk: CTU accepted while another one runs");
  a_ready_abort :
  assert property (aborting |-> !in_ready)
  else $error("jv_fme_chk: CTU accepted during abort");

  // Window lanes: phase rule, words of the luma window, reads only while granted
  for (genvar lane = 0; lane < 3; lane++) begin : g_lane
    wire [`JV_WIN_WORD_W-1:0] word = win_lane_rd_word[lane*`JV_WIN_WORD_W+:`JV_WIN_WORD_W];
    wire signed [`JV_WIN_LANE_X_W-1:0] x = win_lane_rd_x[lane*`JV_WIN_LANE_X_W+:`JV_WIN_LANE_X_W];
    assert property (win_lane_rd_en[lane] |-> 3'(word - win_phase) == 3'(2 * lane + 2))
    else $error("jv_fme_chk: window word %0d read on lane %0d in phase %0d", word, lane, win_phase);
    assert property (win_lane_rd_en[lane] |-> word <= 7'd82 && !win_lane_rd_plane[lane] &&
        int'(x) >= -192 && int'(x) <= 184)
    else $error("jv_fme_chk: window word %0d at x %0d, outside the luma window", word, x);
  end

  a_read_grant :
  assert property (win_lane_rd_en != 3'b000 |-> state_reg != STATE_IDLE && state_reg != STATE_GRANT)
  else $error("jv_fme_chk: window read without a grant");

  // Source port: luma only, only in granted cycles
  a_source_grant :
  assert property (rd_en |-> fme_rd_grant && rd_plane == 2'd0)
  else $error("jv_fme_chk: source read outside a granted cycle or of plane %0d", rd_plane);

  // Integer-motion reads name a PU or the CTU word
  a_imv_index :
  assert property (imv_rd_en |-> imv_rd_pu <= 7'd85)
  else $error("jv_fme_chk: integer-motion read of word %0d", imv_rd_pu);

  // Results: the count only grows within a CTU and ends at 85
  a_count_range :
  assert property (fmv_count <= 7'd85)
  else $error("jv_fme_chk: fmv_count %0d", fmv_count);
  a_count_grows :
  assert property (state_reg != STATE_IDLE && $past(state_reg) != STATE_IDLE && !aborting
      |-> fmv_count >= $past(fmv_count))
  else $error("jv_fme_chk: fmv_count fell from %0d to %0d", $past(fmv_count), fmv_count);
  a_done_count :
  assert property (done |-> fmv_count == 7'd85)
  else $error("jv_fme_chk: done with fmv_count %0d", fmv_count);

  // Busy bound, and the DECIDE schedule's jv_fme term with its 64 cycles of fill and drain
  function automatic int schedule_figure(logic [`JV_DESC_W-1:0] desc, logic inter);
    int w = int'(desc[`JV_DESC_WIDTH]);
    int h = int'(desc[`JV_DESC_HEIGHT]);
    int g = ((w + 15) / 16) * ((h + 15) / 16);
    int n16 = (w / 16) * (h / 16);
    int n32 = (w / 32) * (h / 32);
    int n64 = (w == 64 && h == 64) ? 1 : 0;
    if (!inter || desc[`JV_DESC_INTRA]) return 64;
    return 22 * (g + n16 + 4 * n32 + 16 * n64) + 64;
  endfunction

  int figure = 0;
  always @(posedge clk) begin
    if (in_valid && in_ready) begin
      figure <= schedule_figure(in_desc, pic_inter);
    end
  end

  a_busy_bound :
  assert property (stat_valid |-> stat_cycles <= `JV_STAGE_BOUND)
  else $error("jv_fme_chk: %0d busy cycles, above %0d", stat_cycles, `JV_STAGE_BOUND);
  a_busy_figure :
  assert property (stat_valid |-> int'(stat_cycles) <= figure)
  else $error("jv_fme_chk: %0d busy cycles, above the schedule figure %0d", stat_cycles, figure);

  // Four-PU 8x8 units are reported two cycles into their last footprint, which must end within six cycles
  int footprint_age = -1;
  always @(posedge clk) begin
    if (!rst_n || aborting || u_fetch.unit_end) begin
      footprint_age <= -1;
    end else if (u_fetch.last_start) begin
      footprint_age <= 1;
    end else if (footprint_age >= 0) begin
      footprint_age <= footprint_age + 1;
    end
  end

  a_early_report :
  assert property (footprint_age <= 5)
  else $error("jv_fme_chk: last 8x8 footprint of a reported unit still read %0d cycles after its start", footprint_age);

  // Abort ends in idle
  a_abort_idle :
  assert property (aborting |=> idle)
  else $error("jv_fme_chk: not idle one cycle into an abort");

endmodule
