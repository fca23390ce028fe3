// CTU period of jv_frame

`include "jv_defs.vh"

module tb_period;
  import jv_tb_pkg::*;

  // Set when this test is the one that runs
  bit active = 1'b0;

  // The CTU time of 4K60 (122,400 CTUs a second) at 384 MHz
  localparam int PERIOD_LIMIT = 3137;

  // First CTU of a picture whose interval counts, once five stages hold a CTU each
  localparam int FIRST_CTU = 5;

  localparam int BOUNDARIES = 5;

  string names[BOUNDARIES] = '{"SEARCH", "REFINE", "DECIDE", "RECON", "done"};

  // Accepts at the stage boundaries and the done records
  wire [BOUNDARIES-1:0] taken = {
    env.m_done_tvalid && env.m_done_tready,
    env.`JV_TOP_CORE.recon_in_valid && env.`JV_TOP_CORE.recon_in_ready,
    env.`JV_TOP_CORE.decide_accept,
    env.`JV_TOP_CORE.refine_valid && env.`JV_TOP_CORE.refine_ready,
    env.`JV_TOP_CORE.load_valid && env.`JV_TOP_CORE.load_ready
  };

  wire [`JV_CTU_ADDR_W-1:0] address[BOUNDARIES];

  assign address[0] = env.`JV_TOP_CORE.load_desc[`JV_DESC_ADDR];
  assign address[1] = env.`JV_TOP_CORE.search_desc[`JV_DESC_ADDR];
  assign address[2] = env.`JV_TOP_CORE.refine_desc[`JV_DESC_ADDR];
  assign address[3] = env.`JV_TOP_CORE.decide_desc[`JV_DESC_ADDR];
  assign address[4] = env.m_done_tdata[`JV_DONE_ADDR];

  longint unsigned cycle;
  longint unsigned last_cycle[BOUNDARIES];
  longint unsigned worst[BOUNDARIES];
  longint unsigned least[BOUNDARIES];
  longint unsigned sum[BOUNDARIES];
  int              count[BOUNDARIES];

  // RECON busy cycles, whose spread moves the done records against the stage period
  longint unsigned recon_least;
  longint unsigned recon_most;

  int events;

  initial begin
    cycle       = 0;
    recon_least = '1;
    recon_most  = 0;
    for (int index = 0; index < BOUNDARIES; index++) begin
      last_cycle[index] = 0;
      worst[index]      = 0;
      least[index]      = '1;
      sum[index]        = 0;
      count[index]      = 0;
    end
    events = 0;
    if ($test$plusargs("period_events") && jv_plusarg_string("test", "") == "period") begin
      events = $fopen("period_events.txt", "w");
      if (events == 0) $display("TEST FAILED: period_events.txt cannot be opened");
    end
  end

  // Measure the interval of every boundary within a picture
  always @(posedge env.clk) begin
    cycle <= cycle + 1;
    if (env.rst_n && active) begin
      for (int index = 0; index < BOUNDARIES; index++) begin
        if (taken[index]) begin
          if (address[index] >= FIRST_CTU) begin
            automatic longint unsigned gap = cycle - last_cycle[index];
            if (gap > worst[index]) worst[index] = gap;
            if (gap < least[index]) least[index] = gap;
            sum[index] += gap;
            count[index]++;
          end
          last_cycle[index] = cycle;
          if (events != 0) $fwrite(events, "%0d %s %0d\n", cycle, names[index], address[index]);
        end
      end
      if (env.`JV_TOP_CORE.recon_stat_valid) begin
        if (env.`JV_TOP_CORE.recon_stat_cycles < recon_least) recon_least = env.`JV_TOP_CORE.recon_stat_cycles;
        if (env.`JV_TOP_CORE.recon_stat_cycles > recon_most) recon_most = env.`JV_TOP_CORE.recon_stat_cycles;
        if (events != 0) $fwrite(events, "%0d RECON_busy %0d\n", cycle, env.`JV_TOP_CORE.recon_stat_cycles);
      end
      if (env.`JV_TOP_CORE.decide_stat_valid && events != 0) begin
        $fwrite(events, "%0d DECIDE_busy %0d\n", cycle, env.`JV_TOP_CORE.decide_stat_cycles);
      end
    end
  end

  // Report and judge the period once the harness ends the run
  final begin
    automatic int failures = 0;
    if (active) begin
      for (int index = 0; index < BOUNDARIES; index++) begin
        if (count[index] == 0) begin
          $display("period: %s has no interval from CTU %0d on", names[index], FIRST_CTU);
          failures++;
        end else begin
          $display("period: %s intervals from CTU %0d on: %0d to %0d cycles, mean %0d, over %0d CTUs", names[index],
                   FIRST_CTU, least[index], worst[index], sum[index] / count[index], count[index]);
        end
      end
      $display("period: RECON busy cycles %0d to %0d", recon_least, recon_most);

      // Check every stage accept against the limit
      for (int index = 0; index < BOUNDARIES - 1; index++) begin
        if (count[index] != 0 && worst[index] > PERIOD_LIMIT) begin
          $display("period: %s accepted a CTU %0d cycles after the one before, above %0d", names[index], worst[index],
                   PERIOD_LIMIT);
          failures++;
        end
      end

      // Check the mean interval of the done records
      if (count[BOUNDARIES-1] != 0 && sum[BOUNDARIES-1] > longint'(PERIOD_LIMIT) * count[BOUNDARIES-1]) begin
        $display("period: the done records came %0d cycles apart on average, above %0d",
                 sum[BOUNDARIES-1] / count[BOUNDARIES-1], PERIOD_LIMIT);
        failures++;
      end

      if (events != 0) $fclose(events);
      if (failures == 0) $display("period: every check met");
      else $display("TEST FAILED: %0d period checks", failures);
    end
  end

endmodule
