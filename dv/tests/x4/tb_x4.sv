// 4x4 path testbench

module tb_x4;

  localparam int USER_W = 8;
  localparam int SAMPLES_W = 160;
  localparam int LEVELS_W = 256;
  localparam int STIM_W = 20;
  localparam int RESET_CYCLES = 6;
  localparam int STALL_LIMIT = 1000;
  localparam int DRAIN_CYCLES = 50;
  localparam int ERROR_LIMIT = 10;
  localparam int LATENCY_MAX = 8;

  logic clk;
  logic rst_n;

  logic                 s_valid;
  logic [SAMPLES_W-1:0] s_source;
  logic [SAMPLES_W-1:0] s_pred;
  logic                 s_dst;
  logic [6:0]           s_qp;
  logic                 s_chroma;
  logic                 s_ten_bit;
  logic                 s_intra;
  logic                 s_no_residual;
  logic [USER_W-1:0]    s_user;

  logic                 m_valid;
  logic [LEVELS_W-1:0]  m_level;
  logic [SAMPLES_W-1:0] m_recon;
  logic [15:0]          m_rate;
  logic [31:0]          m_dist;
  logic                 m_nonzero;
  logic [USER_W-1:0]    m_user;

  jv_x4 #(
    .USER_W(USER_W)
  ) dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_valid      (s_valid),
    .s_source     (s_source),
    .s_pred       (s_pred),
    .s_dst        (s_dst),
    .s_qp         (s_qp),
    .s_chroma     (s_chroma),
    .s_ten_bit    (s_ten_bit),
    .s_intra      (s_intra),
    .s_no_residual(s_no_residual),
    .s_user       (s_user),
    .m_valid      (m_valid),
    .m_level      (m_level),
    .m_recon      (m_recon),
    .m_rate       (m_rate),
    .m_dist       (m_dist),
    .m_nonzero    (m_nonzero),
    .m_user       (m_user)
  );

  bind jv_x4 jv_x4_chk #(
    .USER_W(USER_W)
  ) x4_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_valid      (s_valid),
    .s_pred       (s_pred),
    .s_ten_bit    (s_ten_bit),
    .s_no_residual(s_no_residual),
    .s_user       (s_user),
    .m_valid      (m_valid),
    .m_level      (m_level),
    .m_recon      (m_recon),
    .m_rate       (m_rate),
    .m_dist       (m_dist),
    .m_nonzero    (m_nonzero),
    .m_user       (m_user)
  );

  // Vectors
  logic [STIM_W-1:0]    stim_ctrl[$];
  logic [SAMPLES_W-1:0] stim_source[$];
  logic [SAMPLES_W-1:0] stim_pred[$];
  logic [USER_W-1:0]    expect_user[$];
  logic [LEVELS_W-1:0]  expect_level[$];
  logic [SAMPLES_W-1:0] expect_recon[$];
  logic [15:0]          expect_rate[$];
  logic [31:0]          expect_dist[$];
  logic                 expect_nonzero[$];
  int                   blocks;

  // Options
  int seed;
  int gap;
  int reset_at;

  // Progress
  longint cycle;
  longint last_progress;
  int     in_index;
  int     out_index;
  int     errors;
  bit     running;
  bit     finishing;
  bit     reported;
  longint finish_at;
  int     resets_done;
  int     first_reset_cycle_valid;

  // Figures
  longint in_cycle[$];
  int     latency_min;
  int     latency_max;
  longint first_input;
  longint last_input;
  int     inputs;

  function automatic bit in_reset(input longint at);
    return at < RESET_CYCLES || (reset_at > 0 && at >= reset_at && at < reset_at + RESET_CYCLES);
  endfunction

  function automatic string describe(input logic [STIM_W-1:0] ctrl);
    return $sformatf("user %0d dst %0d qp %0d chroma %0d ten_bit %0d intra %0d no_residual %0d", ctrl[7:0], ctrl[8],
                     $signed(ctrl[15:9]), ctrl[16], ctrl[17], ctrl[18], ctrl[19]);
  endfunction

  task automatic error(input string text);
    errors++;
    if (errors <= ERROR_LIMIT) $display("ERROR cycle %0d: %s", cycle, text);
    if (errors == ERROR_LIMIT) $display("further errors are counted only");
  endtask

  // Load vectors
  initial begin
    int                   handle;
    logic [STIM_W-1:0]    ctrl;
    logic [SAMPLES_W-1:0] source;
    logic [SAMPLES_W-1:0] pred;
    logic [USER_W-1:0]    user;
    logic [LEVELS_W-1:0]  level;
    logic [15:0]          rate;
    logic [31:0]          distortion;
    logic [3:0]           nonzero;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", gap)) gap = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    void'($urandom(seed));

    handle = $fopen("x4_stim.hex", "r");
    if (handle == 0) $fatal(1, "TEST FAILED: cannot open x4_stim.hex");
    while ($fscanf(handle, "%h %h %h\n", ctrl, source, pred) == 3) begin
      stim_ctrl.push_back(ctrl);
      stim_source.push_back(source);
      stim_pred.push_back(pred);
    end
    if (!$feof(handle)) $fatal(1, "TEST FAILED: unreadable line %0d in x4_stim.hex", stim_ctrl.size() + 1);
    $fclose(handle);

    handle = $fopen("x4_expect.hex", "r");
    if (handle == 0) $fatal(1, "TEST FAILED: cannot open x4_expect.hex");
    while ($fscanf(handle, "%h %h %h %h %h %h\n", user, level, source, rate, distortion, nonzero) == 6) begin
      expect_user.push_back(user);
      expect_level.push_back(level);
      expect_recon.push_back(source);
      expect_rate.push_back(rate);
      expect_dist.push_back(distortion);
      expect_nonzero.push_back(nonzero[0]);
    end
    if (!$feof(handle)) $fatal(1, "TEST FAILED: unreadable line %0d in x4_expect.hex", expect_user.size() + 1);
    $fclose(handle);

    blocks = stim_ctrl.size();
    if (blocks == 0 || expect_user.size() != blocks)
      $fatal(1, "TEST FAILED: %0d stimulus and %0d expected blocks", blocks, expect_user.size());
    latency_min = 1 << 30;
    latency_max = -1;
    $display("tb_x4: %0d blocks, seed %0d, gap %0d%%, reset at %0d", blocks, seed, gap, reset_at);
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
    errors = 0;
    finishing = 0;
    reported = 0;
    resets_done = 0;
    first_reset_cycle_valid = 0;
    inputs = 0;
  end

  task automatic drive_junk();
    s_valid <= 1'b0;
    s_source <= {5{$urandom}};
    s_pred <= {5{$urandom}};
    s_dst <= 1'($urandom);
    s_qp <= 7'($urandom);
    s_chroma <= 1'($urandom);
    s_ten_bit <= 1'($urandom);
    s_intra <= 1'($urandom);
    s_no_residual <= 1'($urandom);
    s_user <= USER_W'($urandom);
  endtask

  task automatic drive_block(input int index);
    s_valid <= 1'b1;
    s_source <= stim_source[index];
    s_pred <= stim_pred[index];
    s_user <= stim_ctrl[index][7:0];
    s_dst <= stim_ctrl[index][8];
    s_qp <= stim_ctrl[index][15:9];
    s_chroma <= stim_ctrl[index][16];
    s_ten_bit <= stim_ctrl[index][17];
    s_intra <= stim_ctrl[index][18];
    s_no_residual <= stim_ctrl[index][19];
  endtask

  task automatic check_block();
    int latency;
    if (out_index >= blocks) begin
      error("result beyond the expected ones");
      return;
    end
    if (m_user !== expect_user[out_index]) error($sformatf("block %0d: user %0d, expected %0d", out_index, m_user,
                                                           expect_user[out_index]));
    if (m_level !== expect_level[out_index]) begin
      error($sformatf("block %0d (%s) levels differ", out_index, describe(stim_ctrl[out_index])));
      if (errors <= ERROR_LIMIT)
        for (int lane = 0; lane < 16; lane++)
          if (m_level[16*lane+:16] !== expect_level[out_index][16*lane+:16])
            $display("    level %2d: expected %6d, got %6d", lane, $signed(expect_level[out_index][16*lane+:16]),
                     $signed(m_level[16*lane+:16]));
    end
    if (m_recon !== expect_recon[out_index]) begin
      error($sformatf("block %0d (%s) reconstruction differs", out_index, describe(stim_ctrl[out_index])));
      if (errors <= ERROR_LIMIT)
        for (int sample = 0; sample < 16; sample++)
          if (m_recon[10*sample+:10] !== expect_recon[out_index][10*sample+:10])
            $display("    sample %2d: expected %4d, got %4d (source %4d, prediction %4d)", sample,
                     expect_recon[out_index][10*sample+:10], m_recon[10*sample+:10],
                     stim_source[out_index][10*sample+:10], stim_pred[out_index][10*sample+:10]);
    end
    if (m_rate !== expect_rate[out_index] || m_dist !== expect_dist[out_index] ||
        m_nonzero !== expect_nonzero[out_index])
      error($sformatf("block %0d (%s) estimates: expected rate %0d distortion %0d nonzero %0d, got rate %0d distortion %0d nonzero %0d",
                      out_index, describe(stim_ctrl[out_index]), expect_rate[out_index], expect_dist[out_index],
                      expect_nonzero[out_index], m_rate, m_dist, m_nonzero));
    if (in_cycle.size() == 0) begin
      error("result before its block entered");
    end else begin
      latency = int'(cycle - in_cycle.pop_front());
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
    end
    out_index++;
    if (out_index % 1000 == 0) $display("tb_x4: %0d of %0d blocks checked at cycle %0d", out_index, blocks, cycle);
  endtask

  always @(posedge clk) begin
    bit active;
    bit next_reset;
    if (running) begin
      active = !in_reset(cycle);
      next_reset = in_reset(cycle + 1);

      // Nothing may leave while the path is in reset
      if (!active && cycle > 0) begin
        if (in_reset(cycle - 1)) begin
          if (m_valid !== 1'b0) error("m_valid not low while in reset");
        end else if (m_valid === 1'b1) begin
          first_reset_cycle_valid++;
        end
      end

      if (active && s_valid) begin
        if (inputs == 0) first_input = cycle;
        last_input = cycle;
        inputs++;
        in_cycle.push_back(cycle);
        in_index++;
        last_progress = cycle;
      end
      if (active && m_valid === 1'b1) begin
        check_block();
        last_progress = cycle;
      end else if (active && m_valid !== 1'b0) begin
        error("m_valid unknown");
      end

      // Reset control, dropping the blocks in flight
      rst_n <= !next_reset;
      if (next_reset && active) begin
        out_index = in_index;
        in_cycle.delete();
        resets_done++;
        $display("tb_x4: reset at cycle %0d, restarting at block %0d", cycle, in_index);
      end

      // One block per cycle, or random gaps
      if (!next_reset && in_index < blocks && (gap == 0 || $urandom_range(99) >= gap)) drive_block(in_index);
      else drive_junk();

      // Watchdog and end of test
      if (cycle - last_progress > STALL_LIMIT) begin
        error($sformatf("watchdog: no progress for %0d cycles, %0d of %0d blocks in, %0d out", STALL_LIMIT, in_index,
                        blocks, out_index));
        report();
      end
      if (!finishing && in_index >= blocks && out_index >= blocks) begin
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
    $display("tb_x4: %0d blocks in %0d cycles, %0d resets", inputs, cycle, resets_done);
    if (first_reset_cycle_valid) $display("tb_x4: note: m_valid high in %0d first cycles of a reset",
                                          first_reset_cycle_valid);
    if (gap == 0 && reset_at == 0 && inputs > 1)
      $display("tb_x4: %0d blocks in %0d cycles, one block per cycle", inputs, last_input - first_input + 1);
    if (latency_max >= 0) begin
      $display("tb_x4: latency %0d cycles from s_valid to m_valid (min %0d, max %0d, at most %0d allowed)", latency_max,
               latency_min, latency_max, LATENCY_MAX);
      if (latency_min != latency_max) error("latency is not fixed");
      if (latency_max > LATENCY_MAX) error($sformatf("latency %0d cycles exceeds %0d", latency_max, LATENCY_MAX));
    end
    if (out_index < blocks) error($sformatf("only %0d of %0d blocks seen", out_index, blocks));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

endmodule
