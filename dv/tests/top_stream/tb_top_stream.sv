// Stream build end-to-end test
`include "jv_defs.vh"

module tb_top_stream;
  import jv_tb_pkg::*;

  localparam int MAX_PICTURES = 8;
  localparam int MAX_ROWS = `JV_MAX_HEIGHT / 64 + 1;

  // Line time of 3840x2160 at 60 frames per second and 384 MHz, in cycles a luma line, with 2,250 lines a frame
  localparam real UHD_LINE_CYCLES = 2844.0;
  localparam int UHD_COLUMNS = 60;
  localparam int UHD_BLANK_LINES = 90;

  jv_top_env env ();

  tb_top_intra top_intra ();

  tb_top_p top_p ();

  function automatic void fail(string text);
    env.fail(text);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Source pictures of the plan, sent in order once their command is pushed
  // ---------------------------------------------------------------------------------------------

  string flow;
  int width;
  int height;
  bit ten_bit;
  int frames[$];
  int picture_width[$];
  int picture_height[$];
  bit picture_ten_bit[$];
  longint unsigned pushes = 0;

  // Read the clip frame of every picture, and in the P flow also each picture's own size and bit depth
  function automatic void read_frames();
    int fd;
    string line;
    int count;
    int fields[16];
    int found;
    fd = $fopen("plan.txt", "r");
    if (fd == 0) begin
      fail("cannot open plan.txt, which gen.py writes");
      return;
    end
    if ($fgets(line, fd) == 0 || $sscanf(line, "pictures %d", count) != 1) fail("plan.txt starts badly");
    for (int i = 0; i < count; i++) begin
      // Read the intra flow's two leading fields alone, because a format longer than the line ends the scan
      // without a count of the fields it did match
      if ($fgets(line, fd) == 0) found = 0;
      else if (flow == "p")
        found = $sscanf(line, "picture %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d", fields[0], fields[1],
                        fields[2], fields[3], fields[4], fields[5], fields[6], fields[7], fields[8], fields[9],
                        fields[10], fields[11], fields[12], fields[13], fields[14], fields[15]);
      else found = $sscanf(line, "picture %d %d", fields[0], fields[1]);
      if (found < 2 || fields[0] != i || (flow == "p" && found != 16)) begin
        fail($sformatf("plan.txt line %0d unreadable", i + 2));
        break;
      end
      frames.push_back(fields[1]);
      picture_width.push_back(flow == "p" ? fields[13] : width);
      picture_height.push_back(flow == "p" ? fields[14] : height);
      picture_ten_bit.push_back(flow == "p" ? fields[15] == 10 : ten_bit);
    end
    $fclose(fd);
  endfunction

  function automatic int columns_of(int number);
    return jv_ctu_columns(picture_width[number]);
  endfunction

  function automatic int rows_of(int number);
    return jv_ctu_rows(picture_height[number]);
  endfunction

  // Count the frame commands that the block accepts
  always @(posedge env.clk) begin
    if (env.rst_n && env.s_apb_psel && env.s_apb_penable && env.s_apb_pready && env.s_apb_pwrite &&
        env.s_apb_paddr == `JV_REG_CMD && env.s_apb_pwdata[0] && !env.s_apb_pslverr) begin
      pushes++;
    end
  end

  // Every picture on the stream takes the geometry of its own command
  longint unsigned geometry_checks = 0;
  int geometry_picture = 0;

  always @(posedge env.clk) begin
    if (env.rst_n && env.s_axis_tvalid && env.s_axis_tready && env.s_axis_tuser[0]) begin
      automatic int number = geometry_picture;
      geometry_checks++;
      geometry_picture++;
      env.checks++;
      if (number >= picture_width.size()) begin
        fail($sformatf("picture %0d on the stream, the plan has %0d", number, picture_width.size()));
      end else if (int'(env.dut.stream_width) != picture_width[number] ||
                   int'(env.dut.stream_height) != picture_height[number] ||
                   env.dut.stream_ten_bit != picture_ten_bit[number]) begin
        fail($sformatf("picture %0d on the stream takes %0dx%0d at %0d bits, its command gives %0dx%0d at %0d bits",
                       number, env.dut.stream_width, env.dut.stream_height, env.dut.stream_ten_bit ? 10 : 8,
                       picture_width[number], picture_height[number], picture_ten_bit[number] ? 10 : 8));

        // Stop at once, because every later check would only follow from the wrong geometry
        fork
          env.finish();
        join_none
      end
    end
  end

  // Keep the 4K60 ratio of line time to CTU time at the test's width: three stream lines per two luma lines
  function automatic real luma_line();
    return UHD_LINE_CYCLES * real'(jv_ctu_columns(width)) / real'(UHD_COLUMNS);
  endfunction

  function automatic int line_period();
    return int'(luma_line() * 2.0 / 3.0);
  endfunction

  // Short lines of each picture as gen.py plans them, and padded into the model's source
  int short_beats[MAX_PICTURES][int];
  int short_lines = 0;

  function automatic void read_short_lines();
    int fd;
    int number;
    int line;
    int beats;
    fd = $fopen("short_lines.txt", "r");
    if (fd == 0) begin
      fail("cannot open short_lines.txt, which gen.py writes");
      return;
    end
    while ($fscanf(fd, "%d %d %d\n", number, line, beats) == 3) begin
      if (number >= MAX_PICTURES) begin
        fail($sformatf("short_lines.txt names picture %0d", number));
        break;
      end
      short_beats[number][line] = beats;
      short_lines++;
    end
    $fclose(fd);
  endfunction

  // Check ERR_CAUSE[2] after the short lines, then clear it and IRQ_STATUS.ERROR, because the picture checks
  // expect no error at the end
  task automatic check_line_error();
    logic [31:0] value;
    bit slverr;
    longint unsigned start = env.cycle;
    do begin
      repeat (32) @(posedge env.clk);
      env.apb_do(1'b0, `JV_REG_ERR_CAUSE, 32'h0, 4'h0, value, slverr);
    end while (!value[2] && env.cycle - start < 20_000);
    env.checks++;
    if (value != 32'h4) begin
      fail($sformatf("ERR_CAUSE reads %h after %0d short lines, expected 00000004", value, short_lines));
      return;
    end
    $display("[%0d] stream: ERR_CAUSE reads 4 after %0d short lines, cleared", env.cycle, short_lines);
    env.apb_do(1'b1, `JV_REG_ERR_CAUSE, 32'h4, 4'hF, value, slverr);
    env.apb_do(1'b1, `JV_REG_IRQ_STATUS, 32'h1 << `JV_IRQ_ERROR, 4'hF, value, slverr);
  endtask

  task automatic feed();
    jv_picture picture;
    bit uhd_timing = jv_plusarg_int("uhd_timing", 0) != 0;
    int vertical_blank = int'(real'(UHD_BLANK_LINES) * luma_line());
    if (uhd_timing) begin
      env.source.set_line_period(line_period());
      env.source.set_blanking(0, 0, 20, 100);
      env.source.set_gap(0);
      $display("stream: 4K60 line timing, a stream line every %0d cycles and %0d cycles between pictures",
               line_period(), vertical_blank);
    end
    wait (env.rst_n);
    foreach (frames[number]) begin
      if (uhd_timing && number > 0) env.source.set_blanking(0, 0, vertical_blank, vertical_blank);
      picture = new(picture_width[number], picture_height[number], picture_ten_bit[number]);
      if (flow == "p") begin
        // Read the picture's own source file, which the P-picture generator writes for every picture
        string path = $sformatf("pic%0d_source.yuv", number);
        if (!picture.read_file(path, 0)) begin
          fail($sformatf("cannot read %s", path));
          return;
        end
      end else if (!picture.read_file("source.yuv", frames[number])) begin
        fail($sformatf("cannot read frame %0d of source.yuv", frames[number]));
        return;
      end

      begin
        automatic int lines[int] = short_beats[number];
        foreach (lines[line]) env.source.inject_line_beats(line, lines[line]);
        if (lines.size() > 0) $display("stream: picture %0d has %0d short lines", number, lines.size());
      end

      // The command of a picture must be pushed before its first beat
      wait (pushes > longint'(number));
      $display("[%0d] stream: picture %0d (frame %0d, %0dx%0d, %0d bits) starts", env.cycle, number, frames[number],
               picture_width[number], picture_height[number], picture_ten_bit[number] ? 10 : 8);
      env.source.send_picture(picture);
      $display("[%0d] stream: picture %0d sent", env.cycle, number);
    end
    if (ready_check) begin
      $display("[%0d] ready: %0d cycles with s_axis_tready low while the store had room, of %0d cycles low", env.cycle,
               ready_room_cycles, ready_low_cycles);
    end
    if (short_lines > 0) check_line_error();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Ready rule: s_axis_tready low only while the store is full
  // ---------------------------------------------------------------------------------------------

  // The store is full while the first beat of a CTU row finds both halves held by rows not yet loaded. The
  // testbench sees neither the halves nor the input FIFO, so it counts rows instead. A row is held from its first
  // beat on the port until LOAD hands out its last CTU (out_valid and out_ready of the stream source, a row-last
  // descriptor), plus READY_GRACE cycles for a ready output registered behind the free. A start of frame also
  // holds every row of the cut picture that has not opened yet. The store can be full only while three rows are
  // held, two with halves and one waiting, and a low s_axis_tready with fewer fails the run. The count never
  // rejects a full store, but misses a low ready while three rows are held and a half is free.
  localparam int READY_GRACE = 4;

  bit ready_check;
  longint unsigned ready_room_cycles = 0;
  longint unsigned ready_low_cycles = 0;
  longint unsigned rows_opened = 0;
  longint unsigned rows_loaded = 0;
  longint unsigned loaded_at[$];
  int ready_picture = -1;
  int ready_line = 0;
  int ready_beat = 0;
  int picture_rows_opened = 0;
  bit opener_counted = 1'b0;

  always @(posedge env.clk) begin
    if (!env.rst_n) begin
      rows_opened = 0;
      rows_loaded = 0;
      loaded_at.delete();
      ready_picture = -1;
      ready_line = 0;
      ready_beat = 0;
      picture_rows_opened = 0;
      opener_counted = 1'b0;
    end else begin
      automatic bit sof = env.s_axis_tuser[0];
      automatic bit opener = sof || (ready_picture >= 0 && ready_picture < picture_height.size() && ready_beat == 0 &&
                                     ready_line % 96 == 0 && ready_line / 96 < rows_of(ready_picture));

      // Count the row that the beat on the port opens, and with a start of frame the rows of the cut picture
      if (env.s_axis_tvalid && opener && !opener_counted) begin
        if (sof && ready_picture >= 0 && ready_picture < picture_height.size()) begin
          rows_opened += longint'(rows_of(ready_picture) - picture_rows_opened);
        end
        rows_opened++;
        picture_rows_opened = sof ? 1 : picture_rows_opened + 1;
        opener_counted = 1'b1;
      end

      // Free a row READY_GRACE cycles after its last CTU leaves LOAD
      if (env.dut.u_src.out_valid && env.dut.u_src.out_ready && env.dut.u_src.out_desc[`JV_DESC_ROW_LAST]) begin
        loaded_at.push_back(env.cycle);
      end
      while (loaded_at.size() > 0 && env.cycle >= loaded_at[0] + READY_GRACE) begin
        void'(loaded_at.pop_front());
        rows_loaded++;
      end

      if (!env.s_axis_tready) ready_low_cycles++;
      if (ready_check && !env.s_axis_tready && rows_opened < rows_loaded + 3) begin
        if (ready_room_cycles == 0) begin
          fail($sformatf("s_axis_tready low with %0d rows held, tvalid %0d, at beat %0d of stream line %0d of picture %0d",
                         rows_opened - rows_loaded, env.s_axis_tvalid, ready_beat, ready_line, ready_picture));
        end
        ready_room_cycles++;
      end

      // Follow the stream position of the beat taken
      if (env.s_axis_tvalid && env.s_axis_tready) begin
        opener_counted = 1'b0;
        if (sof) begin
          ready_picture++;
          ready_line = 0;
          ready_beat = 0;
        end
        if (env.s_axis_tlast) begin
          ready_line++;
          ready_beat = 0;
        end else begin
          ready_beat++;
        end
      end
    end
  end

  final begin
    if (ready_check) begin
      $display("ready: %0d cycles with s_axis_tready low while the store had room, of %0d cycles low", ready_room_cycles,
               ready_low_cycles);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Row latency: the row's last input sample to the tlast of its last CTU packet
  // ---------------------------------------------------------------------------------------------

  longint unsigned row_in[MAX_PICTURES][MAX_ROWS];
  longint unsigned row_out[MAX_PICTURES][MAX_ROWS];
  int stream_picture = -1;
  int stream_line = 0;
  int se_picture = -1;
  int se_address = 0;
  bit se_in_packet = 1'b0;

  // Stream line that ends CTU row row: the CbCr line after its last luma line
  function automatic int row_end_line(int number, int row);
    int last_luma = (64 * row + 63 < picture_height[number]) ? 64 * row + 63 : picture_height[number] - 1;
    return 3 * (last_luma / 2) + 2;
  endfunction

  always @(posedge env.clk) begin
    if (!env.rst_n) begin
      stream_line = 0;
    end else if (env.s_axis_tvalid && env.s_axis_tready) begin
      if (env.s_axis_tuser[0]) begin
        stream_picture++;
        stream_line = 0;
      end
      if (env.s_axis_tlast && stream_picture >= 0 && stream_picture < MAX_PICTURES &&
          stream_picture < picture_height.size()) begin
        for (int row = 0; row < rows_of(stream_picture); row++) begin
          if (row_end_line(stream_picture, row) == stream_line) row_in[stream_picture][row] = env.cycle;
        end
        stream_line++;
      end
    end
  end

  bit latency_check;
  longint unsigned worst = 0;
  int worst_picture = 0;
  int worst_row = 0;
  int measured[MAX_PICTURES];

  // Report every row's latency as its last packet ends, and hold it to the requirement when asked
  function automatic void row_done(int number, int row, longint unsigned cycle);
    longint unsigned latency;
    longint unsigned bound = longint'(columns_of(number) + 4) * 3000;
    if (row_in[number][row] == 0) begin
      fail($sformatf("picture %0d row %0d: last packet before the row's last input sample", number, row));
      return;
    end
    latency = cycle - row_in[number][row];
    measured[number]++;
    $display("[%0d] row latency: picture %0d row %0d: %0d cycles (bound %0d)", cycle, number, row, latency, bound);
    if (latency > worst) begin
      worst = latency;
      worst_picture = number;
      worst_row = row;
    end
    if (latency_check) begin
      env.checks++;
      if (latency > bound) begin
        fail($sformatf("picture %0d row %0d left %0d cycles after its last input sample, bound %0d", number,
                       row, latency, bound));
      end
    end
  endfunction

  function automatic void picture_done(int number);
    $display("row latency: picture %0d: %0d of %0d rows measured, worst so far %0d cycles (picture %0d row %0d), bound (%0d + 4) x 3000 = %0d",
             number, measured[number], rows_of(number), worst, worst_picture, worst_row, columns_of(number),
             longint'(columns_of(number) + 4) * 3000);
    if (latency_check) begin
      env.checks++;
      if (measured[number] != rows_of(number)) begin
        fail($sformatf("picture %0d: %0d of %0d row latencies measured", number, measured[number], rows_of(number)));
      end
    end
  endfunction

  always @(posedge env.clk) begin
    if (env.rst_n && env.m_se_tvalid && env.m_se_tready && se_picture < MAX_PICTURES &&
        se_picture < picture_width.size()) begin
      if (env.m_se_tuser == `JV_SE_CTU_START) begin
        se_address = int'(env.m_se_tdata[`JV_SE_CTU_ADDR]);
        se_in_packet = 1'b1;
        if (se_address == 0) se_picture++;
      end
      if (env.m_se_tuser == `JV_SE_PIC_END && !env.m_se_tdata[`JV_SE_END_ABORT] && se_picture >= 0) begin
        picture_done(se_picture);
      end else if (env.m_se_tlast && se_in_packet) begin
        se_in_packet = 1'b0;
        if (se_picture >= 0 && se_address % columns_of(se_picture) == columns_of(se_picture) - 1) begin
          row_done(se_picture, se_address / columns_of(se_picture), env.cycle);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Main: the frame build's checks run unchanged beside the stream source
  // ---------------------------------------------------------------------------------------------

  initial begin
    flow = jv_plusarg_string("flow", "intra");
    width = jv_plusarg_int("width", 128);
    height = jv_plusarg_int("height", 64);
    ten_bit = jv_plusarg_int("bitdepth", 8) == 10;
    latency_check = jv_plusarg_int("latency_check", 0) != 0;
    ready_check = jv_plusarg_int("ready_check", 0) != 0;
    read_frames();
    read_short_lines();
    $display("tb_top_stream: %s flow, %0d pictures of %0dx%0d on the stream", flow, frames.size(), width, height);
    fork
      feed();
    join_none
    case (flow)
      "intra": top_intra.main();
      "p": top_p.main();
      default: begin
        $display("TEST FAILED: no flow named \"%s\" in the stream top-level testbench", flow);
        $finish;
      end
    endcase
  end

endmodule
