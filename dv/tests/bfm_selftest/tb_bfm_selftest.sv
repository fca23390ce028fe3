// Self-test of the bus-functional models and checkers
`include "jv_defs.vh"

module tb_bfm_selftest;
  import jv_tb_pkg::*;

  localparam longint unsigned REGION0 = 40'h12_3400_0000;
  localparam longint unsigned REGION1 = 40'h12_3500_0000;
  localparam longint unsigned PICTURE8_LUMA = 40'h20_0000_0000;
  localparam longint unsigned PICTURE8_CHROMA = 40'h20_0010_0000;
  localparam longint unsigned PICTURE10_LUMA = 40'h20_0020_0000;
  localparam longint unsigned PICTURE10_CHROMA = 40'h20_0030_0000;
  localparam longint unsigned JUNK_LUMA = 40'h20_0040_0000;
  localparam longint unsigned JUNK_CHROMA = 40'h20_0050_0000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // One reset per bench, so that each bench can reset alone
  logic apb_rst_n = 1'b0;
  logic axi_rst_n = 1'b0;
  logic se_rst_n = 1'b0;
  logic flt_rst_n = 1'b0;
  logic axis_rst_n = 1'b0;
  logic bad_rst_n = 1'b0;

  longint unsigned cycle = 0;
  jv_rng rng;
  bit bench_done [6];

  always @(posedge clk) cycle <= cycle + 1;

  jv_watchdog #(
    .LIMIT(600_000)
  ) u_watchdog (
    .clk(clk),
    .progress(1'b0)
  );

  function automatic void fail(string text);
    $display("TEST FAILED: %s", text);
    $fatal(1, "%s", text);
  endfunction

  function automatic void check(bit condition, string text);
    if (!condition) fail(text);
  endfunction

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // -----------------------------------------------------------------------------------------------
  // Raw picture files, parsed here independently of the picture class
  // -----------------------------------------------------------------------------------------------

  int file_y [$];
  int file_cb [$];
  int file_cr [$];

  function automatic void read_raw(string path, int frame, int width, int height, bit ten_bit);
    int fd;
    int size = ten_bit ? 2 : 1;
    int luma = width * height;
    int chroma = (width / 2) * (height / 2);
    file_y.delete();
    file_cb.delete();
    file_cr.delete();
    fd = $fopen(path, "rb");
    check(fd != 0, $sformatf("cannot open %s", path));
    void'($fseek(fd, frame * (luma + 2 * chroma) * size, 0));
    for (int i = 0; i < luma + 2 * chroma; i++) begin
      int low = $fgetc(fd);
      int high = ten_bit ? $fgetc(fd) : 0;
      check(low >= 0 && high >= 0, $sformatf("%s is short", path));
      if (i < luma) file_y.push_back(high * 256 + low);
      else if (i < luma + chroma) file_cb.push_back(high * 256 + low);
      else file_cr.push_back(high * 256 + low);
    end
    $fclose(fd);
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Record layouts typed from the interface specification, independent of the package helpers
  // -----------------------------------------------------------------------------------------------

  function automatic logic [127:0] spec_pic_start(int width, int height, int index);
    logic [127:0] data = '0;
    data[11:0] = width[11:0];
    data[23:12] = height[11:0];
    data[35:28] = index[7:0];
    return data;
  endfunction

  function automatic logic [127:0] spec_ctu_start(int address, int column, int row, bit last, int index);
    logic [127:0] data = '0;
    data[15:0] = address[15:0];
    data[21:16] = column[5:0];
    data[27:22] = row[5:0];
    data[43] = last;
    data[51:44] = index[7:0];
    return data;
  endfunction

  function automatic logic [127:0] spec_pic_end(int index, bit abort, int packets);
    logic [127:0] data = '0;
    data[7:0] = index[7:0];
    data[8] = abort;
    data[24:9] = packets[15:0];
    return data;
  endfunction

  function automatic logic [63:0] spec_bits(int unsigned count, int address, int index);
    return {8'h0, index[7:0], address[15:0], count};
  endfunction

  function automatic logic [63:0] spec_done(int address, int column, int row, int index, bit last, bit abort,
                                            bit error);
    return {25'h0, error, abort, last, index[7:0], row[5:0], column[5:0], address[15:0]};
  endfunction

  function automatic logic [31:0] spec_ref(int index, int row, bit last);
    return {15'h0, last, index[7:0], 2'b0, row[5:0]};
  endfunction

  // ===============================================================================================
  // APB master against a small register model
  // ===============================================================================================

  logic        apb_psel;
  logic        apb_penable;
  logic        apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0]  apb_pstrb;
  logic [2:0]  apb_pprot;
  logic [31:0] apb_prdata;
  logic        apb_pready;
  logic        apb_pslverr;

  jv_apb_master u_apb (
    .clk(clk),
    .rst_n(apb_rst_n),
    .m_apb_psel(apb_psel),
    .m_apb_penable(apb_penable),
    .m_apb_pwrite(apb_pwrite),
    .m_apb_paddr(apb_paddr),
    .m_apb_pwdata(apb_pwdata),
    .m_apb_pstrb(apb_pstrb),
    .m_apb_pprot(apb_pprot),
    .m_apb_prdata(apb_prdata),
    .m_apb_pready(apb_pready),
    .m_apb_pslverr(apb_pslverr)
  );

  jv_apb_chk u_apb_chk (
    .clk(clk),
    .rst_n(apb_rst_n),
    .psel(apb_psel),
    .penable(apb_penable),
    .pwrite(apb_pwrite),
    .paddr(apb_paddr),
    .pwdata(apb_pwdata),
    .pstrb(apb_pstrb),
    .pprot(apb_pprot),
    .prdata(apb_prdata),
    .pready(apb_pready),
    .pslverr(apb_pslverr)
  );

  typedef logic [20:0][31:0] frame_words_t;

  jv_rng model_rng;
  int model_wait_permille = 300;
  int model_force_wait = 0;
  int wait_left;
  logic [31:0] model_scratch;
  logic [31:0] model_irq;
  logic [31:0] model_irq_set = 32'h0;
  frame_words_t model_frame;
  frame_words_t model_pushed [$];
  longint unsigned model_setup_cycles [$];
  longint unsigned model_done_cycles [$];
  logic model_mapped;
  logic [31:0] model_read_value;

  // Decode and read data, combinational like a register file
  always_comb begin
    model_mapped = 1'b1;
    model_read_value = 32'h0;
    if (apb_paddr == `JV_REG_ID) model_read_value = `JV_ID_VALUE;
    else if (apb_paddr == `JV_REG_CTRL) model_read_value = model_scratch;
    else if (apb_paddr == `JV_REG_IRQ_STATUS) model_read_value = model_irq;
    else if (apb_paddr >= `JV_REG_PIC_SIZE && apb_paddr <= `JV_REG_REC_STRIDE && apb_paddr[1:0] == 2'b0) begin
      model_read_value = model_frame[(apb_paddr - `JV_REG_PIC_SIZE) >> 2];
    end else if (apb_paddr == `JV_REG_CMD) model_read_value = 32'h0;
    else model_mapped = 1'b0;
  end

  assign apb_pready = apb_rst_n && wait_left == 0;
  assign apb_prdata = apb_psel && apb_penable && !apb_pwrite && model_mapped ? model_read_value : 32'h0;
  assign apb_pslverr = apb_psel && apb_penable &&
                       (!model_mapped || (apb_pwrite && apb_pstrb != 4'hF) ||
                        (apb_pwrite && apb_paddr == `JV_REG_CMD && apb_pwdata[0] && model_pushed.size() >= 4));

  always @(posedge clk) begin
    if (!apb_rst_n) begin
      wait_left <= 0;
      model_scratch <= 32'h0;
      model_irq <= 32'h0;
      model_frame <= '0;
      model_pushed.delete();
    end else begin
      logic [31:0] irq_next;
      irq_next = model_irq | model_irq_set;
      model_irq_set = 32'h0;
      if (apb_psel && !apb_penable) begin
        model_setup_cycles.push_back(cycle);
        if (model_force_wait > 0) wait_left <= model_force_wait;
        else wait_left <= model_rng.chance(model_wait_permille) ? model_rng.range(1, 4) : 0;
      end else if (apb_psel && apb_penable) begin
        if (wait_left > 0) begin
          wait_left <= wait_left - 1;
        end else begin
          model_done_cycles.push_back(cycle);
          if (apb_pwrite && !apb_pslverr) begin
            if (apb_paddr == `JV_REG_CTRL) model_scratch <= apb_pwdata;
            else if (apb_paddr == `JV_REG_IRQ_STATUS) irq_next = (model_irq & ~apb_pwdata) | model_irq_set;
            else if (apb_paddr == `JV_REG_CMD) begin
              if (apb_pwdata[0]) model_pushed.push_back(model_frame);
            end else if (apb_paddr >= `JV_REG_PIC_SIZE && apb_paddr <= `JV_REG_REC_STRIDE) begin
              model_frame[(apb_paddr - `JV_REG_PIC_SIZE) >> 2] <= apb_pwdata;
            end
          end
        end
      end
      model_irq <= irq_next;
    end
  end

  // Expected register words of a command, packed here from the register table
  function automatic frame_words_t expected_frame(jv_frame_cmd_t cmd);
    frame_words_t words = '0;
    words[0] = (cmd.height << 16) | cmd.width;
    words[1] = cmd.inter | (cmd.ten_bit << 1) | (cmd.ref_complete << 2) | (cmd.refresh << 3) |
               (cmd.rate_control << 4) | (cmd.refresh_first << 16) | (cmd.refresh_width << 24);
    words[2] = cmd.qp & 32'h7F;
    words[3] = cmd.bits;
    words[4] = cmd.src_luma & 32'hFFFF_FFFF;
    words[5] = cmd.src_luma >> 32;
    words[6] = cmd.src_chroma & 32'hFFFF_FFFF;
    words[7] = cmd.src_chroma >> 32;
    words[8] = cmd.ref_luma & 32'hFFFF_FFFF;
    words[9] = cmd.ref_luma >> 32;
    words[10] = cmd.ref_chroma & 32'hFFFF_FFFF;
    words[11] = cmd.ref_chroma >> 32;
    words[12] = cmd.rec_luma & 32'hFFFF_FFFF;
    words[13] = cmd.rec_luma >> 32;
    words[14] = cmd.rec_chroma & 32'hFFFF_FFFF;
    words[15] = cmd.rec_chroma >> 32;
    words[16] = cmd.side & 32'hFFFF_FFFF;
    words[17] = cmd.side >> 32;
    words[18] = (cmd.src_chroma_stride << 16) | cmd.src_luma_stride;
    words[19] = (cmd.ref_chroma_stride << 16) | cmd.ref_luma_stride;
    words[20] = (cmd.rec_chroma_stride << 16) | cmd.rec_luma_stride;
    return words;
  endfunction

  function automatic longint unsigned random_base();
    return {8'(rng.next()), rng.next() & 32'hFFFF_FFE0};
  endfunction

  function automatic jv_frame_cmd_t random_cmd();
    jv_frame_cmd_t cmd;
    cmd = jv_frame_cmd_layout(8 * rng.range(2, 480), 8 * rng.range(2, 270),
                              1'(rng.next()), 1'(rng.next()),
                              rng.range(0, 51),
                              {8'(rng.next() % 240), rng.next() & 32'hFFF0_0000});
    cmd.ref_complete = 1'(rng.next());
    cmd.refresh = 1'(rng.next());
    cmd.rate_control = 1'(rng.next());
    cmd.refresh_first = rng.range(0, 59);
    cmd.refresh_width = rng.range(1, 15);
    cmd.bits = rng.next();
    cmd.src_chroma_stride += 32 * rng.range(0, 3);
    cmd.src_luma = random_base();
    cmd.src_chroma = random_base();
    cmd.ref_luma = random_base();
    cmd.ref_chroma = random_base();
    cmd.rec_luma = random_base();
    cmd.rec_chroma = random_base();
    cmd.side = random_base();
    return cmd;
  endfunction

  task automatic apb_bench();
    logic [31:0] data;
    logic [31:0] value;
    bit slverr;
    longint unsigned release_cycle;
    int first_setup;

    // Access in the first cycle after reset
    cycles(3);
    release_cycle = cycle;
    apb_rst_n <= 1'b1;
    u_apb.immediate();
    u_apb.expect_read(`JV_REG_ID, `JV_ID_VALUE);
    check(model_setup_cycles[0] == release_cycle + 1,
          $sformatf("apb: first setup phase at cycle %0d, reset ended at %0d", model_setup_cycles[0], release_cycle));
    $display("apb: access in the first cycle after reset passed");

    // Read back random writes
    for (int i = 0; i < 20; i++) begin
      value = rng.next();
      u_apb.write(`JV_REG_CTRL, value, slverr);
      check(!slverr, "apb: PSLVERR on a mapped write");
      u_apb.expect_read(`JV_REG_CTRL, value);
    end
    u_apb.expect_read(`JV_REG_ID, 32'h4A56_0000, 32'hFFFF_0000);

    // Unmapped read and partial strobes
    u_apb.read(12'h004, data, slverr);
    check(slverr && data == 32'h0, $sformatf("apb: unmapped read gave %h, PSLVERR %0d", data, slverr));
    u_apb.expect_read(12'h7FC, 32'h0, 32'hFFFF_FFFF, 1'b1);
    u_apb.write_strb(`JV_REG_CTRL, ~value, 4'b0011, slverr);
    check(slverr, "apb: partial-strobe write not refused");
    u_apb.expect_read(`JV_REG_CTRL, value);

    // Write one to clear
    @(posedge clk);
    model_irq_set = 32'h5;
    cycles(2);
    u_apb.write_ok(`JV_REG_IRQ_STATUS, 32'h1);
    u_apb.expect_read(`JV_REG_IRQ_STATUS, 32'h4);
    $display("apb: register accesses passed (%0d wait states seen)", u_apb.wait_states);

    // Frame commands
    for (int i = 0; i < 5; i++) begin
      jv_frame_cmd_t cmd = random_cmd();
      u_apb.push_frame(cmd, slverr);
      check(slverr == (i == 4), $sformatf("apb: push %0d answered PSLVERR %0d", i, slverr));
      if (i < 4) begin
        frame_words_t expected = expected_frame(cmd);
        check(model_pushed.size() == i + 1, "apb: push not seen by the register model");
        for (int word = 0; word < 21; word++) begin
          check(model_pushed[i][word] == expected[word],
                $sformatf("apb: push %0d word %0d is %h, expected %h", i, word, model_pushed[i][word],
                          expected[word]));
        end
      end
    end
    check(model_pushed.size() == 4, "apb: refused push changed the queue");
    $display("apb: push_frame passed");

    // Idle cycles between accesses
    u_apb.set_idle(2, 5);
    for (int i = 0; i < 10; i++) u_apb.expect_read(`JV_REG_CTRL, value);
    for (int i = model_done_cycles.size() - 9; i < model_done_cycles.size(); i++) begin
      check(model_setup_cycles[i] - model_done_cycles[i - 1] >= 3,
            $sformatf("apb: only %0d cycles between accesses", model_setup_cycles[i] - model_done_cycles[i - 1]));
    end
    u_apb.set_idle(0, 3);
    $display("apb: idle cycles passed");

    // Reset in the middle of an access, then an access in the first cycle after it
    model_force_wait = 20;
    fork
      u_apb.read(`JV_REG_CTRL, data, slverr);
      begin
        cycles(6);
        apb_rst_n <= 1'b0;
        cycles(3);
        model_force_wait = 0;
        release_cycle = cycle;
        apb_rst_n <= 1'b1;
      end
    join
    check(slverr && u_apb.reset_drops == 1, "apb: access across reset not dropped");
    first_setup = model_setup_cycles.size();
    @(posedge clk);
    release_cycle = cycle;
    apb_rst_n <= 1'b0;
    @(posedge clk);
    release_cycle = cycle;
    apb_rst_n <= 1'b1;
    u_apb.immediate();
    u_apb.expect_read(`JV_REG_CTRL, 32'h0);
    check(model_setup_cycles[first_setup] == release_cycle + 1, "apb: access after a one-cycle reset was late");
    check(u_apb_chk.failures == 0 && u_apb_chk.transfers > 50, "apb: checker failed or saw too little traffic");
    $display("apb: reset in mid-access passed");
  endtask

  // ===============================================================================================
  // AXI memory against a small master
  // ===============================================================================================

  logic [3:0]   axi_awid;
  logic [39:0]  axi_awaddr;
  logic [7:0]   axi_awlen;
  logic [2:0]   axi_awsize;
  logic [1:0]   axi_awburst;
  logic         axi_awvalid;
  logic         axi_awready;
  logic [255:0] axi_wdata;
  logic [31:0]  axi_wstrb;
  logic         axi_wlast;
  logic         axi_wvalid;
  logic         axi_wready;
  logic [3:0]   axi_bid;
  logic [1:0]   axi_bresp;
  logic         axi_bvalid;
  logic         axi_bready;
  logic [3:0]   axi_arid;
  logic [39:0]  axi_araddr;
  logic [7:0]   axi_arlen;
  logic [2:0]   axi_arsize;
  logic [1:0]   axi_arburst;
  logic         axi_arvalid;
  logic         axi_arready;
  logic [3:0]   axi_rid;
  logic [255:0] axi_rdata;
  logic [1:0]   axi_rresp;
  logic         axi_rlast;
  logic         axi_rvalid;
  logic         axi_rready;

  jv_axi_mem u_mem (
    .clk(clk),
    .rst_n(axi_rst_n),
    .s_axi_awid(axi_awid),
    .s_axi_awaddr(axi_awaddr),
    .s_axi_awlen(axi_awlen),
    .s_axi_awsize(axi_awsize),
    .s_axi_awburst(axi_awburst),
    .s_axi_awlock(1'b0),
    .s_axi_awcache(4'b0),
    .s_axi_awprot(3'b0),
    .s_axi_awqos(4'b0),
    .s_axi_awvalid(axi_awvalid),
    .s_axi_awready(axi_awready),
    .s_axi_wdata(axi_wdata),
    .s_axi_wstrb(axi_wstrb),
    .s_axi_wlast(axi_wlast),
    .s_axi_wvalid(axi_wvalid),
    .s_axi_wready(axi_wready),
    .s_axi_bid(axi_bid),
    .s_axi_bresp(axi_bresp),
    .s_axi_bvalid(axi_bvalid),
    .s_axi_bready(axi_bready),
    .s_axi_arid(axi_arid),
    .s_axi_araddr(axi_araddr),
    .s_axi_arlen(axi_arlen),
    .s_axi_arsize(axi_arsize),
    .s_axi_arburst(axi_arburst),
    .s_axi_arlock(1'b0),
    .s_axi_arcache(4'b0),
    .s_axi_arprot(3'b0),
    .s_axi_arqos(4'b0),
    .s_axi_arvalid(axi_arvalid),
    .s_axi_arready(axi_arready),
    .s_axi_rid(axi_rid),
    .s_axi_rdata(axi_rdata),
    .s_axi_rresp(axi_rresp),
    .s_axi_rlast(axi_rlast),
    .s_axi_rvalid(axi_rvalid),
    .s_axi_rready(axi_rready)
  );

  jv_axi4_chk u_axi_chk (
    .clk(clk),
    .rst_n(axi_rst_n),
    .awid(axi_awid),
    .awaddr(axi_awaddr),
    .awlen(axi_awlen),
    .awsize(axi_awsize),
    .awburst(axi_awburst),
    .awlock(1'b0),
    .awcache(4'b0),
    .awprot(3'b0),
    .awqos(4'b0),
    .awvalid(axi_awvalid),
    .awready(axi_awready),
    .wdata(axi_wdata),
    .wstrb(axi_wstrb),
    .wlast(axi_wlast),
    .wvalid(axi_wvalid),
    .wready(axi_wready),
    .bid(axi_bid),
    .bresp(axi_bresp),
    .bvalid(axi_bvalid),
    .bready(axi_bready),
    .arid(axi_arid),
    .araddr(axi_araddr),
    .arlen(axi_arlen),
    .arsize(axi_arsize),
    .arburst(axi_arburst),
    .arlock(1'b0),
    .arcache(4'b0),
    .arprot(3'b0),
    .arqos(4'b0),
    .arvalid(axi_arvalid),
    .arready(axi_arready),
    .rid(axi_rid),
    .rdata(axi_rdata),
    .rresp(axi_rresp),
    .rlast(axi_rlast),
    .rvalid(axi_rvalid),
    .rready(axi_rready)
  );

  typedef struct {
    int id;
    longint unsigned addr;
    int len;
    int delay;
    logic [1:0] resp;
  } request_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0] strb;
    bit last;
  } beat_t;

  typedef struct {
    longint unsigned addr;
    int len;
    int beat;
    logic [1:0] resp;
    longint unsigned accept_cycle;
    longint unsigned seq;
  } read_expect_t;

  typedef struct {
    bit write;
    int id;
    int number;
    logic [1:0] resp;
  } burst_rule_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    logic [1:0] resp;
    bit reads;
    bit writes;
  } range_rule_t;

  request_t aw_todo [$];
  beat_t w_todo [$];
  request_t ar_todo [$];
  logic [1:0] b_expect [16][$];
  read_expect_t r_expect [16][$];
  byte unsigned shadow [longint unsigned];
  burst_rule_t burst_rules [$];
  range_rule_t range_rules [$];
  longint unsigned master_rd_bytes [16];
  longint unsigned master_wr_bytes [16];
  longint unsigned master_rd_bursts [16];
  longint unsigned master_wr_bursts [16];
  int master_rd_issued [16];
  int master_wr_issued [16];
  int master_rready_stall = 200;
  int master_bready_stall = 200;
  int master_w_gap = 100;
  int master_aw_delay_min = 0;
  int master_aw_delay_max = 6;
  longint unsigned master_seq = 0;
  longint unsigned interleave_seen = 0;
  longint unsigned reorder_seen = 0;
  longint unsigned latency_min_seen;
  longint unsigned error_beats_seen = 0;
  longint unsigned error_bursts_seen = 0;
  int last_rid = -1;
  logic awvalid_reg;
  logic wvalid_reg;
  logic arvalid_reg;
  logic rready_reg;
  logic bready_reg;

  assign axi_awvalid = awvalid_reg & axi_rst_n;
  assign axi_wvalid = wvalid_reg & axi_rst_n;
  assign axi_arvalid = arvalid_reg & axi_rst_n;
  assign axi_rready = rready_reg & axi_rst_n;
  assign axi_bready = bready_reg & axi_rst_n;

  function automatic logic [1:0] worse(logic [1:0] first, logic [1:0] second);
    return first > second ? first : second;
  endfunction

  function automatic logic [1:0] expected_range_resp(bit write, longint unsigned addr);
    logic [1:0] resp = JV_RESP_OKAY;
    foreach (range_rules[i]) begin
      if ((write ? range_rules[i].writes : range_rules[i].reads) && addr + 31 >= range_rules[i].low &&
          addr <= range_rules[i].high) begin
        resp = worse(resp, range_rules[i].resp);
      end
    end
    return resp;
  endfunction

  function automatic logic [1:0] expected_burst_resp(bit write, int id, int number);
    logic [1:0] resp = JV_RESP_OKAY;
    foreach (burst_rules[i]) begin
      if (burst_rules[i].write == write && burst_rules[i].id == id && burst_rules[i].number == number) begin
        resp = worse(resp, burst_rules[i].resp);
      end
    end
    return resp;
  endfunction

  // Add a rule to the memory and to the expectations together; only while the bus is idle
  function automatic void add_burst_rule(bit write, int id, int nth, logic [1:0] resp);
    burst_rule_t rule;
    rule.write = write;
    rule.id = id;
    rule.number = (write ? master_wr_issued[id] : master_rd_issued[id]) + nth;
    rule.resp = resp;
    burst_rules.push_back(rule);
    u_mem.add_error_burst(write, id, nth, resp);
  endfunction

  function automatic void add_range_rule(longint unsigned low, longint unsigned high, logic [1:0] resp);
    range_rule_t rule;
    rule.low = low;
    rule.high = high;
    rule.resp = resp;
    rule.reads = 1'b1;
    rule.writes = 1'b1;
    range_rules.push_back(rule);
    u_mem.add_error_range(low, high, resp, 1'b1, 1'b1);
  endfunction

  function automatic byte unsigned shadow_byte(longint unsigned addr);
    return shadow.exists(addr) ? shadow[addr] : u_mem.fill_byte;
  endfunction

  function automatic logic [255:0] shadow_line(longint unsigned addr);
    logic [255:0] line;
    for (int i = 0; i < 32; i++) line[8*i+:8] = shadow_byte(addr + i);
    return line;
  endfunction

  // Keep a burst inside its 4 KB page
  function automatic int fit_len(longint unsigned addr, int len);
    int room = (4096 - int'(addr & 64'hFFF)) / 32;
    return len < room ? len : room - 1;
  endfunction

  function automatic void issue_write(int id, longint unsigned addr, int len, bit full);
    request_t request;
    logic [1:0] resp;
    master_wr_issued[id]++;
    resp = expected_burst_resp(1'b1, id, master_wr_issued[id]);
    for (int beat = 0; beat <= len; beat++) begin
      beat_t item;
      longint unsigned line = addr + 32 * beat;
      for (int i = 0; i < 8; i++) item.data[32*i+:32] = rng.next();
      item.strb = full ? 32'hFFFF_FFFF : rng.next();
      item.last = beat == len;
      for (int i = 0; i < 32; i++) begin
        if (item.strb[i]) shadow[line + i] = item.data[8*i+:8];
      end
      master_wr_bytes[id] += $countones(item.strb);
      resp = worse(resp, expected_range_resp(1'b1, line));
      w_todo.push_back(item);
    end
    request.id = id;
    request.addr = addr;
    request.len = len;
    request.delay = rng.range(master_aw_delay_min, master_aw_delay_max);
    request.resp = resp;
    aw_todo.push_back(request);
    b_expect[id].push_back(resp);
  endfunction

  function automatic void issue_read(int id, longint unsigned addr, int len);
    request_t request;
    master_rd_issued[id]++;
    request.id = id;
    request.addr = addr;
    request.len = len;
    request.delay = 0;
    request.resp = expected_burst_resp(1'b0, id, master_rd_issued[id]);
    ar_todo.push_back(request);
  endfunction

  function automatic bit master_idle();
    bit idle = aw_todo.size() == 0 && w_todo.size() == 0 && ar_todo.size() == 0;
    for (int id = 0; id < 16; id++) idle &= b_expect[id].size() == 0 && r_expect[id].size() == 0;
    return idle;
  endfunction

  task automatic wait_master_idle();
    do @(posedge clk); while (!master_idle());
  endtask

  function automatic bit older_read_pending(longint unsigned seq, int except);
    for (int id = 0; id < 16; id++) begin
      if (id != except) begin
        foreach (r_expect[id][i]) if (r_expect[id][i].seq < seq) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!axi_rst_n) begin
      awvalid_reg <= 1'b0;
      wvalid_reg <= 1'b0;
      arvalid_reg <= 1'b0;
      rready_reg <= 1'b0;
      bready_reg <= 1'b0;
      aw_todo.delete();
      w_todo.delete();
      ar_todo.delete();
      for (int id = 0; id < 16; id++) begin
        b_expect[id].delete();
        r_expect[id].delete();
      end
      last_rid = -1;
    end else begin
      // Write requests, held back by their delay so that data often leads
      if (awvalid_reg && axi_awready) begin
        master_wr_bursts[aw_todo[0].id]++;
        void'(aw_todo.pop_front());
      end
      if (!awvalid_reg || axi_awready) begin
        if (aw_todo.size() > 0 && aw_todo[0].delay == 0) begin
          awvalid_reg <= 1'b1;
          axi_awid <= 4'(aw_todo[0].id);
          axi_awaddr <= aw_todo[0].addr;
          axi_awlen <= 8'(aw_todo[0].len);
          axi_awsize <= 3'b101;
          axi_awburst <= 2'b01;
        end else begin
          awvalid_reg <= 1'b0;
          if (aw_todo.size() > 0) aw_todo[0].delay--;
        end
      end

      // Write data
      if (wvalid_reg && axi_wready) void'(w_todo.pop_front());
      if (!wvalid_reg || axi_wready) begin
        if (w_todo.size() > 0 && !rng.chance(master_w_gap)) begin
          wvalid_reg <= 1'b1;
          axi_wdata <= w_todo[0].data;
          axi_wstrb <= w_todo[0].strb;
          axi_wlast <= w_todo[0].last;
        end else begin
          wvalid_reg <= 1'b0;
        end
      end

      // Read requests
      if (arvalid_reg && axi_arready) begin
        read_expect_t entry;
        entry.addr = ar_todo[0].addr;
        entry.len = ar_todo[0].len;
        entry.beat = 0;
        entry.resp = ar_todo[0].resp;
        entry.accept_cycle = cycle;
        entry.seq = master_seq++;
        r_expect[ar_todo[0].id].push_back(entry);
        master_rd_bursts[ar_todo[0].id]++;
        void'(ar_todo.pop_front());
      end
      if (!arvalid_reg || axi_arready) begin
        if (ar_todo.size() > 0) begin
          arvalid_reg <= 1'b1;
          axi_arid <= 4'(ar_todo[0].id);
          axi_araddr <= ar_todo[0].addr;
          axi_arlen <= 8'(ar_todo[0].len);
          axi_arsize <= 3'b101;
          axi_arburst <= 2'b01;
        end else begin
          arvalid_reg <= 1'b0;
        end
      end

      // Read data against the shadow copy, in order per ID
      if (axi_rvalid && rready_reg) begin
        int id;
        read_expect_t entry;
        longint unsigned addr;
        logic [1:0] resp;
        id = int'(axi_rid);
        if (r_expect[id].size() == 0) fail($sformatf("axi: read data for id %0d with no read outstanding", id));
        entry = r_expect[id][0];
        addr = entry.addr + 32 * entry.beat;
        resp = worse(entry.resp, expected_range_resp(1'b0, addr));
        if (axi_rdata !== shadow_line(addr)) begin
          fail($sformatf("axi: id %0d read of %h gave %h, expected %h", id, addr, axi_rdata, shadow_line(addr)));
        end
        if (axi_rresp !== resp) fail($sformatf("axi: id %0d read of %h answered %0d, expected %0d", id, addr,
                                               axi_rresp, resp));
        if (axi_rlast !== (entry.beat == entry.len)) fail($sformatf("axi: RLAST wrong on beat %0d", entry.beat));
        if (resp != JV_RESP_OKAY) error_beats_seen++;
        if (entry.beat == 0 && cycle - entry.accept_cycle < latency_min_seen) begin
          latency_min_seen = cycle - entry.accept_cycle;
        end
        if (last_rid >= 0 && last_rid != id && r_expect[last_rid].size() > 0 && r_expect[last_rid][0].beat > 0) begin
          interleave_seen++;
        end
        last_rid = id;
        master_rd_bytes[id] += 32;
        entry.beat++;
        if (entry.beat > entry.len) begin
          void'(r_expect[id].pop_front());
          if (older_read_pending(entry.seq, id)) reorder_seen++;
        end else begin
          r_expect[id][0] = entry;
        end
      end

      // Write responses in order per ID
      if (axi_bvalid && bready_reg) begin
        int id;
        id = int'(axi_bid);
        if (b_expect[id].size() == 0) fail($sformatf("axi: write response for id %0d with no write outstanding", id));
        if (axi_bresp !== b_expect[id][0]) begin
          fail($sformatf("axi: id %0d write answered %0d, expected %0d", id, axi_bresp, b_expect[id][0]));
        end
        if (axi_bresp != JV_RESP_OKAY) error_bursts_seen++;
        void'(b_expect[id].pop_front());
      end

      rready_reg <= !rng.chance(master_rready_stall);
      bready_reg <= !rng.chance(master_bready_stall);
    end
  end

  function automatic longint unsigned random_address(longint unsigned base, int span);
    return base + 32 * longint'(rng.range(0, span / 32 - 1));
  endfunction

  task automatic axi_traffic(longint unsigned write_base, longint unsigned read_base, int writes, int reads,
                             int write_ids_low, int write_ids_high, int read_ids_low, int read_ids_high);
    for (int i = 0; i < writes; i++) begin
      longint unsigned addr = random_address(write_base, 16384);
      issue_write(rng.range(write_ids_low, write_ids_high), addr,
                  fit_len(addr, rng.range(0, 15)), 1'(rng.next()));
    end
    for (int i = 0; i < reads; i++) begin
      longint unsigned addr = random_address(read_base, 16384);
      issue_read(rng.range(read_ids_low, read_ids_high), addr, fit_len(addr, rng.range(0, 15)));
    end
    wait_master_idle();
  endtask

  task automatic axi_bench();
    int log_size;
    int read_low;
    int read_high;
    int write_low;
    int write_high;
    cycles(4);
    axi_rst_n <= 1'b1;
    cycles(2);
    u_mem.clear_counts();
    foreach (master_rd_bytes[id]) begin
      master_rd_bytes[id] = 0;
      master_wr_bytes[id] = 0;
      master_rd_bursts[id] = 0;
      master_wr_bursts[id] = 0;
    end
    latency_min_seen = '1;

    // Fill, then read back with reordering and interleaving
    axi_traffic(REGION0, REGION0, 60, 0, 2, 3, 0, 0);
    $display("axi: 60 write bursts done");
    axi_traffic(REGION0, REGION0, 0, 80, 0, 0, 0, 3);
    $display("axi: 80 read bursts checked, %0d interleaved beats, %0d reordered bursts, latency at least %0d",
             interleave_seen, reorder_seen, latency_min_seen);
    check(latency_min_seen > longint'(u_mem.rd_lat_min), "axi: read latency under the minimum");
    if (u_mem.reorder) begin
      if (u_mem.r_interleave > 0) check(interleave_seen > 0, "axi: no interleaving seen");
      check(reorder_seen > 0, "axi: no reordering across IDs seen");
    end else begin
      check(interleave_seen == 0 && reorder_seen == 0, "axi: strict order broken");
    end

    // Write data well ahead of its address
    master_aw_delay_min = 40;
    master_aw_delay_max = 40;
    axi_traffic(REGION1, REGION0, 4, 0, 2, 3, 0, 0);
    master_aw_delay_min = 0;
    master_aw_delay_max = 6;
    check(u_mem.w_before_aw > 0, "axi: write data never led its address");
    $display("axi: write data ahead of the address passed");

    // Reads and writes at once, on disjoint regions
    axi_traffic(REGION1, REGION0, 40, 40, 2, 3, 0, 1);
    $display("axi: 40 writes and 40 reads at once checked");

    // Byte counts per ID
    for (int id = 0; id < 16; id++) begin
      check(u_mem.rd_bytes[id] == master_rd_bytes[id] && u_mem.wr_bytes[id] == master_wr_bytes[id] &&
            u_mem.rd_bursts[id] == master_rd_bursts[id] && u_mem.wr_bursts[id] == master_wr_bursts[id],
            $sformatf("axi: id %0d counts %0d/%0d bytes %0d/%0d bursts, master saw %0d/%0d and %0d/%0d", id,
                      u_mem.rd_bytes[id], u_mem.wr_bytes[id], u_mem.rd_bursts[id], u_mem.wr_bursts[id],
                      master_rd_bytes[id], master_wr_bytes[id], master_rd_bursts[id], master_wr_bursts[id]));
    end
    u_mem.print_counts();
    $display("axi: byte counts passed");

    // Error responses by burst number and by address range
    log_size = u_mem.error_log.size();
    add_burst_rule(1'b0, 1, 2, JV_RESP_SLVERR);
    add_burst_rule(1'b1, 3, 1, JV_RESP_SLVERR);
    add_range_rule(REGION0 + 40'h200, REGION0 + 40'h23F, JV_RESP_DECERR);
    for (int i = 0; i < 4; i++) issue_read(1, REGION0 + 40'h1000 + 64 * i, 1);
    issue_read(0, REGION0 + 40'h1C0, 7);
    wait_master_idle();
    issue_write(3, REGION0 + 40'h2000, 2, 1'b1);
    issue_write(3, REGION0 + 40'h2100, 2, 1'b1);
    issue_write(2, REGION0 + 40'h220, 0, 1'b1);
    wait_master_idle();
    check(error_beats_seen == 2 + 2 && error_bursts_seen == 2,
          $sformatf("axi: %0d error beats and %0d error bursts seen", error_beats_seen, error_bursts_seen));
    check(u_mem.error_log.size() == log_size + 4, "axi: error log does not hold four bursts");
    u_mem.clear_error_rules();
    burst_rules.delete();
    range_rules.delete();
    $display("axi: error injection passed");

    // Long latency on every burst
    u_mem.set_long_latency(500, 1000);
    latency_min_seen = '1;
    axi_traffic(REGION0, REGION0, 0, 6, 0, 0, 0, 1);
    check(latency_min_seen > 500, $sformatf("axi: long latency %0d", latency_min_seen));
    u_mem.set_long_latency(500, 0);
    $display("axi: long latency passed");

    // Reset with reads and writes outstanding; nothing may come back afterwards
    read_low = u_mem.rd_lat_min;
    read_high = u_mem.rd_lat_max;
    write_low = u_mem.wr_lat_min;
    write_high = u_mem.wr_lat_max;
    u_mem.set_read_latency(200, 300);
    u_mem.set_write_latency(200, 300);
    for (int i = 0; i < 6; i++) issue_read(i % 2, REGION0 + 64 * i, 1);
    for (int i = 0; i < 4; i++) issue_write(2, REGION1 + 64 * i, 1, 1'b1);
    cycles(60);
    axi_rst_n <= 1'b0;
    cycles(4);
    axi_rst_n <= 1'b1;
    cycles(2);
    check(u_mem.outstanding() == 0, "axi: memory kept transactions across reset");
    cycles(400);
    check(master_idle(), "axi: master not idle after reset");
    u_mem.set_read_latency(read_low, read_high);
    u_mem.set_write_latency(write_low, write_high);
    $display("axi: reset with traffic outstanding passed");

    picture_bench();
    check(u_axi_chk.failures == 0 && u_axi_chk.r_count > 1000, "axi: checker failed or saw too little traffic");
  endtask

  // Load pictures, read them over AXI against addresses computed here, and capture regions
  task automatic picture_bench();
    jv_picture captured;
    int fd;
    int mismatches;

    // 8 bits, frame 1
    check(u_mem.load_picture_file("pic8.yuv", 1, 72, 40, 1'b0, PICTURE8_LUMA, PICTURE8_CHROMA, 96, 128),
          "picture: load of pic8.yuv failed");
    read_raw("pic8.yuv", 1, 72, 40, 1'b0);
    for (int y = 0; y < 40; y++) begin
      for (int x = 0; x < 72; x++) shadow[PICTURE8_LUMA + y * 96 + x] = 8'(file_y[y * 72 + x]);
      issue_read(0, PICTURE8_LUMA + y * 96, 2);
    end
    for (int y = 0; y < 20; y++) begin
      for (int x = 0; x < 36; x++) begin
        shadow[PICTURE8_CHROMA + y * 128 + 2 * x] = 8'(file_cb[y * 36 + x]);
        shadow[PICTURE8_CHROMA + y * 128 + 2 * x + 1] = 8'(file_cr[y * 36 + x]);
      end
      issue_read(1, PICTURE8_CHROMA + y * 128, 3);
    end
    wait_master_idle();
    $display("picture: 8-bit load read back over AXI");

    // 10 bits
    check(u_mem.load_picture_file("pic10.yuv", 0, 48, 24, 1'b1, PICTURE10_LUMA, PICTURE10_CHROMA, 96, 96),
          "picture: load of pic10.yuv failed");
    read_raw("pic10.yuv", 0, 48, 24, 1'b1);
    for (int y = 0; y < 24; y++) begin
      for (int x = 0; x < 48; x++) begin
        shadow[PICTURE10_LUMA + y * 96 + 2 * x] = 8'(file_y[y * 48 + x]);
        shadow[PICTURE10_LUMA + y * 96 + 2 * x + 1] = 8'(file_y[y * 48 + x] >> 8);
      end
      issue_read(0, PICTURE10_LUMA + y * 96, 2);
    end
    for (int y = 0; y < 12; y++) begin
      for (int x = 0; x < 24; x++) begin
        shadow[PICTURE10_CHROMA + y * 96 + 4 * x] = 8'(file_cb[y * 24 + x]);
        shadow[PICTURE10_CHROMA + y * 96 + 4 * x + 1] = 8'(file_cb[y * 24 + x] >> 8);
        shadow[PICTURE10_CHROMA + y * 96 + 4 * x + 2] = 8'(file_cr[y * 24 + x]);
        shadow[PICTURE10_CHROMA + y * 96 + 4 * x + 3] = 8'(file_cr[y * 24 + x] >> 8);
      end
      issue_read(1, PICTURE10_CHROMA + y * 96, 2);
    end
    wait_master_idle();
    $display("picture: 10-bit load read back over AXI");

    // Junk in the upper six bits of 10-bit samples
    u_mem.junk_msb = 1'b1;
    check(u_mem.load_picture_file("pic10.yuv", 0, 48, 24, 1'b1, JUNK_LUMA, JUNK_CHROMA, 96, 96),
          "picture: junk load failed");
    u_mem.junk_msb = 1'b0;
    for (int y = 0; y < 24; y++) begin
      for (int x = 0; x < 48; x++) begin
        bit [15:0] word = u_mem.read_word(JUNK_LUMA + y * 96 + 2 * x);
        check(word[9:0] == file_y[y * 48 + x] && word[15:10] != 0, "picture: junk upper bits wrong");
      end
    end

    // Capture regions and compare with the files
    check(u_mem.capture_picture("cap8.yuv", 8, 4, 32, 16, 1'b0, PICTURE8_LUMA, PICTURE8_CHROMA, 96, 128),
          "picture: capture failed");
    read_raw("pic8.yuv", 1, 72, 40, 1'b0);
    fd = $fopen("cap8.yuv", "rb");
    check(fd != 0, "picture: cap8.yuv missing");
    mismatches = 0;
    for (int y = 0; y < 16; y++) for (int x = 0; x < 32; x++) mismatches += $fgetc(fd) != file_y[(4 + y) * 72 + 8 + x];
    for (int y = 0; y < 8; y++) for (int x = 0; x < 16; x++) mismatches += $fgetc(fd) != file_cb[(2 + y) * 36 + 4 + x];
    for (int y = 0; y < 8; y++) for (int x = 0; x < 16; x++) mismatches += $fgetc(fd) != file_cr[(2 + y) * 36 + 4 + x];
    check($fgetc(fd) < 0, "picture: cap8.yuv too long");
    $fclose(fd);
    check(mismatches == 0, $sformatf("picture: 8-bit capture has %0d wrong samples", mismatches));

    check(u_mem.capture_picture("cap10.yuv", 16, 8, 16, 8, 1'b1, PICTURE10_LUMA, PICTURE10_CHROMA, 96, 96),
          "picture: capture failed");
    read_raw("pic10.yuv", 0, 48, 24, 1'b1);
    captured = new(16, 8, 1'b1);
    check(captured.read_file("cap10.yuv", 0), "picture: cap10.yuv unreadable");
    mismatches = 0;
    for (int y = 0; y < 8; y++) for (int x = 0; x < 16; x++) mismatches += captured.get(JV_PLANE_Y, x, y) != file_y[(8 + y) * 48 + 16 + x];
    for (int y = 0; y < 4; y++) for (int x = 0; x < 8; x++) begin
      mismatches += captured.get(JV_PLANE_CB, x, y) != file_cb[(4 + y) * 24 + 8 + x];
      mismatches += captured.get(JV_PLANE_CR, x, y) != file_cr[(4 + y) * 24 + 8 + x];
    end
    check(mismatches == 0, $sformatf("picture: 10-bit capture has %0d wrong samples", mismatches));
    $display("picture: capture passed");
  endtask

  // ===============================================================================================
  // Entropy-engine sink against a record driver
  // ===============================================================================================

  logic         se_tvalid;
  logic         se_tready;
  logic [127:0] se_tdata;
  logic [3:0]   se_tuser;
  logic         se_tlast;
  logic         bits_tvalid;
  logic         bits_tready;
  logic [63:0]  bits_tdata;

  jv_se_sink u_sink (
    .clk(clk),
    .rst_n(se_rst_n),
    .s_se_tvalid(se_tvalid),
    .s_se_tready(se_tready),
    .s_se_tdata(se_tdata),
    .s_se_tuser(se_tuser),
    .s_se_tlast(se_tlast),
    .m_bits_tvalid(bits_tvalid),
    .m_bits_tready(bits_tready),
    .m_bits_tdata(bits_tdata)
  );

  jv_axis_chk #(
    .DATA_W(128),
    .USER_W(4)
  ) u_se_chk (
    .clk(clk),
    .rst_n(se_rst_n),
    .tvalid(se_tvalid),
    .tready(se_tready),
    .tdata(se_tdata),
    .tuser(se_tuser),
    .tlast(se_tlast)
  );

  jv_axis_chk #(
    .DATA_W(64),
    .USER_W(1)
  ) u_bits_chk (
    .clk(clk),
    .rst_n(se_rst_n),
    .tvalid(bits_tvalid),
    .tready(bits_tready),
    .tdata(bits_tdata),
    .tuser(1'b0),
    .tlast(1'b1)
  );

  typedef struct {
    logic [3:0] kind;
    logic [127:0] data;
    bit last;
  } record_t;

  record_t se_todo [$];
  record_t se_sent [$];
  logic [63:0] bits_expected [$];
  int packet_beats [$];
  longint unsigned se_taken = 0;
  longint unsigned stall_record_cycle = 0;
  int packets_taken = 0;
  int counts_taken = 0;
  int bits_lag_min = 1000;
  int bits_lag_max = -1;
  int se_gap = 200;
  logic se_valid_reg;
  logic bits_ready_reg;

  assign se_tvalid = se_valid_reg & se_rst_n;
  assign bits_tready = bits_ready_reg & se_rst_n;

  always @(posedge clk) begin
    if (!se_rst_n) begin
      se_valid_reg <= 1'b0;
      bits_ready_reg <= 1'b0;
    end else begin
      if (se_valid_reg && se_tready) begin
        if (se_todo[0].last && se_todo[0].kind != `JV_SE_PIC_START && se_todo[0].kind != `JV_SE_PIC_END) begin
          packets_taken++;
        end
        se_sent.push_back(se_todo.pop_front());
        if (se_taken == 30) stall_record_cycle = cycle;
        se_taken++;
      end
      if (!se_valid_reg || se_tready) begin
        if (se_todo.size() > 0 && !rng.chance(se_gap)) begin
          se_valid_reg <= 1'b1;
          se_tuser <= se_todo[0].kind;
          se_tdata <= se_todo[0].data;
          se_tlast <= se_todo[0].last;
        end else begin
          se_valid_reg <= 1'b0;
        end
      end

      // Bit counts in packet order, none before its packet ended; lag counts the packets ended since
      if (bits_tvalid && bits_ready_reg) begin
        int lag;
        if (bits_expected.size() == 0) fail($sformatf("se: unexpected bit count %h", bits_tdata));
        if (bits_tdata !== bits_expected[0]) begin
          fail($sformatf("se: bit count %h, expected %h", bits_tdata, bits_expected[0]));
        end
        void'(bits_expected.pop_front());
        if (bits_tdata[55:48] != 8'h55) begin
          lag = packets_taken - counts_taken - 1;
          if (lag < bits_lag_min) bits_lag_min = lag;
          if (lag > bits_lag_max) bits_lag_max = lag;
          counts_taken++;
        end
      end
      bits_ready_reg <= !rng.chance(150);
    end
  end

  // Queue one picture; cut_at >= 0 aborts it after cut_at full packets and two records of the next
  function automatic void queue_picture(int index, int width, int height, int cut_at, int per_record, int per_ctu);
    int columns = jv_ctu_columns(width);
    int total = columns * jv_ctu_rows(height);
    int packets = 0;
    record_t record;
    record.kind = `JV_SE_PIC_START;
    record.data = spec_pic_start(width, height, index);
    record.last = 1'b1;
    se_todo.push_back(record);
    for (int address = 0; address < total; address++) begin
      int beats = rng.range(2, 24);
      bit cut = address == cut_at;
      if (cut) beats = 2;
      record.kind = `JV_SE_CTU_START;
      record.data = spec_ctu_start(address, address % columns, address / columns, address == total - 1, index);
      record.last = 1'b0;
      se_todo.push_back(record);
      for (int beat = 1; beat < beats; beat++) begin
        record.kind = 4'(rng.range(2, 8));
        record.data = {rng.next(), rng.next(), rng.next(),
                       rng.next()};
        record.last = beat == beats - 1 && !cut;
        se_todo.push_back(record);
      end
      packets++;
      packet_beats.push_back(beats);
      if (cut) break;
      bits_expected.push_back(spec_bits(per_record * beats + per_ctu, address, index));
    end
    record.kind = `JV_SE_PIC_END;
    record.data = spec_pic_end(index, cut_at >= 0, packets);
    record.last = 1'b1;
    se_todo.push_back(record);
  endfunction

  task automatic se_bench();
    jv_se_record_t got;
    int fd;
    int lines;
    string line;
    string first_line;
    cycles(5);
    se_rst_n <= 1'b1;
    u_sink.open_log("se_records.log");
    u_sink.set_bits_rule(24, 7);
    u_sink.set_lag(3, 20000);
    u_sink.add_stall_at_record(30, 10000);

    queue_picture(8'h10, 200, 130, -1, 24, 7);
    queue_picture(8'h11, 200, 130, 3, 24, 7);
    queue_picture(8'h12, 128, 64, -1, 24, 7);
    u_sink.wait_pictures(3);
    u_sink.inject_bits(8'h55, 99, 5);
    bits_expected.push_back(spec_bits(5, 99, 8'h55));
    u_sink.wait_bits_drained();
    cycles(20);
    check(bits_expected.size() == 0, $sformatf("se: %0d bit counts missing", bits_expected.size()));
    check(bits_lag_min >= 0, "se: a bit count left before its packet ended");
    check(bits_lag_max >= 1, "se: bit counts never lagged");
    $display("se: %0d records, %0d bit counts, lag %0d to %0d packets", se_sent.size(), u_sink.bits_sent,
             bits_lag_min, bits_lag_max);

    // Records, packets and the log file
    check(u_sink.record_count == se_sent.size() && u_sink.records.size() == se_sent.size(),
          "se: record count differs");
    first_line = $sformatf("%s %0d %032h", jv_se_type_name(se_sent[0].kind), se_sent[0].last, se_sent[0].data);
    foreach (se_sent[i]) begin
      u_sink.pop_record(got);
      check(got.kind == se_sent[i].kind && got.data == se_sent[i].data && got.last == se_sent[i].last,
            $sformatf("se: record %0d differs", i));
    end
    check(u_sink.ctu_log.size() == packet_beats.size(), "se: packet count differs");
    foreach (packet_beats[i]) begin
      check(u_sink.ctu_log[i].beats == packet_beats[i],
            $sformatf("se: packet %0d has %0d beats, sent %0d", i, u_sink.ctu_log[i].beats, packet_beats[i]));
    end
    check(u_sink.ctu_log[15].complete == 0 && u_sink.picture_log[1].aborted, "se: cut packet not marked");
    check(u_sink.errors == 0, "se: sink reported framing errors");
    u_sink.close_log();
    fd = $fopen("se_records.log", "r");
    check(fd != 0, "se: log file missing");
    lines = 0;
    while ($fgets(line, fd) > 0) begin
      if (lines == 0) check(line == {first_line, "\n"}, $sformatf("se: log line '%s'", line));
      lines++;
    end
    $fclose(fd);
    check(lines == se_sent.size(), $sformatf("se: log has %0d lines", lines));
    $display("se: records, packets and log passed");
  endtask

  // Check the programmed stall: tready low for exactly 10,000 cycles after record 30. Random stalls are
  // off meanwhile, so the cycle after the stall must have tready high.
  initial begin
    int permille;
    wait (stall_record_cycle != 0);
    permille = u_sink.stall_permille;
    u_sink.stall_permille = 0;
    for (int i = 0; i < 10000; i++) begin
      @(posedge clk);
      check(!se_tready, $sformatf("se: tready high %0d cycles into the programmed stall", i));
    end
    @(posedge clk);
    check(se_tready, "se: programmed stall longer than 10,000 cycles");
    u_sink.stall_permille = permille;
    $display("se: 10,000-cycle stall passed");
  end

  // ===============================================================================================
  // Filter-engine model against a done-record driver
  // ===============================================================================================

  logic        done_tvalid;
  logic        done_tready;
  logic [63:0] done_tdata;
  logic        ref_tvalid;
  logic        ref_tready;
  logic [31:0] ref_tdata;

  jv_filter_model u_flt (
    .clk(clk),
    .rst_n(flt_rst_n),
    .s_done_tvalid(done_tvalid),
    .s_done_tready(done_tready),
    .s_done_tdata(done_tdata),
    .m_ref_tvalid(ref_tvalid),
    .m_ref_tready(ref_tready),
    .m_ref_tdata(ref_tdata)
  );

  jv_axis_chk #(
    .DATA_W(64),
    .USER_W(1)
  ) u_done_chk (
    .clk(clk),
    .rst_n(flt_rst_n),
    .tvalid(done_tvalid),
    .tready(done_tready),
    .tdata(done_tdata),
    .tuser(1'b0),
    .tlast(1'b1)
  );

  jv_axis_chk #(
    .DATA_W(32),
    .USER_W(1)
  ) u_ref_chk (
    .clk(clk),
    .rst_n(flt_rst_n),
    .tvalid(ref_tvalid),
    .tready(ref_tready),
    .tdata(ref_tdata),
    .tuser(1'b0),
    .tlast(1'b1)
  );

  typedef struct {
    logic [31:0] data;
    longint unsigned cycle;
  } report_seen_t;

  logic [63:0] done_todo [$];
  longint unsigned done_cycles [$];
  report_seen_t reports_seen [$];
  int report_events = 0;
  logic done_valid_reg;
  logic ref_ready_reg;

  assign done_tvalid = done_valid_reg & flt_rst_n;
  assign ref_tready = ref_ready_reg & flt_rst_n;

  always @(posedge clk) begin
    if (!flt_rst_n) begin
      done_valid_reg <= 1'b0;
      ref_ready_reg <= 1'b0;
    end else begin
      if (done_valid_reg && done_tready) begin
        void'(done_todo.pop_front());
        done_cycles.push_back(cycle);
      end
      if (!done_valid_reg || done_tready) begin
        if (done_todo.size() > 0 && !rng.chance(200)) begin
          done_valid_reg <= 1'b1;
          done_tdata <= done_todo[0];
        end else begin
          done_valid_reg <= 1'b0;
        end
      end
      if (ref_tvalid && ref_ready_reg) begin
        report_seen_t seen;
        seen.data = ref_tdata;
        seen.cycle = cycle;
        reports_seen.push_back(seen);
      end
      ref_ready_reg <= !rng.chance(200);
    end
  end

  always @(u_flt.report_event) report_events++;

  function automatic void queue_done(int index, int columns, int rows, int count, bit abort, int error_at);
    int total = columns * rows;
    for (int address = 0; address < count; address++) begin
      done_todo.push_back(spec_done(address, address % columns, address / columns, index, address == total - 1,
                                         1'b0, address == error_at));
    end
    if (abort) done_todo.push_back(spec_done(0, 0, 0, index, 1'b0, 1'b1, 1'b0));
  endfunction

  function automatic void expect_report(int position, int index, int row, bit last);
    logic [31:0] expected = spec_ref(index, row, last);
    check(reports_seen.size() > position, $sformatf("flt: report %0d missing", position));
    check(reports_seen[position].data == expected,
          $sformatf("flt: report %0d is %h, expected picture %0d row %0d last %0d", position,
                    reports_seen[position].data, index, row, last));
  endfunction

  task automatic wait_done_sent();
    do @(posedge clk); while (done_todo.size() != 0);
  endtask

  task automatic flt_bench();
    int base;
    cycles(5);
    flt_rst_n <= 1'b1;
    u_flt.set_picture_size(320, 150);
    u_flt.set_delay(30, 60);

    // Reports per finished row, after the delay
    queue_done(4, 5, 3, 15, 1'b0, 7);
    wait_done_sent();
    u_flt.wait_reports_drained();
    cycles(4);
    expect_report(0, 4, 0, 1'b0);
    expect_report(1, 4, 1, 1'b0);
    expect_report(2, 4, 2, 1'b1);
    for (int row = 0; row < 3; row++) begin
      check(reports_seen[row].cycle >= done_cycles[5 * row + 4] + 30,
            $sformatf("flt: row %0d reported %0d cycles after its last CTU", row,
                      reports_seen[row].cycle - done_cycles[5 * row + 4]));
    end
    check(u_flt.error_flag_count == 1, "flt: error flag not counted");
    $display("flt: row reports passed");

    // Withheld reports
    u_flt.set_withhold(1'b1);
    queue_done(5, 5, 3, 15, 1'b0, -1);
    wait_done_sent();
    cycles(300);
    check(reports_seen.size() == 3, "flt: report sent while withheld");
    u_flt.set_withhold(1'b0);
    u_flt.wait_reports_drained();
    cycles(4);
    for (int row = 0; row < 3; row++) expect_report(3 + row, 5, row, row == 2);
    $display("flt: withheld reports passed");

    // Early reports of the next picture
    u_flt.set_early_next(1'b1);
    queue_done(6, 5, 3, 15, 1'b0, -1);
    wait_done_sent();
    u_flt.wait_reports_drained();
    cycles(4);
    u_flt.set_early_next(1'b0);
    for (int row = 0; row < 3; row++) begin
      expect_report(6 + 2 * row, 6, row, row == 2);
      expect_report(7 + 2 * row, 7, row, row == 2);
    end
    $display("flt: early next-picture reports passed");

    // Abort after one and a half rows
    queue_done(8, 5, 3, 7, 1'b1, -1);
    wait_done_sent();
    cycles(300);
    check(reports_seen.size() == 13, $sformatf("flt: %0d reports after the abort", reports_seen.size()));
    expect_report(12, 8, 0, 1'b0);
    check(u_flt.abort_count == 1, "flt: abort record not counted");
    $display("flt: abort passed");

    // Without a picture size, rows finish when the next one starts
    u_flt.set_picture_size(0, 0);
    queue_done(9, 3, 2, 6, 1'b0, -1);
    wait_done_sent();
    u_flt.wait_reports_drained();
    cycles(4);
    expect_report(13, 9, 0, 1'b0);
    expect_report(14, 9, 1, 1'b1);
    base = 15;
    check(reports_seen.size() == base, "flt: extra reports");
    check(report_events == 12, $sformatf("flt: %0d report events, expected 12", report_events));
    check(u_flt.errors == 0 && u_flt.done_count == 15 * 3 + 7 + 6, "flt: model errors or lost done records");
    $display("flt: inferred rows passed");
  endtask

  // ===============================================================================================
  // Stream source against a line collector
  // ===============================================================================================

  logic        axis_tvalid;
  logic        axis_tready;
  logic [63:0] axis_tdata;
  logic [0:0]  axis_tuser;
  logic        axis_tlast;

  jv_axis_source u_src (
    .clk(clk),
    .rst_n(axis_rst_n),
    .m_axis_tvalid(axis_tvalid),
    .m_axis_tready(axis_tready),
    .m_axis_tdata(axis_tdata),
    .m_axis_tuser(axis_tuser),
    .m_axis_tlast(axis_tlast)
  );

  jv_axis_chk #(
    .DATA_W(64),
    .USER_W(1)
  ) u_axis_chk (
    .clk(clk),
    .rst_n(axis_rst_n),
    .tvalid(axis_tvalid),
    .tready(axis_tready),
    .tdata(axis_tdata),
    .tuser(axis_tuser),
    .tlast(axis_tlast)
  );

  typedef struct {
    bit start;
    int first_beat;
    int beats;
    longint unsigned valid_cycle;
    longint unsigned last_cycle;
  } line_seen_t;

  logic [63:0] collected [$];
  line_seen_t lines_seen [$];
  line_seen_t open_line;
  bit line_open;
  bit valid_open;
  logic axis_ready_reg;

  assign axis_tready = axis_ready_reg & axis_rst_n;

  always @(posedge clk) begin
    if (!axis_rst_n) begin
      axis_ready_reg <= 1'b0;
      line_open = 1'b0;
      valid_open = 1'b0;
    end else begin
      if (axis_tvalid && !valid_open) begin
        valid_open = 1'b1;
        open_line.valid_cycle = cycle;
      end
      if (axis_tvalid && axis_ready_reg) begin
        if (!line_open) begin
          line_open = 1'b1;
          open_line.start = axis_tuser[0];
          open_line.first_beat = collected.size();
          open_line.beats = 0;
        end else if (axis_tuser[0]) begin
          fail("axis: start of frame inside a line");
        end
        collected.push_back(axis_tdata);
        open_line.beats++;
        if (axis_tlast) begin
          open_line.last_cycle = cycle;
          lines_seen.push_back(open_line);
          line_open = 1'b0;
          valid_open = 1'b0;
        end
      end
      axis_ready_reg <= !rng.chance(250);
    end
  end

  // Compare collected lines first to first + count - 1 with a picture file, in stream line order
  function automatic void check_lines(int first, int count, int width, bit ten_bit, int short_line, int short_beats,
                                      int long_line, int long_beats);
    int mask = ten_bit ? 16'h3FF : 16'hFF;
    int beats = (width + 3) / 4;
    for (int line = 0; line < count; line++) begin
      line_seen_t seen = lines_seen[first + line];
      int expected_beats = line == short_line ? beats - short_beats : line == long_line ? beats + long_beats : beats;
      check(seen.start == (line == 0), $sformatf("axis: line %0d start flag %0d", line, seen.start));
      check(seen.beats == expected_beats,
            $sformatf("axis: line %0d has %0d beats, expected %0d", line, seen.beats, expected_beats));
      for (int position = 0; position < width && position < 4 * seen.beats; position++) begin
        int sample = int'(collected[seen.first_beat + position / 4][16 * (position % 4)+:16]) & mask;
        int expected;
        if (line % 3 < 2) expected = file_y[(2 * (line / 3) + line % 3) * width + position];
        else if (position % 2 == 0) expected = file_cb[(line / 3) * (width / 2) + position / 2];
        else expected = file_cr[(line / 3) * (width / 2) + position / 2];
        check(sample == expected, $sformatf("axis: line %0d sample %0d is %0d, expected %0d", line, position,
                                            sample, expected));
      end
    end
  endfunction

  task automatic wait_lines(int count);
    while (lines_seen.size() < count) @(posedge clk);
  endtask

  task automatic axis_bench();
    int first;
    int junk = 0;
    cycles(5);
    axis_rst_n <= 1'b1;
    u_src.set_blanking(2, 5, 30, 40);
    u_src.set_gap(100);

    // 8-bit picture with blanking
    u_src.send_file("axis8.yuv", 0, 42, 16, 1'b0);
    wait_lines(24);
    read_raw("axis8.yuv", 0, 42, 16, 1'b0);
    check_lines(0, 24, 42, 1'b0, -1, 0, -1, 0);
    check(lines_seen[0].valid_cycle >= 31, "axis: vertical blanking too short");
    for (int line = 1; line < 24; line++) begin
      check(lines_seen[line].valid_cycle - lines_seen[line - 1].last_cycle - 1 >= 2,
            $sformatf("axis: %0d blank cycles before line %0d",
                      lines_seen[line].valid_cycle - lines_seen[line - 1].last_cycle - 1, line));
    end
    $display("axis: 8-bit picture and blanking passed");

    // 10-bit picture with junk in the unused bits
    u_src.send_file("axis10.yuv", 0, 40, 24, 1'b1);
    wait_lines(60);
    read_raw("axis10.yuv", 0, 40, 24, 1'b1);
    check_lines(24, 36, 40, 1'b1, -1, 0, -1, 0);
    check(lines_seen[24].valid_cycle - lines_seen[23].last_cycle - 1 >= 30, "axis: blanking between pictures");
    for (int i = lines_seen[24].first_beat; i < collected.size(); i++) begin
      for (int j = 0; j < 4; j++) junk |= collected[i][16*j+10+:6];
    end
    check(junk != 0, "axis: no junk above the sample bits");
    $display("axis: 10-bit picture passed");

    // Short line, long line and early start of frame, then a clean picture
    u_src.inject_short_line(4, 2);
    u_src.inject_long_line(7, 3);
    u_src.inject_early_sof(13);
    u_src.send_file("axis8.yuv", 1, 42, 16, 1'b0);
    u_src.send_file("axis8.yuv", 0, 42, 16, 1'b0);
    wait_lines(60 + 13 + 24);
    read_raw("axis8.yuv", 1, 42, 16, 1'b0);
    check_lines(60, 13, 42, 1'b0, 4, 2, 7, 3);
    read_raw("axis8.yuv", 0, 42, 16, 1'b0);
    check_lines(73, 24, 42, 1'b0, -1, 0, -1, 0);
    $display("axis: fault injection passed");

    // Line cadence
    u_src.set_blanking(0, 0, 0, 0);
    u_src.set_gap(0);
    u_src.set_line_period(40);
    u_src.send_file("axis8.yuv", 0, 42, 16, 1'b0);
    wait_lines(97 + 24);
    for (int line = 98; line < 97 + 24; line++) begin
      check(lines_seen[line].valid_cycle - lines_seen[line - 1].valid_cycle >= 40,
            $sformatf("axis: line %0d started %0d cycles after the previous one", line,
                      lines_seen[line].valid_cycle - lines_seen[line - 1].valid_cycle));
    end
    check(u_src.period_overruns == 0, "axis: line cadence overrun");
    u_src.set_line_period(0);
    u_src.set_gap(100);
    $display("axis: line cadence passed");

    // Reset in the middle of a picture, then a clean picture
    fork
      u_src.send_file("axis8.yuv", 0, 42, 16, 1'b0);
      begin
        cycles(60);
        axis_rst_n <= 1'b0;
        cycles(3);
        axis_rst_n <= 1'b1;
      end
    join
    check(u_src.dropped && u_src.reset_drops == 1, "axis: picture not dropped by reset");
    first = lines_seen.size();
    u_src.send_file("axis8.yuv", 1, 42, 16, 1'b0);
    wait_lines(first + 24);
    read_raw("axis8.yuv", 1, 42, 16, 1'b0);
    check_lines(first, 24, 42, 1'b0, -1, 0, -1, 0);
    check(u_axis_chk.failures == 0, "axis: checker failed");
    $display("axis: reset in mid-picture passed");
  endtask

  // ===============================================================================================
  // Checkers against deliberately broken buses
  // ===============================================================================================

  logic [3:0]   bx_awid = '0;
  logic [39:0]  bx_awaddr = '0;
  logic [7:0]   bx_awlen = '0;
  logic [2:0]   bx_awsize = 3'b101;
  logic [1:0]   bx_awburst = 2'b01;
  logic         bx_awvalid = 1'b0;
  logic         bx_awready = 1'b0;
  logic         bx_wlast = 1'b0;
  logic         bx_wvalid = 1'b0;
  logic         bx_wready = 1'b0;
  logic [3:0]   bx_bid = '0;
  logic         bx_bvalid = 1'b0;
  logic         bx_bready = 1'b0;
  logic [3:0]   bx_arid = '0;
  logic [39:0]  bx_araddr = '0;
  logic [7:0]   bx_arlen = '0;
  logic [2:0]   bx_arsize = 3'b101;
  logic [1:0]   bx_arburst = 2'b01;
  logic         bx_arvalid = 1'b0;
  logic         bx_arready = 1'b0;
  logic [3:0]   bx_rid = '0;
  logic         bx_rlast = 1'b0;
  logic         bx_rvalid = 1'b0;
  logic         bx_rready = 1'b0;

  jv_axi4_chk #(
    .READY_ALWAYS(1'b1),
    .QUIET(1'b1)
  ) u_axi_bad (
    .clk(clk),
    .rst_n(bad_rst_n),
    .awid(bx_awid),
    .awaddr(bx_awaddr),
    .awlen(bx_awlen),
    .awsize(bx_awsize),
    .awburst(bx_awburst),
    .awlock(1'b0),
    .awcache(4'b0),
    .awprot(3'b0),
    .awqos(4'b0),
    .awvalid(bx_awvalid),
    .awready(bx_awready),
    .wdata('0),
    .wstrb('1),
    .wlast(bx_wlast),
    .wvalid(bx_wvalid),
    .wready(bx_wready),
    .bid(bx_bid),
    .bresp(2'b00),
    .bvalid(bx_bvalid),
    .bready(bx_bready),
    .arid(bx_arid),
    .araddr(bx_araddr),
    .arlen(bx_arlen),
    .arsize(bx_arsize),
    .arburst(bx_arburst),
    .arlock(1'b0),
    .arcache(4'b0),
    .arprot(3'b0),
    .arqos(4'b0),
    .arvalid(bx_arvalid),
    .arready(bx_arready),
    .rid(bx_rid),
    .rdata('0),
    .rresp(2'b00),
    .rlast(bx_rlast),
    .rvalid(bx_rvalid),
    .rready(bx_rready)
  );

  logic        bp_psel = 1'b0;
  logic        bp_penable = 1'b0;
  logic        bp_pwrite = 1'b0;
  logic [11:0] bp_paddr = '0;
  logic [3:0]  bp_pstrb = '0;
  logic        bp_pready = 1'b0;

  jv_apb_chk #(
    .ALWAYS_READY(1'b1),
    .QUIET(1'b1)
  ) u_apb_bad (
    .clk(clk),
    .rst_n(bad_rst_n),
    .psel(bp_psel),
    .penable(bp_penable),
    .pwrite(bp_pwrite),
    .paddr(bp_paddr),
    .pwdata(32'h0),
    .pstrb(bp_pstrb),
    .pprot(3'b0),
    .prdata(32'h0),
    .pready(bp_pready),
    .pslverr(1'b0)
  );

  logic       bs_tvalid = 1'b0;
  logic       bs_tready = 1'b0;
  logic [7:0] bs_tdata = '0;

  jv_axis_chk #(
    .DATA_W(8),
    .USER_W(1),
    .READY_ALWAYS(1'b1),
    .QUIET(1'b1)
  ) u_axis_bad (
    .clk(clk),
    .rst_n(bad_rst_n),
    .tvalid(bs_tvalid),
    .tready(bs_tready),
    .tdata(bs_tdata),
    .tuser(1'b0),
    .tlast(1'b0)
  );

  // A quiet sink and filter model on broken record streams
  logic         bse_tvalid = 1'b0;
  logic [127:0] bse_tdata = '0;
  logic [3:0]   bse_tuser = '0;
  logic         bse_tlast = 1'b0;
  logic         bse_tready;
  logic         bse_bits_tvalid;
  logic [63:0]  bse_bits_tdata;
  logic         bdone_tvalid = 1'b0;
  logic [63:0]  bdone_tdata = '0;
  logic         bdone_tready;
  logic         bref_tvalid;
  logic [31:0]  bref_tdata;

  jv_se_sink #(
    .NAME("se_bad"),
    .QUIET(1'b1)
  ) u_sink_bad (
    .clk(clk),
    .rst_n(bad_rst_n),
    .s_se_tvalid(bse_tvalid),
    .s_se_tready(bse_tready),
    .s_se_tdata(bse_tdata),
    .s_se_tuser(bse_tuser),
    .s_se_tlast(bse_tlast),
    .m_bits_tvalid(bse_bits_tvalid),
    .m_bits_tready(1'b1),
    .m_bits_tdata(bse_bits_tdata)
  );

  jv_filter_model #(
    .NAME("flt_bad"),
    .QUIET(1'b1)
  ) u_flt_bad (
    .clk(clk),
    .rst_n(bad_rst_n),
    .s_done_tvalid(bdone_tvalid),
    .s_done_tready(bdone_tready),
    .s_done_tdata(bdone_tdata),
    .m_ref_tvalid(bref_tvalid),
    .m_ref_tready(1'b1),
    .m_ref_tdata(bref_tdata)
  );

  // A quiet memory on its own bus, for its legality checks
  logic [39:0] lx_awaddr = '0;
  logic [7:0]  lx_awlen = '0;
  logic        lx_awvalid = 1'b0;
  logic        lx_awready;
  logic        lx_wlast = 1'b0;
  logic        lx_wvalid = 1'b0;
  logic        lx_wready;
  logic [39:0] lx_araddr = '0;
  logic [7:0]  lx_arlen = '0;
  logic [2:0]  lx_arsize = 3'b101;
  logic [1:0]  lx_arburst = 2'b01;
  logic [3:0]  lx_arcache = '0;
  logic        lx_arvalid = 1'b0;
  logic        lx_arready;
  logic [3:0]  lx_bid;
  logic [1:0]  lx_bresp;
  logic        lx_bvalid;
  logic [3:0]  lx_rid;
  logic [255:0] lx_rdata;
  logic [1:0]  lx_rresp;
  logic        lx_rlast;
  logic        lx_rvalid;

  jv_axi_mem #(
    .NAME("mem_legal"),
    .QUIET(1'b1)
  ) u_mem_legal (
    .clk(clk),
    .rst_n(bad_rst_n),
    .s_axi_awid(4'd2),
    .s_axi_awaddr(lx_awaddr),
    .s_axi_awlen(lx_awlen),
    .s_axi_awsize(3'b101),
    .s_axi_awburst(2'b01),
    .s_axi_awlock(1'b0),
    .s_axi_awcache(4'b0),
    .s_axi_awprot(3'b0),
    .s_axi_awqos(4'b0),
    .s_axi_awvalid(lx_awvalid),
    .s_axi_awready(lx_awready),
    .s_axi_wdata('0),
    .s_axi_wstrb('1),
    .s_axi_wlast(lx_wlast),
    .s_axi_wvalid(lx_wvalid),
    .s_axi_wready(lx_wready),
    .s_axi_bid(lx_bid),
    .s_axi_bresp(lx_bresp),
    .s_axi_bvalid(lx_bvalid),
    .s_axi_bready(1'b1),
    .s_axi_arid(4'd0),
    .s_axi_araddr(lx_araddr),
    .s_axi_arlen(lx_arlen),
    .s_axi_arsize(lx_arsize),
    .s_axi_arburst(lx_arburst),
    .s_axi_arlock(1'b0),
    .s_axi_arcache(lx_arcache),
    .s_axi_arprot(3'b0),
    .s_axi_arqos(4'b0),
    .s_axi_arvalid(lx_arvalid),
    .s_axi_arready(lx_arready),
    .s_axi_rid(lx_rid),
    .s_axi_rdata(lx_rdata),
    .s_axi_rresp(lx_rresp),
    .s_axi_rlast(lx_rlast),
    .s_axi_rvalid(lx_rvalid),
    .s_axi_rready(1'b1)
  );

  // Let a fault settle for a few cycles and require the named counter to rise
  `define EXPECT_FIRE(label, counter, previous) \
    begin \
      cycles(3); \
      check((counter) > (previous), {"checker: ", label, " did not fire"}); \
      $display("checker: %s fired", label); \
    end

  task automatic axi_faults();
    int previous;

    // Valid dropped, then payload changed, before ready
    previous = u_axi_bad.fail_aw_hold;
    @(posedge clk) bx_awvalid <= 1'b1;
    @(posedge clk) bx_awvalid <= 1'b0;
    `EXPECT_FIRE("AW valid dropped", u_axi_bad.fail_aw_hold, previous)
    previous = u_axi_bad.fail_aw_hold;
    @(posedge clk) bx_awvalid <= 1'b1;
    @(posedge clk) bx_awaddr <= 40'h40;
    @(posedge clk) begin
      bx_awready <= 1'b1;
    end
    @(posedge clk) begin
      bx_awvalid <= 1'b0;
      bx_awready <= 1'b0;
      bx_wvalid <= 1'b1;
      bx_wready <= 1'b1;
      bx_wlast <= 1'b1;
    end
    @(posedge clk) begin
      bx_wvalid <= 1'b0;
      bx_wlast <= 1'b0;
    end
    `EXPECT_FIRE("AW address changed", u_axi_bad.fail_aw_hold, previous)

    // Burst legality
    previous = u_axi_bad.fail_ar_legal;
    @(posedge clk) begin
      bx_arvalid <= 1'b1;
      bx_arready <= 1'b1;
      bx_arsize <= 3'b100;
    end
    @(posedge clk) begin
      bx_arsize <= 3'b101;
      bx_araddr <= 40'hFE0;
      bx_arlen <= 8'd1;
    end
    @(posedge clk) begin
      bx_arvalid <= 1'b0;
      bx_arready <= 1'b0;
      bx_araddr <= '0;
    end
    `EXPECT_FIRE("AR size and 4 KB crossing", u_axi_bad.fail_ar_legal, previous)
    check(u_axi_bad.fail_ar_legal - previous == 2, "checker: AR legality missed one of two bursts");
    // Answer the two accepted reads (one and two beats) legally
    @(posedge clk) begin
      bx_rvalid <= 1'b1;
      bx_rready <= 1'b1;
      bx_rlast <= 1'b1;
    end
    @(posedge clk) bx_rlast <= 1'b0;
    @(posedge clk) bx_rlast <= 1'b1;
    @(posedge clk) begin
      bx_rvalid <= 1'b0;
      bx_rlast <= 1'b0;
    end
    cycles(2);
    check(u_axi_bad.fail_r_count == 0 && u_axi_bad.fail_r_orphan == 0, "checker: false alarm on legal reads");
    previous = u_axi_bad.fail_aw_legal;
    @(posedge clk) begin
      bx_awvalid <= 1'b1;
      bx_awready <= 1'b1;
      bx_awlen <= 8'd16;
    end
    @(posedge clk) begin
      bx_awvalid <= 1'b0;
      bx_awready <= 1'b0;
      bx_awlen <= 8'd1;
    end
    `EXPECT_FIRE("AW of 17 beats", u_axi_bad.fail_aw_legal, previous)

    // The AW above takes 17 beats; WLAST on the first is wrong
    previous = u_axi_bad.fail_w_count;
    @(posedge clk) begin
      bx_wvalid <= 1'b1;
      bx_wready <= 1'b1;
      bx_wlast <= 1'b1;
    end
    @(posedge clk) begin
      bx_wvalid <= 1'b0;
      bx_wlast <= 1'b0;
    end
    `EXPECT_FIRE("early WLAST", u_axi_bad.fail_w_count, previous)

    // Responses without requests
    previous = u_axi_bad.fail_b_orphan;
    @(posedge clk) begin
      bx_bvalid <= 1'b1;
      bx_bready <= 1'b1;
      bx_bid <= 4'd7;
    end
    @(posedge clk) bx_bvalid <= 1'b0;
    `EXPECT_FIRE("B without a write", u_axi_bad.fail_b_orphan, previous)
    previous = u_axi_bad.fail_r_orphan;
    @(posedge clk) begin
      bx_rvalid <= 1'b1;
      bx_rready <= 1'b1;
      bx_rid <= 4'd5;
      bx_rlast <= 1'b1;
    end
    @(posedge clk) bx_rvalid <= 1'b0;
    `EXPECT_FIRE("R without a read", u_axi_bad.fail_r_orphan, previous)

    // RLAST on the first beat of a two-beat read
    previous = u_axi_bad.fail_r_count;
    @(posedge clk) begin
      bx_arvalid <= 1'b1;
      bx_arready <= 1'b1;
      bx_arid <= 4'd5;
      bx_arlen <= 8'd1;
    end
    @(posedge clk) begin
      bx_arvalid <= 1'b0;
      bx_rvalid <= 1'b1;
      bx_rlast <= 1'b1;
    end
    @(posedge clk) bx_rvalid <= 1'b0;
    `EXPECT_FIRE("early RLAST", u_axi_bad.fail_r_count, previous)

    // Read data not taken, then dropped; other channels dropped before ready
    previous = u_axi_bad.fail_ready;
    @(posedge clk) begin
      bx_rready <= 1'b0;
      bx_rvalid <= 1'b1;
      bx_rid <= 4'd9;
    end
    @(posedge clk) bx_rvalid <= 1'b0;
    `EXPECT_FIRE("RREADY low under RVALID", u_axi_bad.fail_ready, previous)
    check(u_axi_bad.fail_r_hold > 0, "checker: R valid dropped did not fire");
    previous = u_axi_bad.fail_w_hold;
    @(posedge clk) begin
      bx_wready <= 1'b0;
      bx_wvalid <= 1'b1;
    end
    @(posedge clk) bx_wvalid <= 1'b0;
    `EXPECT_FIRE("W valid dropped", u_axi_bad.fail_w_hold, previous)
    previous = u_axi_bad.fail_ar_hold;
    @(posedge clk) begin
      bx_arready <= 1'b0;
      bx_arvalid <= 1'b1;
    end
    @(posedge clk) bx_arvalid <= 1'b0;
    `EXPECT_FIRE("AR valid dropped", u_axi_bad.fail_ar_hold, previous)
    previous = u_axi_bad.fail_b_hold;
    @(posedge clk) begin
      bx_bready <= 1'b0;
      bx_bvalid <= 1'b1;
    end
    @(posedge clk) bx_bvalid <= 1'b0;
    `EXPECT_FIRE("B valid dropped", u_axi_bad.fail_b_hold, previous)

    // Valid during reset
    previous = u_axi_bad.fail_reset;
    @(posedge clk) begin
      bad_rst_n <= 1'b0;
      bx_arvalid <= 1'b1;
    end
    @(posedge clk) bx_arvalid <= 1'b0;
    @(posedge clk) bad_rst_n <= 1'b1;
    `EXPECT_FIRE("AR valid in reset", u_axi_bad.fail_reset, previous)
  endtask

  task automatic apb_faults();
    int previous;
    previous = u_apb_bad.fail_enable;
    @(posedge clk) bp_penable <= 1'b1;
    @(posedge clk) bp_penable <= 1'b0;
    `EXPECT_FIRE("PENABLE without PSEL", u_apb_bad.fail_enable, previous)
    previous = u_apb_bad.fail_setup;
    @(posedge clk) bp_psel <= 1'b1;
    @(posedge clk) bp_psel <= 1'b0;
    `EXPECT_FIRE("setup without access", u_apb_bad.fail_setup, previous)
    previous = u_apb_bad.fail_entry;
    @(posedge clk) begin
      bp_psel <= 1'b1;
      bp_penable <= 1'b1;
      bp_pready <= 1'b1;
    end
    @(posedge clk) begin
      bp_psel <= 1'b0;
      bp_penable <= 1'b0;
    end
    `EXPECT_FIRE("access without setup", u_apb_bad.fail_entry, previous)

    // Wait state with a changed address, then dropped
    previous = u_apb_bad.fail_stable;
    @(posedge clk) begin
      bp_psel <= 1'b1;
      bp_pready <= 1'b0;
    end
    @(posedge clk) bp_penable <= 1'b1;
    @(posedge clk) bp_paddr <= 12'h10;
    @(posedge clk) begin
      bp_psel <= 1'b0;
      bp_penable <= 1'b0;
    end
    `EXPECT_FIRE("address changed in a wait state", u_apb_bad.fail_stable, previous)
    check(u_apb_bad.fail_hold > 0 && u_apb_bad.fail_ready > 0, "checker: APB wait-state drop did not fire");

    // PENABLE left high after a transfer
    previous = u_apb_bad.fail_end;
    @(posedge clk) begin
      bp_psel <= 1'b1;
      bp_pready <= 1'b1;
    end
    @(posedge clk) bp_penable <= 1'b1;
    @(posedge clk);
    @(posedge clk) begin
      bp_psel <= 1'b0;
      bp_penable <= 1'b0;
    end
    `EXPECT_FIRE("PENABLE after transfer", u_apb_bad.fail_end, previous)

    // Read with strobes
    previous = u_apb_bad.fail_read_strobe;
    @(posedge clk) begin
      bp_psel <= 1'b1;
      bp_pstrb <= 4'hF;
    end
    @(posedge clk) bp_penable <= 1'b1;
    @(posedge clk) begin
      bp_psel <= 1'b0;
      bp_penable <= 1'b0;
      bp_pstrb <= 4'h0;
    end
    `EXPECT_FIRE("read with PSTRB", u_apb_bad.fail_read_strobe, previous)

    // PSEL during reset
    previous = u_apb_bad.fail_reset;
    @(posedge clk) begin
      bad_rst_n <= 1'b0;
      bp_pready <= 1'b0;
      bp_psel <= 1'b1;
    end
    @(posedge clk) bp_psel <= 1'b0;
    @(posedge clk) bad_rst_n <= 1'b1;
    `EXPECT_FIRE("PSEL in reset", u_apb_bad.fail_reset, previous)
  endtask

  task automatic axis_faults();
    int previous;
    previous = u_axis_bad.fail_hold;
    @(posedge clk) bs_tvalid <= 1'b1;
    @(posedge clk) bs_tdata <= 8'h5A;
    @(posedge clk) bs_tvalid <= 1'b0;
    `EXPECT_FIRE("TDATA changed and TVALID dropped", u_axis_bad.fail_hold, previous)
    check(u_axis_bad.fail_hold - previous == 2, "checker: stream hold missed a fault");
    check(u_axis_bad.fail_ready > 0, "checker: TREADY low under TVALID did not fire");
    previous = u_axis_bad.fail_reset;
    @(posedge clk) begin
      bad_rst_n <= 1'b0;
      bs_tready <= 1'b1;
    end
    @(posedge clk) bs_tready <= 1'b0;
    @(posedge clk) bad_rst_n <= 1'b1;
    `EXPECT_FIRE("TREADY in reset", u_axis_bad.fail_reset, previous)
  endtask

  task automatic send_bad_record(logic [3:0] kind, logic [127:0] data, bit last);
    @(posedge clk) begin
      bse_tvalid <= 1'b1;
      bse_tuser <= kind;
      bse_tdata <= data;
      bse_tlast <= last;
    end
    do @(posedge clk); while (!bse_tready);
    bse_tvalid <= 1'b0;
  endtask

  task automatic send_bad_done(logic [63:0] data);
    @(posedge clk) begin
      bdone_tvalid <= 1'b1;
      bdone_tdata <= data;
    end
    do @(posedge clk); while (!bdone_tready);
    bdone_tvalid <= 1'b0;
  endtask

  task automatic model_faults();
    int previous;

    // Sink framing: a record outside a picture, a wrong CTU address, a wrong packet count
    previous = u_sink_bad.errors;
    send_bad_record(`JV_SE_CG_LOW, '0, 1'b1);
    cycles(2);
    check(u_sink_bad.errors == previous + 1, "checker: sink missed a record outside a picture");
    send_bad_record(`JV_SE_PIC_START, spec_pic_start(128, 64, 3), 1'b1);
    send_bad_record(`JV_SE_CTU_START, spec_ctu_start(1, 1, 0, 1'b1, 3), 1'b0);
    send_bad_record(`JV_SE_CQT, '0, 1'b1);
    cycles(2);
    check(u_sink_bad.errors == previous + 2, "checker: sink missed a CTU out of order");
    send_bad_record(`JV_SE_PIC_END, spec_pic_end(3, 1'b0, 5), 1'b1);
    cycles(2);
    check(u_sink_bad.errors == previous + 3, "checker: sink missed a wrong packet count");
    $display("checker: sink framing checks fired");

    // Filter model: CTU skipped, picture started early, abort record with an address
    u_flt_bad.set_picture_size(192, 64);
    previous = u_flt_bad.errors;
    send_bad_done(spec_done(0, 0, 0, 1, 1'b0, 1'b0, 1'b0));
    send_bad_done(spec_done(2, 2, 0, 1, 1'b1, 1'b0, 1'b0));
    cycles(2);
    check(u_flt_bad.errors == previous + 1, "checker: filter model missed a skipped CTU");
    send_bad_done(spec_done(0, 0, 0, 2, 1'b0, 1'b0, 1'b0));
    send_bad_done(spec_done(0, 0, 0, 3, 1'b0, 1'b0, 1'b0));
    cycles(2);
    check(u_flt_bad.errors == previous + 2, "checker: filter model missed an early picture");
    send_bad_done(spec_done(4, 0, 0, 3, 1'b0, 1'b1, 1'b0));
    cycles(2);
    check(u_flt_bad.errors >= previous + 3, "checker: filter model missed an abort record with an address");
    $display("checker: filter model order checks fired");
  endtask

  task automatic memory_faults();
    int previous;
    int expected;

    // One illegal attribute per read burst
    expected = u_mem_legal.legal_errors;
    for (int fault = 0; fault < 5; fault++) begin
      @(posedge clk) begin
        lx_arvalid <= 1'b1;
        lx_araddr <= 40'h1000;
        lx_arlen <= 8'd0;
        lx_arsize <= 3'b101;
        lx_arburst <= 2'b01;
        lx_arcache <= 4'd0;
        case (fault)
          0: lx_arsize <= 3'b011;
          1: lx_arburst <= 2'b00;
          2: lx_arlen <= 8'd16;
          3: lx_araddr <= 40'h1010;
          default: begin
            lx_araddr <= 40'h1FE0;
            lx_arlen <= 8'd1;
          end
        endcase
      end
      do @(posedge clk); while (!lx_arready);
      lx_arvalid <= 1'b0;
      expected++;
      cycles(2);
      check(u_mem_legal.legal_errors == expected, $sformatf("checker: memory missed read fault %0d", fault));
    end
    @(posedge clk) begin
      lx_arvalid <= 1'b1;
      lx_araddr <= 40'h2000;
      lx_arlen <= 8'd0;
      lx_arsize <= 3'b101;
      lx_arburst <= 2'b01;
      lx_arcache <= 4'd3;
    end
    do @(posedge clk); while (!lx_arready);
    lx_arvalid <= 1'b0;
    cycles(2);
    check(u_mem_legal.legal_errors == expected + 1, "checker: memory missed nonzero AxCACHE");

    // A three-beat write with WLAST on the second beat
    previous = u_mem_legal.legal_errors;
    @(posedge clk) begin
      lx_awvalid <= 1'b1;
      lx_awaddr <= 40'h3000;
      lx_awlen <= 8'd2;
    end
    do @(posedge clk); while (!lx_awready);
    lx_awvalid <= 1'b0;
    for (int beat = 0; beat < 2; beat++) begin
      lx_wvalid <= 1'b1;
      lx_wlast <= beat == 1;
      do @(posedge clk); while (!lx_wready);
    end
    lx_wvalid <= 1'b0;
    lx_wlast <= 1'b0;
    cycles(3);
    check(u_mem_legal.legal_errors == previous + 1, "checker: memory missed an early WLAST");
    $display("checker: memory legality checks fired");
  endtask

  // Compare the package record helpers with the layouts typed here
  function automatic void package_records();
    for (int i = 0; i < 200; i++) begin
      int address = rng.range(0, 8159);
      int column = rng.range(0, 63);
      int row = rng.range(0, 63);
      int index = rng.range(0, 255);
      int unsigned count = rng.next();
      bit [2:0] flags = 3'(rng.next());
      logic [127:0] data;
      check(jv_pic_start_record(column * 64, row * 64, index, 1'b0, 1'b0) == spec_pic_start(column * 64, row * 64, index),
            "pkg: PIC_START builder");
      data = spec_ctu_start(address, column, row, flags[0], index);
      check(jv_ctu_start_record(address, column, row, flags[0], index) == data, "pkg: CTU_START builder");
      check(jv_ctu_start_address(data) == address && jv_ctu_start_column(data) == column &&
            jv_ctu_start_row(data) == row && jv_ctu_start_last(data) == flags[0] && jv_ctu_start_index(data) == index,
            "pkg: CTU_START fields");
      data = spec_pic_end(index, flags[1], address);
      check(jv_pic_end_record(index, flags[1], address) == data && jv_pic_end_index(data) == index &&
            jv_pic_end_abort(data) == flags[1] && jv_pic_end_packets(data) == address, "pkg: PIC_END");
      check(jv_bits_record(count, address, index) == spec_bits(count, address, index), "pkg: bit count builder");
      check(jv_done_record(address, column, row, index, flags[0], flags[1], flags[2]) ==
            spec_done(address, column, row, index, flags[0], flags[1], flags[2]), "pkg: done builder");
      check(jv_ref_record(index, row, flags[0]) == spec_ref(index, row, flags[0]), "pkg: reference builder");
    end
    $display("pkg: record helpers passed");
  endfunction

  task automatic checker_bench();
    package_records();
    cycles(4);
    bad_rst_n <= 1'b1;
    cycles(4);
    check(u_axi_bad.failures == 0 && u_apb_bad.failures == 0 && u_axis_bad.failures == 0,
          "checker: failure on an idle bus");
    axi_faults();
    apb_faults();
    axis_faults();
    model_faults();
    memory_faults();
  endtask

  // ===============================================================================================
  // Sequence
  // ===============================================================================================

  initial begin
    foreach (bench_done[i]) bench_done[i] = 1'b0;
    rng = new("tb");
    model_rng = new("tb_model");
    $display("bfm_selftest: random stream state %h", rng.state);
    fork
      begin
        apb_bench();
        bench_done[0] = 1'b1;
      end
      begin
        axi_bench();
        bench_done[1] = 1'b1;
      end
      begin
        se_bench();
        bench_done[2] = 1'b1;
      end
      begin
        flt_bench();
        bench_done[3] = 1'b1;
      end
      begin
        axis_bench();
        bench_done[4] = 1'b1;
      end
      begin
        checker_bench();
        bench_done[5] = 1'b1;
      end
    join
    foreach (bench_done[i]) check(bench_done[i], $sformatf("bench %0d did not finish", i));
    check(u_axi_chk.failures + u_apb_chk.failures + u_se_chk.failures + u_bits_chk.failures + u_done_chk.failures +
          u_ref_chk.failures + u_axis_chk.failures == 0, "a checker on a clean bus failed");
    check(u_mem.legal_errors == 0 && u_sink.errors == 0 && u_flt.errors == 0, "a model reported an error");
    $display("bfm_selftest: finished at cycle %0d", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
