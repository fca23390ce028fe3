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

      // The command of a picture must be pushed before its first beat
      wait (pushes > longint'(number));
      $display("[%0d] stream: picture %0d (frame %0d, %0dx%0d, %0d bits) starts", env.cycle, number, frames[number],
               picture_width[number], picture_height[number], picture_ten_bit[number] ? 10 : 8);
      env.source.send_picture(picture);
      $display("[%0d] stream: picture %0d sent", env.cycle, number);
    end
  endtask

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
    read_frames();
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
