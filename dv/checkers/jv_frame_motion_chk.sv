// Motion connection checker

`include "jv_defs.vh"

module jv_frame_motion_chk (
    input logic clk,
    input logic rst_n,
    input logic abort_units,
    input logic pic_inter,

    // Shared block ports
    input logic ipre_rd_en,
    input logic coarse_rd_en,
    input logic md_rd_en,
    input logic fme_rd_en,
    input logic fme_rd_grant,

    // Stage joins
    input logic load_valid,
    input logic load_ready,
    input logic refine_valid,
    input logic refine_ready,
    input logic refine_out_valid,
    input logic refine_out_ready,
    input logic decide_accept,
    input logic decide_valid,
    input logic decide_ready,

    // Slot releases and window port 3
    input logic                         imv_release,
    input logic                         cand_release,
    input logic                         ipre_stat_valid,
    input logic                         coarse_stat_valid,
    input logic                         md_stat_valid,
    input logic                         fme_stat_valid,
    input logic [                  3:0] win_req,
    input logic [                  3:0] win_grant,
    input logic [                  3:0] win_free,
    input logic                         recon_stat_valid,
    input logic                         recon_in_valid,
    input logic                         recon_in_ready,
    input logic                         rctu_valid,
    input logic                         fme_done,
    input logic [     `JV_STAGES-1:0] stat_valid,
    input logic [`JV_STAGES*16-1:0]     stat_cycles
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || abort_units);

  // Keep every shared port to one reader a cycle
  assert property (!(ipre_rd_en && coarse_rd_en))
  else $error("jv_frame_motion_chk: jv_ipre and the coarse search read block port 0 in one cycle");

  assert property (!(md_rd_en && fme_rd_grant))
  else $error("jv_frame_motion_chk: jv_md read block port 2 in a cycle granted to jv_fme");

  assert property (fme_rd_en |-> fme_rd_grant)
  else $error("jv_frame_motion_chk: jv_fme read block port 2 without the grant");

  // Keep the grant low in the accept cycle and alternating after it
  assert property (decide_accept |-> !fme_rd_grant ##1 fme_rd_grant ##1 !fme_rd_grant)
  else $error("jv_frame_motion_chk: fme_rd_grant is not in the odd cycles after the DECIDE accept");

  // Hold each offered CTU until it is taken
  assert property (load_valid && !load_ready |=> load_valid)
  else $error("jv_frame_motion_chk: LOAD withdrew its CTU before SEARCH took it");

  assert property (refine_valid && !refine_ready |=> refine_valid)
  else $error("jv_frame_motion_chk: SEARCH withdrew its CTU before REFINE took it");

  assert property (refine_out_valid && !refine_out_ready |=> refine_out_valid)
  else $error("jv_frame_motion_chk: REFINE withdrew its CTU before DECIDE took it");

  assert property (decide_valid && !decide_ready |=> decide_valid)
  else $error("jv_frame_motion_chk: DECIDE withdrew its CTU before RECON took it");

  // Free the candidate and integer-motion slots once per DECIDE CTU
  int decide_open;
  int imv_open;
  always @(posedge clk) begin
    if (!rst_n || abort_units) begin
      decide_open <= 0;
      imv_open <= 0;
    end else begin
      decide_open <= decide_open + int'(decide_accept) - int'(cand_release);
      imv_open <= imv_open + int'(decide_accept) - int'(imv_release);
    end
  end

  assert property (imv_release |-> imv_open > 0 || decide_accept)
  else $error("jv_frame_motion_chk: an integer-motion slot was released without a DECIDE CTU");

  // Free the integer-motion slot only once jv_md has committed and jv_fme is done
  bit md_committed;
  bit fme_finished;
  always @(posedge clk) begin
    if (!rst_n || abort_units || imv_release) begin
      md_committed <= 1'b0;
      fme_finished <= 1'b0;
    end else begin
      if (rctu_valid) md_committed <= 1'b1;
      if (fme_done) fme_finished <= 1'b1;
    end
  end

  assert property (imv_release |-> (md_committed || rctu_valid) && (fme_finished || fme_done))
  else $error("jv_frame_motion_chk: the integer-motion slot was released before DECIDE ended its CTU");

  assert property (decide_accept |-> imv_open == 0 && decide_open == 0)
  else $error("jv_frame_motion_chk: DECIDE took a CTU before the last one freed its slots");

  // Request window port 3 only for RECON CTUs of P pictures, and free each grant once
  assert property (win_req[3] |-> pic_inter)
  else $error("jv_frame_motion_chk: window port 3 requested in an I picture");

  assert property (recon_in_valid && recon_in_ready && pic_inter |=> win_req[3])
  else $error("jv_frame_motion_chk: RECON took a CTU of a P picture without requesting window port 3");

  int recon_held;
  always @(posedge clk) begin
    if (!rst_n || abort_units) recon_held <= 0;
    else recon_held <= recon_held + int'(win_grant[3]) - int'(win_free[3]);
  end

  assert property (win_free[3] |-> recon_held == 1)
  else $error("jv_frame_motion_chk: window port 3 freed a CTU it does not hold");

  // Report SEARCH and DECIDE once both units are done
  int search_left;
  int decide_left;
  always @(posedge clk) begin
    if (!rst_n || abort_units) begin
      search_left <= 0;
      decide_left <= 0;
    end else begin
      search_left <= search_left + int'(ipre_stat_valid) - int'(coarse_stat_valid);
      decide_left <= decide_left + int'(md_stat_valid) - int'(fme_stat_valid);
    end
  end

  assert property (search_left >= -1 && search_left <= 1)
  else $error("jv_frame_motion_chk: SEARCH units are %0d reports apart", search_left);

  assert property (decide_left >= -1 && decide_left <= 1)
  else $error("jv_frame_motion_chk: DECIDE units are %0d reports apart", decide_left);

  // Keep every stage within the bound
  for (genvar stage = 0; stage < `JV_STAGES; stage++) begin : g_bound
    assert property (stat_valid[stage] |-> stat_cycles[16*stage+:16] <= `JV_STAGE_BOUND)
    else $error("jv_frame_motion_chk: stage %0d took %0d busy cycles", stage, stat_cycles[16*stage+:16]);
  end

endmodule

bind jv_core jv_frame_motion_chk u_jv_frame_motion_chk (.*);
