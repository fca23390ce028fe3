// Transform engine testbench

module tb_xfm;

  localparam int USER_W = 8;
  localparam int BEAT_W = 512;
  localparam int CTRL_W = 14;
  localparam int RESET_CYCLES = 6;
  localparam int STALL_LIMIT = 20000;
  localparam int DRAIN_CYCLES = 200;
  localparam int ERROR_LIMIT = 10;

  logic clk;
  logic rst_n;

  logic              s_valid;
  logic              s_ready;
  logic [BEAT_W-1:0] s_data;
  logic [1:0]        s_size;
  logic              s_inverse;
  logic              s_dst;
  logic              s_ten_bit;
  logic              s_last;
  logic [USER_W-1:0] s_user;

  logic              m_valid;
  logic [BEAT_W-1:0] m_data;
  logic [1:0]        m_size;
  logic              m_inverse;
  logic              m_dst;
  logic              m_ten_bit;
  logic              m_last;
  logic [USER_W-1:0] m_user;

  // Both builds of the engine: the ring path alone, and with the direct 8x8 path of engine B
  logic              direct;
  logic              ring_ready;
  logic              direct_ready;
  logic              ring_m_valid;
  logic              direct_m_valid;
  logic [BEAT_W-1:0] ring_m_data;
  logic [BEAT_W-1:0] direct_m_data;
  logic [1:0]        ring_m_size;
  logic [1:0]        direct_m_size;
  logic              ring_m_inverse;
  logic              direct_m_inverse;
  logic              ring_m_dst;
  logic              direct_m_dst;
  logic              ring_m_ten_bit;
  logic              direct_m_ten_bit;
  logic              ring_m_last;
  logic              direct_m_last;
  logic [USER_W-1:0] ring_m_user;
  logic [USER_W-1:0] direct_m_user;

  jv_xfm #(
    .USER_W(USER_W)
  ) dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .s_valid  (s_valid && !direct),
    .s_ready  (ring_ready),
    .s_data   (s_data),
    .s_size   (s_size),
    .s_inverse(s_inverse),
    .s_dst    (s_dst),
    .s_ten_bit(s_ten_bit),
    .s_last   (s_last),
    .s_user   (s_user),
    .m_valid  (ring_m_valid),
    .m_data   (ring_m_data),
    .m_size   (ring_m_size),
    .m_inverse(ring_m_inverse),
    .m_dst    (ring_m_dst),
    .m_ten_bit(ring_m_ten_bit),
    .m_last   (ring_m_last),
    .m_user   (ring_m_user)
  );

  jv_xfm #(
    .USER_W    (USER_W),
    .DIRECT_8X8(1)
  ) dut_direct (
    .clk      (clk),
    .rst_n    (rst_n),
    .s_valid  (s_valid && direct),
    .s_ready  (direct_ready),
    .s_data   (s_data),
    .s_size   (s_size),
    .s_inverse(s_inverse),
    .s_dst    (s_dst),
    .s_ten_bit(s_ten_bit),
    .s_last   (s_last),
    .s_user   (s_user),
    .m_valid  (direct_m_valid),
    .m_data   (direct_m_data),
    .m_size   (direct_m_size),
    .m_inverse(direct_m_inverse),
    .m_dst    (direct_m_dst),
    .m_ten_bit(direct_m_ten_bit),
    .m_last   (direct_m_last),
    .m_user   (direct_m_user)
  );

  assign s_ready   = direct ? direct_ready : ring_ready;
  assign m_valid   = direct ? direct_m_valid : ring_m_valid;
  assign m_data    = direct ? direct_m_data : ring_m_data;
  assign m_size    = direct ? direct_m_size : ring_m_size;
  assign m_inverse = direct ? direct_m_inverse : ring_m_inverse;
  assign m_dst     = direct ? direct_m_dst : ring_m_dst;
  assign m_ten_bit = direct ? direct_m_ten_bit : ring_m_ten_bit;
  assign m_last    = direct ? direct_m_last : ring_m_last;
  assign m_user    = direct ? direct_m_user : ring_m_user;

  // Vectors
  logic [CTRL_W-1:0] stim_ctrl[$];
  logic [BEAT_W-1:0] stim_data[$];
  logic [CTRL_W-1:0] expect_ctrl[$];
  logic [BEAT_W-1:0] expect_data[$];
  int                block_of[$];
  int                block_first[$];
  int                beats;

  // Options
  int seed;
  int gap;
  int pause;
  int reset_at;
  int min_direct;
  int junk_attributes;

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
  bit     out_first;
  bit     m_valid_before;
  bit     forward_before;
  int     resets_done;
  int     dropped_blocks;

  // Figures
  longint first_accept;
  longint last_accept;
  int     accepts;
  longint first_output;
  longint last_output;
  int     outputs;
  longint last_in_cycle[$];
  longint first_in_cycle[$];
  longint block_last_out;
  longint ring_last_out;
  longint block_first_out;
  bit     block_direct;
  int     direct_blocks;
  int     pause_left;
  longint expected_first;
  localparam int BASE_LATENCY = 16;
  localparam int DIRECT_LATENCY = 14;
  int     last_in_size[$];
  int     latency_min[4];
  int     latency_max[4];
  int     latency_count[4];
  int     ready_in_first_reset_cycle;
  int     valid_in_first_reset_cycle;

  function automatic string size_name(input int code);
    case (code)
      0: return "4x4";
      1: return "8x8";
      2: return "16x16";
      default: return "32x32";
    endcase
  endfunction

  function automatic string describe(input logic [CTRL_W-1:0] ctrl);
    return $sformatf("size %s inverse %0d dst %0d ten_bit %0d last %0d user %0d", size_name(int'(ctrl[1:0])),
                     ctrl[2], ctrl[3], ctrl[4], ctrl[5], ctrl[13:6]);
  endfunction

  function automatic bit in_reset(input longint at);
    return at < RESET_CYCLES || (reset_at > 0 && at >= reset_at && at < reset_at + RESET_CYCLES);
  endfunction

  task automatic error(input string text);
    errors++;
    if (errors <= ERROR_LIMIT) $display("ERROR cycle %0d: %s", cycle, text);
    if (errors == ERROR_LIMIT) $display("further errors are counted only");
  endtask

  task automatic load(input string name, ref logic [CTRL_W-1:0] ctrl_queue[$], ref logic [BEAT_W-1:0] data_queue[$]);
    int                handle;
    int                code;
    logic [CTRL_W-1:0] ctrl;
    logic [BEAT_W-1:0] data;
    handle = $fopen(name, "r");
    if (handle == 0) $fatal(1, "TEST FAILED: cannot open %s", name);
    forever begin
      code = $fscanf(handle, "%h %h\n", ctrl, data);
      if (code != 2) break;
      ctrl_queue.push_back(ctrl);
      data_queue.push_back(data);
    end
    if (!$feof(handle)) $fatal(1, "TEST FAILED: unreadable line %0d in %s", ctrl_queue.size() + 1, name);
    $fclose(handle);
  endtask

  // Load vectors and index the blocks
  initial begin
    int block;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", gap)) gap = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("pause=%d", pause)) pause = 0;
    if (!$value$plusargs("min_direct=%d", min_direct)) min_direct = 0;
    if (!$value$plusargs("junk_attributes=%d", junk_attributes)) junk_attributes = 0;
    if (!$value$plusargs("direct=%d", direct)) direct = 1'b0;
    block_last_out = -1;
    ring_last_out = -1;
    void'($urandom(seed));
    load("xfm_stim.hex", stim_ctrl, stim_data);
    load("xfm_expect.hex", expect_ctrl, expect_data);
    beats = stim_ctrl.size();
    if (beats == 0 || expect_ctrl.size() != beats)
      $fatal(1, "TEST FAILED: %0d stimulus and %0d expected beats", beats, expect_ctrl.size());
    block = 0;
    for (int index = 0; index < beats; index++) begin
      if (index == 0 || stim_ctrl[index-1][5]) block_first.push_back(index);
      block_of.push_back(block);
      if (stim_ctrl[index][5]) block++;
    end
    if (!stim_ctrl[beats-1][5]) $fatal(1, "TEST FAILED: stimulus ends inside a block");
    for (int code = 0; code < 4; code++) begin
      latency_min[code] = 1 << 30;
      latency_max[code] = -1;
      latency_count[code] = 0;
    end
    $display("tb_xfm: %0d beats in %0d blocks, seed %0d, gap %0d%%, pause up to %0d, reset at %0d, %s", beats,
             block, seed, gap, pause, reset_at, direct ? "engine with the direct 8x8 path" : "ring path only");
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
    out_first = 1;
    m_valid_before = 0;
    resets_done = 0;
    dropped_blocks = 0;
    direct_blocks = 0;
    block_direct = 0;
    pause_left = 0;
    accepts = 0;
    outputs = 0;
    ready_in_first_reset_cycle = 0;
    valid_in_first_reset_cycle = 0;
  end

  task automatic drive_junk(input logic valid);
    s_valid <= valid;
    s_data <= {16{$urandom}};
    s_size <= 2'($urandom);
    s_inverse <= 1'($urandom);
    s_dst <= 1'($urandom);
    s_ten_bit <= 1'($urandom);
    s_last <= 1'($urandom);
    s_user <= USER_W'($urandom);
  endtask

  // Drive a beat; with +junk_attributes, every beat but a block's first carries random attributes, which the
  // engine must ignore
  task automatic drive_beat(input int index);
    s_valid <= 1'b1;
    s_data <= stim_data[index];
    s_size <= stim_ctrl[index][1:0];
    s_inverse <= stim_ctrl[index][2];
    s_dst <= stim_ctrl[index][3];
    s_ten_bit <= stim_ctrl[index][4];
    s_last <= stim_ctrl[index][5];
    s_user <= stim_ctrl[index][13:6];
    if (junk_attributes && index != block_first[block_of[index]]) begin
      s_size <= 2'($urandom);
      s_inverse <= 1'($urandom);
      s_dst <= 1'($urandom);
      s_ten_bit <= 1'($urandom);
      s_user <= USER_W'($urandom);
    end
  endtask

  // Check one output beat against the next expected beat
  task automatic check_output();
    logic [CTRL_W-1:0] ctrl;
    logic [CTRL_W-1:0] seen;
    int                latency;
    int                code;
    if (out_index >= beats) begin
      error($sformatf("output beat beyond the %0d expected: %s", beats, describe({m_user, m_last, m_ten_bit, m_dst,
                                                                                   m_inverse, m_size})));
      return;
    end
    ctrl = expect_ctrl[out_index];
    seen = {m_user, m_last, m_ten_bit, m_dst, m_inverse, m_size};
    if (seen !== ctrl) error($sformatf("beat %0d (block %0d) attributes: expected %s, got %s", out_index,
                                       block_of[out_index], describe(ctrl), describe(seen)));
    if (m_data !== expect_data[out_index]) begin
      error($sformatf("beat %0d (block %0d, %s) data mismatch", out_index, block_of[out_index], describe(ctrl)));
      for (int lane = 0; lane < 32; lane++)
        if (m_data[16*lane+:16] !== expect_data[out_index][16*lane+:16] && errors <= ERROR_LIMIT)
          $display("    lane %2d: expected %6d, got %6d", lane, $signed(expect_data[out_index][16*lane+:16]),
                   $signed(m_data[16*lane+:16]));
    end

    // Latency from the block's last input beat to its first output beat. With the direct path, an 8x8 block
    // that starts when every earlier block of the ring path has sent its last column beat into the datapath,
    // seven cycles before it leaves, skips the memory. It leaves 14 cycles after its last input beat, and its
    // second beat follows 2 cycles later forward and 1 cycle later inverse
    if (out_first) begin
      if (last_in_cycle.size() == 0) begin
        error($sformatf("block %0d leaves before its last input beat", block_of[out_index]));
      end else begin
        longint first_in;
        latency = int'(cycle - last_in_cycle[0]);
        first_in = first_in_cycle.pop_front();
        code = last_in_size.pop_front();
        block_direct = direct && code == 1 && (ring_last_out < 0 || ring_last_out <= first_in + 6);
        if (block_direct) begin
          expected_first = last_in_cycle.pop_front() + DIRECT_LATENCY;
          direct_blocks++;
        end else begin
          expected_first = last_in_cycle.pop_front() + BASE_LATENCY;
          if (block_last_out >= 0 && block_last_out + 2 > expected_first) expected_first = block_last_out + 2;
        end
        if (cycle != expected_first)
          error($sformatf("block %0d first output beat at cycle %0d, expected %0d%s", block_of[out_index],
                          cycle, expected_first, block_direct ? " on the direct path" : ""));
        latency_count[code]++;
        if (latency < latency_min[code]) latency_min[code] = latency;
        if (latency > latency_max[code]) latency_max[code] = latency;
      end
      block_first_out = cycle;
    end else if (block_direct && cycle != block_first_out + (ctrl[2] ? 1 : 2)) begin
      error($sformatf("block %0d second output beat at cycle %0d, expected %0d on the direct path",
                      block_of[out_index], cycle, block_first_out + (ctrl[2] ? 1 : 2)));
    end
    if (ctrl[5]) block_last_out = cycle;
    if (ctrl[5] && !block_direct) ring_last_out = cycle;
    out_first = ctrl[5];
    if (outputs == 0) first_output = cycle;
    last_output = cycle;
    outputs++;
    out_index++;
    if (out_index % 2000 == 0) $display("tb_xfm: %0d of %0d beats checked at cycle %0d", out_index, beats, cycle);
  endtask

  // Restart after a reset at the first block that had no beat accepted
  task automatic restart();
    int block;
    if (in_index >= beats) return;
    block = block_of[in_index];
    if (block_first[block] != in_index) block++;
    dropped_blocks += (block - (out_index < beats ? block_of[out_index] : block));
    if (block >= block_first.size()) begin
      in_index = beats;
      out_index = beats;
    end else begin
      in_index = block_first[block];
      out_index = block_first[block];
    end
    last_in_cycle.delete();
    first_in_cycle.delete();
    block_last_out = -1;
    ring_last_out = -1;
    block_direct = 0;
    last_in_size.delete();
    out_first = 1;
    resets_done++;
    $display("tb_xfm: reset at cycle %0d, restarting at block %0d", cycle, block);
  endtask

  always @(posedge clk) begin
    bit active;
    bit next_reset;
    if (running) begin
      active = !in_reset(cycle);
      next_reset = in_reset(cycle + 1);

      // Nothing may be accepted or sent while the engine is in reset
      if (!active) begin
        if (in_reset(cycle - 1)) begin
          if (cycle > 0 && s_ready === 1'b1 && s_valid) error("s_ready high while in reset");
          if (cycle > 0 && m_valid === 1'b1) error("m_valid high while in reset");
        end else begin
          if (s_ready === 1'b1) ready_in_first_reset_cycle++;
          if (m_valid === 1'b1) valid_in_first_reset_cycle++;
        end
      end

      // Input handshake
      if (active && s_valid && s_ready === 1'b1) begin
        if (accepts == 0) first_accept = cycle;
        last_accept = cycle;
        accepts++;
        last_progress = cycle;
        if (in_index == block_first[block_of[in_index]]) first_in_cycle.push_back(cycle);
        if (stim_ctrl[in_index][5]) begin
          if (pause > 0) pause_left = $urandom_range(pause);
          last_in_cycle.push_back(cycle);
          last_in_size.push_back(int'(stim_ctrl[in_index][1:0]));
        end
        in_index++;
      end else if (active && s_valid && s_ready !== 1'b0) begin
        error("s_ready unknown while s_valid is high");
      end

      // Output beats, never two in a row, except inverse beats with the direct path
      if (active && m_valid === 1'b1) begin
        if (m_valid_before && !(direct && (m_inverse || !forward_before)))
          error("m_valid high in two consecutive cycles");
        check_output();
        last_progress = cycle;
      end else if (active && m_valid !== 1'b0) begin
        error("m_valid unknown");
      end
      m_valid_before = active && m_valid === 1'b1;
      forward_before = m_valid_before && !m_inverse;

      // Reset control
      rst_n <= !next_reset;
      if (next_reset && active) restart();

      // Offer junk with s_valid high during reset, and hold a beat until it is accepted
      if (next_reset) begin
        drive_junk(1'b1);
      end else if (!(s_valid && active && s_ready !== 1'b1)) begin
        if (pause_left > 0) begin
          pause_left--;
          drive_junk(1'b0);
        end else if (in_index < beats && (gap == 0 || $urandom_range(99) >= gap)) drive_beat(in_index);
        else drive_junk(1'b0);
      end

      // Watchdog and end of test
      if (cycle - last_progress > STALL_LIMIT) begin
        error($sformatf("watchdog: no progress for %0d cycles, %0d of %0d beats in, %0d out", STALL_LIMIT, in_index,
                        beats, out_index));
        report();
      end
      if (!finishing && out_index >= beats && in_index >= beats) begin
        finishing = 1;
        finish_at = cycle + DRAIN_CYCLES;
      end
      if (finishing && cycle >= finish_at) report();
      if (errors > 1000) report();
      cycle++;
    end
  end

  task automatic report();
    real per_beat;
    real out_per_beat;
    if (reported) return;
    reported = 1;
    $display("tb_xfm: %0d beats in, %0d beats out, %0d cycles, %0d resets, %0d blocks dropped by reset", accepts,
             outputs, cycle, resets_done, dropped_blocks);
    if (ready_in_first_reset_cycle || valid_in_first_reset_cycle)
      $display("tb_xfm: note: s_ready high in %0d and m_valid high in %0d first cycles of a reset",
               ready_in_first_reset_cycle, valid_in_first_reset_cycle);

    // Latency per size, the same for every block of a size
    for (int code = 0; code < 4; code++) begin
      if (latency_count[code] == 0) continue;
      $display("tb_xfm: latency %-5s %0d cycles from last input beat to first output beat (min %0d, max %0d, %0d blocks)",
               size_name(code), latency_max[code], latency_min[code], latency_max[code], latency_count[code]);

    end

    if (direct) begin
      $display("tb_xfm: %0d blocks took the direct 8x8 path", direct_blocks);
      if (direct_blocks < min_direct)
        error($sformatf("only %0d blocks took the direct 8x8 path, at least %0d expected", direct_blocks,
                        min_direct));
    end

    // Throughput while s_valid is held high. A direct block may take up to three input cycles of the ring path
    if (gap == 0 && pause == 0 && reset_at == 0 && accepts > 1) begin
      per_beat = real'(last_accept - first_accept) / real'(accepts - 1);
      out_per_beat = outputs > 1 ? real'(last_output - first_output) / real'(outputs - 1) : 0.0;
      $display("tb_xfm: throughput %.3f cycles per input beat (%.1f 1D points per cycle), output %.3f cycles per beat",
               per_beat, 64.0 / per_beat, out_per_beat);
      if (last_accept - first_accept > 2 * longint'(accepts - 1) + 6 * longint'(direct_blocks))
        error($sformatf("throughput %.3f cycles per input beat, the specification requires 2", per_beat));
    end

    if (out_index < beats) error($sformatf("only %0d of %0d expected beats seen", out_index, beats));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

endmodule
