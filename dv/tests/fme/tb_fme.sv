// Fractional refinement testbench

`include "jv_defs.vh"

module tb_fme;
  import jv_tb_pkg::*;

  localparam int MAX_SAMPLES = 256 * 256;
  localparam int MAX_CTUS = 32;
  localparam int PU_COUNT = `JV_PU_COUNT;
  localparam int IMV_WORDS = 86;
  localparam int ERROR_LIMIT = 20;
  localparam int CHROMA_LATENCY = 5;

  logic clk;
  logic rst_n;
  logic aborting;
  logic idle;
  logic pic_inter;
  logic pic_ten_bit;
  logic pic_refresh;
  logic [5:0] pic_refresh_column;
  logic in_valid;
  logic in_ready;
  logic [`JV_DESC_W-1:0] in_desc;
  logic [2:0] in_src_slot;
  logic in_imv_slot;
  logic imv_rd_en;
  logic imv_rd_slot;
  logic [`JV_PU_W-1:0] imv_rd_pu;
  logic [`JV_IMV_W-1:0] imv_rd_data;
  logic fme_rd_grant;
  logic rd_en;
  logic [2:0] rd_slot;
  logic [1:0] rd_plane;
  logic [2:0] rd_block_x;
  logic [2:0] rd_block_y;
  logic [639:0] rd_data;
  logic win_req;
  logic [5:0] win_req_col;
  logic [5:0] win_req_row;
  logic win_grant;
  logic win_free;
  logic [2:0] win_lane_rd_en;
  logic [2:0] win_lane_rd_plane;
  logic [3*`JV_WIN_LANE_X_W-1:0] win_lane_rd_x;
  logic [3*`JV_WIN_WORD_W-1:0] win_lane_rd_word;
  logic [3*`JV_WIN_LANE_DATA_W-1:0] win_lane_rd_data;
  logic [`JV_WIN_PHASE_W-1:0] win_phase;
  logic fmv_rd_en;
  logic [`JV_PU_W-1:0] fmv_rd_pu;
  logic check_en;
  logic [`JV_PU_W-1:0] check_pu;
  logic [`JV_FMV_W-1:0] fmv_rd_data;
  logic [6:0] fmv_count;
  logic done;
  logic stat_valid;
  logic [`JV_CYCLE_COUNT_W-1:0] stat_cycles;

  jv_fme dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .aborting          (aborting),
      .idle              (idle),
      .pic_inter         (pic_inter),
      .pic_ten_bit       (pic_ten_bit),
      .pic_refresh       (pic_refresh),
      .pic_refresh_column(pic_refresh_column),
      .in_valid          (in_valid),
      .in_ready          (in_ready),
      .in_desc           (in_desc),
      .in_src_slot       (in_src_slot),
      .in_imv_slot       (in_imv_slot),
      .imv_rd_en         (imv_rd_en),
      .imv_rd_slot       (imv_rd_slot),
      .imv_rd_pu         (imv_rd_pu),
      .imv_rd_data       (imv_rd_data),
      .fme_rd_grant      (fme_rd_grant),
      .rd_en             (rd_en),
      .rd_slot           (rd_slot),
      .rd_plane          (rd_plane),
      .rd_block_x        (rd_block_x),
      .rd_block_y        (rd_block_y),
      .rd_data           (rd_data),
      .win_req           (win_req),
      .win_req_col       (win_req_col),
      .win_req_row       (win_req_row),
      .win_grant         (win_grant),
      .win_free          (win_free),
      .win_lane_rd_en    (win_lane_rd_en),
      .win_lane_rd_plane (win_lane_rd_plane),
      .win_lane_rd_x     (win_lane_rd_x),
      .win_lane_rd_word  (win_lane_rd_word),
      .win_lane_rd_data  (win_lane_rd_data),
      .win_phase         (win_phase),
      .fmv_rd_en         (fmv_rd_en),
      .fmv_rd_pu         (fmv_rd_pu),
      .fmv_rd_data       (fmv_rd_data),
      .fmv_count         (fmv_count),
      .done              (done),
      .stat_valid        (stat_valid),
      .stat_cycles       (stat_cycles)
  );

  bind jv_fme jv_fme_chk u_fme_chk (.*);

  jv_watchdog #(
      .NAME ("watchdog"),
      .LIMIT(4_000_000)
  ) u_watchdog (
      .clk     (clk),
      .progress(1'b1)
  );

  // Chroma interpolation, tested on its own cases
  logic chroma_ten_bit;
  logic [1209:0] chroma_window;
  logic [2:0] chroma_frac_x;
  logic [2:0] chroma_frac_y;
  logic [639:0] chroma_pred;

  jv_fme_chroma u_chroma (
      .clk    (clk),
      .ten_bit(chroma_ten_bit),
      .window (chroma_window),
      .frac_x (chroma_frac_x),
      .frac_y (chroma_frac_y),
      .pred   (chroma_pred)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Picture, CTUs and expected words from the model
  int width;
  int height;
  int bits;
  int refresh_first;
  int refresh_on;
  int ctu_count;
  int ctu_col[MAX_CTUS];
  int ctu_row[MAX_CTUS];
  int ctu_qp[MAX_CTUS];
  int ctu_kind[MAX_CTUS];
  logic [9:0] ref_luma[MAX_SAMPLES];
  logic [9:0] src_luma[MAX_SAMPLES];
  logic [`JV_IMV_W-1:0] imv_words[MAX_CTUS*IMV_WORDS];
  logic [`JV_FMV_W-1:0] fmv_words[MAX_CTUS*PU_COUNT];
  int errors;
  int current;
  int abort_ctu;
  int reset_ctu;
  int reset_count;
  int reset_cycles;
  int reset_on_final;
  int grant_delay;
  logic hung;
  jv_rng rng;

  function automatic int clamp(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  function automatic int ref_sample(int x, int y);
    return int'(ref_luma[clamp(y, 0, height - 1) * width + clamp(x, 0, width - 1)]);
  endfunction

  // Read one word of a window lane: 72 luma samples of two window rows. A bank serves lane l only where
  // (word - phase) mod 8 = l + 2, so a word requested outside its phase returns unknown data and counts as an
  // error.
  function automatic logic [`JV_WIN_LANE_DATA_W-1:0] lane_word(int x, int word, int lane, logic [2:0] phase);
    automatic logic [`JV_WIN_LANE_DATA_W-1:0] data;
    if (word > 82 || x < -192 || x > 184 || 3'(word - int'(phase)) != 3'(lane + 2)) begin
      $display("TEST FAILED: window word %0d at x %0d read on lane %0d in phase %0d", word, x, lane, phase);
      errors++;
      return {`JV_WIN_LANE_DATA_W{1'bx}};
    end
    for (int half = 0; half < 2; half++) begin
      automatic int y = 64 * ctu_row[current] - 51 + 2 * word + half;
      for (int j = 0; j < 72; j++) begin
        data[10*(72*half+j)+:10] = 10'(ref_sample(64 * ctu_col[current] + x + j, y));
      end
    end
    return data;
  endfunction

  // Lanes 0, 2 and 4 of the window as jv_fme's lanes 0 to 2: phase from reset, reads answered two cycles later
  logic [`JV_WIN_LANE_DATA_W-1:0] win_pipe[3];
  logic [2:0] win_pipe_valid;
  always @(posedge clk) begin
    if (!rst_n) begin
      win_phase <= '0;
      win_pipe_valid <= '0;
    end else begin
      win_phase <= win_phase + 1'b1;
      win_pipe_valid <= win_lane_rd_en;
      for (int lane = 0; lane < 3; lane++) begin
        if (win_lane_rd_en[lane]) begin
          if (win_lane_rd_plane[lane] !== 1'b0) begin
            $display("TEST FAILED: jv_fme reads chroma on lane %0d", lane);
            errors++;
          end
          win_pipe[lane] <= lane_word(int'($signed(win_lane_rd_x[lane*`JV_WIN_LANE_X_W+:`JV_WIN_LANE_X_W])),
                                      int'(win_lane_rd_word[lane*`JV_WIN_WORD_W+:`JV_WIN_WORD_W]), 2 * lane,
                                      win_phase);
        end
        if (win_pipe_valid[lane]) begin
          win_lane_rd_data[lane*`JV_WIN_LANE_DATA_W+:`JV_WIN_LANE_DATA_W] <= win_pipe[lane];
        end
      end
    end
  end

  // Window grant after a random delay, held until the free
  int grant_count;
  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      win_grant <= 1'b0;
      grant_count <= 0;
    end else begin
      if (win_free) begin
        win_grant <= 1'b0;
      end else if (win_req && !win_grant) begin
        if (grant_count >= grant_delay) begin
          win_grant <= 1'b1;
          grant_count <= 0;
        end else begin
          grant_count <= grant_count + 1;
        end
      end
    end
  end

  // Source block port, granted in the odd cycles counted from the accept
  logic [639:0] src_pipe[1];
  logic grant_phase;
  always @(posedge clk) begin
    if (!rst_n) begin
      grant_phase <= 1'b0;
    end else if (in_valid && in_ready) begin
      grant_phase <= 1'b1;
    end else begin
      grant_phase <= !grant_phase;
    end
    if (rd_en) begin
      automatic logic [639:0] block;
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) begin
          automatic int px = clamp(64 * ctu_col[current] + 8 * int'(rd_block_x) + x, 0, width - 1);
          automatic int py = clamp(64 * ctu_row[current] + 8 * int'(rd_block_y) + y, 0, height - 1);
          block[10*(8*y+x)+:10] = src_luma[py*width+px];
        end
      end
      src_pipe[0] <= block;
    end else begin
      src_pipe[0] <= {640{1'bx}};
    end
    rd_data <= src_pipe[0];
  end
  assign fme_rd_grant = grant_phase;

  // Integer-motion words, two cycles after the read
  logic [`JV_IMV_W-1:0] imv_pipe;
  always @(posedge clk) begin
    imv_pipe <= imv_rd_en ? imv_words[current*IMV_WORDS+int'(imv_rd_pu)] : '0;
    imv_rd_data <= imv_pipe;
  end

  // PU indices in post-order
  int post_order[PU_COUNT];
  initial begin
    int n = 0;
    for (int q32 = 0; q32 < 4; q32++) begin
      for (int q16 = 0; q16 < 4; q16++) begin
        for (int k = 0; k < 4; k++) begin
          post_order[n++] = 21 + 16 * q32 + 4 * q16 + k;
        end
        post_order[n++] = 5 + 4 * q32 + q16;
      end
      post_order[n++] = 1 + q32;
    end
    post_order[n++] = 0;
  end

  // While a CTU runs, read every word as soon as fmv_count has passed it, as mode decision will
  logic running;
  int live_next;
  logic live_en;
  logic [`JV_PU_W-1:0] live_pu;
  logic [1:0] live_valid;
  logic [`JV_PU_W-1:0] live_pipe[2];
  int live_checked;
  always @(posedge clk) begin
    live_en <= 1'b0;
    if (!rst_n || aborting || !running) begin
      live_valid <= 2'b00;
      if (!running) begin
        live_next <= 0;
      end
    end else begin
      if (live_next < int'(fmv_count)) begin
        live_en <= 1'b1;
        live_pu <= 7'(post_order[live_next]);
        live_next <= live_next + 1;
      end
      live_valid <= {live_valid[0], live_en};
      live_pipe[0] <= live_pu;
      live_pipe[1] <= live_pipe[0];
      if (live_valid[1]) begin
        live_checked++;
        if (fmv_rd_data !== fmv_words[current*PU_COUNT+int'(live_pipe[1])]) begin
          errors++;
          if (errors <= ERROR_LIMIT) begin
            $display("TEST FAILED: CTU %0d PU %0d read at fmv_count %0d: %h, expected %h", current, live_pipe[1],
                     fmv_count, fmv_rd_data, fmv_words[current*PU_COUNT+int'(live_pipe[1])]);
          end
        end
      end
    end
  end
  assign fmv_rd_en = running ? live_en : check_en;
  assign fmv_rd_pu = running ? live_pu : check_pu;

  // Read and compare the 85 words of the CTU
  task automatic check_ctu(int index);
    int mismatches = 0;
    for (int pu = 0; pu < PU_COUNT; pu++) begin
      @(negedge clk);
      check_en = 1'b1;
      check_pu = 7'(pu);
      @(negedge clk);
      check_en = 1'b0;
      @(negedge clk);
      if (fmv_rd_data !== fmv_words[index*PU_COUNT+pu]) begin
        mismatches++;
        errors++;
        if (errors <= ERROR_LIMIT) begin
          $display("TEST FAILED: CTU %0d PU %0d word %h, expected %h (valid %0d x %0d y %0d satd %0d)", index, pu,
                   fmv_rd_data, fmv_words[index*PU_COUNT+pu], fmv_words[index*PU_COUNT+pu][0],
                   $signed(fmv_words[index*PU_COUNT+pu][11:1]), $signed(fmv_words[index*PU_COUNT+pu][20:12]),
                   fmv_words[index*PU_COUNT+pu][48:21]);
          $display("  observed valid %0d x %0d y %0d satd %0d", fmv_rd_data[0], $signed(fmv_rd_data[11:1]),
                   $signed(fmv_rd_data[20:12]), fmv_rd_data[48:21]);
        end
      end
    end
    $display("check: CTU %0d (%0d, %0d) kind %0d: %0d of %0d words match", index, ctu_col[index], ctu_row[index],
             ctu_kind[index], PU_COUNT - mismatches, PU_COUNT);
  endtask

  function automatic logic [`JV_DESC_W-1:0] descriptor(int index);
    logic [`JV_DESC_W-1:0] desc = '0;
    desc[`JV_DESC_ADDR] = 16'(index);
    desc[`JV_DESC_COL] = 6'(ctu_col[index]);
    desc[`JV_DESC_ROW] = 6'(ctu_row[index]);
    desc[`JV_DESC_QP] = 7'(ctu_qp[index]);
    desc[`JV_DESC_WIDTH] = 7'(clamp(width - 64 * ctu_col[index], 1, 64));
    desc[`JV_DESC_HEIGHT] = 7'(clamp(height - 64 * ctu_row[index], 1, 64));
    desc[`JV_DESC_INTRA] = (ctu_kind[index] == 2);
    desc[`JV_DESC_REFRESH] = (ctu_kind[index] == 2);
    return desc;
  endfunction

  // Offer one CTU after a random gap; 0 when it finished, 1 when it was cut short
  int busy_cycles[MAX_CTUS];
  task automatic run_ctu(int index, bit at_once, output bit finished);
    int gap = at_once ? 0 : rng.range(0, 6);
    int cycles = 0;
    int cut = -1;
    finished = 1'b0;
    repeat (gap) @(negedge clk);
    current = index;
    in_desc = descriptor(index);
    in_src_slot = 3'(index % 6);
    in_imv_slot = 1'(index % 2);
    in_valid = 1'b1;
    @(negedge clk);
    while (!in_ready_seen) begin
      @(negedge clk);
      cycles++;
      if (cycles > 20000) begin
        $display("TEST FAILED: CTU %0d not accepted after %0d cycles", index, cycles);
        errors++;
        hung = 1'b1;
        return;
      end
    end
    cycles = 0;
    in_valid = 1'b0;
    running = 1'b1;
    if (index == abort_ctu || index == reset_ctu) begin
      cut = (index == reset_ctu && reset_on_final != 0) ? 20000 : rng.range(20, 900);
    end
    while (!done_seen) begin
      @(negedge clk);
      cycles++;
      if (cycles == cut && index == abort_ctu) begin
        $display("abort: CTU %0d after %0d cycles", index, cycles);
        aborting = 1'b1;
        repeat (rng.range(1, 8)) @(negedge clk);
        if (!idle) begin
          $display("TEST FAILED: not idle during abort");
          errors++;
        end
        aborting = 1'b0;
        abort_ctu = -1;
        running = 1'b0;
        return;
      end
      // Optionally time the reset to the cycle in which a PU's last position enters the decision
      if (reset_on_final != 0 && index == reset_ctu && cycles < cut) begin
        if (dut.u_eval.u_decide.s1_valid && dut.u_eval.u_decide.s1_quarter && dut.u_eval.u_decide.s1_last
            && dut.u_eval.u_decide.s1_step == 4'd7) begin
          cut = cycles;
        end
      end
      if (cycles == cut && index == reset_ctu) begin
        automatic int length = reset_cycles > 0 ? reset_cycles : rng.range(1, 5);
        $display("reset: CTU %0d after %0d cycles, for %0d cycles", index, cycles, length);
        rst_n = 1'b0;
        repeat (length) @(negedge clk);
        rst_n = 1'b1;
        reset_count--;
        if (reset_count <= 0) begin
          reset_ctu = -1;
        end
        running = 1'b0;
        return;
      end
      if (cycles > 20000) begin
        $display("TEST FAILED: CTU %0d not done after %0d cycles", index, cycles);
        errors++;
        hung = 1'b1;
        running = 1'b0;
        return;
      end
    end
    // Let the last reads of the running check land
    for (int wait_cycles = 0; wait_cycles < 200 && (live_next < PU_COUNT || live_en || live_valid != 0);
         wait_cycles++) begin
      @(negedge clk);
    end
    running = 1'b0;
    if (live_next != PU_COUNT) begin
      $display("TEST FAILED: CTU %0d done with %0d words read during the run", index, live_next);
      errors++;
    end
    finished = 1'b1;
  endtask

  // Handshake and done seen at the clock edge
  logic in_ready_seen;
  logic done_seen;
  always @(posedge clk) begin
    in_ready_seen <= in_valid && in_ready;
    if (in_valid && in_ready) begin
      done_seen <= 1'b0;
    end else if (done) begin
      done_seen <= 1'b1;
    end
    if (stat_valid && rst_n) begin
      busy_cycles[current] <= int'(stat_cycles);
      $display("busy: CTU %0d (%0d, %0d) kind %0d, %0d busy cycles", current, ctu_col[current], ctu_row[current],
               ctu_kind[current], stat_cycles);
    end
  end

  // Chroma cases against the model's chroma_pred
  task automatic check_chroma(string path);
    int file;
    int count;
    int value;
    int mismatches = 0;
    logic [639:0] expected;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      errors++;
      return;
    end
    void'($fscanf(file, "%d", count));
    chroma_ten_bit = (bits == 10);
    for (int c = 0; c < count; c++) begin
      void'($fscanf(file, "%d", value));
      chroma_frac_x = 3'(value);
      void'($fscanf(file, "%d", value));
      chroma_frac_y = 3'(value);
      for (int n = 0; n < 121; n++) begin
        void'($fscanf(file, "%d", value));
        chroma_window[10*n+:10] = 10'(value);
      end
      for (int n = 0; n < 64; n++) begin
        void'($fscanf(file, "%d", value));
        expected[10*n+:10] = 10'(value);
      end
      @(negedge clk);
      repeat (CHROMA_LATENCY) @(negedge clk);
      if (chroma_pred !== expected) begin
        mismatches++;
        errors++;
        if (errors <= ERROR_LIMIT) begin
          $display("TEST FAILED: chroma case %0d fractions (%0d, %0d): %h, expected %h", c, chroma_frac_x,
                   chroma_frac_y, chroma_pred, expected);
        end
      end
    end
    $fclose(file);
    $display("chroma: %0d of %0d cases match", count - mismatches, count);
  endtask

  initial begin
    int file;
    int picture_inter;
    bit finished;
    errors = 0;
    current = 0;
    rng = new("tb_fme");
    abort_ctu = jv_plusarg_int("abort_ctu", -1);
    reset_ctu = jv_plusarg_int("reset_ctu", -1);
    reset_count = jv_plusarg_int("reset_count", 1);
    reset_cycles = jv_plusarg_int("reset_cycles", 0);
    reset_on_final = jv_plusarg_int("reset_on_final", 0);
    grant_delay = jv_plusarg_int("grant_delay", 3);
    picture_inter = jv_plusarg_int("inter", 1);
    rst_n = 1'b0;
    aborting = 1'b0;
    in_valid = 1'b0;
    in_desc = '0;
    in_src_slot = 3'd0;
    in_imv_slot = 1'b0;
    check_en = 1'b0;
    check_pu = '0;
    running = 1'b0;
    hung = 1'b0;
    live_checked = 0;
    chroma_window = '0;
    chroma_frac_x = 3'd0;
    chroma_frac_y = 3'd0;

    // Load the model's files
    file = $fopen("ctus.txt", "r");
    if (file == 0) begin
      $display("TEST FAILED: cannot open ctus.txt");
      $finish;
    end
    void'($fscanf(file, "%d %d %d %d %d %d", width, height, bits, refresh_first, refresh_on, ctu_count));
    for (int i = 0; i < ctu_count; i++) begin
      void'($fscanf(file, "%d %d %d %d", ctu_col[i], ctu_row[i], ctu_qp[i], ctu_kind[i]));
    end
    $fclose(file);
    $readmemh("ref_luma.hex", ref_luma);
    $readmemh("src_luma.hex", src_luma);
    $readmemh("imv.hex", imv_words);
    $readmemh("fmv.hex", fmv_words);
    pic_inter = picture_inter != 0;
    pic_ten_bit = (bits == 10);
    pic_refresh = refresh_on != 0;
    pic_refresh_column = 6'(refresh_first);
    if (!pic_inter) begin
      for (int i = 0; i < ctu_count * PU_COUNT; i++) begin
        fmv_words[i] = '0;
      end
    end
    $display("tb: %0dx%0d at %0d bits, %0d CTUs, inter %0d, refresh %0d at column %0d", width, height, bits,
             ctu_count, pic_inter, refresh_on, refresh_first);

    check_chroma("chroma.txt");

    // Leave reset and offer the first CTU in the first cycle after it
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < ctu_count; i++) begin
      run_ctu(i, i == 0, finished);
      while (!finished && !hung) begin
        // Run the cut CTU again, from the first cycle after the abort or reset
        run_ctu(i, 1'b1, finished);
      end
      if (hung) begin
        break;
      end
      check_ctu(i);
    end

    repeat (4) @(negedge clk);
    if (errors == 0) begin
      $display("TEST PASSED: %0d CTUs and the chroma cases match the model, %0d words also read during the runs",
               ctu_count, live_checked);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
