// LOAD stage testbench, stream build
`include "jv_defs.vh"

module tb_stream;
  import jv_tb_pkg::*;

  localparam int SLOTS = 6;
  localparam int PORTS = 4;
  localparam int READ_LATENCY = 2;
  localparam int REPORT_LIMIT = 40;
  localparam int CTU_VALUES = 6808;
  localparam int NEIGHBOR_BASE = 6400;
  localparam int STORE_VALUES = 4_000_000;
  localparam int MAX_PICTURES = 16;

  logic clk;
  logic rst_n;

  logic [`JV_DIM_W-1:0] stream_width;
  logic [`JV_DIM_W-1:0] stream_height;
  logic stream_ten_bit;

  // Source model, and the gate that stalls it between lines
  logic source_tvalid;
  logic source_tready;
  logic [`JV_AXIS_DATA_W-1:0] source_tdata;
  logic [0:0] source_tuser;
  logic source_tlast;
  logic stall_reg;

  logic s_axis_tvalid;
  logic s_axis_tready;

  logic ctu_valid;
  logic ctu_ready;
  logic [`JV_DESC_W-1:0] ctu_desc;
  logic out_valid;
  logic out_ready;
  logic [`JV_DESC_W-1:0] out_desc;
  logic [2:0] out_slot;
  logic src_release;
  logic src_cons_valid;
  logic [2:0] src_cons_slot;

  logic [3:0] rd_en;
  logic [11:0] rd_slot;
  logic [7:0] rd_plane;
  logic [11:0] rd_block_x;
  logic [11:0] rd_block_y;
  logic [2559:0] rd_data;
  logic [3:0] nb_en;
  logic [11:0] nb_slot;
  logic [11:0] nb_line;
  logic [19:0] nb_group;
  logic [319:0] nb_data;

  logic stat_valid;
  logic [`JV_CYCLE_COUNT_W-1:0] stat_cycles;
  logic picture_start;
  logic err_line;
  logic err_sof;
  logic aborting;
  logic idle;
  logic progress;

  assign s_axis_tvalid = source_tvalid && !stall_reg;
  assign source_tready = s_axis_tready && !stall_reg;

  // With +mid_cut=1 the unit does not see the tlast of the line before the early start of frame, so the start of
  // frame cuts that line in its middle
  logic dut_tlast;
  bit mid_cut;
  bit mid_cut_done;
  int mid_cut_line;
  int mid_cut_position;
  assign dut_tlast = source_tlast && !(mid_cut && !mid_cut_done && mid_cut_position == mid_cut_line);

  jv_stream_src dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .stream_width  (stream_width),
      .stream_height (stream_height),
      .stream_ten_bit(stream_ten_bit),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (source_tdata),
      .s_axis_tuser  (source_tuser),
      .s_axis_tlast  (dut_tlast),
      .ctu_valid     (ctu_valid),
      .ctu_ready     (ctu_ready),
      .ctu_desc      (ctu_desc),
      .out_valid     (out_valid),
      .out_ready     (out_ready),
      .out_desc      (out_desc),
      .out_slot      (out_slot),
      .src_release   (src_release),
      .src_cons_valid(src_cons_valid),
      .src_cons_slot (src_cons_slot),
      .rd_en         (rd_en),
      .rd_slot       (rd_slot),
      .rd_plane      (rd_plane),
      .rd_block_x    (rd_block_x),
      .rd_block_y    (rd_block_y),
      .rd_data       (rd_data),
      .nb_en         (nb_en),
      .nb_slot       (nb_slot),
      .nb_line       (nb_line),
      .nb_group      (nb_group),
      .nb_data       (nb_data),
      .stat_valid    (stat_valid),
      .stat_cycles   (stat_cycles),
      .picture_start (picture_start),
      .err_line      (err_line),
      .err_sof       (err_sof),
      .aborting      (aborting),
      .idle          (idle)
  );

  jv_axis_source #(
      .NAME("axis")
  ) source (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axis_tvalid(source_tvalid),
      .m_axis_tready(source_tready),
      .m_axis_tdata (source_tdata),
      .m_axis_tuser (source_tuser),
      .m_axis_tlast (source_tlast)
  );

  jv_axis_chk #(
      .DATA_W(`JV_AXIS_DATA_W),
      .USER_W(1)
  ) axis_check (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata (source_tdata),
      .tuser (source_tuser),
      .tlast (source_tlast)
  );

  jv_watchdog #(
      .NAME("watchdog"),
      .LIMIT(4_000_000),
      .IDLE_LIMIT(100_000)
  ) watchdog (
      .clk     (clk),
      .progress(progress)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  jv_rng rng;
  int failures;
  int report_limit = jv_plusarg_int("report_limit", REPORT_LIMIT);
  longint unsigned cycle;

  function automatic void fail(string text);
    failures++;
    if (failures <= report_limit) $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  always @(posedge clk) cycle++;

  // ---------------------------------------------------------------------------------------------
  // Pictures from the generator and the slot contents the model expects
  // ---------------------------------------------------------------------------------------------

  logic [11:0] expected_store[STORE_VALUES];
  logic [11:0] source_store[STORE_VALUES];
  int picture_width[MAX_PICTURES];
  int picture_height[MAX_PICTURES];
  int picture_bits[MAX_PICTURES];
  int expected_base[MAX_PICTURES];
  int picture_count;

  function automatic int ctu_columns(int picture);
    return (picture_width[picture] + 63) / 64;
  endfunction

  function automatic int ctu_rows(int picture);
    return (picture_height[picture] + 63) / 64;
  endfunction

  task automatic load_pictures();
    int handle = $fopen("pictures.txt", "r");
    int next = 0;
    picture_count = 0;
    if (handle == 0) begin
      fail("pictures.txt missing");
      return;
    end
    while (!$feof(handle) && picture_count < MAX_PICTURES) begin
      int width;
      int height;
      int bits;
      if ($fscanf(handle, "%d %d %d\n", width, height, bits) != 3) break;
      picture_width[picture_count] = width;
      picture_height[picture_count] = height;
      picture_bits[picture_count] = bits;
      expected_base[picture_count] = next;
      $readmemh($sformatf("expected_%0d.hex", picture_count), expected_store, next,
                next + ctu_columns(picture_count) * ctu_rows(picture_count) * CTU_VALUES - 1);
      next += ctu_columns(picture_count) * ctu_rows(picture_count) * CTU_VALUES;
      picture_count++;
    end
    $fclose(handle);
    if (picture_count == 0) fail("no picture in pictures.txt");
  endtask

  // Lines of given length and early starts of frame, as gen.py lists them for each picture
  int listed_beats[MAX_PICTURES][int];
  int listed_cut[MAX_PICTURES];
  int listed_lines;
  int listed_cuts;

  task automatic load_fault_lists();
    int handle;
    int picture;
    int line;
    int beats;
    foreach (listed_cut[i]) listed_cut[i] = -1;
    handle = $fopen("line_beats.txt", "r");
    if (handle == 0) begin
      fail("line_beats.txt missing");
      return;
    end
    while ($fscanf(handle, "%d %d %d\n", picture, line, beats) == 3) begin
      listed_beats[picture][line] = beats;
      listed_lines++;
    end
    $fclose(handle);
    handle = $fopen("cuts.txt", "r");
    if (handle == 0) begin
      fail("cuts.txt missing");
      return;
    end
    while ($fscanf(handle, "%d %d\n", picture, line) == 2) begin
      listed_cut[picture] = line;
      listed_cuts++;
    end
    $fclose(handle);
    if (listed_lines + listed_cuts > 0) begin
      $display("fault lists: %0d lines of given length, %0d early starts of frame", listed_lines, listed_cuts);
    end
  endtask

  function automatic jv_picture source_picture(int index);
    jv_picture picture = new(picture_width[index], picture_height[index], picture_bits[index] == 10);
    int luma = picture.width * picture.height;
    int chroma = picture.chroma_width() * picture.chroma_height();
    $readmemh($sformatf("source_%0d.hex", index), source_store, 0, luma + 2 * chroma - 1);
    foreach (picture.luma[i]) picture.luma[i] = 16'(source_store[i]);
    foreach (picture.cb[i]) picture.cb[i] = 16'(source_store[luma+i]);
    foreach (picture.cr[i]) picture.cr[i] = 16'(source_store[luma+chroma+i]);
    return picture;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Descriptors, as jv_ctl issues them in raster order
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    logic [`JV_DESC_W-1:0] desc;
    int picture;
    int address;
  } ctu_t;

  ctu_t desc_queue[$];
  ctu_t sent[$];
  int desc_gap;

  function automatic logic [`JV_DESC_W-1:0] make_desc(int picture, int address);
    logic [`JV_DESC_W-1:0] desc = '0;
    int columns = ctu_columns(picture);
    int rows = ctu_rows(picture);
    int col = address % columns;
    int row = address / columns;
    int width = picture_width[picture];
    int height = picture_height[picture];
    desc[`JV_DESC_ADDR] = 16'(address);
    desc[`JV_DESC_COL] = 6'(col);
    desc[`JV_DESC_ROW] = 6'(row);
    desc[`JV_DESC_QP] = 7'(22);
    desc[`JV_DESC_WIDTH] = 7'(width - 64 * col < 64 ? width - 64 * col : 64);
    desc[`JV_DESC_HEIGHT] = 7'(height - 64 * row < 64 ? height - 64 * row : 64);
    desc[`JV_DESC_PIC] = 8'(picture);
    desc[`JV_DESC_FIRST] = address == 0;
    desc[`JV_DESC_LAST] = address == columns * rows - 1;
    desc[`JV_DESC_ROW_FIRST] = col == 0;
    desc[`JV_DESC_ROW_LAST] = col == columns - 1;
    return desc;
  endfunction

  function automatic void queue_descriptors(int picture);
    for (int address = 0; address < ctu_columns(picture) * ctu_rows(picture); address++) begin
      ctu_t ctu;
      ctu.desc = make_desc(picture, address);
      ctu.picture = picture;
      ctu.address = address;
      desc_queue.push_back(ctu);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ctu_valid <= 1'b0;
      ctu_desc  <= '0;
    end else begin
      if (ctu_valid && ctu_ready && !aborting) begin
        stat_sizes.push_back(256 * int'(ctu_desc[`JV_DESC_WIDTH]) + int'(ctu_desc[`JV_DESC_HEIGHT]));
        sent.push_back(desc_queue.pop_front());
      end
      if (aborting) begin
        ctu_valid <= 1'b0;
      end else if (!ctu_valid || ctu_ready) begin
        if (desc_queue.size() > 0 && !rng.chance(desc_gap)) begin
          ctu_valid <= 1'b1;
          ctu_desc  <= desc_queue[0].desc;
        end else begin
          ctu_valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // SEARCH to RECON side: take loaded CTUs, read every block and neighbor group, release in order
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    ctu_t ctu;
    int slot;
    int reads_left;
    bit queued;
    longint unsigned hold_until;
  } loaded_t;

  typedef struct {
    bit valid;
    bit neighbor;
    int slot;
    int port;
    int plane;
    int block_x;
    int block_y;
    int base;
  } read_t;

  loaded_t loaded[$];
  read_t read_queue[$];
  read_t pipe[READ_LATENCY+1];
  int out_stall;
  int hold_max;
  int hold_at;
  int hold_cycles;
  int read_gap;
  int next_slot;
  int loaded_count;
  int released_count;
  int stat_count;
  int stat_max;
  int stat_fill_max;
  int stat_sizes[$];
  bit size_reported[int];
  longint unsigned block_reads;
  longint unsigned neighbor_reads;
  int pictures_loaded[MAX_PICTURES];

  function automatic int neighbor_groups(int line);
    case (line)
      0: return 17;
      1: return 8;
      2, 4: return 9;
      default: return 4;
    endcase
  endfunction

  function automatic int neighbor_offset(int line);
    int offset = NEIGHBOR_BASE;
    for (int i = 0; i < line; i++) offset += 8 * neighbor_groups(i);
    return offset;
  endfunction

  function automatic void queue_reads(int slot, int base);
    int port = rng.range(0, PORTS - 1);
    for (int plane = 0; plane < 4; plane++) begin
      int blocks = plane == 0 ? 8 : (plane == 3 ? 2 : 4);
      for (int by = 0; by < blocks; by++) begin
        for (int bx = 0; bx < blocks; bx++) begin
          read_t request;
          request.valid = 1'b1;
          request.neighbor = 1'b0;
          request.slot = slot;
          request.port = port;
          request.plane = plane;
          request.block_x = bx;
          request.block_y = by;
          request.base = base;
          read_queue.push_back(request);
        end
      end
    end
    for (int line = 0; line < 6; line++) begin
      for (int group = 0; group < neighbor_groups(line); group++) begin
        read_t request;
        request.valid = 1'b1;
        request.neighbor = 1'b1;
        request.slot = slot;
        request.port = port;
        request.plane = line;
        request.block_x = group;
        request.block_y = 0;
        request.base = base;
        read_queue.push_back(request);
      end
    end
  endfunction

  function automatic int expected_sample(read_t request, int index);
    int y = index / 8;
    int x = index % 8;
    if (request.neighbor) return int'(expected_store[request.base + neighbor_offset(request.plane) + 8 * request.block_x + index]);
    case (request.plane)
      0: return int'(expected_store[request.base + (8 * request.block_y + y) * 64 + 8 * request.block_x + x]);
      1: return int'(expected_store[request.base + 4096 + (8 * request.block_y + y) * 32 + 8 * request.block_x + x]);
      2: return int'(expected_store[request.base + 5120 + (8 * request.block_y + y) * 32 + 8 * request.block_x + x]);
      default: return int'(expected_store[request.base + 6144 + (8 * request.block_y + y) * 16 + 8 * request.block_x + x]);
    endcase
  endfunction

  function automatic void check_read(read_t request);
    int samples = request.neighbor ? 8 : 64;
    int port = request.port;
    for (int i = 0; i < samples; i++) begin
      int value = request.neighbor ? int'(nb_data[80*port+10*i+:10]) : int'(rd_data[640*port+10*i+:10]);
      int expected = expected_sample(request, i);
      if (value != expected) begin
        if (request.neighbor) begin
          fail($sformatf("slot %0d neighbor line %0d group %0d sample %0d is %0d, expected %0d", request.slot,
                         request.plane, request.block_x, i, value, expected));
        end else begin
          fail($sformatf("slot %0d plane %0d block (%0d, %0d) sample (%0d, %0d) is %0d, expected %0d", request.slot,
                         request.plane, request.block_x, request.block_y, i / 8, i % 8, value, expected));
        end
        break;
      end
    end
    foreach (loaded[i]) begin
      if (loaded[i].slot == request.slot && loaded[i].queued && loaded[i].reads_left > 0) begin
        loaded[i].reads_left--;
        break;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      stat_sizes.delete();
      out_ready <= 1'b0;
      src_release <= 1'b0;
      rd_en <= '0;
      nb_en <= '0;
      read_queue.delete();
      for (int stage = 0; stage <= READ_LATENCY; stage++) pipe[stage].valid = 1'b0;
      loaded.delete();
      next_slot = 0;
    end else begin
      // Take a loaded CTU and check its descriptor and slot
      if (out_valid && out_ready) begin
        loaded_t entry;
        if (sent.size() == 0) begin
          fail("loaded CTU with no descriptor taken");
        end else begin
          entry.ctu = sent.pop_front();
          if (out_desc !== entry.ctu.desc) fail($sformatf("loaded descriptor %h, expected %h", out_desc, entry.ctu.desc));
          if (int'(out_slot) != next_slot) fail($sformatf("CTU loaded into slot %0d, ring order gives %0d", out_slot, next_slot));
          next_slot = (int'(out_slot) + 1) % SLOTS;
          entry.slot = int'(out_slot);
          entry.reads_left = 64 + 16 + 16 + 4 + 51;
          entry.queued = 1'b0;
          entry.hold_until = 0;
          loaded.push_back(entry);
          loaded_count++;
          pictures_loaded[entry.ctu.picture]++;
        end
      end
      out_ready <= !rng.chance(out_stall);
      if (stat_valid) begin
        stat_count++;
        if (int'(stat_cycles) > stat_max) stat_max = int'(stat_cycles);
        if (stat_sizes.size() == 0) begin
          fail("busy report with no CTU accepted");
        end else begin
          automatic int size = stat_sizes.pop_front();
          automatic int figure = 3 * ((size / 256) / 8) * ((size % 256) / 8) + 32;
          if (int'(stat_cycles) - figure > stat_fill_max) stat_fill_max = int'(stat_cycles) - figure;
          if (int'(stat_cycles) > figure + 64) begin
            fail($sformatf("LOAD took %0d busy cycles on a %0dx%0d CTU, figure %0d plus 64", stat_cycles, size / 256,
                           size % 256, figure));
          end
          if (!size_reported.exists(size)) begin
            size_reported[size] = 1'b1;
            $display("LOAD busy cycles of a %0dx%0d CTU: %0d, figure %0d", size / 256, size % 256, stat_cycles, figure);
          end
        end
      end

      // Read the oldest CTU that is not yet read
      foreach (loaded[i]) begin
        if (!loaded[i].queued) begin
          queue_reads(loaded[i].slot,
                      expected_base[loaded[i].ctu.picture] + loaded[i].ctu.address * CTU_VALUES);
          loaded[i].queued = 1'b1;
          break;
        end
      end

      // Compare the data of the read made READ_LATENCY + 1 edges ago, then issue the next
      if (pipe[READ_LATENCY].valid) check_read(pipe[READ_LATENCY]);
      for (int stage = READ_LATENCY; stage > 0; stage--) pipe[stage] = pipe[stage-1];
      pipe[0].valid = 1'b0;
      rd_en <= '0;
      nb_en <= '0;
      if (read_queue.size() > 0 && !rng.chance(read_gap)) begin
        automatic read_t request = read_queue.pop_front();
        automatic int port = request.port;
        if (request.neighbor) begin
          nb_en[port] <= 1'b1;
          nb_slot[3*port+:3] <= 3'(request.slot);
          nb_line[3*port+:3] <= 3'(request.plane);
          nb_group[5*port+:5] <= 5'(request.block_x);
          neighbor_reads++;
        end else begin
          rd_en[port] <= 1'b1;
          rd_slot[3*port+:3] <= 3'(request.slot);
          rd_plane[2*port+:2] <= 2'(request.plane);
          rd_block_x[3*port+:3] <= 3'(request.block_x);
          rd_block_y[3*port+:3] <= 3'(request.block_y);
          block_reads++;
        end
        pipe[0] = request;
      end

      // Release the oldest slot once it is read and held
      src_release <= 1'b0;
      if (!src_release && loaded.size() > 0 && loaded[0].queued && loaded[0].reads_left == 0) begin
        if (loaded[0].hold_until == 0) begin
          loaded[0].hold_until = cycle + longint'(rng.range(1, hold_max + 1));
          if (released_count == hold_at) begin
            loaded[0].hold_until += longint'(hold_cycles);
            $display("consumer holds CTU %0d for %0d cycles from cycle %0d", released_count, hold_cycles, cycle);
          end
        end
        if (cycle >= loaded[0].hold_until) begin
          if (!src_cons_valid || int'(src_cons_slot) != loaded[0].slot) begin
            fail($sformatf("release of slot %0d: cons_valid %0d cons_slot %0d", loaded[0].slot, src_cons_valid,
                           src_cons_slot));
          end
          src_release <= 1'b1;
          void'(loaded.pop_front());
          released_count++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Source stalls before the CbCr line that ends each CTU row
  // ---------------------------------------------------------------------------------------------

  int row_stall;
  int stall_left;
  int stream_line;
  int stream_picture;
  int stalls;

  always @(posedge clk) begin
    if (!rst_n) begin
      stall_reg <= 1'b0;
      stall_left = 0;
      stream_line = 0;
    end else begin
      if (stall_left > 0) begin
        stall_left--;
        if (stall_left == 0) stall_reg <= 1'b0;
      end
      if (s_axis_tvalid && s_axis_tready) begin
        if (source_tuser[0]) stream_line = 0;
        if (source_tlast) begin
          stream_line++;
          if (row_stall > 0 && (stream_line % 96 == 95 || stream_line == 3 * int'(stream_height) / 2 - 1)) begin
            stall_reg <= 1'b1;
            stall_left = row_stall;
            stalls++;
          end
        end
      end
    end
  end

  // Count with nonblocking updates, because the unit samples the masked tlast at the same edge
  always @(posedge clk) begin
    if (rst_n && s_axis_tvalid && s_axis_tready) begin
      if (source_tlast) begin
        if (mid_cut && !mid_cut_done && mid_cut_position == mid_cut_line) begin
          $display("line %0d cut in its middle at cycle %0d", mid_cut_line, cycle);
          mid_cut_done <= 1'b1;
        end
        mid_cut_position <= source_tuser[0] ? 1 : mid_cut_position + 1;
      end else if (source_tuser[0]) begin
        mid_cut_position <= 0;
      end
    end
  end

  // Move the source's short line on after each one sent, for a run of short lines
  int short_left;
  int short_step;
  int short_line_now;

  always @(posedge clk) begin
    if (rst_n && s_axis_tvalid && s_axis_tready) begin
      if (source_tuser[0]) short_line_now = 0;
      if (source_tlast) begin
        if (short_left > 1 && short_line_now == source.short_line) begin
          source.short_line += short_step;
          short_left--;
        end
        short_line_now++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error pulses and the ready rule
  // ---------------------------------------------------------------------------------------------

  int line_errors;
  int sof_errors;
  int sof_beats;
  int picture_starts;
  longint unsigned ready_low_cycles;
  longint unsigned ready_room_cycles;
  bit ready_check;
  bit reset_before;

  // The store is full when the beat in hand opens a CTU row, a start of frame included, and both halves are held
  // by rows that are not yet loaded. The beat in hand is the oldest beat taken and not yet used, or the beat on
  // the port when there is none.
  wire hand_sof = dut.u_intake.head_valid ? dut.u_intake.head_sof : s_axis_tvalid && source_tuser[0];
  wire opens_row = (dut.u_intake.row_start && !dut.u_intake.row_open_reg) || hand_sof;
  wire store_full = opens_row && dut.u_intake.half_state_reg[0] != 2'd0 && dut.u_intake.half_state_reg[1] != 2'd0;

  longint unsigned reset_end;
  bit beat_after_reset;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_end = cycle + 1;
      beat_after_reset = 1'b0;
    end else if (s_axis_tvalid && s_axis_tready && !beat_after_reset && reset_end != 0) begin
      beat_after_reset = 1'b1;
      $display("first beat after reset taken %0d cycles after reset ended", cycle - reset_end);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (err_line) line_errors++;
      if (err_sof) sof_errors++;
      if (s_axis_tvalid && s_axis_tready && source_tuser[0] && !aborting) sof_beats++;
      if (picture_start) picture_starts++;
      if (!s_axis_tready) ready_low_cycles++;
      if (ready_check && !aborting && !s_axis_tready && !store_full) begin
        if (ready_room_cycles == 0 && s_axis_tvalid) begin
          $display("s_axis_tready low with room in the store at cycle %0d, port offers beat %0d of stream line %0d",
                   cycle, port_beat, port_line);
        end else if (ready_room_cycles == 0) begin
          $display("s_axis_tready low with room in the store at cycle %0d, port idle before beat %0d of stream line %0d",
                   cycle, port_beat, port_line);
        end
        ready_room_cycles++;
      end
      if (!reset_before && !s_axis_tready) fail("s_axis_tready low in the first cycle after reset");
    end
    reset_before = rst_n;
  end

  // Follow the stream position of the beat on the port
  int port_line;
  int port_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      port_line <= 0;
      port_beat <= 0;
    end else if (s_axis_tvalid && s_axis_tready) begin
      if (source_tlast) begin
        port_line <= source_tuser[0] ? 1 : port_line + 1;
        port_beat <= 0;
      end else begin
        port_line <= source_tuser[0] ? 0 : port_line;
        port_beat <= port_beat + 1;
      end
    end
  end

  // Print the position of the intake and of LOAD every +debug=N cycles
  int debug_every;
  initial debug_every = jv_plusarg_int("debug", 0);
  always @(posedge clk) begin
    if (debug_every != 0 && cycle % longint'(debug_every) == 0) begin
      $display("debug %0d: valid %0d ready %0d intake state %0d beat %0d member %0d pair %0d row %0d halves %0d %0d fifo %0d load state %0d step %0d ctu_valid %0d loaded %0d",
               cycle, s_axis_tvalid, s_axis_tready, dut.u_intake.state_reg, dut.u_intake.beat_reg, dut.u_intake.member_reg,
               dut.u_intake.pair_reg, dut.u_intake.row_reg, dut.u_intake.half_state_reg[0], dut.u_intake.half_state_reg[1],
               dut.u_intake.fifo_count_reg, dut.u_load.state_reg, dut.u_load.step_reg, ctu_valid, loaded_count);
    end
  end

  assign progress = !rst_n || (s_axis_tvalid && s_axis_tready) || (out_valid && out_ready) || src_release ||
                    aborting || stall_reg;

  // ---------------------------------------------------------------------------------------------
  // Scenario
  // ---------------------------------------------------------------------------------------------

  jv_picture sources[MAX_PICTURES];
  event abort_done;

  task automatic wait_loaded(int picture, int count, int limit);
    longint unsigned start = cycle;
    while (pictures_loaded[picture] < count && cycle - start < longint'(limit)) @(posedge clk);
    if (pictures_loaded[picture] < count) fail($sformatf("picture %0d: %0d of %0d CTUs loaded after %0d cycles",
                                                         picture, pictures_loaded[picture], count, limit));
  endtask

  task automatic wait_empty(string label);
    longint unsigned start = cycle;
    while (desc_queue.size() != 0 || sent.size() != 0 || loaded.size() != 0 || ctu_valid || !idle) begin
      @(posedge clk);
      if (cycle - start > 3_000_000) begin
        fail($sformatf("%s: not empty after %0d cycles (queued %0d, taken %0d, loaded %0d)", label,
                       cycle - start, desc_queue.size(), sent.size(), loaded.size()));
        return;
      end
    end
  endtask

  task automatic send(int picture);
    @(negedge clk);
    stream_width = 12'(picture_width[picture]);
    stream_height = 12'(picture_height[picture]);
    stream_ten_bit = picture_bits[picture] == 10;
    $display("picture %0d: %0dx%0d at %0d bits, %0d CTUs", picture, picture_width[picture], picture_height[picture],
             picture_bits[picture], ctu_columns(picture) * ctu_rows(picture));
    source.send_picture(sources[picture]);
  endtask

  task automatic interrupt(string kind, int cycles);
    @(negedge clk);
    $display("%s at cycle %0d with %0d CTUs queued and %0d loaded", kind, cycle, desc_queue.size(), loaded.size());
    if (kind == "abort") aborting = 1'b1;
    else rst_n = 1'b0;
    desc_queue.delete();
    sent.delete();
    repeat (cycles) @(negedge clk);
    aborting = 1'b0;
    rst_n = 1'b1;
    -> abort_done;
  endtask

  initial begin
    string scenario;
    int fault_picture;
    int fault_line;
    int fault_beats;
    int fault_count;
    int sof_line;
    string fault;
    int cut_picture;
    int cut_after;
    int expected_line_errors;
    int expected_sof_errors;

    rng = new("tb");
    failures = 0;
    rst_n = 1'b0;
    aborting = 1'b0;
    stream_width = '0;
    stream_height = '0;
    stream_ten_bit = 1'b0;
    out_stall = jv_plusarg_int("out_stall", 0);
    hold_max = jv_plusarg_int("hold_max", 0);
    hold_at = jv_plusarg_int("hold_at", -1);
    hold_cycles = jv_plusarg_int("hold_cycles", 0);
    read_gap = jv_plusarg_int("read_gap", 0);
    desc_gap = jv_plusarg_int("desc_gap", 0);
    row_stall = jv_plusarg_int("row_stall", 0);
    ready_check = jv_plusarg_int("ready_check", 0) != 0;
    scenario = jv_plusarg_string("scenario", "normal");
    fault = jv_plusarg_string("fault", "none");
    fault_picture = jv_plusarg_int("fault_picture", -1);
    fault_line = jv_plusarg_int("fault_line", -1);
    fault_beats = jv_plusarg_int("fault_beats", 1);
    fault_count = jv_plusarg_int("fault_count", 1);
    short_step = jv_plusarg_int("fault_step", 1);
    sof_line = jv_plusarg_int("sof_line", fault_line);
    cut_picture = jv_plusarg_int("cut_picture", -1);
    cut_after = jv_plusarg_int("cut_after", 1);
    load_pictures();
    load_fault_lists();
    for (int i = 0; i < picture_count; i++) sources[i] = source_picture(i);
    $display("tb_stream: %0d pictures, scenario %s, fault %s", picture_count, scenario, fault);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    for (int picture = 0; picture < picture_count; picture++) begin
      begin
        automatic int beats_of[int] = listed_beats[picture];
        foreach (beats_of[line]) source.inject_line_beats(line, beats_of[line]);
      end
      if (listed_cut[picture] > 0) source.inject_early_sof(listed_cut[picture]);
      if (picture == fault_picture) begin
        case (fault)
          "short": begin
            source.inject_short_line(fault_line, fault_beats);
            short_left = fault_count;
          end
          "short_sof": begin
            source.inject_short_line(fault_line, fault_beats);
            source.inject_early_sof(sof_line);
            short_left = fault_count;
            mid_cut = jv_plusarg_int("mid_cut", 0) != 0;
            mid_cut_line = sof_line - 1;
          end
          "long": source.inject_long_line(fault_line, fault_beats);
          "sof": source.inject_early_sof(fault_line);
          default: ;
        endcase
      end
      if (picture == cut_picture) begin
        // Abort or reset while the picture streams in, then go on with the next one
        queue_descriptors(picture);
        fork
          send(picture);
          begin
            wait_loaded(picture, cut_after, 2_000_000);
            interrupt(scenario, 20);
          end
        join
        if (source.dropped) $display("the source dropped the rest of picture %0d at the reset", picture);
        continue;
      end
      queue_descriptors(picture);
      send(picture);
    end
    wait_empty("end");

    // Final checks
    repeat (20) @(posedge clk);
    expected_line_errors = fault == "long" ? 1 : 0;
    if (fault == "short" || fault == "short_sof") expected_line_errors = mid_cut ? fault_count - 1 : fault_count;
    if (mid_cut && !mid_cut_done) fail("the line before the early start of frame was not cut in its middle");
    expected_sof_errors = (fault == "sof" || fault == "short_sof") ? 1 : 0;
    expected_line_errors += listed_lines;
    expected_sof_errors += listed_cuts;
    if (line_errors != expected_line_errors) fail($sformatf("%0d line length errors, expected %0d", line_errors,
                                                            expected_line_errors));
    if (sof_errors != expected_sof_errors) fail($sformatf("%0d early start errors, expected %0d", sof_errors,
                                                          expected_sof_errors));
    for (int picture = 0; picture < picture_count; picture++) begin
      automatic int count = ctu_columns(picture) * ctu_rows(picture);
      if (picture != cut_picture && pictures_loaded[picture] != count) begin
        fail($sformatf("picture %0d: %0d of %0d CTUs loaded", picture, pictures_loaded[picture], count));
      end
    end
    if (!idle) fail("idle low at the end");
    if (src_cons_valid) fail("a source slot is still filled at the end");
    $display("reads: %0d block reads and %0d neighbor reads checked over %0d CTUs loaded and %0d released",
             block_reads, neighbor_reads, loaded_count, released_count);
    $display("source: %0d beats, %0d stall cycles, %0d cycles with s_axis_tready low, %0d row-end stalls",
             source.beats_sent, source.stall_cycles, ready_low_cycles, stalls);
    $display("errors: %0d line length, %0d early start", line_errors, sof_errors);
    $display("picture starts: %0d reported for %0d start-of-frame beats taken", picture_starts, sof_beats);
    if (picture_starts != sof_beats) fail($sformatf("%0d picture starts reported for %0d start-of-frame beats",
                                                    picture_starts, sof_beats));
    if (ready_check) begin
      $display("ready: %0d cycles with s_axis_tready low while the store had room", ready_room_cycles);
      if (ready_room_cycles != 0) fail($sformatf("s_axis_tready low for %0d cycles with room in the store",
                                                 ready_room_cycles));
    end
    $display("LOAD busy cycles: %0d CTUs reported, max %0d (bound %0d), at most %0d over the figure", stat_count,
             stat_max, `JV_STAGE_BOUND, stat_fill_max);
    if (stat_count < released_count) fail($sformatf("%0d busy reports for %0d CTUs", stat_count, released_count));
    if (released_count == 0) fail("no CTU was loaded");
    if (axis_check.failures != 0) fail($sformatf("%0d stream protocol failures", axis_check.failures));
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", failures);
    $finish;
  end

endmodule
