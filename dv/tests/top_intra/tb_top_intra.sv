// Frame build end-to-end test on I pictures
`include "jv_defs.vh"

module tb_top_intra;
  import jv_tb_pkg::*;

  localparam int STAGE_FILL = 64;

  // The stream build's LOAD figure is a bound, because a full CTU loads in 223 cycles of its 224
`ifdef JV_TOP_STREAM
  localparam bit STREAM_BUILD = 1'b1;
`else
  localparam bit STREAM_BUILD = 1'b0;
`endif

  localparam int POLL_CYCLES = 400;
  localparam longint unsigned PICTURE_BASE = 64'h12_0000_0000;
  localparam longint unsigned PICTURE_STEP = 64'h100_0000;
  localparam longint unsigned PLANE_STEP = 64'h10_0000;
  localparam byte unsigned FILL = 8'hA5;

  // Set when this test is the one that runs, so that its monitors stay quiet otherwise
  bit active = 1'b0;

  function automatic void fail(string text);
    env.fail(text);
  endfunction

  function automatic void expect_equal(string what, longint seen, longint expected);
    env.checks++;
    if (seen != expected) fail($sformatf("%s is %0d (%h), expected %0d (%h)", what, seen, seen, expected, expected));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Expected outputs of each picture, from the reference model
  // ---------------------------------------------------------------------------------------------

  class picture_c extends jv_picture_track;
    int frame;
    int width;
    int height;
    bit rate_control;
    string source;
    jv_frame_cmd_t cmd;
    jv_picture recon;
    byte unsigned side [$];
    longint unsigned md_passes_last;
    int stage_last [5];
    int stage_max [5];
    int beats_max;
    bit interrupted;
  endclass

  picture_c pictures [$];

  string scenario;
  int width;
  int height;
  bit ten_bit;
  int slice_qp;
  int budget;
  bit check_packet_time;

  // Read "name value" lines of a summary file
  function automatic void read_summary(picture_c picture, string path);
    int fd;
    string name;
    string value;
    bit seen [string];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(fd, "%s %s\n", name, value) == 2) begin
      seen[name] = 1'b1;
      if (name == "md_passes_last") picture.md_passes_last = value.atohex();
      else if (name == "beats_max") picture.beats_max = value.atoi();
      for (int stage = 0; stage < 5; stage++) begin
        if (name == {env.stage_name(stage), "_last"}) picture.stage_last[stage] = value.atoi();
        if (name == {env.stage_name(stage), "_max"}) picture.stage_max[stage] = value.atoi();
      end
    end
    $fclose(fd);
    if (!seen.exists("md_passes_last") || !seen.exists("recon_max") || !seen.exists("load_last")) begin
      fail($sformatf("%s lacks a figure", path));
    end
  endfunction

  function automatic void read_side(picture_c picture, string path);
    int fd;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(fd, "%h\n", value) == 1) picture.side.push_back(byte'(value));
    $fclose(fd);
    if (picture.side.size() != 128 * picture.ctus) fail($sformatf("%s holds %0d bytes", path, picture.side.size()));
  endfunction

  // Place each picture's buffers in their own 16 MB, with strides one burst wider than the picture
  function automatic jv_frame_cmd_t command_for(picture_c picture);
    jv_frame_cmd_t cmd = '{default: 0};
    longint unsigned base = PICTURE_BASE + PICTURE_STEP * longint'(picture.number);
    int stride = jv_min_stride(picture.width, ten_bit) + 32;
    cmd.width = picture.width;
    cmd.height = picture.height;
    cmd.ten_bit = ten_bit;
    cmd.qp = slice_qp;
    cmd.rate_control = picture.rate_control;
    cmd.bits = 32'(jv_plusarg_int("pic_bits", 1_000_000));
    cmd.src_luma = base;
    cmd.src_chroma = base + PLANE_STEP;
    cmd.ref_luma = base + 2 * PLANE_STEP;
    cmd.ref_chroma = base + 3 * PLANE_STEP;
    cmd.rec_luma = base + 4 * PLANE_STEP;
    cmd.rec_chroma = base + 5 * PLANE_STEP;
    cmd.side = base + 6 * PLANE_STEP;
    cmd.src_luma_stride = stride;
    cmd.src_chroma_stride = stride;
    cmd.ref_luma_stride = stride;
    cmd.ref_chroma_stride = stride;
    cmd.rec_luma_stride = stride;
    cmd.rec_chroma_stride = stride;
    return cmd;
  endfunction

  function automatic void read_plan();
    int fd;
    string word;
    int count;
    fd = $fopen("plan.txt", "r");
    if (fd == 0) begin
      fail("cannot open plan.txt, which gen.py writes");
      return;
    end
    if ($fscanf(fd, "%s %d\n", word, count) != 2 || word != "pictures") fail("plan.txt starts badly");
    for (int i = 0; i < count; i++) begin
      picture_c picture = new();
      int number;
      int found;
      int fields = scenario == "index_wrap" ? 9 : 6;
      int controlled;

      // The plan of index_wrap also gives each picture's size and rate control
      picture.width = width;
      picture.height = height;
      picture.rate_control = jv_plusarg_int("rate_control", 0) != 0;
      picture.source = "source.yuv";
      if (scenario == "index_wrap") begin
        found = $fscanf(fd, "%s %d %d %d %d %d %d %d %d\n", word, number, picture.frame, picture.index, picture.ctus,
                        picture.records, picture.width, picture.height, controlled);
        picture.rate_control = controlled != 0;
        picture.source = $sformatf("pic%0d_source.yuv", i);
      end else begin
        found = $fscanf(fd, "%s %d %d %d %d %d\n", word, number, picture.frame, picture.index, picture.ctus,
                        picture.records);
      end
      if (found != fields || word != "picture" || number != i) begin
        fail($sformatf("plan.txt line %0d unreadable", i + 2));
        break;
      end
      picture.number = i;
      picture.cmd = command_for(picture);
      picture.recon = new(picture.width, picture.height, ten_bit);
      if (!picture.recon.read_file($sformatf("pic%0d_recon.yuv", i), 0)) fail("expected reconstruction missing");
      env.track_picture(picture);
      env.read_records(picture, $sformatf("pic%0d_records.txt", i));
      env.read_done(picture, $sformatf("pic%0d_done.hex", i));
      read_side(picture, $sformatf("pic%0d_side.hex", i));
      read_summary(picture, $sformatf("pic%0d_summary.txt", i));
      if (picture.ctus != jv_ctu_columns(picture.width) * jv_ctu_rows(picture.height)) begin
        fail($sformatf("picture %0d has %0d CTUs, expected %0d", i, picture.ctus,
                       jv_ctu_columns(picture.width) * jv_ctu_rows(picture.height)));
      end
      pictures.push_back(picture);
    end
    $fclose(fd);
  endfunction

  // Put the source frame in memory and fill the output buffers with a pattern that no write leaves
  function automatic void load_picture(picture_c picture);
    jv_frame_cmd_t cmd = picture.cmd;
    int bytes = jv_bytes_per_sample(ten_bit);
    int frame = picture.source == "source.yuv" ? picture.frame : 0;
    if (!env.mem.load_picture_file(picture.source, frame, picture.width, picture.height, ten_bit, cmd.src_luma,
                                   cmd.src_chroma, cmd.src_luma_stride, cmd.src_chroma_stride)) begin
      fail($sformatf("cannot load frame %0d of %s", frame, picture.source));
    end
    env.mem.fill(cmd.rec_luma, longint'(cmd.rec_luma_stride) * (picture.height + 1), FILL);
    env.mem.fill(cmd.rec_chroma, longint'(cmd.rec_chroma_stride) * (picture.height / 2 + 1), FILL);
    env.mem.fill(cmd.side, 128 * (picture.ctus + 1), FILL);
    env.flt.set_picture_size_for(picture.index, picture.width, picture.height);
    if (picture.width * bytes + 32 > int'(PLANE_STEP / longint'(picture.height + 1))) begin
      fail("picture too large for the buffer plan");
    end
  endfunction

  // Report progress, which also tells where a hang stopped
  always @(posedge env.clk) begin
    if (active && env.cycle != 0 && env.cycle % 20_000 == 0) begin
      $display("[%0d] progress: %0d of %0d records, %0d of %0d done records, %0d read and %0d write bursts, %0d reads in flight",
               env.cycle, env.record_position, env.expected_records.size(), env.done_position, env.expected_done.size(), env.read_bursts,
               env.write_bursts, env.reads_outstanding);
    end
  end

  function automatic byte unsigned mem_byte(longint unsigned addr);
    return env.mem.read_byte(addr);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register helpers
  // ---------------------------------------------------------------------------------------------

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    env.apb_do(1'b0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr) fail($sformatf("read of %h answered PSLVERR", addr));
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    bit slverr;
    logic [31:0] unused;
    env.apb_do(1'b1, addr, data, 4'hF, unused, slverr);
    if (slverr) fail($sformatf("write of %h to %h answered PSLVERR", data, addr));
  endtask

  task automatic expect_reg(input string what, input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    read_reg(addr, data);
    env.checks++;
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf("%s reads %h, expected %h under mask %h", what, data, expected, mask));
    end
  endtask

  task automatic program_block();
    write_reg(`JV_REG_IRQ_ENABLE, 32'h7);
    write_reg(`JV_REG_MD_BUDGET, budget);
    write_reg(`JV_REG_CTRL, 32'h2);
  endtask

  task automatic push_picture(picture_c picture);
    jv_frame_cmd_t cmd = picture.cmd;
    logic [11:0] addresses [$];
    logic [31:0] values [$];
    logic [31:0] unused;
    bit slverr;

    // Write the frame registers, then push
    addresses = '{`JV_REG_PIC_SIZE, `JV_REG_PIC_CTRL, `JV_REG_PIC_QP, `JV_REG_PIC_BITS, `JV_REG_SRC_LUMA_LO,
                  `JV_REG_SRC_LUMA_HI, `JV_REG_SRC_CHROMA_LO, `JV_REG_SRC_CHROMA_HI, `JV_REG_REF_LUMA_LO,
                  `JV_REG_REF_LUMA_HI, `JV_REG_REF_CHROMA_LO, `JV_REG_REF_CHROMA_HI, `JV_REG_REC_LUMA_LO,
                  `JV_REG_REC_LUMA_HI, `JV_REG_REC_CHROMA_LO, `JV_REG_REC_CHROMA_HI, `JV_REG_SIDE_LO,
                  `JV_REG_SIDE_HI, `JV_REG_SRC_STRIDE, `JV_REG_REF_STRIDE, `JV_REG_REC_STRIDE};
    values = '{jv_pic_size_word(cmd), jv_pic_ctrl_word(cmd), {25'b0, cmd.qp[6:0]}, cmd.bits, cmd.src_luma[31:0],
               {24'b0, cmd.src_luma[39:32]}, cmd.src_chroma[31:0], {24'b0, cmd.src_chroma[39:32]},
               cmd.ref_luma[31:0], {24'b0, cmd.ref_luma[39:32]}, cmd.ref_chroma[31:0],
               {24'b0, cmd.ref_chroma[39:32]}, cmd.rec_luma[31:0], {24'b0, cmd.rec_luma[39:32]},
               cmd.rec_chroma[31:0], {24'b0, cmd.rec_chroma[39:32]}, cmd.side[31:0], {24'b0, cmd.side[39:32]},
               jv_stride_word(cmd.src_luma_stride, cmd.src_chroma_stride),
               jv_stride_word(cmd.ref_luma_stride, cmd.ref_chroma_stride),
               jv_stride_word(cmd.rec_luma_stride, cmd.rec_chroma_stride)};
    foreach (addresses[i]) write_reg(addresses[i], values[i]);
    env.apb_do(1'b1, `JV_REG_CMD, 32'h1, 4'hF, unused, slverr);
    env.checks++;
    if (slverr) fail($sformatf("push of picture %0d answered PSLVERR", picture.number));
    else $display("[%0d] picture %0d pushed (frame %0d, index %0d)", env.cycle, picture.number, picture.frame,
                  picture.index);
  endtask

  // Wait until the picture's records, done records and completion count are all in
  task automatic wait_picture(picture_c picture, int pictures_done);
    logic [31:0] count;
    env.section = $sformatf("picture %0d", picture.number);
    forever begin
      repeat (POLL_CYCLES) @(posedge env.clk);
      if (env.record_position >= env.picture_end(picture.number) && env.done_position >= picture.done_start + picture.ctus) begin
        read_reg(`JV_REG_PIC_DONE_COUNT, count);
        if (count >= pictures_done) break;
      end
    end
    $display("[%0d] picture %0d complete: %0d records, %0d done records", env.cycle, picture.number, picture.records,
             picture.ctus);
  endtask

  task automatic wait_abort_done();
    logic [31:0] value;
    longint unsigned start = env.cycle;
    forever begin
      read_reg(`JV_REG_IRQ_STATUS, value);
      if (value[`JV_IRQ_ABORT_DONE]) break;
      if (env.cycle - start > 200_000) begin
        fail("ABORT_DONE not raised within 200000 cycles");
        break;
      end
      repeat (16) @(posedge env.clk);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------------------------

  // Busy cycles against the schedule table: LOAD and SEARCH exact plus fill and drain, DECIDE and RECON as bounds
  task automatic check_stages(int worst [5], int last [5], bit exact_max);
    logic [31:0] value;
    string line = "stage busy cycles (last/max):";
    for (int stage = 0; stage < 5; stage++) begin
      int seen_last;
      int seen_max;
      read_reg(`JV_REG_STAGE_LAST0 + 12'(4 * stage), value);
      seen_last = int'(value[15:0]);
      read_reg(`JV_REG_STAGE_MAX0 + 12'(4 * stage), value);
      seen_max = int'(value[15:0]);
      line = {line, $sformatf(" %s %0d/%0d", env.stage_name(stage), seen_last, seen_max)};
      env.checks += 2;
      if (seen_max > `JV_STAGE_BOUND) fail($sformatf("STAGE_MAX%0d is %0d, above %0d", stage, seen_max,
                                                     `JV_STAGE_BOUND));
      if (stage == `JV_STAGE_DECIDE || stage == `JV_STAGE_RECON || (STREAM_BUILD && stage == `JV_STAGE_LOAD)) begin
        if (seen_last > last[stage] + STAGE_FILL || seen_last == 0) begin
          fail($sformatf("STAGE_LAST%0d (%s) %0d outside 1..%0d", stage, env.stage_name(stage), seen_last,
                         last[stage] + STAGE_FILL));
        end
        if (seen_max > worst[stage] + STAGE_FILL || seen_max == 0) begin
          fail($sformatf("STAGE_MAX%0d (%s) %0d outside 1..%0d", stage, env.stage_name(stage), seen_max,
                         worst[stage] + STAGE_FILL));
        end
      end else begin
        if (seen_last < last[stage] || seen_last > last[stage] + STAGE_FILL) begin
          fail($sformatf("STAGE_LAST%0d (%s) is %0d, the schedule gives %0d plus at most %0d", stage, env.stage_name(stage),
                         seen_last, last[stage], STAGE_FILL));
        end
        if (exact_max && (seen_max < worst[stage] || seen_max > worst[stage] + STAGE_FILL)) begin
          fail($sformatf("STAGE_MAX%0d (%s) is %0d, the schedule gives %0d plus at most %0d", stage, env.stage_name(stage),
                         seen_max, worst[stage], STAGE_FILL));
        end
      end
    end
    $display("%s", line);
  endtask

  task automatic check_completion(picture_c last, int pictures_done, logic [4:0] err_cause);
    logic [31:0] value;
    int worst [5];
    env.section = "registers";
    foreach (worst[stage]) worst[stage] = 0;
    foreach (pictures[i]) begin
      if (!pictures[i].interrupted && !pictures[i].aborted) begin
        for (int stage = 0; stage < 5; stage++) begin
          if (pictures[i].stage_max[stage] > worst[stage]) worst[stage] = pictures[i].stage_max[stage];
        end
      end
    end
    check_stages(worst, last.stage_last, scenario != "abort" && scenario != "abort_counts");
    read_reg(`JV_REG_MD_PASSES, value);
    $display("MD_PASSES %h: pass 1 %0d, pass 2 %0d, pass 3 %0d (model %h)", value, value[9:0], value[19:10],
             value[29:20], last.md_passes_last);
    expect_equal("MD_PASSES", value, last.md_passes_last);
    expect_reg("PIC_DONE_COUNT", `JV_REG_PIC_DONE_COUNT, pictures_done);
    expect_reg("STATUS (idle, reference valid, queue empty, last index)", `JV_REG_STATUS,
               {16'h0, 8'(last.index), 8'h04}, 32'hFF7F);
    expect_reg("ERR_CAUSE", `JV_REG_ERR_CAUSE, {27'h0, err_cause});
    read_reg(`JV_REG_IRQ_STATUS, value);
    env.checks++;
    if (!value[`JV_IRQ_FRAME_DONE]) fail("IRQ_STATUS.FRAME_DONE not set");
    if (value[`JV_IRQ_ERROR] != (err_cause != 0)) fail($sformatf("IRQ_STATUS.ERROR is %0d", value[`JV_IRQ_ERROR]));
    if (!env.irq) fail("irq low with FRAME_DONE enabled and set");
    read_reg(`JV_REG_CTU_DONE_COUNT, value);
    $display("CTU_DONE_COUNT %0d after the last picture (%0d CTUs)", value, last.ctus);
  endtask

  task automatic check_picture(picture_c picture);
    env.section = $sformatf("picture %0d outputs", picture.number);
    env.check_recon(picture.cmd, picture.recon, picture.number, picture.width, picture.height, ten_bit, FILL, 0,
                    picture.ctus - 1);
    env.check_side(picture.cmd.side, picture.side, picture.number, picture.ctus, FILL, 0, picture.ctus - 1);
    env.report_packets(picture.index, picture.number, picture.beats_max, check_packet_time);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------------------------

  task automatic run_normal();
    program_block();
    foreach (pictures[i]) begin
      if (i >= `JV_QUEUE_DEPTH) wait_picture(pictures[i - `JV_QUEUE_DEPTH], i - `JV_QUEUE_DEPTH + 1);
      push_picture(pictures[i]);
    end
    foreach (pictures[i]) wait_picture(pictures[i], i + 1);
    foreach (pictures[i]) check_picture(pictures[i]);
    check_completion(pictures[pictures.size() - 1], pictures.size(), 5'h0);
  endtask

  task automatic run_axi_error();
    picture_c picture = pictures[0];
    int bytes = jv_bytes_per_sample(ten_bit);
    longint unsigned read_low;
    longint unsigned read_high;
    longint unsigned write_low;
    logic [31:0] low_word;
    logic [31:0] high_word;
    longint unsigned error_address;
    logic [`JV_DONE_DATA_W-1:0] flagged;
    if (picture.ctus < 3) begin
      fail("the error scenario needs at least three CTUs");
      return;
    end

    // Make line 8 of CTU 1's luma read with SLVERR and CTU 2's side data write with DECERR
    read_low = picture.cmd.src_luma + 8 * picture.cmd.src_luma_stride + 64 * bytes;
    read_high = read_low + 64 * bytes - 1;
    write_low = picture.cmd.side + 2 * 128;
    env.mem.add_error_range(read_low, read_high, JV_RESP_SLVERR, 1'b1, 1'b0);
    env.mem.add_error_range(write_low, write_low + 127, JV_RESP_DECERR, 1'b0, 1'b1);
    flagged = env.expected_done[picture.done_start + 2];
    flagged[`JV_DONE_ERROR] = 1'b1;
    env.expected_done[picture.done_start + 2] = flagged;
    $display("errors: reads of %h..%h answer SLVERR, writes of %h..%h DECERR", read_low, read_high, write_low,
             write_low + 127);

    program_block();
    push_picture(picture);
    wait_picture(picture, 1);
    check_picture(picture);
    check_completion(picture, 1, 5'b00011);

    // The first error is the read, so ERR_ADDR holds the address of a burst that covers it
    read_reg(`JV_REG_ERR_ADDR_LO, low_word);
    read_reg(`JV_REG_ERR_ADDR_HI, high_word);
    error_address = {high_word[7:0], low_word};
    env.checks++;
    if (error_address > read_high || error_address + 16 * 32 <= read_low) begin
      fail($sformatf("ERR_ADDR %h is no burst over the read error at %h..%h", error_address, read_low, read_high));
    end
    $display("ERR_ADDR %h", error_address);
  endtask

  task automatic run_abort();
    picture_c first = pictures[0];
    picture_c second = pictures[1];
    first.abortable = 1'b1;
    program_block();
    push_picture(first);

    // Abort once the first CTU is done while reads are in flight
    while (env.done_position < first.done_start + 1) @(posedge env.clk);
    while (env.reads_outstanding == 0 && env.done_position < first.done_start + first.ctus - 1) @(posedge env.clk);
    env.section = "abort";
    $display("[%0d] abort with %0d read bursts in flight, %0d done records and %0d records in", env.cycle, env.reads_outstanding,
             env.done_position - first.done_start, env.record_position - first.record_start);
    env.checks++;
    if (env.reads_outstanding == 0) fail("no read burst in flight at the abort, the picture is too small");
    write_reg(`JV_REG_CTRL, 32'h1);
    wait_abort_done();
    repeat (4) @(posedge env.clk);
    env.checks += 2;
    if (!first.aborted) fail("no PIC_END with the abort flag before ABORT_DONE");
    if (!first.done_aborted) fail("no abort done record before ABORT_DONE");
    expect_reg("CTRL after the abort", `JV_REG_CTRL, 32'h0, 32'h1);
    expect_reg("STATUS after the abort", `JV_REG_STATUS, 32'h0, 32'h77);
    write_reg(`JV_REG_IRQ_STATUS, 32'h4);
    $display("[%0d] abort done: %0d CTU packets and %0d done records of picture 0 were sent", env.cycle,
             first.aborted_packets, first.done_before_abort);

    // Every CTU with a done record has its writes in memory
    if (first.done_before_abort > 0) begin
      env.check_recon(first.cmd, first.recon, first.number, first.width, first.height, ten_bit, FILL,
                      0, first.done_before_abort - 1);
      env.check_side(first.cmd.side, first.side, first.number, first.ctus, FILL, 0, first.done_before_abort - 1);
    end

    // A new picture after the abort matches the model
    push_picture(second);
    wait_picture(second, 1);
    check_picture(second);
    check_completion(second, 1, 5'h0);
  endtask

  task automatic run_reset();
    picture_c first = pictures[0];
    picture_c second = pictures[1];
    program_block();
    push_picture(first);

    // Reset while reads are in flight after the first CTU is done
    while (env.done_position < first.done_start + 1) @(posedge env.clk);
    while (env.reads_outstanding == 0 && env.done_position < first.done_start + first.ctus - 1) @(posedge env.clk);
    env.section = "reset";
    $display("[%0d] reset with %0d read bursts in flight, %0d done records and %0d records in", env.cycle,
             env.reads_outstanding, env.done_position - first.done_start, env.record_position - first.record_start);
    env.checks++;
    if (env.reads_outstanding == 0) fail("no read burst in flight at the reset, the picture is too small");
    env.drain_checkers();
    first.interrupted = 1'b1;

    // Resume the checkers at the next picture, then access APB in the first cycle after reset
    env.reset_and_resume(second);
    expect_reg("ID in the first cycle after reset", `JV_REG_ID, `JV_ID_VALUE);
    expect_reg("STATUS after reset", `JV_REG_STATUS, 32'h0);
    expect_reg("IRQ_STATUS after reset", `JV_REG_IRQ_STATUS, 32'h0);
    expect_reg("MD_BUDGET after reset", `JV_REG_MD_BUDGET, 32'd2900);
    expect_reg("PIC_DONE_COUNT after reset", `JV_REG_PIC_DONE_COUNT, 32'h0);
    expect_reg("STAGE_MAX4 after reset", `JV_REG_STAGE_MAX0 + 12'h10, 32'h0);

    // A new picture with index 0 matches the model
    program_block();
    push_picture(second);
    wait_picture(second, 1);
    check_picture(second);
    check_completion(second, 1, 5'h0);
  endtask

  // Push a picture and abort it once the sink has taken its first CTU packet
  task automatic abort_after_packet(picture_c picture);
    int logged = env.se.ctu_log.size();
    picture.abortable = 1'b1;
    push_picture(picture);
    while (env.se.ctu_log.size() == logged) @(posedge env.clk);
    env.section = $sformatf("abort of picture %0d", picture.number);
    env.checks++;
    if (env.se.ctu_log[logged].index != picture.index || env.se.ctu_log[logged].address != 0 ||
        !env.se.ctu_log[logged].complete) begin
      fail($sformatf("first packet after the push is CTU %0d of picture %0d, complete %0d",
                     env.se.ctu_log[logged].address, env.se.ctu_log[logged].index, env.se.ctu_log[logged].complete));
    end
    write_reg(`JV_REG_CTRL, 32'h1);
    wait_abort_done();
    repeat (4) @(posedge env.clk);
    env.checks += 2;
    if (!picture.aborted) fail("no PIC_END with the abort flag before ABORT_DONE");
    if (!picture.done_aborted) fail("no abort done record before ABORT_DONE");
    write_reg(`JV_REG_IRQ_STATUS, 32'h4);
    $display("[%0d] picture %0d (index %0d) aborted after %0d CTU packets", env.cycle, picture.number, picture.index,
             picture.aborted_packets);
  endtask

  // Return the held counts of the complete packets logged from entry first on, then read ERR_CAUSE and
  // IRQ_STATUS.ERROR and clear them, so that a failure here does not repeat in later checks
  task automatic return_counts(string label, int first, int count, bit required);
    int sent = 0;
    env.section = label;
    for (int i = first; i < first + count; i++) begin
      if (env.se.ctu_log[i].complete) begin
        env.se.inject_bits(env.se.ctu_log[i].index, env.se.ctu_log[i].address, env.se.ctu_log[i].bits);
        $display("[%0d] %s: count of picture index %0d CTU %0d returned", env.cycle, label, env.se.ctu_log[i].index,
                 env.se.ctu_log[i].address);
        sent++;
      end
    end
    env.checks++;
    if (sent == 0) begin
      if (required) fail($sformatf("%s: no complete packet to count", label));
      else $display("[%0d] %s: no complete packet to count", env.cycle, label);
      return;
    end
    env.se.wait_bits_drained();
    repeat (200) @(posedge env.clk);
    expect_reg({label, ": ERR_CAUSE"}, `JV_REG_ERR_CAUSE, 32'h0);
    expect_reg({label, ": IRQ_STATUS.ERROR"}, `JV_REG_IRQ_STATUS, 32'h0, 32'h2);
    write_reg(`JV_REG_ERR_CAUSE, 32'h1F);
    write_reg(`JV_REG_IRQ_STATUS, 32'h2);
  endtask

  // Two pictures aborted after their first packet, with every count held back until both aborts are done.
  // The counts of the first aborted picture come first, then those of the second, then the next picture
  // runs with counts returned as usual.
  task automatic run_abort_counts();
    picture_c third = pictures[2];
    int first_log = env.se.ctu_log.size();
    int second_log;
    env.se.bits_enable = 1'b0;
    program_block();
    abort_after_packet(pictures[0]);
    second_log = env.se.ctu_log.size();
    abort_after_packet(pictures[1]);

    return_counts("count of aborted picture 0 CTU 0", first_log, 1, 1'b1);
    return_counts("other counts of aborted picture 0", first_log + 1, second_log - first_log - 1, 1'b0);
    return_counts("counts of aborted picture 1", second_log, env.se.ctu_log.size() - second_log, 1'b1);

    env.section = "picture after the aborts";
    env.se.bits_enable = 1'b1;
    push_picture(third);
    wait_picture(third, 1);
    check_picture(third);
    check_completion(third, 1, 5'h0);
  endtask

  // Picture 0 is aborted after its first packet, 255 pictures of 16x16 take indices 1 to 255, and the last
  // picture, with rate control on, takes index 0 again. It must complete within WRAP_LIMIT cycles of the
  // picture before it, a limit below the idle limit of the environment's watchdog, so that a hang is reported
  // here with the packets sent.
  localparam longint unsigned WRAP_LIMIT = 50_000;

  task automatic run_index_wrap();
    picture_c last = pictures[pictures.size() - 1];
    longint unsigned start;
    logic [31:0] count;
    bit complete = 1'b0;
    program_block();
    abort_after_packet(pictures[0]);

    for (int i = 1; i < pictures.size(); i++) begin
      if (i > `JV_QUEUE_DEPTH) wait_picture(pictures[i - `JV_QUEUE_DEPTH], i - `JV_QUEUE_DEPTH);
      push_picture(pictures[i]);
    end

    // Wait for the picture before the last alone, because polling every earlier picture again would pass the
    // watchdog's idle limit
    wait_picture(pictures[pictures.size() - 2], pictures.size() - 2);

    // Wait for the picture that reuses index 0, which must not stop at CTU 8
    env.section = $sformatf("picture %0d", last.number);
    start = env.cycle;
    while (env.cycle - start < WRAP_LIMIT) begin
      repeat (POLL_CYCLES) @(posedge env.clk);
      if (env.record_position >= env.picture_end(last.number) && env.done_position >= last.done_start + last.ctus) begin
        read_reg(`JV_REG_PIC_DONE_COUNT, count);
        if (count >= pictures.size() - 1) begin
          complete = 1'b1;
          break;
        end
      end
    end
    env.checks++;
    if (!complete) begin
      fail($sformatf("picture %0d (index %0d) incomplete %0d cycles after the one before: %0d of %0d CTU packets sent",
                     last.number, last.index, WRAP_LIMIT, last.packets_started, last.ctus));
      return;
    end
    $display("[%0d] picture %0d (index %0d) complete", env.cycle, last.number, last.index);
    for (int i = 1; i < pictures.size(); i++) check_picture(pictures[i]);
    check_completion(last, pictures.size() - 1, 5'h0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------

  task automatic main();
    longint unsigned limit;
    active = 1'b1;
    env.picture_checks_on = 1'b1;
    scenario = jv_plusarg_string("scenario", "normal");
    width = jv_plusarg_int("width", 128);
    height = jv_plusarg_int("height", 64);
    ten_bit = jv_plusarg_int("bitdepth", 8) == 10;
    slice_qp = jv_plusarg_int("qp", 22);
    budget = jv_plusarg_int("budget", 2900);
    check_packet_time = jv_plusarg_int("check_packet_time", 0) != 0;
    read_plan();
    env.check_recon_invariants(width, height);
    foreach (pictures[i]) env.expect_recon(pictures[i].recon);

    // Size the cycle limit: ten stage times per CTU and pipeline depth, plus any sink stall
    limit = 100_000 + longint'(jv_plusarg_int("se_stall_len", 10000));
    foreach (pictures[i]) limit += longint'(pictures[i].ctus + 6) * 30_000;
    $display("tb_top_intra: scenario %s, %0dx%0d, %0d bits, QP %0d, %0d pictures, budget %0d, cycle limit %0d",
             scenario, width, height, ten_bit ? 10 : 8, slice_qp, pictures.size(), budget, limit);
    env.watchdog.set_limit(limit);
    env.power_up();

    foreach (pictures[i]) load_picture(pictures[i]);
    if (env.failures == 0) begin
      case (scenario)
        "normal": run_normal();
        "axi_error": run_axi_error();
        "abort": run_abort();
        "reset": run_reset();
        "abort_counts": run_abort_counts();
        "index_wrap": begin
          if (STREAM_BUILD) fail("index_wrap runs on the frame build");
          else run_index_wrap();
        end
        default: fail($sformatf("unknown scenario %s", scenario));
      endcase
    end

    repeat (10) @(posedge env.clk);
    env.section = "end";
    if (env.record_position != env.expected_records.size()) begin
      fail($sformatf("%0d of %0d expected records arrived", env.record_position, env.expected_records.size()));
    end
    env.mem.print_counts();
    begin
      string line = "busy cycles per CTU, worst of every report:";
      for (int stage = 0; stage < 5; stage++) begin
        line = {line, $sformatf(" %s %0d (%0d CTUs)", env.stage_name(stage), env.stage_worst[stage],
                                env.stage_reports[stage])};
        if (stage != `JV_STAGE_REFINE && env.stage_reports[stage] == 0) begin
          fail($sformatf("no busy count of %s was reported", env.stage_name(stage)));
        end
      end
      $display("%s", line);
    end
    $display("checks: %0d, records compared %0d (%0d mismatched), cycles %0d", env.checks, env.records_checked,
             env.record_mismatches, env.cycle);
    env.finish();
  endtask

endmodule
