// Intra preselection testbench

`include "jv_defs.vh"

module tb_ipre;
  import jv_tb_pkg::*;

  localparam int SLOTS = `JV_SRC_SLOTS;
  localparam int CAND_SLOTS = `JV_CAND_SLOTS;
  localparam int PU_COUNT = `JV_PU_COUNT;
  localparam int MAX_SAMPLES = 512 * 512;
  localparam int MAX_CTUS = 64;
  localparam int SCHEDULE_SLACK = 64;
  localparam int RESET_CYCLES = 6;
  localparam int ERROR_LIMIT = 20;

  logic clk;
  logic rst_n;
  logic abort;
  logic idle;

  logic [11:0] pic_width;
  logic pic_ten_bit;
  logic in_valid;
  logic in_ready;
  logic [`JV_DESC_W-1:0] in_desc;
  logic [2:0] in_src_slot;
  logic out_valid;
  logic out_ready;
  logic [`JV_DESC_W-1:0] out_desc;
  logic [2:0] out_src_slot;
  logic [1:0] out_cand_slot;
  logic rd_en;
  logic [2:0] rd_slot;
  logic [1:0] rd_plane;
  logic [2:0] rd_block_x;
  logic [2:0] rd_block_y;
  logic [639:0] rd_data;
  logic nb_en;
  logic [2:0] nb_slot;
  logic [2:0] nb_line;
  logic [4:0] nb_group;
  logic [79:0] nb_data;
  logic cand_rd_en;
  logic [1:0] cand_rd_slot;
  logic [`JV_PU_W-1:0] cand_rd_pu;
  logic [`JV_CAND_W-1:0] cand_rd_data;
  logic cand_release;
  logic stat_valid;
  logic [`JV_CYCLE_COUNT_W-1:0] stat_cycles;

  jv_ipre dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .idle         (idle),
      .pic_width    (pic_width),
      .pic_ten_bit  (pic_ten_bit),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_desc      (in_desc),
      .in_src_slot  (in_src_slot),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_desc     (out_desc),
      .out_src_slot (out_src_slot),
      .out_cand_slot(out_cand_slot),
      .rd_en        (rd_en),
      .rd_slot      (rd_slot),
      .rd_plane     (rd_plane),
      .rd_block_x   (rd_block_x),
      .rd_block_y   (rd_block_y),
      .rd_data      (rd_data),
      .nb_en        (nb_en),
      .nb_slot      (nb_slot),
      .nb_line      (nb_line),
      .nb_group     (nb_group),
      .nb_data      (nb_data),
      .cand_rd_en   (cand_rd_en),
      .cand_rd_slot (cand_rd_slot),
      .cand_rd_pu   (cand_rd_pu),
      .cand_rd_data (cand_rd_data),
      .cand_release (cand_release),
      .stat_valid   (stat_valid),
      .stat_cycles  (stat_cycles)
  );

  jv_watchdog #(
      .NAME("watchdog"),
      .LIMIT(2_000_000),
      .IDLE_LIMIT(20_000)
  ) u_watchdog (
      .clk     (clk),
      .progress(stat_valid || cand_rd_en || in_valid && in_ready)
  );

  // ---------------------------------------------------------------------------------------------
  // Settings, picture and expected words
  // ---------------------------------------------------------------------------------------------

  int width;
  int height;
  int bits;
  int columns;
  int rows;
  int ctu_count;
  int in_gap;
  int out_stall;
  int read_gap;
  int decide_hold;
  int abort_ctu;
  int reset_ctu;
  int interrupt_delay;

  logic [9:0] picture[MAX_SAMPLES];
  logic [`JV_CAND_W-1:0] expected[MAX_CTUS*PU_COUNT];

  jv_rng rng_load;
  jv_rng rng_out;
  jv_rng rng_decide;
  jv_rng rng_noise;

  int errors;
  int cycle;
  bit finished;

  task automatic fail(string text);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, text);
    if (errors >= ERROR_LIMIT) $fatal(1, "tb_ipre: too many errors");
  endtask

  function automatic int clamp(int value, int low, int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic int ctu_width(int ctu);
    return (64 * (ctu % columns) + 64 <= width) ? 64 : width - 64 * (ctu % columns);
  endfunction

  function automatic int ctu_height(int ctu);
    return (64 * (ctu / columns) + 64 <= height) ? 64 : height - 64 * (ctu / columns);
  endfunction

  // The SEARCH figure of the schedule table
  function automatic int schedule(int ctu);
    int w = ctu_width(ctu);
    int h = ctu_height(ctu);
    int n16 = (w / 16) * (h / 16);
    int n32 = (w / 32) * (h / 32);
    int groups = ((w + 15) / 16) * ((h + 15) / 16);
    return 35 * (4 * n32 + n16 + groups) + 3 * groups;
  endfunction

  function automatic logic [`JV_DESC_W-1:0] descriptor(int ctu);
    logic [`JV_DESC_W-1:0] desc = '0;
    desc[`JV_DESC_ADDR] = 16'(ctu);
    desc[`JV_DESC_COL] = 6'(ctu % columns);
    desc[`JV_DESC_ROW] = 6'(ctu / columns);
    desc[`JV_DESC_QP] = 7'(22);
    desc[`JV_DESC_WIDTH] = 7'(ctu_width(ctu));
    desc[`JV_DESC_HEIGHT] = 7'(ctu_height(ctu));
    desc[`JV_DESC_FIRST] = ctu == 0;
    desc[`JV_DESC_LAST] = ctu == ctu_count - 1;
    desc[`JV_DESC_INTRA] = 1'b1;
    desc[`JV_DESC_ROW_FIRST] = ctu % columns == 0;
    desc[`JV_DESC_ROW_LAST] = ctu % columns == columns - 1;
    return desc;
  endfunction

  // Source slot stand-in: samples of the CTU with edge replication
  function automatic int ctu_sample(int ctu, int x, int y);
    int px = clamp(64 * (ctu % columns) + x, 0, width - 1);
    int py = clamp(64 * (ctu / columns) + y, 0, height - 1);
    return int'(picture[py*width+px]);
  endfunction

  initial begin
    width = jv_plusarg_int("width", 128);
    height = jv_plusarg_int("height", 128);
    bits = jv_plusarg_int("bits", 8);
    in_gap = jv_plusarg_int("in_gap", 40);
    out_stall = jv_plusarg_int("out_stall", 300);
    read_gap = jv_plusarg_int("read_gap", 200);
    decide_hold = jv_plusarg_int("decide_hold", 1500);
    abort_ctu = jv_plusarg_int("abort_ctu", -1);
    reset_ctu = jv_plusarg_int("reset_ctu", -1);
    interrupt_delay = jv_plusarg_int("interrupt_delay", 700);
    columns = (width + 63) / 64;
    rows = (height + 63) / 64;
    ctu_count = columns * rows;
    if (width * height > MAX_SAMPLES || ctu_count > MAX_CTUS || width % 8 != 0 || height % 8 != 0) begin
      $display("TEST FAILED: picture %0dx%0d is not supported by the testbench", width, height);
      $fatal(1, "tb_ipre: bad picture size");
    end
    $readmemh("picture.hex", picture, 0, width * height - 1);
    $readmemh("expected.hex", expected, 0, ctu_count * PU_COUNT - 1);
    rng_load = new("load");
    rng_out = new("out");
    rng_decide = new("decide");
    rng_noise = new("noise");
    u_watchdog.set_limit(longint'(200_000 + 30_000 * ctu_count * ((abort_ctu >= 0 || reset_ctu >= 0) ? 2 : 1)));
    $display("tb_ipre: %0dx%0d at %0d bits, %0d CTUs", width, height, bits, ctu_count);
  end

  assign pic_width = 12'(width);
  assign pic_ten_bit = bits == 10;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;
  initial cycle = 0;

  // ---------------------------------------------------------------------------------------------
  // Run control: CTUs go out in raster order; an abort or a reset restarts the picture
  // ---------------------------------------------------------------------------------------------

  int slot_ctu[SLOTS];
  int next_ctu;
  int load_slot;
  int accepted_ctu;
  int accepted_slot;
  int checked;
  int pass;
  int started[$];

  // Searched CTUs waiting for DECIDE: {ctu, source slot, candidate slot}
  typedef struct {
    int ctu;
    int src_slot;
    int cand_slot;
  } searched_t;
  searched_t searched[$];
  int expected_cand_slot;

  // Measured busy cycles per CTU geometry
  int measured_max[string];
  int formula_of[string];
  int seen_of[string];

  task automatic restart_picture();
    for (int s = 0; s < SLOTS; s++) slot_ctu[s] = -1;
    next_ctu = 0;
    load_slot = 0;
    accepted_ctu = -1;
    started.delete();
    searched.delete();
    expected_cand_slot = 0;
  endtask

  initial begin
    restart_picture();
    checked = 0;
    pass = 0;
    finished = 1'b0;
    errors = 0;
  end

  // Reset at the start
  initial begin
    rst_n = 1'b0;
    abort = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
  end

  // ---------------------------------------------------------------------------------------------
  // LOAD stand-in: offer each CTU in a free source slot after a random gap
  // ---------------------------------------------------------------------------------------------

  int load_wait;
  bit reset_seen;
  always @(posedge clk) begin
    if (!rst_n) begin
      // Arm the next CTU so that it is offered in the first cycle after the reset
      load_wait <= 0;
      in_valid <= next_ctu < ctu_count && slot_ctu[load_slot] < 0;
      in_desc <= descriptor(next_ctu);
      in_src_slot <= 3'(load_slot);
    end else if (abort) begin
      in_valid <= 1'b0;
      load_wait <= 0;
    end else begin
      if (in_valid && in_ready) begin
        accepted_ctu = next_ctu;
        accepted_slot = int'(in_src_slot);
        started.push_back(next_ctu);
        slot_ctu[in_src_slot] = next_ctu;
        if (jv_plusarg_int("trace", 0) != 0) begin
          $display("tb_ipre: cycle %0d CTU %0d accepted in slot %0d", cycle, next_ctu, in_src_slot);
        end
        next_ctu++;
        load_slot = (load_slot + 1) % SLOTS;
        in_valid <= 1'b0;
        load_wait <= rng_load.range(0, in_gap);
        in_desc <= {rng_noise.next(), rng_noise.next()};
        in_src_slot <= 3'(rng_noise.range(0, 7));
      end else if (!in_valid) begin
        if (next_ctu < ctu_count && slot_ctu[load_slot] < 0 && load_wait == 0) begin
          in_valid <= 1'b1;
          in_desc <= descriptor(next_ctu);
          in_src_slot <= 3'(load_slot);
        end else begin
          if (load_wait > 0) load_wait <= load_wait - 1;
          in_desc <= {rng_noise.next(), rng_noise.next()};
          in_src_slot <= 3'(rng_noise.range(0, 7));
        end
      end
    end
  end

  // Check that the CTU offered in the first cycle after a reset is accepted
  always @(posedge clk) begin
    reset_seen <= !rst_n;
    if (rst_n && reset_seen && !in_ready && in_valid) begin
      fail("CTU not accepted in the first cycle after reset");
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Source slot read and neighbor ports, data two cycles after the request
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    bit valid;
    int ctu;
    int slot;
    int x;
    int y;
    int line;
    int group;
  } request_t;
  request_t block_request;
  request_t line_request;

  function automatic logic [639:0] block_data(request_t request);
    logic [639:0] data;
    for (int y = 0; y < 8; y++) begin
      for (int x = 0; x < 8; x++) begin
        data[10*(8*y+x)+:10] = 10'(ctu_sample(request.ctu, 8 * request.x + x, 8 * request.y + y));
      end
    end
    return data;
  endfunction

  function automatic logic [79:0] line_data(request_t request);
    logic [79:0] data;
    for (int i = 0; i < 8; i++) begin
      int position = 8 * request.group + i;
      if (request.line == 0) data[10*i+:10] = 10'(ctu_sample(request.ctu, (position > 128 ? 128 : position) - 1, -1));
      else data[10*i+:10] = 10'(ctu_sample(request.ctu, -1, position));
    end
    return data;
  endfunction

  always @(posedge clk) begin
    // Answer the requests of the previous cycle, noise otherwise
    if (block_request.valid) rd_data <= block_data(block_request);
    else for (int i = 0; i < 20; i++) rd_data[32*i+:32] <= rng_noise.next();
    if (line_request.valid) nb_data <= line_data(line_request);
    else nb_data <= {rng_noise.next(), rng_noise.next(), rng_noise.next()};

    block_request.valid = 1'b0;
    line_request.valid = 1'b0;
    if (rst_n && !abort && rd_en) begin
      if (accepted_ctu < 0 || int'(rd_slot) != accepted_slot || slot_ctu[rd_slot] != accepted_ctu) begin
        fail($sformatf("block read of slot %0d, SEARCH holds slot %0d", rd_slot, accepted_slot));
      end
      if (rd_plane != 2'd0) fail($sformatf("block read of plane %0d", rd_plane));
      block_request = '{1'b1, slot_ctu[rd_slot], int'(rd_slot), int'(rd_block_x), int'(rd_block_y), 0, 0};
    end
    if (rst_n && !abort && nb_en) begin
      if (accepted_ctu < 0 || int'(nb_slot) != accepted_slot) begin
        fail($sformatf("neighbor read of slot %0d, SEARCH holds slot %0d", nb_slot, accepted_slot));
      end
      if (nb_line > 3'd1 || (nb_line == 3'd0 && nb_group > 5'd16) || (nb_line == 3'd1 && nb_group > 5'd7)) begin
        fail($sformatf("neighbor read of line %0d group %0d", nb_line, nb_group));
      end
      line_request = '{1'b1, slot_ctu[nb_slot], int'(nb_slot), 0, 0, int'(nb_line), int'(nb_group)};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output handshake and busy cycles
  // ---------------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
    end else begin
      out_ready <= !rng_out.chance(out_stall);
      if (out_valid && out_ready && !abort) begin
        automatic int ctu = int'(out_desc[`JV_DESC_ADDR]);
        if (out_desc !== descriptor(ctu)) fail($sformatf("CTU %0d leaves with a changed descriptor", ctu));
        if (slot_ctu[out_src_slot] != ctu) fail($sformatf("CTU %0d leaves with source slot %0d", ctu, out_src_slot));
        if (int'(out_cand_slot) != expected_cand_slot) begin
          fail($sformatf("CTU %0d in candidate slot %0d, ring order gives %0d", ctu, out_cand_slot, expected_cand_slot));
        end
        expected_cand_slot = (expected_cand_slot + 1) % CAND_SLOTS;
        searched.push_back('{ctu, int'(out_src_slot), int'(out_cand_slot)});
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !abort && stat_valid) begin
      if (started.size() == 0) begin
        fail("busy count with no CTU started");
      end else begin
        automatic int ctu = started.pop_front();
        automatic int figure = schedule(ctu);
        automatic string shape = $sformatf("%0dx%0d", ctu_width(ctu), ctu_height(ctu));
        $display("tb_ipre: CTU %0d (%s) SEARCH busy %0d cycles, schedule %0d", ctu, shape, stat_cycles, figure);
        if (int'(stat_cycles) < figure || int'(stat_cycles) > figure + SCHEDULE_SLACK) begin
          fail($sformatf("CTU %0d took %0d busy cycles, schedule %0d plus at most %0d", ctu, stat_cycles, figure,
                         SCHEDULE_SLACK));
        end
        if (!measured_max.exists(shape) || measured_max[shape] < int'(stat_cycles)) measured_max[shape] = int'(stat_cycles);
        formula_of[shape] = figure;
        seen_of[shape] = seen_of.exists(shape) ? seen_of[shape] + 1 : 1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // DECIDE stand-in: hold a few CTUs, read every word in random order, release in ring order
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    bit valid;
    int ctu;
    int pu;
  } word_read_t;
  word_read_t read_pipe[3];

  int decide_wait;
  int read_order[PU_COUNT];
  int read_index;
  bit reading;
  searched_t current;

  always @(posedge clk) begin
    cand_release <= 1'b0;
    cand_rd_en <= 1'b0;
    cand_rd_slot <= 2'(rng_noise.range(0, 3));
    cand_rd_pu <= 7'(rng_noise.range(0, 127));

    // Compare the word of the request presented two cycles ago
    if (read_pipe[2].valid && rst_n && !abort) begin
      automatic logic [`JV_CAND_W-1:0] want = expected[PU_COUNT*read_pipe[2].ctu+read_pipe[2].pu];
      if (cand_rd_data !== want) begin
        fail($sformatf("CTU %0d PU %0d: word %h, model %h", read_pipe[2].ctu, read_pipe[2].pu, cand_rd_data, want));
      end
    end
    read_pipe[2] = read_pipe[1];
    read_pipe[1] = read_pipe[0];
    read_pipe[0].valid = 1'b0;

    if (!rst_n || abort) begin
      reading = 1'b0;
      decide_wait = 0;
      read_pipe[1].valid = 1'b0;
      read_pipe[2].valid = 1'b0;
    end else if (!reading) begin
      if (searched.size() > 0) begin
        if (decide_wait == 0) decide_wait = 1 + rng_decide.range(0, decide_hold);
        else if (decide_wait == 1 || searched.size() >= CAND_SLOTS) begin
          current = searched.pop_front();
          for (int i = 0; i < PU_COUNT; i++) read_order[i] = i;
          for (int i = PU_COUNT - 1; i > 0; i--) begin
            automatic int other = rng_decide.range(0, i);
            automatic int keep = read_order[i];
            read_order[i] = read_order[other];
            read_order[other] = keep;
          end
          read_index = 0;
          reading = 1'b1;
          decide_wait = 0;
        end else decide_wait--;
      end
    end else if (read_index < PU_COUNT) begin
      if (!rng_decide.chance(read_gap)) begin
        cand_rd_en <= 1'b1;
        cand_rd_slot <= 2'(current.cand_slot);
        cand_rd_pu <= 7'(read_order[read_index]);
        read_pipe[0] = '{1'b1, current.ctu, read_order[read_index]};
        read_index++;
      end
    end else if (!read_pipe[1].valid && !read_pipe[2].valid) begin
      // Free the candidate slot and the source slot once the last word is compared
      cand_release <= 1'b1;
      slot_ctu[current.src_slot] = -1;
      reading = 1'b0;
      checked++;
      $display("tb_ipre: CTU %0d: %0d candidate words compared (%0d of %0d CTUs, pass %0d)", current.ctu, PU_COUNT,
               checked, ctu_count, pass);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Abort and reset in the middle of a CTU, then the picture again
  // ---------------------------------------------------------------------------------------------

  initial begin
    wait (rst_n === 1'b1);
    if (abort_ctu >= 0 || reset_ctu >= 0) begin
      automatic int target = abort_ctu >= 0 ? abort_ctu : reset_ctu;
      wait (accepted_ctu == target);
      repeat (rng_load.range(interrupt_delay / 2, interrupt_delay)) @(posedge clk);
      if (abort_ctu >= 0) begin
        $display("tb_ipre: abort at cycle %0d, CTU %0d in SEARCH", cycle, accepted_ctu);
        abort <= 1'b1;
        @(posedge clk);
        repeat (rng_load.range(1, 4)) begin
          @(posedge clk);
          if (in_ready) fail("CTU accepted during abort");
          if (out_valid) fail("CTU offered during abort");
        end
        if (!idle) fail("not idle after the abort");
        abort <= 1'b0;
      end else begin
        $display("tb_ipre: reset at cycle %0d, CTU %0d in SEARCH", cycle, accepted_ctu);
        rst_n <= 1'b0;
        @(posedge clk);
        restart_picture();
        checked = 0;
        repeat (rng_load.range(1, 4)) begin
          @(posedge clk);
          if (in_ready || out_valid) fail("ready or valid high during reset");
        end
        rst_n <= 1'b1;
      end
      if (abort_ctu >= 0) begin
        restart_picture();
        checked = 0;
      end
      pass = 1;
      $display("tb_ipre: picture restarts at cycle %0d", cycle);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!finished && rst_n && checked == ctu_count && (abort_ctu < 0 && reset_ctu < 0 || pass == 1)) begin
      finished = 1'b1;
      $display("tb_ipre: busy cycles per CTU shape (largest measured, schedule figure):");
      foreach (measured_max[shape]) begin
        $display("tb_ipre:   %s: %0d CTUs, %0d cycles, schedule %0d, fill and drain %0d", shape, seen_of[shape],
                 measured_max[shape], formula_of[shape], measured_max[shape] - formula_of[shape]);
      end
      if (!idle) fail("not idle at the end");
      if (started.size() != 0) fail($sformatf("%0d CTUs without a busy count", started.size()));
      if (searched.size() != 0) fail($sformatf("%0d searched CTUs not read", searched.size()));
      if (errors == 0) $display("TEST PASSED: %0d CTUs, every candidate word matches the model", checked);
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  end

  // Trace the sequencer every +debug=N cycles
  always @(posedge clk) begin
    if (jv_plusarg_int("debug", 0) != 0 && cycle % jv_plusarg_int("debug", 0) == 0) begin
      $display("debug %0d: state %0d phase %0d index %0d mode %0d sub %0d rank %0d blocks %0d lines %0d final %h issue %0d",
               cycle, dut.state_reg, dut.u_seq.phase_reg, dut.u_seq.index_reg, dut.u_seq.mode_reg, dut.u_seq.sub_reg,
               dut.u_seq.rank_reg, dut.blocks_done, dut.lines_done, dut.p8_final, dut.u_seq.issue);
    end
  end

endmodule
