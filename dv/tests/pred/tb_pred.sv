// Prediction service testbench

`include "jv_defs.vh"

module tb_pred;
  import jv_tb_pkg::*;

  localparam int MAX_CTUS = 8;
  localparam int MAX_REQUESTS = 2048;
  localparam int WINDOW_WIDTH = 448;
  localparam int WINDOW_ORIGIN = 192;
  localparam int LUMA_ROWS = 166;
  localparam int CHROMA_ROWS = 82;
  localparam int WINDOW_VALUES = (LUMA_ROWS + CHROMA_ROWS) * WINDOW_WIDTH;
  localparam int SOURCE_VALUES = 96 * 64;
  localparam int MAX_SCORES = 4 * MAX_REQUESTS;
  localparam int MAX_SAMPLES = 1 << 22;
  localparam int LANES = `JV_PRED_LANES;
  localparam int LANE_DATA_W = `JV_PRED_LANE_DATA_W;
  localparam int LANE_SAMPLES = 72;
  localparam int SW = 10;
  localparam int ERROR_LIMIT = 20;
  localparam int GROUPS = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic aborting = 1'b0;
  logic pic_ten_bit;
  logic src_wr_en = 1'b0;
  logic [1:0] src_wr_plane;
  logic [2:0] src_wr_block_x;
  logic [2:0] src_wr_block_y;
  logic [639:0] src_wr_data;
  logic pred_req_valid = 1'b0;
  logic pred_req_ready;
  logic [2:0] pred_req_x;
  logic [2:0] pred_req_y;
  logic [1:0] pred_req_size;
  logic [10:0] pred_req_mvx;
  logic [8:0] pred_req_mvy;
  logic pred_req_score;
  logic pred_score_valid;
  logic pred_score_ready = 1'b0;
  logic [`JV_PRED_SATD_W-1:0] pred_score_satd;
  logic [`JV_PRED_SSE_W-1:0] pred_score_sse_y;
  logic [`JV_PRED_SSE_W-1:0] pred_score_sse_cb;
  logic [`JV_PRED_SSE_W-1:0] pred_score_sse_cr;
  logic pred_valid;
  logic pred_slot;
  logic pred_rd_en = 1'b0;
  logic pred_rd_slot;
  logic [1:0] pred_rd_plane;
  logic [2:0] pred_rd_block_x;
  logic [2:0] pred_rd_block_y;
  logic [639:0] pred_rd_data;
  logic pred_release = 1'b0;
  logic all_lanes;
  logic [2:0] win_phase = 3'd0;
  logic [LANES-1:0] win_lane_rd_en;
  logic [LANES-1:0] win_lane_rd_plane;
  logic [LANES*`JV_PRED_LANE_X_W-1:0] win_lane_rd_x;
  logic [LANES*`JV_PRED_LANE_WORD_W-1:0] win_lane_rd_word;
  logic [LANES*LANE_DATA_W-1:0] win_lane_rd_data;
  logic idle;

  always #1 clk = !clk;

  jv_pred u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .aborting         (aborting),
      .pic_ten_bit      (pic_ten_bit),
      .src_wr_en        (src_wr_en),
      .src_wr_plane     (src_wr_plane),
      .src_wr_block_x   (src_wr_block_x),
      .src_wr_block_y   (src_wr_block_y),
      .src_wr_data      (src_wr_data),
      .pred_req_valid   (pred_req_valid),
      .pred_req_ready   (pred_req_ready),
      .pred_req_x       (pred_req_x),
      .pred_req_y       (pred_req_y),
      .pred_req_size    (pred_req_size),
      .pred_req_mvx     (pred_req_mvx),
      .pred_req_mvy     (pred_req_mvy),
      .pred_req_score   (pred_req_score),
      .pred_score_valid (pred_score_valid),
      .pred_score_ready (pred_score_ready),
      .pred_score_satd  (pred_score_satd),
      .pred_score_sse_y (pred_score_sse_y),
      .pred_score_sse_cb(pred_score_sse_cb),
      .pred_score_sse_cr(pred_score_sse_cr),
      .pred_valid       (pred_valid),
      .pred_slot        (pred_slot),
      .pred_rd_en       (pred_rd_en),
      .pred_rd_slot     (pred_rd_slot),
      .pred_rd_plane    (pred_rd_plane),
      .pred_rd_block_x  (pred_rd_block_x),
      .pred_rd_block_y  (pred_rd_block_y),
      .pred_rd_data     (pred_rd_data),
      .pred_release     (pred_release),
      .all_lanes        (all_lanes),
      .win_phase        (win_phase),
      .win_lane_rd_en   (win_lane_rd_en),
      .win_lane_rd_plane(win_lane_rd_plane),
      .win_lane_rd_x    (win_lane_rd_x),
      .win_lane_rd_word (win_lane_rd_word),
      .win_lane_rd_data (win_lane_rd_data),
      .idle             (idle)
  );

  bind jv_pred jv_pred_chk u_pred_chk (.*);

  // Run settings
  int bits;
  int score_stall;
  int release_delay;
  int read_gap;
  int request_gap;
  int abort_at;
  int abort_cycles;
  int reset_at;
  int reset_cycles;
  string mode;
  bit fast_release;
  bit timing_check;
  int source_rate;
  int share_at;
  bit share_random;
  int share_cycle;

  // Model data
  logic [9:0] window_mem[MAX_CTUS*WINDOW_VALUES];
  logic [9:0] source_mem[MAX_CTUS*SOURCE_VALUES];
  logic [63:0] request_mem[MAX_REQUESTS];
  logic [39:0] score_mem[MAX_SCORES];
  logic [9:0] sample_mem[MAX_SAMPLES];
  logic [31:0] count_mem[MAX_CTUS+1];
  int ctu_count;
  int request_total;
  int ctu_first[MAX_CTUS+1];
  int result_offset[MAX_REQUESTS];

  jv_rng rng;
  int errors = 0;
  longint cycle = 0;
  int scores_checked = 0;
  int samples_checked = 0;
  int slots_checked = 0;
  int dropped = 0;
  int first_cycle_taken = 0;

  task automatic fail(string text);
    errors++;
    if (errors <= ERROR_LIMIT) $display("TEST FAILED: %s (cycle %0d)", text, cycle);
    if (errors == ERROR_LIMIT) $fatal(1, "tb_pred: stopped after %0d errors", ERROR_LIMIT);
  endtask

  // Request fields
  function automatic int field_ctu(int k);
    return int'(request_mem[k][47:40]);
  endfunction
  function automatic int field_group(int k);
    return int'(request_mem[k][39:32]);
  endfunction
  function automatic bit field_score(int k);
    return request_mem[k][28];
  endfunction
  function automatic int field_mvx(int k);
    return int'($signed(request_mem[k][19:9]));
  endfunction
  function automatic int field_mvy(int k);
    return int'($signed(request_mem[k][8:0]));
  endfunction
  function automatic int field_code(int k);
    return int'(request_mem[k][27:26]);
  endfunction

  initial begin
    bits = jv_plusarg_int("bits", 8);
    score_stall = jv_plusarg_int("score_stall", 0);
    release_delay = jv_plusarg_int("release_delay", 0);
    read_gap = jv_plusarg_int("read_gap", 0);
    request_gap = jv_plusarg_int("request_gap", 0);
    abort_at = jv_plusarg_int("abort_at", -1);
    abort_cycles = jv_plusarg_int("abort_cycles", 6);
    reset_at = jv_plusarg_int("reset_at", -1);
    reset_cycles = jv_plusarg_int("reset_cycles", 3);
    mode = jv_plusarg_string("mode", "random");
    fast_release = jv_plusarg_int("fast_release", 0) != 0;
    timing_check = jv_plusarg_int("timing_check", 0) != 0;
    source_rate = jv_plusarg_int("source_rate", 700);
    share_at = jv_plusarg_int("share_at", -1);
    share_random = jv_plusarg_int("share_random", 0) != 0;
    pic_ten_bit = (bits == 10);
    rng = new("pred");
    share_cycle = share_random ? rng.range(0, 1200) : share_at;

    $readmemh("counts.hex", count_mem);
    ctu_count = int'(count_mem[0]);
    if (ctu_count < 1 || ctu_count > MAX_CTUS) $fatal(1, "tb_pred: %0d CTUs in counts.hex", ctu_count);
    $readmemh("window.hex", window_mem, 0, ctu_count * WINDOW_VALUES - 1);
    $readmemh("source.hex", source_mem, 0, ctu_count * SOURCE_VALUES - 1);
    request_total = 0;
    for (int c = 0; c < ctu_count; c++) begin
      ctu_first[c] = request_total;
      request_total += int'(count_mem[c+1]);
    end
    ctu_first[ctu_count] = request_total;
    if (request_total > MAX_REQUESTS) $fatal(1, "tb_pred: %0d requests", request_total);
    $readmemh("requests.hex", request_mem, 0, request_total - 1);
    $readmemh("scores.hex", score_mem);
    $readmemh("samples.hex", sample_mem);

    // Place each request's expected result
    begin
      automatic int score_index = 0;
      automatic int sample_index = 0;
      for (int k = 0; k < request_total; k++) begin
        automatic int size = 8 << field_code(k);
        if (field_score(k)) begin
          result_offset[k] = score_index;
          score_index += 4;
        end else begin
          result_offset[k] = sample_index;
          sample_index += size * size + size * size / 2;
        end
      end
    end
    $display("tb_pred: %0d CTUs, %0d requests, %0d bits, mode %s", ctu_count, request_total, bits, mode);
  end

  // Bank phase, from 0 in the first cycle after reset
  always @(posedge clk) begin
    cycle <= cycle + 1;
    win_phase <= rst_n ? win_phase + 3'd1 : 3'd0;
  end

  // ---------------------------------------------------------------------------------------------
  // Window lanes: answer from the slots of the current CTU, two cycles after the read
  // ---------------------------------------------------------------------------------------------
  int current_ctu = 0;
  bit ctu_live = 1'b1;
  logic [LANE_DATA_W-1:0] lane_stage[LANES];
  logic [LANES-1:0] lane_pending = '0;

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_pending[lane]) begin
        win_lane_rd_data[LANE_DATA_W*lane+:LANE_DATA_W] <= lane_stage[lane];
      end
    end
    lane_pending <= '0;
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (win_lane_rd_en[lane]) begin
          automatic int word = int'(win_lane_rd_word[7*lane+:7]);
          automatic int x = int'($signed(win_lane_rd_x[10*lane+:10]));
          automatic bit chroma = win_lane_rd_plane[lane];
          automatic int rows = chroma ? CHROMA_ROWS : LUMA_ROWS;
          automatic int base = current_ctu * WINDOW_VALUES + (chroma ? LUMA_ROWS * WINDOW_WIDTH : 0);
          automatic logic [LANE_DATA_W-1:0] data;
          if (((word - int'(win_phase)) & 7) != lane + 2) begin
            fail($sformatf("lane %0d read word %0d in phase %0d", lane, word, win_phase));
          end
          if (2 * word + 1 >= rows || x < -WINDOW_ORIGIN || x + LANE_SAMPLES > 256) begin
            fail($sformatf(
                 "lane %0d read word %0d of plane %0d from sample %0d, outside the window", lane, word, chroma, x));
          end
          if (!ctu_live) fail($sformatf("lane %0d read outside a CTU", lane));
          for (int half = 0; half < 2; half++) begin
            automatic int row = 2 * word + half;
            for (int j = 0; j < LANE_SAMPLES; j++) begin
              automatic int column = x + WINDOW_ORIGIN + j;
              if (row < rows && column >= 0 && column < WINDOW_WIDTH) begin
                data[SW*(LANE_SAMPLES*half+j)+:SW] = window_mem[base+row*WINDOW_WIDTH+column];
              end else begin
                data[SW*(LANE_SAMPLES*half+j)+:SW] = 10'h3ff;
              end
            end
          end
          lane_stage[lane]   <= data;
          lane_pending[lane] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Source writer: the 96 blocks of the current CTU in a scattered order, then source_ready
  // ---------------------------------------------------------------------------------------------
  bit write_start = 1'b0;
  bit source_ready = 1'b0;
  int write_count = 96;
  int write_first = 0;

  always @(posedge clk) begin
    src_wr_en <= 1'b0;
    if (!rst_n) begin
      write_count  <= 96;
      source_ready <= 1'b0;
    end else if (write_start) begin
      write_count  <= 0;
      write_first  <= rng.range(0, 95);
      source_ready <= 1'b0;
    end else if (write_count < 96) begin
      if (rng.chance(source_rate)) begin
        automatic int block = (write_first + 37 * write_count) % 96;
        automatic int plane = block < 64 ? 0 : block < 80 ? 1 : 2;
        automatic int local_index = block < 64 ? block : block < 80 ? block - 64 : block - 80;
        automatic int across = plane == 0 ? 8 : 4;
        src_wr_en <= 1'b1;
        src_wr_plane <= 2'(plane);
        src_wr_block_x <= 3'(local_index % across);
        src_wr_block_y <= 3'(local_index / across);
        for (int n = 0; n < 64; n++) begin
          src_wr_data[SW*n+:SW] <= source_mem[current_ctu*SOURCE_VALUES+64*block+n];
        end
        write_count <= write_count + 1;
        if (write_count == 95) source_ready <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Expected results in request order
  // ---------------------------------------------------------------------------------------------
  int score_queue[$];
  int sample_queue[$];
  longint accept_cycle[MAX_REQUESTS];
  longint ctu_start_cycle[MAX_CTUS];
  longint result_cycle[MAX_REQUESTS];
  bit flush = 1'b0;

  // ---------------------------------------------------------------------------------------------
  // Lanes of jv_fme, lent to the service from share_cycle cycles into each CTU until the CTU ends
  // ---------------------------------------------------------------------------------------------
  localparam logic [LANES-1:0] LANE_SET = `JV_PRED_LANE_SET;
  bit share_live = 1'b0;
  int lent_reads = 0;

  assign all_lanes = rst_n && !aborting && share_live;

  always @(posedge clk) begin
    share_live <= ctu_live && share_cycle >= 0 && cycle + 1 >= ctu_start_cycle[current_ctu] + share_cycle;
    if (rst_n) begin
      lent_reads <= lent_reads + $countones(win_lane_rd_en & ~LANE_SET);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Request driver
  // ---------------------------------------------------------------------------------------------
  int next_request = 0;
  int accepted = 0;
  int gap = 0;
  bit driver_done = 1'b0;
  bit first_after_reset = 1'b0;
  int ctu_wait = 0;

  always @(posedge clk) begin
    write_start <= 1'b0;
    first_after_reset <= !rst_n;
    if (first_after_reset && rst_n && pred_req_valid && !pred_req_ready) begin
      fail("request not taken in the first cycle after reset");
    end
    if (first_after_reset && rst_n && pred_req_valid && pred_req_ready) begin
      first_cycle_taken <= first_cycle_taken + 1;
    end
    if (rst_n && pred_req_valid && pred_req_ready) begin
      automatic int k = next_request;
      accept_cycle[k] <= cycle;
      if (field_score(k)) score_queue.push_back(k);
      else sample_queue.push_back(k);
      accepted <= accepted + 1;
      next_request <= next_request + 1;
      pred_req_valid <= 1'b0;
      gap <= rng.range(0, request_gap);
    end else if (!rst_n && pred_req_valid && field_score(next_request)) begin
      // Withdraw a score request over reset, because the source is written again first
      pred_req_valid <= 1'b0;
    end else if (!pred_req_valid && !driver_done && rst_n && !aborting) begin
      if (next_request == request_total) begin
        if (score_queue.size() == 0 && sample_queue.size() == 0 && idle) begin
          driver_done <= 1'b1;
          ctu_live <= 1'b0;
        end
      end else if (field_ctu(next_request) != current_ctu || !ctu_live) begin
        // Move to the next CTU once the last one has every result back
        if (score_queue.size() == 0 && sample_queue.size() == 0 && idle) begin
          if (ctu_live) begin
            ctu_live <= 1'b0;
            ctu_wait <= 3;
          end else if (ctu_wait > 0) begin
            ctu_wait <= ctu_wait - 1;
          end else begin
            current_ctu <= field_ctu(next_request);
            ctu_start_cycle[field_ctu(next_request)] <= cycle;
            share_cycle <= share_random ? rng.range(0, 1200) : share_at;
            ctu_live <= 1'b1;
            write_start <= 1'b1;
            $display("tb_pred: CTU %0d starts at cycle %0d", field_ctu(next_request), cycle);
          end
        end
      end else if (mode == "figures" && next_request > 0 && field_group(
              next_request
          ) != field_group(
              next_request - 1
          ) && !(score_queue.size() == 0 && sample_queue.size() == 0 && idle)) begin
        // Start each group of the figures on an idle service
        gap <= 0;
      end else if (gap > 0) begin
        gap <= gap - 1;
      end else if (!field_score(next_request) || (source_ready && !write_start)) begin
        pred_req_valid <= 1'b1;
      end
    end
    if (!rst_n && ctu_live) begin
      write_start <= 1'b1;
    end
  end

  always @(*) begin
    pred_req_x = request_mem[next_request][25:23];
    pred_req_y = request_mem[next_request][22:20];
    pred_req_size = request_mem[next_request][27:26];
    pred_req_mvx = request_mem[next_request][19:9];
    pred_req_mvy = request_mem[next_request][8:0];
    pred_req_score = request_mem[next_request][28];
  end

  // ---------------------------------------------------------------------------------------------
  // Score port with back-pressure
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    pred_score_ready <= !rng.chance(score_stall);
    if (rst_n && pred_score_valid && pred_score_ready) begin
      if (score_queue.size() == 0) begin
        fail("score with no score request outstanding");
      end else begin
        automatic int k = score_queue.pop_front();
        automatic int offset = result_offset[k];
        result_cycle[k] <= cycle;
        if (pred_score_satd != score_mem[offset][27:0] || pred_score_sse_y != score_mem[offset+1][33:0]
            || pred_score_sse_cb != score_mem[offset+2][33:0] || pred_score_sse_cr != score_mem[offset+3][33:0]) begin
          fail($sformatf(
               "request %0d (size %0d mv %0d,%0d): score %0d %0d %0d %0d, expected %0d %0d %0d %0d",
               k,
               8 << field_code(
                   k
               ),
               field_mvx(
                   k
               ),
               field_mvy(
                   k
               ),
               pred_score_satd,
               pred_score_sse_y,
               pred_score_sse_cb,
               pred_score_sse_cr,
               score_mem[offset],
               score_mem[offset+1],
               score_mem[offset+2],
               score_mem[offset+3]
               ));
        end
        scores_checked <= scores_checked + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Slot reader: wait, read every block of the CU, compare, release
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    READ_IDLE,
    READ_WAIT,
    READ_BLOCKS,
    READ_DRAIN
  } read_state_e;
  read_state_e read_state = READ_IDLE;
  int read_delay;
  int read_index;
  int read_total;
  int read_request;
  bit expected_slot = 1'b0;
  logic [2:0] read_pipe_valid = '0;
  int read_pipe_plane[3];
  int read_pipe_x[3];
  int read_pipe_y[3];

  function automatic int blocks_of(int code);
    int luma = (1 << code) * (1 << code);
    int chroma = code == 0 ? 1 : (1 << (code - 1)) * (1 << (code - 1));
    return luma + 2 * chroma;
  endfunction

  always @(posedge clk) begin
    pred_release <= 1'b0;
    pred_rd_en <= 1'b0;
    read_pipe_valid <= {read_pipe_valid[1:0], 1'b0};
    for (int s = 1; s < 3; s++) begin
      read_pipe_plane[s] <= read_pipe_plane[s-1];
      read_pipe_x[s] <= read_pipe_x[s-1];
      read_pipe_y[s] <= read_pipe_y[s-1];
    end

    // Compare the block that arrives in this cycle
    if (read_pipe_valid[2] && read_state != READ_IDLE) begin
      automatic int code = field_code(read_request);
      automatic int size = 8 << code;
      automatic int plane = read_pipe_plane[2];
      automatic int plane_size = plane == 0 ? size : size / 2;
      automatic
      int
      base = result_offset[read_request] + (plane == 0 ? 0 : plane == 1 ? size * size : size * size * 5 / 4);
      automatic int mismatches = 0;
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) begin
          automatic int py = 8 * read_pipe_y[2] + y;
          automatic int px = 8 * read_pipe_x[2] + x;
          automatic
          logic [9:0]
          expected = (py < plane_size && px < plane_size) ? sample_mem[base+py*plane_size+px] : 10'd0;
          if (pred_rd_data[SW*(8*y+x)+:SW] != expected) begin
            if (mismatches == 0) begin
              fail($sformatf(
                   "request %0d (size %0d mv %0d,%0d) plane %0d block %0d,%0d sample %0d,%0d: %0d, expected %0d",
                   read_request,
                   size,
                   field_mvx(
                       read_request
                   ),
                   field_mvy(
                       read_request
                   ),
                   plane,
                   read_pipe_x[2],
                   read_pipe_y[2],
                   y,
                   x,
                   pred_rd_data[SW*(8*y+x)+:SW],
                   expected
                   ));
            end
            mismatches++;
          end
        end
      end
      samples_checked <= samples_checked + 64;
    end

    if (!rst_n || aborting || flush) begin
      read_state <= READ_IDLE;
      expected_slot <= 1'b0;
    end else begin
      case (read_state)
        READ_IDLE: begin
          if (pred_valid && !pred_release) begin
            if (sample_queue.size() == 0) begin
              fail("complete slot with no sample request outstanding");
            end else begin
              read_request <= sample_queue[0];
              if (fast_release) begin
                pred_release <= 1'b1;
                result_cycle[sample_queue[0]] <= cycle;
                void'(sample_queue.pop_front());
                slots_checked <= slots_checked + 1;
                expected_slot <= !expected_slot;
              end
              read_total <= blocks_of(field_code(sample_queue[0]));
              read_index <= 0;
              read_delay <= rng.range(0, release_delay);
              read_state <= fast_release ? READ_IDLE : READ_WAIT;
              if (pred_slot != expected_slot) fail($sformatf("slot %0d, expected %0d", pred_slot, expected_slot));
            end
          end
        end
        READ_WAIT: begin
          if (read_delay > 0) read_delay <= read_delay - 1;
          else read_state <= READ_BLOCKS;
        end
        READ_BLOCKS: begin
          if (read_index == read_total) begin
            read_state <= READ_DRAIN;
            read_delay <= 2;
          end else if (!rng.chance(read_gap)) begin
            automatic int code = field_code(read_request);
            automatic int across = 1 << code;
            automatic int chroma_across = code == 0 ? 1 : 1 << (code - 1);
            automatic int luma_blocks = across * across;
            automatic int chroma_blocks = chroma_across * chroma_across;
            automatic int plane = read_index < luma_blocks ? 0 : read_index < luma_blocks + chroma_blocks ? 1 : 2;
            automatic
            int
            local_index = plane == 0 ? read_index : plane == 1 ? read_index - luma_blocks :
                read_index - luma_blocks - chroma_blocks;
            automatic int row_blocks = plane == 0 ? across : chroma_across;
            pred_rd_en <= 1'b1;
            pred_rd_slot <= pred_slot;
            pred_rd_plane <= 2'(plane);
            pred_rd_block_x <= 3'(local_index % row_blocks);
            pred_rd_block_y <= 3'(local_index / row_blocks);
            read_pipe_valid[0] <= 1'b1;
            read_pipe_plane[0] <= plane;
            read_pipe_x[0] <= local_index % row_blocks;
            read_pipe_y[0] <= local_index / row_blocks;
            read_index <= read_index + 1;
          end
        end
        default: begin
          if (read_delay > 0) begin
            read_delay <= read_delay - 1;
          end else begin
            pred_release <= 1'b1;
            result_cycle[read_request] <= cycle;
            void'(sample_queue.pop_front());
            slots_checked <= slots_checked + 1;
            expected_slot <= !expected_slot;
            read_state <= READ_IDLE;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Abort and reset in mid-traffic
  // ---------------------------------------------------------------------------------------------
  bit abort_done = 1'b0;
  bit reset_done = 1'b0;
  int disrupt_count = 0;
  int disrupt_delay = -1;

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    pred_req_valid <= !field_score(0);
  end

  always @(posedge clk) begin
    flush <= 1'b0;
    if (abort_at >= 0 && !abort_done && accepted > abort_at && disrupt_delay < 0 && !aborting) begin
      disrupt_delay <= rng.range(0, 30);
    end else if (reset_at >= 0 && !reset_done && accepted > reset_at && disrupt_delay < 0 && rst_n) begin
      disrupt_delay <= rng.range(0, 30);
    end else if (disrupt_delay > 0) begin
      disrupt_delay <= disrupt_delay - 1;
    end else if (disrupt_delay == 0) begin
      if (abort_at >= 0 && !abort_done) begin
        aborting <= 1'b1;
        disrupt_count <= abort_cycles;
        abort_done <= 1'b1;
        $display("tb_pred: abort at cycle %0d with %0d score and %0d sample requests outstanding", cycle,
                 score_queue.size(), sample_queue.size());
      end else begin
        rst_n <= 1'b0;
        disrupt_count <= reset_cycles;
        reset_done <= 1'b1;
        $display("tb_pred: reset at cycle %0d with %0d score and %0d sample requests outstanding", cycle,
                 score_queue.size(), sample_queue.size());
      end
      dropped <= dropped + score_queue.size() + sample_queue.size();
      score_queue.delete();
      sample_queue.delete();
      flush <= 1'b1;
      disrupt_delay <= -1;
    end else if (disrupt_count > 0) begin
      disrupt_count <= disrupt_count - 1;
      if (disrupt_count == 1) begin
        aborting <= 1'b0;
        rst_n <= 1'b1;
        if (!rst_n && !field_score(next_request) && next_request < request_total) pred_req_valid <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // End of run
  // ---------------------------------------------------------------------------------------------
  jv_watchdog #(
      .NAME("watchdog"),
      .LIMIT(100_000),
      .IDLE_LIMIT(5_000)
  ) u_watchdog (
      .clk(clk),
      .progress((pred_req_valid && pred_req_ready) || (pred_score_valid && pred_score_ready) || pred_release
                || src_wr_en || driver_done)
  );

  int progress_step = 0;
  always @(posedge clk) begin
    if (accepted >= progress_step + 64) begin
      progress_step <= accepted;
      $display("tb_pred: %0d requests taken, %0d scores and %0d slots checked at cycle %0d", accepted, scores_checked,
               slots_checked, cycle);
    end
  end

  initial begin
    wait (driver_done);
    repeat (20) @(posedge clk);
    if (!idle) fail("not idle at the end");
    if (pred_score_valid || pred_valid) fail("result left at the end");
    if (scores_checked + slots_checked + dropped != accepted) begin
      fail($sformatf(
           "%0d requests taken, %0d results checked and %0d dropped", accepted, scores_checked + slots_checked, dropped
           ));
    end
    if (scores_checked + slots_checked == 0) fail("no result checked");
    if ((share_at >= 0 || share_random) && lent_reads == 0) fail("no read on a lent lane");
    $display("tb_pred: lane set %b, %0d reads on lent lanes", LANE_SET, lent_reads);
    if (timing_check) check_timing();
    report_figures();
    if (errors == 0) begin
      $display(
          "TEST PASSED: %0d requests (%0d in the first cycle after a reset), %0d scores, %0d slots (%0d samples) checked, %0d dropped",
          accepted, first_cycle_taken, scores_checked, slots_checked, samples_checked, dropped);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // The same requests on other samples must be taken and answered in the same cycles of their CTU. CTU 0
  // starts out of reset, so CTU 1 is the reference
  task automatic check_timing();
    int compared = 0;
    int length = ctu_first[2] - ctu_first[1];
    if (ctu_count < 3) begin
      fail("the timing check needs three CTUs");
      return;
    end
    for (int c = 2; c < ctu_count; c++) begin
      if (ctu_first[c+1] - ctu_first[c] != length) begin
        fail($sformatf("CTU %0d has %0d requests, CTU 1 has %0d", c, ctu_first[c+1] - ctu_first[c], length));
        return;
      end
      for (int k = 0; k < length; k++) begin
        longint accept_1 = accept_cycle[ctu_first[1]+k] - ctu_start_cycle[1];
        longint result_1 = result_cycle[ctu_first[1]+k] - ctu_start_cycle[1];
        longint accept_c = accept_cycle[ctu_first[c]+k] - ctu_start_cycle[c];
        longint result_c = result_cycle[ctu_first[c]+k] - ctu_start_cycle[c];
        if (accept_c != accept_1 || result_c != result_1) begin
          fail($sformatf(
               "request %0d of CTU %0d taken and answered in cycles %0d and %0d of its CTU, in CTU 1 %0d and %0d",
               k,
               c,
               accept_c,
               result_c,
               accept_1,
               result_1
               ));
        end
        compared++;
      end
    end
    $display("tb_pred: timing of %0d requests equal to that of CTU 1", compared);
  endtask

  // Cycles per group of requests, from the first taken to the last result, and the first request's latency
  task automatic report_figures();
    longint first[GROUPS];
    longint last[GROUPS];
    longint latency[GROUPS];
    int number[GROUPS];
    int sample[GROUPS];
    for (int g = 0; g < GROUPS; g++) begin
      first[g]  = -1;
      last[g]   = -1;
      number[g] = 0;
    end
    for (int k = 0; k < request_total; k++) begin
      int g = field_group(k);
      if (first[g] < 0) begin
        first[g]   = accept_cycle[k];
        sample[g]  = k;
        latency[g] = result_cycle[k] - accept_cycle[k];
      end
      if (result_cycle[k] > last[g]) last[g] = result_cycle[k];
      number[g]++;
    end
    if (mode == "figures" || mode == "mix") begin
      for (int g = 0; g < GROUPS; g++) begin
        if (number[g] > 0) begin
          $display(
              "tb_pred: group %0d: %0d requests from a %0s request of size %0d, %0d cycles, first result after %0d, then %0.1f cycles a request",
              g, number[g], field_score(sample[g]) ? "score" : "sample", 8 << field_code(sample[g]),
              last[g] - first[g] + 1, latency[g],
              real'(last[g] - first[g] - latency[g]) / real'(number[g] > 1 ? number[g] - 1 : 1));
        end
      end
      $display("tb_pred: all %0d requests in %0d cycles", request_total,
               result_cycle[request_total-1] - accept_cycle[0] + 1);
    end
  endtask

endmodule
