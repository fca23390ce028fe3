// Recon-out writer testbench

`include "jv_defs.vh"

module tb_recw
  import jv_tb_pkg::*;
;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // Picture under test
  int width;
  int height;
  bit ten_bit;
  int bytes;
  longint unsigned luma_base;
  longint unsigned chroma_base;
  longint unsigned side_base;
  int luma_stride;
  int chroma_stride;
  int columns;
  int rows;
  int pic_index;

  // DUT ports
  logic abort;
  logic idle;
  logic ro_ready;
  logic ro_slot;
  logic ro_wr_en;
  logic [1:0] ro_wr_plane;
  logic [5:0] ro_wr_y;
  logic [1:0] ro_wr_x16;
  logic [15:0] ro_wr_mask;
  logic [159:0] ro_wr_data;
  logic ro_side_en;
  logic [1:0] ro_side_beat;
  logic [255:0] ro_side_data;
  logic ro_commit;
  logic [63:0] ro_desc;
  logic rec_aw_valid, rec_aw_ready, rec_w_valid, rec_w_ready, rec_w_last, rec_b_valid, rec_b_error;
  logic [39:0] rec_aw_addr;
  logic [3:0] rec_aw_len;
  logic [255:0] rec_w_data;
  logic [31:0] rec_w_strb;
  logic side_aw_valid, side_aw_ready, side_w_valid, side_w_ready, side_w_last, side_b_valid, side_b_error;
  logic [39:0] side_aw_addr;
  logic [3:0] side_aw_len;
  logic [255:0] side_w_data;
  logic [31:0] side_w_strb;
  logic rec_done_valid;
  logic rec_done_ready;
  logic [63:0] rec_done_data;

  // AXI master signals
  logic [3:0] awid, bid, arid, rid;
  logic [39:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, awprot, arsize, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awlock, arlock, awvalid, awready, wlast, wvalid, wready, bvalid, bready;
  logic arvalid, arready, rlast, rvalid, rready;
  logic [3:0] awcache, awqos, arcache, arqos;
  logic [255:0] wdata, rdata;
  logic [31:0] wstrb;
  logic err_valid, err_write, axi_idle;
  logic [39:0] err_addr;

  jv_recw u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .abort                (abort),
      .idle                 (idle),
      .pic_ten_bit          (ten_bit),
      .pic_rec_luma         (luma_base[39:0]),
      .pic_rec_chroma       (chroma_base[39:0]),
      .pic_side             (side_base[39:0]),
      .pic_rec_luma_stride  (luma_stride[15:0]),
      .pic_rec_chroma_stride(chroma_stride[15:0]),
      .ro_ready             (ro_ready),
      .ro_slot              (ro_slot),
      .ro_wr_en             (ro_wr_en),
      .ro_wr_plane          (ro_wr_plane),
      .ro_wr_y              (ro_wr_y),
      .ro_wr_x16            (ro_wr_x16),
      .ro_wr_mask           (ro_wr_mask),
      .ro_wr_data           (ro_wr_data),
      .ro_side_en           (ro_side_en),
      .ro_side_beat         (ro_side_beat),
      .ro_side_data         (ro_side_data),
      .ro_commit            (ro_commit),
      .ro_desc              (ro_desc),
      .rec_aw_valid         (rec_aw_valid),
      .rec_aw_ready         (rec_aw_ready),
      .rec_aw_addr          (rec_aw_addr),
      .rec_aw_len           (rec_aw_len),
      .rec_w_valid          (rec_w_valid),
      .rec_w_ready          (rec_w_ready),
      .rec_w_data           (rec_w_data),
      .rec_w_strb           (rec_w_strb),
      .rec_w_last           (rec_w_last),
      .rec_b_valid          (rec_b_valid),
      .rec_b_error          (rec_b_error),
      .side_aw_valid        (side_aw_valid),
      .side_aw_ready        (side_aw_ready),
      .side_aw_addr         (side_aw_addr),
      .side_aw_len          (side_aw_len),
      .side_w_valid         (side_w_valid),
      .side_w_ready         (side_w_ready),
      .side_w_data          (side_w_data),
      .side_w_strb          (side_w_strb),
      .side_w_last          (side_w_last),
      .side_b_valid         (side_b_valid),
      .side_b_error         (side_b_error),
      .rec_done_valid       (rec_done_valid),
      .rec_done_ready       (rec_done_ready),
      .rec_done_data        (rec_done_data)
  );

  jv_axi u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .ref_ar_valid (1'b0),
      .ref_ar_ready (),
      .ref_ar_addr  (40'd0),
      .ref_ar_len   (4'd0),
      .ref_r_valid  (),
      .ref_r_data   (),
      .ref_r_last   (),
      .ref_r_error  (),
      .src_ar_valid (1'b0),
      .src_ar_ready (),
      .src_ar_addr  (40'd0),
      .src_ar_len   (4'd0),
      .src_r_valid  (),
      .src_r_data   (),
      .src_r_last   (),
      .src_r_error  (),
      .rec_aw_valid (rec_aw_valid),
      .rec_aw_ready (rec_aw_ready),
      .rec_aw_addr  (rec_aw_addr),
      .rec_aw_len   (rec_aw_len),
      .rec_w_valid  (rec_w_valid),
      .rec_w_ready  (rec_w_ready),
      .rec_w_data   (rec_w_data),
      .rec_w_strb   (rec_w_strb),
      .rec_w_last   (rec_w_last),
      .rec_b_valid  (rec_b_valid),
      .rec_b_error  (rec_b_error),
      .side_aw_valid(side_aw_valid),
      .side_aw_ready(side_aw_ready),
      .side_aw_addr (side_aw_addr),
      .side_aw_len  (side_aw_len),
      .side_w_valid (side_w_valid),
      .side_w_ready (side_w_ready),
      .side_w_data  (side_w_data),
      .side_w_strb  (side_w_strb),
      .side_w_last  (side_w_last),
      .side_b_valid (side_b_valid),
      .side_b_error (side_b_error),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awlock (awlock),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awqos  (awqos),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arlock (arlock),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_arqos  (arqos),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .err_valid    (err_valid),
      .err_write    (err_write),
      .err_addr     (err_addr),
      .idle         (axi_idle)
  );

  jv_axi_mem #(
      .NAME("mem")
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awlock (awlock),
      .s_axi_awcache(awcache),
      .s_axi_awprot (awprot),
      .s_axi_awqos  (awqos),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arlock (arlock),
      .s_axi_arcache(arcache),
      .s_axi_arprot (arprot),
      .s_axi_arqos  (arqos),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready)
  );

  bind jv_recw jv_recw_chk u_recw_chk (.*);
  bind jv_ring jv_ring_chk u_ring_chk (.*);

  jv_watchdog #(
      .NAME ("watchdog"),
      .LIMIT(3_000_000)
  ) u_watchdog (
      .clk     (clk),
      .progress(1'b1)
  );

  // Expected picture, samples as written by RECON
  int exp_luma[][];
  int exp_cb[][];
  int exp_cr[][];
  byte unsigned exp_side[][];
  int failures = 0;
  jv_rng rng;
  int fill_value;

  function automatic void fail(string text);
    failures++;
    if (failures <= 20) $display("ERROR: %s", text);
  endfunction

  // Independent burst count of one CTU, cut at every 4 KB boundary
  function automatic int crossing(longint unsigned start, int length);
    return ((start >> 12) != ((start + longint'(length) - 1) >> 12)) ? 1 : 0;
  endfunction

  function automatic int rec_bursts(int col, int row);
    int cw = (width - 64 * col) < 64 ? width - 64 * col : 64;
    int ch = (height - 64 * row) < 64 ? height - 64 * row : 64;
    int row_bytes = cw * bytes;
    int beats = (row_bytes + 31) / 32;
    int count = 0;
    longint unsigned start;
    for (int y = 0; y < ch; y++) begin
      start = luma_base + longint'(64 * row + y) * luma_stride + 64 * col * bytes;
      count += 1 + crossing(start, 32 * beats);
    end
    for (int y = 0; y < ch / 2; y++) begin
      start = chroma_base + longint'(32 * row + y) * chroma_stride + 64 * col * bytes;
      count += 1 + crossing(start, 32 * beats);
    end
    return count;
  endfunction

  function automatic int side_bursts(int address);
    return 1 + crossing(side_base + 128 * longint'(address), 128);
  endfunction

  // Picture setup
  task automatic setup_picture(int index);
    int pad;
    pic_index = index;
    bytes = ten_bit ? 2 : 1;
    pad = 32 * rng.range(0, 3);
    luma_stride = ((width * bytes + 31) / 32) * 32 + pad;
    chroma_stride = ((width * bytes + 31) / 32) * 32 + 32 * rng.range(0, 2);
    luma_base = 64'h10_0000 + 64'h40_0000 * index + 32 * rng.range(0, 127);
    chroma_base = luma_base + 64'h20_0000 + 32 * rng.range(0, 127);
    side_base = 64'h8_0000 + 64'h1_0000 * index + 32 * rng.range(0, 127);
    columns = (width + 63) / 64;
    rows = (height + 63) / 64;
    exp_luma = new[height];
    foreach (exp_luma[y]) exp_luma[y] = new[width];
    exp_cb = new[height / 2];
    exp_cr = new[height / 2];
    foreach (exp_cb[y]) begin
      exp_cb[y] = new[width / 2];
      exp_cr[y] = new[width / 2];
    end
    exp_side = new[columns * rows];
    foreach (exp_side[a]) exp_side[a] = new[128];
    $display("picture %0d: %0dx%0d %0d bits, luma 0x%0h stride %0d, chroma 0x%0h stride %0d, side 0x%0h", index,
             width, height, ten_bit ? 10 : 8, luma_base, luma_stride, chroma_base, chroma_stride, side_base);
  endtask

  // RECON model
  int committed;
  int commit_cycle[int];
  int max_write_cycles;
  int cycle = 0;
  bit stop_driver;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic int sample_value();
    return ten_bit ? rng.range(0, 1023) : rng.range(0, 255);
  endfunction

  task automatic write_group(int plane, int y, int x16, logic [159:0] data, logic [15:0] mask);
    ro_wr_en <= 1'b1;
    ro_wr_plane <= 2'(plane);
    ro_wr_y <= 6'(y);
    ro_wr_x16 <= 2'(x16);
    ro_wr_mask <= mask;
    ro_wr_data <= data;
    @(posedge clk);
    if (rng.chance(100)) begin
      ro_wr_en <= 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic drive_ctu(int address);
    int col = address % columns;
    int row = address / columns;
    int cw = (width - 64 * col) < 64 ? width - 64 * col : 64;
    int ch = (height - 64 * row) < 64 ? height - 64 * row : 64;
    logic [63:0] desc;
    logic [159:0] data;
    logic [15:0] mask;
    logic [255:0] beat;
    @(posedge clk);
    while (!ro_ready) begin
      @(posedge clk);
      if (stop_driver) return;
    end
    for (int plane = 0; plane < 3; plane++) begin
      for (int y = 0; y < (plane == 0 ? 64 : 32); y++) begin
        for (int x16 = 0; x16 < (plane == 0 ? 4 : 2); x16++) begin
          if (stop_driver) begin
            ro_wr_en <= 1'b0;
            return;
          end
          for (int i = 0; i < 16; i++) begin
            int value = sample_value();
            int x = 16 * x16 + i;
            data[10*i+:10] = 10'(value);
            if (plane == 0 && 64 * row + y < height && 64 * col + x < width) exp_luma[64*row+y][64*col+x] = value;
            if (plane == 1 && 32 * row + y < height / 2 && 32 * col + x < width / 2)
              exp_cb[32*row+y][32*col+x] = value;
            if (plane == 2 && 32 * row + y < height / 2 && 32 * col + x < width / 2)
              exp_cr[32*row+y][32*col+x] = value;
          end
          // Write some groups in two masked halves over stale data
          if (rng.chance(250)) begin
            mask = 16'(rng.next());
            write_group(plane, y, x16, ~data, 16'hffff);
            write_group(plane, y, x16, data, mask);
            write_group(plane, y, x16, data, ~mask);
          end else begin
            write_group(plane, y, x16, data, 16'hffff);
          end
        end
      end
    end
    ro_wr_en <= 1'b0;
    for (int b = 0; b < 4; b++) begin
      for (int i = 0; i < 32; i++) begin
        beat[8*i+:8] = 8'(rng.range(0, 255));
        exp_side[address][32*b+i] = beat[8*i+:8];
      end
      ro_side_en <= 1'b1;
      ro_side_beat <= 2'(b);
      ro_side_data <= beat;
      @(posedge clk);
    end
    ro_side_en <= 1'b0;
    if (stop_driver) return;
    desc = '0;
    desc[`JV_DESC_ADDR] = 16'(address);
    desc[`JV_DESC_COL] = 6'(col);
    desc[`JV_DESC_ROW] = 6'(row);
    desc[`JV_DESC_QP] = 7'(rng.range(0, 51));
    desc[`JV_DESC_WIDTH] = 7'(cw);
    desc[`JV_DESC_HEIGHT] = 7'(ch);
    desc[`JV_DESC_PIC] = 8'(pic_index);
    desc[`JV_DESC_FIRST] = address == 0;
    desc[`JV_DESC_LAST] = address == columns * rows - 1;
    ro_commit <= 1'b1;
    ro_desc <= desc;
    @(posedge clk);
    ro_commit <= 1'b0;
    commit_cycle[address] = cycle;
    committed++;
  endtask

  // Done-record sink, as jv_ctl takes them
  int done_count;
  int done_ready_permille;
  bit expect_error[int];
  int record_seen[int];

  always @(posedge clk) begin
    if (rst_n) rec_done_ready <= rng.chance(done_ready_permille);
    else rec_done_ready <= 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && rec_done_valid && rec_done_ready) begin
      automatic int address = int'(rec_done_data[`JV_DONE_ADDR]);
      automatic int col = address % columns;
      automatic int row = address / columns;
      if (address != done_count) fail($sformatf("done record for CTU %0d, expected CTU %0d", address, done_count));
      if (address >= committed) fail($sformatf("done record for CTU %0d, only %0d committed", address, committed));
      if (rec_done_data[`JV_DONE_COL] != 6'(col) || rec_done_data[`JV_DONE_ROW] != 6'(row))
        fail($sformatf("CTU %0d: done record column/row %0d/%0d", address, rec_done_data[`JV_DONE_COL],
                       rec_done_data[`JV_DONE_ROW]));
      if (rec_done_data[`JV_DONE_PIC] != 8'(pic_index)) fail($sformatf("CTU %0d: picture index", address));
      if (rec_done_data[`JV_DONE_LAST] != (address == columns * rows - 1)) fail($sformatf("CTU %0d: last flag", address));
      if (rec_done_data[`JV_DONE_ABORT]) fail($sformatf("CTU %0d: abort flag", address));
      if (rec_done_data[`JV_DONE_ERROR] != (expect_error.exists(address) ? 1'b1 : 1'b0))
        fail($sformatf("CTU %0d: error bit %0b", address, rec_done_data[`JV_DONE_ERROR]));
      if (rec_done_data[63:39] != '0) fail("reserved bits of a done record");
      if (commit_cycle.exists(address) && cycle - commit_cycle[address] > max_write_cycles)
        max_write_cycles = cycle - commit_cycle[address];
      record_seen[address] = 1;
      done_count++;
    end
  end

  // Count the responses of every CTU in request order
  int rec_acks;
  int side_acks;
  always @(posedge clk) begin
    if (rst_n) begin
      rec_acks <= rec_acks + int'(rec_b_valid);
      side_acks <= side_acks + int'(side_b_valid);
    end
  end

  // Compare memory with the expected picture
  task automatic check_memory(int ctus);
    int errors = 0;
    for (int address = 0; address < ctus; address++) begin
      int col = address % columns;
      int row = address / columns;
      for (int y = 64 * row; y < 64 * row + 64 && y < height; y++) begin
        for (int x = 64 * col; x < 64 * col + 64 && x < width; x++) begin
          longint unsigned a = luma_base + longint'(y) * luma_stride + x * bytes;
          int got = ten_bit ? int'(u_mem.read_word(a)) : int'(u_mem.read_byte(a));
          if (got != exp_luma[y][x]) begin
            errors++;
            if (errors < 8) fail($sformatf("luma (%0d, %0d): memory %0d, expected %0d", x, y, got, exp_luma[y][x]));
          end
        end
      end
      for (int y = 32 * row; y < 32 * row + 32 && y < height / 2; y++) begin
        for (int x = 32 * col; x < 32 * col + 32 && x < width / 2; x++) begin
          longint unsigned a = chroma_base + longint'(y) * chroma_stride + 2 * x * bytes;
          int cb = ten_bit ? int'(u_mem.read_word(a)) : int'(u_mem.read_byte(a));
          int cr = ten_bit ? int'(u_mem.read_word(a + bytes)) : int'(u_mem.read_byte(a + bytes));
          if (cb != exp_cb[y][x] || cr != exp_cr[y][x]) begin
            errors++;
            if (errors < 8) fail($sformatf("chroma (%0d, %0d): memory %0d/%0d, expected %0d/%0d", x, y, cb, cr,
                                           exp_cb[y][x], exp_cr[y][x]));
          end
        end
      end
      for (int i = 0; i < 128; i++) begin
        if (u_mem.read_byte(side_base + 128 * address + i) != exp_side[address][i]) begin
          errors++;
          if (errors < 8) fail($sformatf("side data of CTU %0d byte %0d", address, i));
        end
      end
    end
    // Bytes right of and below the picture stay unwritten
    for (int y = 0; y <= height; y++) begin
      for (int b = width * bytes; b < luma_stride; b++) begin
        if (u_mem.read_byte(luma_base + longint'(y) * luma_stride + b) != 8'(fill_value)) begin
          errors++;
          if (errors < 8) fail($sformatf("luma row %0d byte %0d outside the picture was written", y, b));
        end
      end
    end
    for (int y = 0; y <= height / 2; y++) begin
      for (int b = width * bytes; b < chroma_stride; b++) begin
        if (u_mem.read_byte(chroma_base + longint'(y) * chroma_stride + b) != 8'(fill_value)) begin
          errors++;
          if (errors < 8) fail($sformatf("chroma row %0d byte %0d outside the picture was written", y, b));
        end
      end
    end
    $display("memory check of %0d CTUs: %0d mismatches", ctus, errors);
  endtask

  task automatic wait_idle(int limit);
    int waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(idle && axi_idle && u_mem.outstanding() == 0) && waited < limit);
    if (waited >= limit) fail("writer did not become idle");
  endtask

  // Encode one picture, with an optional abort after some commits
  task automatic run_picture(int index, int abort_after, int error_ctu);
    int ctus;
    int acked_before[int];
    setup_picture(index);
    ctus = columns * rows;
    committed = 0;
    done_count = 0;
    expect_error.delete();
    record_seen.delete();
    commit_cycle.delete();
    stop_driver = 1'b0;
    u_mem.clear_error_rules();
    if (error_ctu >= 0 && error_ctu < ctus) begin
      int other = (error_ctu + 1) % ctus;
      int col = other % columns;
      int row = other / columns;
      // Error on the side data of one CTU and on one luma row of the next
      u_mem.add_error_range(side_base + 128 * error_ctu + 40, side_base + 128 * error_ctu + 40, 2'b10, 1'b0, 1'b1);
      u_mem.add_error_range(luma_base + longint'(64 * row + 3) * luma_stride + 64 * col * bytes + 1,
                            luma_base + longint'(64 * row + 3) * luma_stride + 64 * col * bytes + 1, 2'b11,
                            1'b0, 1'b1);
      expect_error[error_ctu] = 1'b1;
      expect_error[other] = 1'b1;
      $display("error responses on CTUs %0d and %0d", error_ctu, other);
    end
    fork
      begin
        for (int a = 0; a < ctus && !stop_driver; a++) drive_ctu(a);
      end
      begin
        if (abort_after >= 0) begin
          int rec_expected[int];
          int side_expected[int];
          int rec_total = 0;
          int side_total = 0;
          wait (committed > abort_after);
          repeat (rng.range(0, 900)) @(posedge clk);
          // Find the CTUs acknowledged before the abort, by the independent burst counts
          for (int a = 0; a < committed; a++) begin
            rec_total += rec_bursts(a % columns, a / columns);
            side_total += side_bursts(a);
            if (rec_acks >= rec_total && side_acks >= side_total) acked_before[a] = 1;
          end
          $display("abort at cycle %0d: %0d committed, %0d acknowledged, %0d records", cycle, committed,
                   acked_before.num(), done_count);
          abort <= 1'b1;
          stop_driver = 1'b1;
          ro_wr_en <= 1'b0;
          ro_side_en <= 1'b0;
          ro_commit <= 1'b0;
        end
      end
    join
    if (abort_after >= 0) begin
      @(posedge clk);
      wait_idle(20000);
      repeat (3) @(posedge clk);
      if (!idle) fail("idle fell during the abort");
      abort <= 1'b0;
      @(posedge clk);
      foreach (acked_before[a]) if (!record_seen.exists(a)) fail($sformatf("CTU %0d acknowledged before the abort got no record", a));
      foreach (record_seen[a]) if (!acked_before.exists(a)) fail($sformatf("CTU %0d got a record but was not acknowledged before the abort", a));
      check_memory(done_count);
      $display("abort: %0d records, every burst completed", done_count);
    end else begin
      int waited = 0;
      while (done_count < ctus && waited < 200000) begin
        @(posedge clk);
        waited++;
      end
      if (done_count != ctus) fail($sformatf("%0d of %0d done records", done_count, ctus));
      wait_idle(5000);
      check_memory(ctus);
    end
    rec_acks = 0;
    side_acks = 0;
  endtask

  initial begin
    int seed = jv_plusarg_int("seed", 1);
    int pictures = jv_plusarg_int("pictures", 2);
    int abort_after = jv_plusarg_int("abort_after", -1);
    int error_ctu = jv_plusarg_int("error_ctu", -1);
    int limit_cycles = jv_plusarg_int("max_ctu_cycles", 0);
    int depth = jv_plusarg_int("depth", -1);
    rng = new("tb_recw");
    width = jv_plusarg_int("width", 200);
    height = jv_plusarg_int("height", 120);
    ten_bit = 1'(jv_plusarg_int("ten_bit", 1));
    done_ready_permille = jv_plusarg_int("done_ready", 700);
    fill_value = jv_plusarg_int("mem_fill", 0);
    abort = 1'b0;
    ro_wr_en = 1'b0;
    ro_side_en = 1'b0;
    ro_commit = 1'b0;
    ro_wr_plane = '0;
    ro_wr_y = '0;
    ro_wr_x16 = '0;
    ro_wr_mask = '0;
    ro_wr_data = '0;
    ro_side_beat = '0;
    ro_side_data = '0;
    ro_desc = '0;
    max_write_cycles = 0;
    luma_base = 0;
    chroma_base = 0;
    side_base = 0;
    luma_stride = 0;
    chroma_stride = 0;
    $display("tb_recw: seed %0d, %0dx%0d, %0d bits", seed, width, height, ten_bit ? 10 : 8);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int p = 0; p < pictures; p++) begin
      run_picture(p, p == 0 ? abort_after : -1, p == pictures - 1 ? error_ctu : -1);
      if (jv_plusarg_int("toggle_depth", 0) != 0) ten_bit = !ten_bit;
    end
    u_mem.print_counts();
    $display("largest commit to done record: %0d cycles", max_write_cycles);
    if (limit_cycles != 0 && max_write_cycles > limit_cycles)
      fail($sformatf("a CTU took %0d cycles from commit to done record, limit %0d", max_write_cycles, limit_cycles));
    if (u_mem.legal_errors != 0) fail($sformatf("%0d illegal bursts", u_mem.legal_errors));
    if (depth >= 0) $display("depth %0d", depth);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", failures);
    $finish;
  end

endmodule
