// Quantizer testbench

module tb_quant;

  localparam int USER_W = 8;
  localparam int BEAT_W = 512;
  localparam int STIM_W = 21;
  localparam int RESULT_W = 11;
  localparam int EST_W = 9;
  localparam int RESET_CYCLES = 6;
  localparam int STALL_LIMIT = 5000;
  localparam int DRAIN_CYCLES = 100;
  localparam int ERROR_LIMIT = 10;
  localparam int EST_DELAY_MAX = 4;

  logic clk;
  logic rst_n;

  logic              s_valid;
  logic [BEAT_W-1:0] s_coeff;
  logic [1:0]        s_size;
  logic              s_last;
  logic [USER_W-1:0] s_user;
  logic [6:0]        s_qp;
  logic              s_chroma;
  logic              s_ten_bit;
  logic              s_intra;

  logic              m_valid;
  logic [BEAT_W-1:0] m_level;
  logic [BEAT_W-1:0] m_dequant;
  logic              m_last;
  logic [1:0]        m_size;
  logic [USER_W-1:0] m_user;
  logic              m_est_valid;
  logic [31:0]       m_est_rate;
  logic [63:0]       m_est_dist;
  logic [1:0]        m_est_nonzero;
  logic [USER_W-1:0] m_est_user;

  jv_quant #(
    .USER_W(USER_W)
  ) dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_valid      (s_valid),
    .s_coeff      (s_coeff),
    .s_size       (s_size),
    .s_last       (s_last),
    .s_user       (s_user),
    .s_qp         (s_qp),
    .s_chroma     (s_chroma),
    .s_ten_bit    (s_ten_bit),
    .s_intra      (s_intra),
    .m_valid      (m_valid),
    .m_level      (m_level),
    .m_dequant    (m_dequant),
    .m_last       (m_last),
    .m_size       (m_size),
    .m_user       (m_user),
    .m_est_valid  (m_est_valid),
    .m_est_rate   (m_est_rate),
    .m_est_dist   (m_est_dist),
    .m_est_nonzero(m_est_nonzero),
    .m_est_user   (m_est_user)
  );

  bind jv_quant jv_quant_chk #(
    .USER_W(USER_W)
  ) quant_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_valid      (s_valid),
    .s_size       (s_size),
    .s_last       (s_last),
    .s_user       (s_user),
    .m_valid      (m_valid),
    .m_level      (m_level),
    .m_dequant    (m_dequant),
    .m_last       (m_last),
    .m_size       (m_size),
    .m_user       (m_user),
    .m_est_valid  (m_est_valid),
    .m_est_rate   (m_est_rate),
    .m_est_dist   (m_est_dist),
    .m_est_nonzero(m_est_nonzero),
    .m_est_user   (m_est_user)
  );

  // Vectors
  logic [STIM_W-1:0]   stim_ctrl[$];
  logic [BEAT_W-1:0]   stim_coeff[$];
  logic [RESULT_W-1:0] result_ctrl[$];
  logic [BEAT_W-1:0]   result_level[$];
  logic [BEAT_W-1:0]   result_dequant[$];
  logic [EST_W-1:0]    est_ctrl[$];
  logic [31:0]         est_rate[$];
  logic [63:0]         est_dist[$];
  logic [1:0]          est_nonzero[$];
  int                  block_of[$];
  int                  block_first[$];
  int                  beats;
  int                  blocks;

  // Options
  int seed;
  int gap;
  int reset_at;

  // Progress
  longint cycle;
  longint last_progress;
  int     in_index;
  int     out_index;
  int     est_index;
  int     errors;
  bit     running;
  bit     finishing;
  bit     reported;
  longint finish_at;
  int     resets_done;

  // Figures
  longint in_cycle[$];
  longint result_last_cycle[$];
  int     latency_min;
  int     latency_max;
  int     est_delay_min;
  int     est_delay_max;
  int     results_seen;
  int     estimates_seen;
  int     first_reset_cycle_valid;

  function automatic bit in_reset(input longint at);
    return at < RESET_CYCLES || (reset_at > 0 && at >= reset_at && at < reset_at + RESET_CYCLES);
  endfunction

  function automatic string describe(input logic [STIM_W-1:0] ctrl);
    return $sformatf("user %0d size %0d qp %0d chroma %0d ten_bit %0d intra %0d", ctrl[7:0], 4 << ctrl[10:9],
                     $signed(ctrl[17:11]), ctrl[18], ctrl[19], ctrl[20]);
  endfunction

  task automatic error(input string text);
    errors++;
    if (errors <= ERROR_LIMIT) $display("ERROR cycle %0d: %s", cycle, text);
    if (errors == ERROR_LIMIT) $display("further errors are counted only");
  endtask

  task automatic open_file(input string name, output int handle);
    handle = $fopen(name, "r");
    if (handle == 0) $fatal(1, "TEST FAILED: cannot open %s", name);
  endtask

  task automatic check_end(input int handle, input string name, input int lines);
    if (!$feof(handle)) $fatal(1, "TEST FAILED: unreadable line %0d in %s", lines + 1, name);
    $fclose(handle);
  endtask

  // Load vectors and index the blocks
  initial begin
    int                  handle;
    logic [STIM_W-1:0]   ctrl;
    logic [RESULT_W-1:0] short_ctrl;
    logic [EST_W-1:0]    tag;
    logic [BEAT_W-1:0]   first;
    logic [BEAT_W-1:0]   second;
    logic [31:0]         rate;
    logic [63:0]         distortion;
    logic [1:0]          nonzero;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", gap)) gap = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    void'($urandom(seed));

    open_file("quant_stim.hex", handle);
    while ($fscanf(handle, "%h %h\n", ctrl, first) == 2) begin
      stim_ctrl.push_back(ctrl);
      stim_coeff.push_back(first);
    end
    check_end(handle, "quant_stim.hex", stim_ctrl.size());
    open_file("quant_expect.hex", handle);
    while ($fscanf(handle, "%h %h %h\n", short_ctrl, first, second) == 3) begin
      result_ctrl.push_back(short_ctrl);
      result_level.push_back(first);
      result_dequant.push_back(second);
    end
    check_end(handle, "quant_expect.hex", result_ctrl.size());
    open_file("quant_est.hex", handle);
    while ($fscanf(handle, "%h %h %h %h\n", tag, rate, distortion, nonzero) == 4) begin
      est_ctrl.push_back(tag);
      est_rate.push_back(rate);
      est_dist.push_back(distortion);
      est_nonzero.push_back(nonzero);
    end
    check_end(handle, "quant_est.hex", est_ctrl.size());

    beats = stim_ctrl.size();
    blocks = 0;
    for (int index = 0; index < beats; index++) begin
      if (index == 0 || stim_ctrl[index-1][8]) block_first.push_back(index);
      block_of.push_back(blocks);
      if (stim_ctrl[index][8]) blocks++;
    end
    if (beats == 0 || result_ctrl.size() != beats || est_ctrl.size() != blocks || !stim_ctrl[beats-1][8])
      $fatal(1, "TEST FAILED: %0d stimulus beats, %0d result beats, %0d blocks, %0d estimates", beats,
             result_ctrl.size(), blocks, est_ctrl.size());
    latency_min = 1 << 30;
    latency_max = -1;
    est_delay_min = 1 << 30;
    est_delay_max = -1;
    $display("tb_quant: %0d beats in %0d blocks, seed %0d, gap %0d%%, reset at %0d", beats, blocks, seed, gap, reset_at);
    running = 1;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    s_valid = 1'b0;
    cycle = 0;
    last_progress = 0;
    in_index = 0;
    out_index = 0;
    est_index = 0;
    errors = 0;
    finishing = 0;
    reported = 0;
    resets_done = 0;
    results_seen = 0;
    estimates_seen = 0;
    first_reset_cycle_valid = 0;
  end

  task automatic drive_junk();
    s_valid <= 1'b0;
    s_coeff <= {16{$urandom}};
    s_size <= 2'($urandom);
    s_last <= 1'($urandom);
    s_user <= USER_W'($urandom);
    s_qp <= 7'($urandom);
    s_chroma <= 1'($urandom);
    s_ten_bit <= 1'($urandom);
    s_intra <= 1'($urandom);
  endtask

  task automatic drive_beat(input int index);
    s_valid <= 1'b1;
    s_coeff <= stim_coeff[index];
    s_user <= stim_ctrl[index][7:0];
    s_last <= stim_ctrl[index][8];
    s_size <= stim_ctrl[index][10:9];
    s_qp <= stim_ctrl[index][17:11];
    s_chroma <= stim_ctrl[index][18];
    s_ten_bit <= stim_ctrl[index][19];
    s_intra <= stim_ctrl[index][20];
  endtask

  task automatic lane_report(input string name, input logic [BEAT_W-1:0] expected, input logic [BEAT_W-1:0] seen);
    if (errors > ERROR_LIMIT) return;
    for (int lane = 0; lane < 32; lane++)
      if (seen[16*lane+:16] !== expected[16*lane+:16])
        $display("    %s lane %2d: expected %6d, got %6d", name, lane, $signed(expected[16*lane+:16]),
                 $signed(seen[16*lane+:16]));
  endtask

  // Check one result beat
  task automatic check_result();
    int latency;
    if (out_index >= beats) begin
      error("result beat beyond the expected ones");
      return;
    end
    if ({m_size, m_last, m_user} !== result_ctrl[out_index])
      error($sformatf("beat %0d: attributes size %0d last %0d user %0d, expected size %0d last %0d user %0d", out_index,
                      m_size, m_last, m_user, result_ctrl[out_index][10:9], result_ctrl[out_index][8],
                      result_ctrl[out_index][7:0]));
    if (m_level !== result_level[out_index]) begin
      error($sformatf("beat %0d (%s) levels differ", out_index, describe(stim_ctrl[out_index])));
      lane_report("level", result_level[out_index], m_level);
    end
    if (m_dequant !== result_dequant[out_index]) begin
      error($sformatf("beat %0d (%s) dequantized values differ", out_index, describe(stim_ctrl[out_index])));
      lane_report("dequant", result_dequant[out_index], m_dequant);
    end
    if (in_cycle.size() == 0) begin
      error("result beat before its input beat");
    end else begin
      latency = int'(cycle - in_cycle.pop_front());
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
    end
    if (result_ctrl[out_index][8]) result_last_cycle.push_back(cycle);
    results_seen++;
    out_index++;
    if (out_index % 4000 == 0) $display("tb_quant: %0d of %0d beats checked at cycle %0d", out_index, beats, cycle);
  endtask

  // Check one block's estimates, upper halves zero unless a 4x4 pair
  task automatic check_estimate();
    logic [31:0] rate_mask;
    logic [63:0] dist_mask;
    logic [1:0]  nonzero_mask;
    int          delay;
    if (est_index >= blocks) begin
      error("estimate beyond the expected ones");
      return;
    end
    rate_mask = 32'hFFFF_FFFF;
    dist_mask = 64'hFFFF_FFFF_FFFF_FFFF;
    nonzero_mask = 2'b11;
    if (m_est_user !== est_ctrl[est_index][7:0] || (m_est_rate & rate_mask) !== est_rate[est_index] ||
        (m_est_dist & dist_mask) !== est_dist[est_index] || (m_est_nonzero & nonzero_mask) !== est_nonzero[est_index])
      error($sformatf("block %0d (%s) estimates: expected user %0d rate %h distortion %h nonzero %b, got user %0d rate %h distortion %h nonzero %b",
                      est_index, describe(stim_ctrl[block_first[est_index]]), est_ctrl[est_index][7:0],
                      est_rate[est_index], est_dist[est_index], est_nonzero[est_index], m_est_user,
                      m_est_rate & rate_mask, m_est_dist & dist_mask, m_est_nonzero & nonzero_mask));
    if (result_last_cycle.size() == 0) begin
      error($sformatf("estimates of block %0d before its last result beat", est_index));
    end else begin
      delay = int'(cycle - result_last_cycle.pop_front());
      if (delay < est_delay_min) est_delay_min = delay;
      if (delay > est_delay_max) est_delay_max = delay;
      if (delay > EST_DELAY_MAX)
        error($sformatf("estimates of block %0d come %0d cycles after its last result beat", est_index, delay));
    end
    estimates_seen++;
    est_index++;
  endtask

  // Restart after a reset at the first block that had no beat sent
  task automatic restart();
    int block;
    if (in_index < beats) begin
      block = block_of[in_index];
      if (block_first[block] != in_index) block++;
    end else begin
      block = blocks;
    end
    in_index = block < blocks ? block_first[block] : beats;
    out_index = in_index;
    est_index = block;
    in_cycle.delete();
    result_last_cycle.delete();
    resets_done++;
    $display("tb_quant: reset at cycle %0d, restarting at block %0d", cycle, block);
  endtask

  always @(posedge clk) begin
    bit active;
    bit next_reset;
    if (running) begin
      active = !in_reset(cycle);
      next_reset = in_reset(cycle + 1);

      // Nothing may leave while the unit is in reset
      if (!active && cycle > 0) begin
        if (in_reset(cycle - 1)) begin
          if (m_valid !== 1'b0) error("m_valid not low while in reset");
          if (m_est_valid !== 1'b0) error("m_est_valid not low while in reset");
        end else if (m_valid === 1'b1 || m_est_valid === 1'b1) begin
          first_reset_cycle_valid++;
        end
      end

      if (active && s_valid) begin
        in_cycle.push_back(cycle);
        in_index++;
        last_progress = cycle;
      end
      if (active && m_valid === 1'b1) begin
        check_result();
        last_progress = cycle;
      end else if (active && m_valid !== 1'b0) begin
        error("m_valid unknown");
      end
      if (active && m_est_valid === 1'b1) begin
        check_estimate();
        last_progress = cycle;
      end else if (active && m_est_valid !== 1'b0) begin
        error("m_est_valid unknown");
      end

      // Reset control
      rst_n <= !next_reset;
      if (next_reset && active) restart();

      // Next beat, never in two consecutive cycles
      if (!next_reset && !(active && s_valid) && in_index < beats && (gap == 0 || $urandom_range(99) >= gap))
        drive_beat(in_index);
      else
        drive_junk();

      // Watchdog and end of test
      if (cycle - last_progress > STALL_LIMIT) begin
        error($sformatf("watchdog: no progress for %0d cycles, %0d of %0d beats in, %0d results, %0d estimates",
                        STALL_LIMIT, in_index, beats, out_index, est_index));
        report();
      end
      if (!finishing && in_index >= beats && out_index >= beats && est_index >= blocks) begin
        finishing = 1;
        finish_at = cycle + DRAIN_CYCLES;
      end
      if (finishing && cycle >= finish_at) report();
      if (errors > 1000) report();
      cycle++;
    end
  end

  task automatic report();
    if (reported) return;
    reported = 1;
    $display("tb_quant: %0d result beats and %0d estimates checked in %0d cycles, %0d resets", results_seen,
             estimates_seen, cycle, resets_done);
    if (first_reset_cycle_valid) $display("tb_quant: note: a valid output in %0d first cycles of a reset",
                                          first_reset_cycle_valid);
    if (latency_max >= 0) begin
      $display("tb_quant: latency %0d cycles from s_valid to m_valid (min %0d, max %0d)", latency_max, latency_min,
               latency_max);
      if (latency_min != latency_max) error("result latency is not fixed");
    end
    if (est_delay_max >= 0)
      $display("tb_quant: estimates %0d to %0d cycles after the last result beat (at most %0d allowed)", est_delay_min,
               est_delay_max, EST_DELAY_MAX);
    if (out_index < beats || est_index < blocks)
      error($sformatf("only %0d of %0d result beats and %0d of %0d estimates seen", out_index, beats, est_index,
                      blocks));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

endmodule
