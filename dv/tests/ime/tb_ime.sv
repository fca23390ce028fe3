// Integer motion search testbench

`include "jv_defs.vh"

module tb_ime;
  import jv_tb_pkg::*;

  localparam int SLOTS = `JV_SRC_SLOTS;
  localparam int WORDS = `JV_PU_COUNT + 1;
  localparam int MAX_SAMPLES = 320 * 192;
  localparam int MAX_CTUS = 24;
  localparam int MAX_COLUMNS = 5;
  localparam int MAX_ROWS = 3;
  localparam int DEC_ROW = 80;
  localparam int LUMA_ROW = 192;
  localparam int RESET_CYCLES = 6;
  localparam int ERROR_LIMIT = 20;
  localparam int FILL_LIMIT = 64;
  localparam int SEARCH_LIMIT = 1728;
  localparam int BUSY_BOUND = 3000;

  logic clk;
  logic rst_n;
  logic abort;
  logic idle;

  logic pic_inter;
  logic pic_refresh;
  logic [5:0] pic_refresh_column;

  logic srch_valid;
  logic srch_ready;
  logic [`JV_DESC_W-1:0] srch_desc;
  logic [2:0] srch_src_slot;
  logic srch_done_valid;
  logic srch_done_ready;
  logic srch_rd_en;
  logic [2:0] srch_rd_slot;
  logic [1:0] srch_rd_plane;
  logic [2:0] srch_rd_block_x;
  logic [2:0] srch_rd_block_y;
  logic [639:0] srch_rd_data;
  logic srch_win_req;
  logic [5:0] srch_win_req_col;
  logic [5:0] srch_win_req_row;
  logic srch_win_grant;
  logic srch_win_free;
  logic srch_win_rd_en;
  logic [`JV_WIN_COL_W-1:0] srch_win_rd_col;
  logic [`JV_WIN_ROW_W-1:0] srch_win_rd_row;
  logic [`JV_WIN_DEC_DATA_W-1:0] srch_win_rd_data;

  logic refine_valid;
  logic refine_ready;
  logic [`JV_DESC_W-1:0] refine_desc;
  logic [2:0] refine_src_slot;
  logic [1:0] refine_cand_slot;
  logic refine_rd_en;
  logic [2:0] refine_rd_slot;
  logic [1:0] refine_rd_plane;
  logic [2:0] refine_rd_block_x;
  logic [2:0] refine_rd_block_y;
  logic [639:0] refine_rd_data;
  logic refine_win_req;
  logic [5:0] refine_win_req_col;
  logic [5:0] refine_win_req_row;
  logic refine_win_grant;
  logic refine_win_free;
  logic refine_win_rd_en;
  logic refine_win_rd_plane;
  logic [`JV_WIN_COL_W-1:0] refine_win_rd_col;
  logic [`JV_WIN_ROW_W-1:0] refine_win_rd_row;
  logic [`JV_WIN_PAIR_DATA_W-1:0] refine_win_rd_data;
  logic [`JV_WIN_PHASE_W-1:0] win_phase;
  logic win_frame;

  logic out_valid;
  logic out_ready;
  logic [`JV_DESC_W-1:0] out_desc;
  logic [2:0] out_src_slot;
  logic [1:0] out_cand_slot;
  logic out_imv_slot;
  logic imv_rd_en;
  logic imv_rd_slot;
  logic [`JV_PU_W-1:0] imv_rd_pu;
  logic [`JV_IMV_W-1:0] imv_rd_data;
  logic imv_release;

  logic stat_search_valid;
  logic [`JV_CYCLE_COUNT_W-1:0] stat_search_cycles;
  logic stat_refine_valid;
  logic [`JV_CYCLE_COUNT_W-1:0] stat_refine_cycles;

  jv_ime dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .abort              (abort),
      .idle               (idle),
      .pic_inter          (pic_inter),
      .pic_refresh        (pic_refresh),
      .pic_refresh_column (pic_refresh_column),
      .srch_valid         (srch_valid),
      .srch_ready         (srch_ready),
      .srch_desc          (srch_desc),
      .srch_src_slot      (srch_src_slot),
      .srch_done_valid    (srch_done_valid),
      .srch_done_ready    (srch_done_ready),
      .srch_rd_en         (srch_rd_en),
      .srch_rd_slot       (srch_rd_slot),
      .srch_rd_plane      (srch_rd_plane),
      .srch_rd_block_x    (srch_rd_block_x),
      .srch_rd_block_y    (srch_rd_block_y),
      .srch_rd_data       (srch_rd_data),
      .srch_win_req       (srch_win_req),
      .srch_win_req_col   (srch_win_req_col),
      .srch_win_req_row   (srch_win_req_row),
      .srch_win_grant     (srch_win_grant),
      .srch_win_free      (srch_win_free),
      .srch_win_rd_en     (srch_win_rd_en),
      .srch_win_rd_col    (srch_win_rd_col),
      .srch_win_rd_row    (srch_win_rd_row),
      .srch_win_rd_data   (srch_win_rd_data),
      .refine_valid       (refine_valid),
      .refine_ready       (refine_ready),
      .refine_desc        (refine_desc),
      .refine_src_slot    (refine_src_slot),
      .refine_cand_slot   (refine_cand_slot),
      .refine_rd_en       (refine_rd_en),
      .refine_rd_slot     (refine_rd_slot),
      .refine_rd_plane    (refine_rd_plane),
      .refine_rd_block_x  (refine_rd_block_x),
      .refine_rd_block_y  (refine_rd_block_y),
      .refine_rd_data     (refine_rd_data),
      .refine_win_req     (refine_win_req),
      .refine_win_req_col (refine_win_req_col),
      .refine_win_req_row (refine_win_req_row),
      .refine_win_grant   (refine_win_grant),
      .refine_win_free    (refine_win_free),
      .refine_win_rd_en   (refine_win_rd_en),
      .refine_win_rd_plane(refine_win_rd_plane),
      .refine_win_rd_col  (refine_win_rd_col),
      .refine_win_rd_row  (refine_win_rd_row),
      .refine_win_rd_data (refine_win_rd_data),
      .win_phase          (win_phase),
      .win_frame          (win_frame),
      .out_valid          (out_valid),
      .out_ready          (out_ready),
      .out_desc           (out_desc),
      .out_src_slot       (out_src_slot),
      .out_cand_slot      (out_cand_slot),
      .out_imv_slot       (out_imv_slot),
      .imv_rd_en          (imv_rd_en),
      .imv_rd_slot        (imv_rd_slot),
      .imv_rd_pu          (imv_rd_pu),
      .imv_rd_data        (imv_rd_data),
      .imv_release        (imv_release),
      .stat_search_valid  (stat_search_valid),
      .stat_search_cycles (stat_search_cycles),
      .stat_refine_valid  (stat_refine_valid),
      .stat_refine_cycles (stat_refine_cycles)
  );

  jv_watchdog #(
      .NAME("watchdog"),
      .LIMIT(2_000_000),
      .IDLE_LIMIT(20_000)
  ) u_watchdog (
      .clk     (clk),
      .progress(stat_search_valid || stat_refine_valid || imv_rd_en || srch_valid && srch_ready)
  );

  // ---------------------------------------------------------------------------------------------
  // Settings, pictures and expected words
  // ---------------------------------------------------------------------------------------------

  int width;
  int height;
  int bits;
  int columns;
  int rows;
  int ctu_count;
  int inter;
  int refresh_column;
  int refresh_width;
  int srch_gap;
  int done_stall;
  int refine_gap;
  int out_stall;
  int read_gap;
  int decide_hold;
  int grant_delay;
  int abort_ctu;
  int reset_ctu;
  int interrupt_delay;

  logic [9:0] source[MAX_SAMPLES];
  logic [9:0] source_dec[MAX_CTUS*256];
  logic [9:0] window0[MAX_ROWS*MAX_COLUMNS*40*DEC_ROW];
  logic [9:0] window1[MAX_ROWS*(MAX_COLUMNS+2)*166*LUMA_ROW];
  logic [`JV_IMV_W-1:0] expected[MAX_CTUS*WORDS];
  logic [11:0] coarse[MAX_CTUS];
  logic [11:0] ctu_info[MAX_CTUS];

  jv_rng rng_srch;
  jv_rng rng_refine;
  jv_rng rng_out;
  jv_rng rng_decide;
  jv_rng rng_grant;
  jv_rng rng_noise;

  int errors;
  int cycle;
  bit finished;

  task automatic fail(string text);
    errors++;
    $display("TEST FAILED: cycle %0d: %s", cycle, text);
    if (errors >= ERROR_LIMIT) $fatal(1, "tb_ime: too many errors");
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

  function automatic bit ctu_intra(int ctu);
    return !inter || ctu_info[ctu][1:0] == 2'd2;
  endfunction

  function automatic logic [`JV_DESC_W-1:0] descriptor(int ctu);
    logic [`JV_DESC_W-1:0] desc = '0;
    desc[`JV_DESC_ADDR] = 16'(ctu);
    desc[`JV_DESC_COL] = 6'(ctu % columns);
    desc[`JV_DESC_ROW] = 6'(ctu / columns);
    desc[`JV_DESC_QP] = ctu_info[ctu][8:2];
    desc[`JV_DESC_WIDTH] = 7'(ctu_width(ctu));
    desc[`JV_DESC_HEIGHT] = 7'(ctu_height(ctu));
    desc[`JV_DESC_PIC] = 8'd3;
    desc[`JV_DESC_FIRST] = ctu == 0;
    desc[`JV_DESC_LAST] = ctu == ctu_count - 1;
    desc[`JV_DESC_INTRA] = ctu_intra(ctu);
    desc[`JV_DESC_REFRESH] = ctu_info[ctu][1:0] == 2'd2;
    desc[`JV_DESC_ROW_FIRST] = ctu % columns == 0;
    desc[`JV_DESC_ROW_LAST] = ctu % columns == columns - 1;
    return desc;
  endfunction

  // REFINE bound: the source read and the positions, plus the fill allowance
  function automatic int refine_schedule(int ctu);
    return 64 + 578 * ((ctu_height(ctu) + 15) / 16);
  endfunction

  initial begin
    width = jv_plusarg_int("width", 192);
    height = jv_plusarg_int("height", 128);
    bits = jv_plusarg_int("bits", 8);
    inter = jv_plusarg_int("inter", 1);
    refresh_width = jv_plusarg_int("refresh_width", 0);
    refresh_column = jv_plusarg_int("refresh_column", 0);
    srch_gap = jv_plusarg_int("srch_gap", 40);
    done_stall = jv_plusarg_int("done_stall", 200);
    refine_gap = jv_plusarg_int("refine_gap", 20);
    out_stall = jv_plusarg_int("out_stall", 200);
    read_gap = jv_plusarg_int("read_gap", 200);
    decide_hold = jv_plusarg_int("decide_hold", 1500);
    grant_delay = jv_plusarg_int("grant_delay", 30);
    abort_ctu = jv_plusarg_int("abort_ctu", -1);
    reset_ctu = jv_plusarg_int("reset_ctu", -1);
    interrupt_delay = jv_plusarg_int("interrupt_delay", 1500);
    columns = (width + 63) / 64;
    rows = (height + 63) / 64;
    ctu_count = columns * rows;
    if (width * height > MAX_SAMPLES || ctu_count > MAX_CTUS || columns > MAX_COLUMNS || rows > MAX_ROWS ||
        width % 8 != 0 || height % 8 != 0) begin
      $display("TEST FAILED: picture %0dx%0d is not supported by the testbench", width, height);
      $fatal(1, "tb_ime: bad picture size");
    end
    $readmemh("source.hex", source, 0, width * height - 1);
    $readmemh("source_dec.hex", source_dec, 0, ctu_count * 256 - 1);
    $readmemh("window0.hex", window0, 0, rows * columns * 40 * DEC_ROW - 1);
    $readmemh("window1.hex", window1, 0, rows * (columns + 2) * 166 * LUMA_ROW - 1);
    $readmemh("expected.hex", expected, 0, ctu_count * WORDS - 1);
    $readmemh("coarse.hex", coarse, 0, ctu_count - 1);
    $readmemh("ctus.hex", ctu_info, 0, ctu_count - 1);
    rng_srch = new("srch");
    rng_refine = new("refine");
    rng_out = new("out");
    rng_decide = new("decide");
    rng_grant = new("grant");
    rng_noise = new("noise");
    u_watchdog.set_limit(longint'(100_000 + 8_000 * ctu_count * ((abort_ctu >= 0 || reset_ctu >= 0) ? 2 : 1)));
    $display("tb_ime: %0dx%0d at %0d bits, %0d CTUs, %s picture, refresh %0d+%0d", width, height, bits, ctu_count,
             inter ? "P" : "I", refresh_column, refresh_width);
  end

  assign pic_inter = inter != 0;
  assign pic_refresh = refresh_width != 0;
  assign pic_refresh_column = 6'(refresh_column);

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Bank phase and frame of the window, counting from 0 after reset
  always @(posedge clk) begin
    if (!rst_n) {win_frame, win_phase} <= '0;
    else {win_frame, win_phase} <= {win_frame, win_phase} + 1'b1;
  end

  // ---------------------------------------------------------------------------------------------
  // Run control: an abort or a reset restarts the picture
  // ---------------------------------------------------------------------------------------------

  int next_srch;
  int srch_ctu;
  int srch_accept_cycle;
  int refine_ctu;
  int released;
  int checked;
  int pass;
  int search_started[$];
  int refine_started[$];
  int searched[$];
  int refined[$];
  int refined_slot[$];
  int expected_imv_slot;
  int search_window_ctu;
  int refine_window_ctu;

  int search_max[string];
  int refine_max[string];
  int seen_of[string];

  task automatic restart_picture();
    next_srch = 0;
    srch_ctu = -1;
    refine_ctu = -1;
    released = 0;
    search_started.delete();
    refine_started.delete();
    searched.delete();
    refined.delete();
    refined_slot.delete();
    expected_imv_slot = 0;
    search_window_ctu = 0;
    refine_window_ctu = 0;
  endtask

  initial begin
    restart_picture();
    checked = 0;
    pass = 0;
    finished = 1'b0;
    errors = 0;
  end

  initial begin
    rst_n = 1'b0;
    abort = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
  end

  // ---------------------------------------------------------------------------------------------
  // SEARCH: offer each CTU while a source slot is free, take the done handshake with stalls
  // ---------------------------------------------------------------------------------------------

  int srch_wait;
  bit reset_seen;
  always @(posedge clk) begin
    if (!rst_n) begin
      srch_wait <= 0;
      srch_valid <= next_srch < ctu_count;
      srch_desc <= descriptor(next_srch);
      srch_src_slot <= 3'(next_srch % SLOTS);
    end else if (abort) begin
      srch_valid <= 1'b0;
      srch_wait <= 0;
    end else if (srch_valid && srch_ready) begin
      srch_ctu = next_srch;
      srch_accept_cycle = cycle;
      search_started.push_back(next_srch);
      next_srch++;
      srch_valid <= 1'b0;
      srch_wait <= rng_srch.range(0, srch_gap);
      srch_desc <= {rng_noise.next(), rng_noise.next()};
      srch_src_slot <= 3'(rng_noise.range(0, 7));
    end else if (!srch_valid) begin
      if (next_srch < ctu_count && next_srch < released + SLOTS && srch_wait == 0) begin
        srch_valid <= 1'b1;
        srch_desc <= descriptor(next_srch);
        srch_src_slot <= 3'(next_srch % SLOTS);
      end else if (srch_wait > 0) begin
        srch_wait <= srch_wait - 1;
      end
    end
  end

  always @(posedge clk) begin
    reset_seen <= !rst_n;
    if (rst_n && reset_seen && !srch_ready && srch_valid) fail("CTU not accepted in the first cycle after reset");
  end

  int search_done_count;
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      srch_done_ready <= 1'b0;
      search_done_count = 0;
    end else begin
      srch_done_ready <= !rng_srch.chance(done_stall);
      if (srch_done_valid && srch_done_ready) begin
        if (search_done_count >= next_srch) fail("search done without a CTU");
        else searched.push_back(search_done_count);
        search_done_count++;
      end
    end
  end

  // Coarse result against the model
  always @(posedge clk) begin
    if (rst_n && !abort && dut.coarse_commit) begin
      automatic int ctu = search_done_ctu;
      if (!ctu_intra(ctu) && {dut.coarse_dy, dut.coarse_dx} !== coarse[ctu]) begin
        fail($sformatf("CTU %0d coarse result (%0d, %0d), model (%0d, %0d)", ctu, $signed(dut.coarse_dx),
                       $signed(dut.coarse_dy), $signed(7'(coarse[ctu][6:0])), $signed(5'(coarse[ctu][11:7]))));
      end
    end
  end

  int search_done_ctu;
  always @(posedge clk) begin
    if (!rst_n || abort) search_done_ctu <= 0;
    else if (dut.coarse_commit) search_done_ctu <= search_done_ctu + 1;
  end

  // ---------------------------------------------------------------------------------------------
  // Source block ports: port 0 reads the decimated luma, port 1 the luma, data two cycles later
  // ---------------------------------------------------------------------------------------------

  function automatic int ctu_sample(int ctu, int x, int y);
    int px = clamp(64 * (ctu % columns) + x, 0, width - 1);
    int py = clamp(64 * (ctu / columns) + y, 0, height - 1);
    return int'(source[py*width+px]);
  endfunction

  // Data of the requests of the previous cycle, noise otherwise
  logic [639:0] srch_block;
  logic [639:0] refine_block;

  always @(posedge clk) begin
    srch_rd_data <= srch_block;
    refine_rd_data <= refine_block;
    for (int i = 0; i < 20; i++) begin
      srch_block[32*i+:32] <= rng_noise.next();
      refine_block[32*i+:32] <= rng_noise.next();
    end
    if (rst_n && !abort && srch_rd_en) begin
      automatic int step = cycle - srch_accept_cycle;
      if (step < 65 || step > 68) fail($sformatf("block port 0 read %0d cycles after the accept", step));
      if (srch_rd_plane != 2'd3 || int'(srch_rd_slot) != srch_ctu % SLOTS) fail("block port 0 read of a wrong plane or slot");
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) begin
          srch_block[10*(8*y+x)+:10] <=
              source_dec[256*srch_ctu+16*(8*int'(srch_rd_block_y)+y)+8*int'(srch_rd_block_x)+x];
        end
      end
    end
    if (rst_n && !abort && refine_rd_en) begin
      if (refine_ctu < 0 || refine_rd_plane != 2'd0 || int'(refine_rd_slot) != refine_ctu % SLOTS) begin
        fail("block port 1 read of a wrong plane or slot");
      end
      for (int y = 0; y < 8; y++) begin
        for (int x = 0; x < 8; x++) begin
          refine_block[10*(8*y+x)+:10] <=
              10'(ctu_sample(refine_ctu, 8 * int'(refine_rd_block_x) + x, 8 * int'(refine_rd_block_y) + y));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Window ports: CTUs in raster order, a grant after a random delay, reads only while granted
  // ---------------------------------------------------------------------------------------------

  int grant0_wait;
  int grant1_wait;
  bit granted0;
  bit granted1;
  logic [`JV_WIN_DEC_DATA_W-1:0] window0_pipe;
  logic [`JV_WIN_PAIR_DATA_W-1:0] window1_pipe;
  bit window0_read;
  bit window1_read;

  function automatic bit column_ok(int ctu, int column, int reach);
    int n = ctu % columns;
    return column < 0 || column >= columns || (column >= n - reach && column <= n + reach);
  endfunction

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      srch_win_grant <= 1'b0;
      refine_win_grant <= 1'b0;
      granted0 = 1'b0;
      granted1 = 1'b0;
      grant0_wait = 0;
      grant1_wait = 0;
    end else begin
      srch_win_grant <= 1'b0;
      refine_win_grant <= 1'b0;

      // Port 0
      if (srch_win_req && !granted0) begin
        if (int'(srch_win_req_col) != search_window_ctu % columns || int'(srch_win_req_row) != search_window_ctu / columns) begin
          fail($sformatf("window port 0 requests CTU (%0d, %0d), expected CTU %0d", srch_win_req_col, srch_win_req_row,
                         search_window_ctu));
        end
        if (grant0_wait == 0) grant0_wait = 1 + rng_grant.range(0, grant_delay);
        else if (grant0_wait == 1) begin
          srch_win_grant <= 1'b1;
          granted0 = 1'b1;
          grant0_wait = 0;
        end else grant0_wait--;
      end
      if (srch_win_free) begin
        if (!granted0) fail("window port 0 frees without a grant");
        granted0 = 1'b0;
        search_window_ctu++;
      end

      // Port 1
      if (refine_win_req && !granted1) begin
        if (int'(refine_win_req_col) != refine_window_ctu % columns || int'(refine_win_req_row) != refine_window_ctu / columns) begin
          fail($sformatf("window port 1 requests CTU (%0d, %0d), expected CTU %0d", refine_win_req_col,
                         refine_win_req_row, refine_window_ctu));
        end
        if (grant1_wait == 0) grant1_wait = 1 + rng_grant.range(0, grant_delay);
        else if (grant1_wait == 1) begin
          refine_win_grant <= 1'b1;
          granted1 = 1'b1;
          grant1_wait = 0;
        end else grant1_wait--;
      end
      if (refine_win_free) begin
        if (!granted1) fail("window port 1 frees without a grant");
        granted1 = 1'b0;
        refine_window_ctu++;
      end
    end
  end

  always @(posedge clk) begin
    window0_read <= 1'b0;
    window1_read <= 1'b0;
    if (window0_read) srch_win_rd_data <= window0_pipe;
    if (window1_read) refine_win_rd_data <= window1_pipe;

    if (rst_n && !abort && srch_win_rd_en) begin
      automatic int ctu = search_window_ctu;
      automatic int column = int'($signed(srch_win_rd_col));
      automatic int row = int'(srch_win_rd_row);
      if (!granted0) fail("window port 0 read without a grant");
      if (!column_ok(ctu, column, 2) || column != ctu % columns || row >= 40) begin
        fail($sformatf("window port 0 read of column %0d row %0d for CTU %0d", column, row, ctu));
      end else begin
        window0_read <= 1'b1;
        for (int i = 0; i < DEC_ROW; i++) begin
          window0_pipe[10*i+:10] <= window0[((ctu / columns * columns + column) * 40 + row) * DEC_ROW + i];
        end
      end
    end
    if (rst_n && !abort && refine_win_rd_en) begin
      automatic int ctu = refine_window_ctu;
      automatic int column = int'($signed(refine_win_rd_col));
      automatic int word = int'(refine_win_rd_row);
      automatic int row = 2 * word;
      if (!granted1) fail("window port 1 read without a grant");
      if ((word - int'(win_phase) + 8) % 8 != 0 || !win_frame)
        fail($sformatf("window port 1 reads word %0d in phase %0d, frame %0d", word, win_phase, win_frame));
      if (refine_win_rd_plane != 1'b0) fail("window port 1 reads chroma");
      if (!column_ok(ctu, column - 1, 2) || !column_ok(ctu, column + 1, 2) || row >= 166 || column < -1 ||
          column > columns) begin
        fail($sformatf("window port 1 read of column %0d row %0d for CTU %0d", column, row, ctu));
      end else begin
        window1_read <= 1'b1;
        for (int half = 0; half < 2; half++) begin
          for (int i = 0; i < LUMA_ROW; i++) begin
            window1_pipe[10*(half*LUMA_ROW+i)+:10] <=
                window1[(((ctu / columns) * (columns + 2) + column + 1) * 166 + row + half) * LUMA_ROW + i];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // REFINE: offer searched CTUs in order, check the CTUs that leave
  // ---------------------------------------------------------------------------------------------

  int refine_wait;
  int refine_next;
  int refine_cand[MAX_CTUS];
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      refine_valid <= 1'b0;
      refine_wait <= 0;
    end else if (refine_valid && refine_ready) begin
      refine_ctu = refine_next;
      refine_started.push_back(refine_next);
      refine_valid <= 1'b0;
      refine_wait <= rng_refine.range(0, refine_gap);
      refine_desc <= {rng_noise.next(), rng_noise.next()};
    end else if (!refine_valid) begin
      if (searched.size() > 0 && refine_wait == 0) begin
        refine_next = searched.pop_front();
        refine_cand[refine_next] = rng_refine.range(0, 2);
        refine_valid <= 1'b1;
        refine_desc <= descriptor(refine_next);
        refine_src_slot <= 3'(refine_next % SLOTS);
        refine_cand_slot <= 2'(refine_cand[refine_next]);
      end else if (refine_wait > 0) begin
        refine_wait <= refine_wait - 1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      out_ready <= 1'b0;
    end else begin
      out_ready <= !rng_out.chance(out_stall);
      if (out_valid && out_ready) begin
        automatic int ctu = int'(out_desc[`JV_DESC_ADDR]);
        if (out_desc !== descriptor(ctu)) fail($sformatf("CTU %0d leaves with a changed descriptor", ctu));
        if (int'(out_src_slot) != ctu % SLOTS) fail($sformatf("CTU %0d leaves with source slot %0d", ctu, out_src_slot));
        if (int'(out_cand_slot) != refine_cand[ctu]) fail($sformatf("CTU %0d leaves with candidate slot %0d", ctu, out_cand_slot));
        if (int'(out_imv_slot) != expected_imv_slot) begin
          fail($sformatf("CTU %0d in integer-motion slot %0d, ring order gives %0d", ctu, out_imv_slot, expected_imv_slot));
        end
        expected_imv_slot = 1 - expected_imv_slot;
        refined.push_back(ctu);
        refined_slot.push_back(int'(out_imv_slot));
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Busy counts
  // ---------------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && !abort && stat_search_valid) begin
      if (search_started.size() == 0) fail("SEARCH busy count with no CTU");
      else begin
        automatic int ctu = search_started.pop_front();
        automatic string shape = $sformatf("%0dx%0d", ctu_width(ctu), ctu_height(ctu));
        automatic int limit = ctu_intra(ctu) ? 0 : SEARCH_LIMIT;
        $display("tb_ime: CTU %0d (%s) SEARCH busy %0d cycles, bound %0d", ctu, shape, stat_search_cycles, limit);
        if (int'(stat_search_cycles) > limit || !ctu_intra(ctu) && int'(stat_search_cycles) < 1625) begin
          fail($sformatf("CTU %0d SEARCH took %0d busy cycles", ctu, stat_search_cycles));
        end
        if (!ctu_intra(ctu) && (!search_max.exists(shape) || search_max[shape] < int'(stat_search_cycles))) begin
          search_max[shape] = int'(stat_search_cycles);
        end
      end
    end
    if (rst_n && !abort && stat_refine_valid) begin
      if (refine_started.size() == 0) fail("REFINE busy count with no CTU");
      else begin
        automatic int ctu = refine_started.pop_front();
        automatic string shape = $sformatf("%0dx%0d", ctu_width(ctu), ctu_height(ctu));
        automatic int limit = ctu_intra(ctu) ? 0 : refine_schedule(ctu) + FILL_LIMIT;
        $display("tb_ime: CTU %0d (%s) REFINE busy %0d cycles, bound %0d", ctu, shape, stat_refine_cycles, limit);
        if (int'(stat_refine_cycles) > limit || int'(stat_refine_cycles) > BUSY_BOUND ||
            !ctu_intra(ctu) && int'(stat_refine_cycles) < refine_schedule(ctu) - 64) begin
          fail($sformatf("CTU %0d REFINE took %0d busy cycles", ctu, stat_refine_cycles));
        end
        if (!ctu_intra(ctu)) begin
          if (!refine_max.exists(shape) || refine_max[shape] < int'(stat_refine_cycles)) refine_max[shape] = int'(stat_refine_cycles);
          seen_of[shape] = seen_of.exists(shape) ? seen_of[shape] + 1 : 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // DECIDE: read every word of a slot in random order, then release it
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    bit valid;
    int ctu;
    int pu;
  } word_read_t;
  word_read_t read_pipe[3];

  int decide_wait;
  int read_order[WORDS];
  int read_index;
  bit reading;
  int current_ctu;
  int current_slot;

  always @(posedge clk) begin
    imv_release <= 1'b0;
    imv_rd_en <= 1'b0;
    imv_rd_slot <= 1'(rng_noise.range(0, 1));
    imv_rd_pu <= 7'(rng_noise.range(0, 127));

    if (read_pipe[2].valid && rst_n && !abort) begin
      automatic logic [`JV_IMV_W-1:0] want = expected[WORDS*read_pipe[2].ctu+read_pipe[2].pu];
      if (imv_rd_data !== want) begin
        fail($sformatf("CTU %0d PU %0d: word %h (valid %0d, %0d, %0d, SAD %0d), model %h (valid %0d, %0d, %0d, SAD %0d)",
                       read_pipe[2].ctu, read_pipe[2].pu, imv_rd_data, imv_rd_data[0], $signed(imv_rd_data[9:1]),
                       $signed(imv_rd_data[16:10]), imv_rd_data[38:17], want, want[0], $signed(want[9:1]),
                       $signed(want[16:10]), want[38:17]));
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
      if (refined.size() > 0) begin
        if (decide_wait == 0) decide_wait = 1 + rng_decide.range(0, decide_hold);
        else if (decide_wait == 1 || refined.size() >= 2) begin
          current_ctu = refined.pop_front();
          current_slot = refined_slot.pop_front();
          for (int i = 0; i < WORDS; i++) read_order[i] = i;
          for (int i = WORDS - 1; i > 0; i--) begin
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
    end else if (read_index < WORDS) begin
      if (!rng_decide.chance(read_gap)) begin
        imv_rd_en <= 1'b1;
        imv_rd_slot <= 1'(current_slot);
        imv_rd_pu <= 7'(read_order[read_index]);
        read_pipe[0] = '{1'b1, current_ctu, read_order[read_index]};
        read_index++;
      end
    end else if (!read_pipe[1].valid && !read_pipe[2].valid) begin
      imv_release <= 1'b1;
      released++;
      reading = 1'b0;
      checked++;
      $display("tb_ime: CTU %0d: %0d integer-motion words compared (%0d of %0d CTUs, pass %0d)", current_ctu, WORDS,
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
      wait (refine_ctu == target);
      repeat (rng_srch.range(interrupt_delay / 2, interrupt_delay)) @(posedge clk);
      if (abort_ctu >= 0) begin
        $display("tb_ime: abort at cycle %0d, CTU %0d in REFINE, CTU %0d in SEARCH", cycle, refine_ctu, srch_ctu);
        abort <= 1'b1;
        @(posedge clk);
        repeat (rng_srch.range(1, 4)) begin
          @(posedge clk);
          if (srch_ready || refine_ready) fail("CTU accepted during abort");
          if (out_valid || srch_done_valid) fail("CTU offered during abort");
        end
        if (!idle) fail("not idle after the abort");
        restart_picture();
        checked = 0;
        abort <= 1'b0;
      end else begin
        $display("tb_ime: reset at cycle %0d, CTU %0d in REFINE, CTU %0d in SEARCH", cycle, refine_ctu, srch_ctu);
        rst_n <= 1'b0;
        @(posedge clk);
        restart_picture();
        checked = 0;
        repeat (rng_srch.range(1, 4)) begin
          @(posedge clk);
          if (srch_ready || refine_ready || out_valid || srch_done_valid) fail("ready or valid high during reset");
        end
        rst_n <= 1'b1;
      end
      pass = 1;
      $display("tb_ime: picture restarts at cycle %0d", cycle);
    end
  end

  // Trace the refinement sequence with +trace=1
  always @(posedge clk) begin
    if (jv_plusarg_int("trace", 0) != 0 && rst_n) begin
      if (refine_valid && refine_ready) $display("trace %0d: REFINE accepts CTU %0d", cycle, refine_next);
      if (dut.u_refine.start_search) $display("trace %0d: refinement starts", cycle);
      if (dut.u_refine.issue && dut.u_refine.column_reg == 0 && dut.u_refine.quarter_reg == 0)
        $display("trace %0d: center %0d row %0d", cycle, dut.u_refine.center_reg, dut.u_refine.row_reg);
      if (refine_win_grant) $display("trace %0d: window port 1 grant", cycle);
      if (refine_win_free) $display("trace %0d: window port 1 free", cycle);
      if (dut.u_refine.imv_commit) $display("trace %0d: REFINE commit", cycle);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!finished && rst_n && checked == ctu_count && (abort_ctu < 0 && reset_ctu < 0 || pass == 1)) begin
      finished = 1'b1;
      $display("tb_ime: busy cycles per CTU shape (largest measured):");
      foreach (refine_max[shape]) begin
        $display("tb_ime:   %s: %0d CTUs, SEARCH %0d cycles, REFINE %0d cycles", shape, seen_of[shape],
                 search_max.exists(shape) ? search_max[shape] : 0, refine_max[shape]);
      end
      repeat (4) @(posedge clk);
      if (!idle) fail("not idle at the end");
      if (search_started.size() != 0 || refine_started.size() != 0) fail("CTUs without a busy count");
      if (errors == 0) $display("TEST PASSED: %0d CTUs, every integer-motion word matches the model", checked);
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  end

endmodule
