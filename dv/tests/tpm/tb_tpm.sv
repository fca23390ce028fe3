// Transpose memory testbench
module tb_tpm;

  localparam LANE_W = 16;
  localparam ROW_W = 6;
  localparam RING_ROWS = 1 << ROW_W;
  localparam MAX_BLOCKS = 64;
  localparam WATCHDOG_CYCLES = 2000000;

  logic clk = 1'b0;
  always #5 clk = !clk;

  logic rst_n;

  logic wr_en;
  logic [1:0] wr_size;
  logic [4:0] wr_beat;
  logic [ROW_W-1:0] wr_row;
  logic [32*LANE_W-1:0] wr_data;
  logic rd_en;
  logic [1:0] rd_size;
  logic [4:0] rd_beat;
  logic [ROW_W-1:0] rd_base;
  logic [32*LANE_W-1:0] rd_data;

  jv_tpm #(
      .LANE_W(LANE_W),
      .ROW_W (ROW_W)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_size(wr_size),
      .wr_beat(wr_beat),
      .wr_row (wr_row),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_size(rd_size),
      .rd_beat(rd_beat),
      .rd_base(rd_base),
      .rd_data(rd_data)
  );

  // Blocks in flight: a ring of matrices, element [h][v][k] (h selects the block of a 4x4 pair)
  logic [LANE_W-1:0] matrix[MAX_BLOCKS][2][32][32];
  int block_size[MAX_BLOCKS];
  int block_base[MAX_BLOCKS];

  function automatic int beats_of(int size);
    return (size == 0) ? 1 : ((4 << size) * (4 << size)) / 32;
  endfunction

  // Row beat b of a block: vector j of the beat at lanes j*N to j*N + N - 1
  function automatic logic [32*LANE_W-1:0] row_beat(int slot, int beat);
    logic [32*LANE_W-1:0] data;
    int points = 4 << block_size[slot];
    int per_beat = 32 / points;
    for (int lane = 0; lane < 32; lane++) begin
      if (points == 4) data[lane*LANE_W+:LANE_W] = matrix[slot][lane/16][(lane%16)/4][lane%4];
      else data[lane*LANE_W+:LANE_W] = matrix[slot][0][beat*per_beat+lane/points][lane%points];
    end
    return data;
  endfunction

  // Transposed beat b: lane j*N + v holds element (v, b*p + j)
  function automatic logic [32*LANE_W-1:0] column_beat(int slot, int beat);
    logic [32*LANE_W-1:0] data;
    int points = 4 << block_size[slot];
    int per_beat = 32 / points;
    for (int lane = 0; lane < 32; lane++) begin
      if (points == 4) data[lane*LANE_W+:LANE_W] = matrix[slot][lane/16][lane%4][(lane%16)/4];
      else data[lane*LANE_W+:LANE_W] = matrix[slot][0][lane%points][beat*per_beat+lane/points];
    end
    return data;
  endfunction

  int seed;
  int blocks;
  int fixed_size;
  int write_gap;
  int read_gap;
  int reset_at;

  // Producer and consumer state
  int made;
  int write_slot;
  int write_beat_index;
  int ring_row;
  int live_rows;
  int written_blocks;
  int read_slot;
  int read_beat_index;
  int read_blocks;
  int errors;
  int checked_beats;
  int wrapped_reads;
  int size_count[4];
  logic [32*LANE_W-1:0] pending_expected;
  int cycle;

  task automatic make_block(int slot);
    int size;
    int style;
    size = (fixed_size >= 0) ? fixed_size : $urandom_range(3, 0);
    block_size[slot] = size;
    style = $urandom_range(2, 0);
    for (int h = 0; h < 2; h++) begin
      for (int v = 0; v < 32; v++) begin
        for (int k = 0; k < 32; k++) begin
          case (style)
            0: matrix[slot][h][v][k] = LANE_W'($urandom);
            1: matrix[slot][h][v][k] = LANE_W'((h << 12) | (v << 6) | k);
            default: matrix[slot][h][v][k] = ($urandom_range(1, 0) != 0) ? 16'h8000 : 16'h7fff;
          endcase
        end
      end
    end
    size_count[size]++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 2000;
    if (!$value$plusargs("size=%d", fixed_size)) fixed_size = -1;
    if (!$value$plusargs("write_gap=%d", write_gap)) write_gap = 0;
    if (!$value$plusargs("read_gap=%d", read_gap)) read_gap = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    void'($urandom(seed));
    $display("tb_tpm: seed %0d, %0d blocks, size %0d, write gap %0d%%, read gap %0d%%", seed, blocks, fixed_size,
             write_gap, read_gap);

    wr_en = 1'b0;
    rd_en = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    made = 0;
    write_slot = 0;
    write_beat_index = 0;
    ring_row = 0;
    live_rows = 0;
    written_blocks = 0;
    read_slot = 0;
    read_beat_index = 0;
    read_blocks = 0;
    errors = 0;
    checked_beats = 0;
    wrapped_reads = 0;
    size_count = '{default: 0};
    cycle = 0;

    while (read_blocks < blocks) begin
      logic want_write;
      logic want_read;

      // Accesses while in reset must not reach the banks: overwrite every live row with noise
      if (cycle == reset_at) begin
        $display("tb_tpm: reset at cycle %0d with %0d live rows", cycle, live_rows);
        @(negedge clk);
        rst_n = 1'b0;
        for (int noise = 0; noise < RING_ROWS; noise++) begin
          wr_en   = 1'b1;
          wr_size = 2'($urandom);
          wr_beat = 5'($urandom);
          wr_row  = ROW_W'(noise);
          for (int lane = 0; lane < 32; lane++) wr_data[lane*LANE_W+:LANE_W] = LANE_W'($urandom);
          rd_en = 1'b0;
          @(negedge clk);
        end
        wr_en = 1'b0;
        rst_n = 1'b1;
      end

      // A write needs a new row in the ring and a free matrix slot
      want_write = (made < blocks || write_beat_index != 0) && live_rows < RING_ROWS &&
                   (written_blocks - read_blocks) < MAX_BLOCKS - 1 && $urandom_range(99, 0) >= write_gap;
      want_read = (read_blocks < written_blocks) && $urandom_range(99, 0) >= read_gap;

      // One port: reads and writes take turns when both are ready
      if (want_write && want_read) begin
        if (cycle % 2 == 0) want_read = 1'b0;
        else want_write = 1'b0;
      end

      @(negedge clk);
      wr_en = 1'b0;
      rd_en = 1'b0;

      if (want_write) begin
        if (write_beat_index == 0) begin
          make_block(write_slot);
          block_base[write_slot] = ring_row;
          made++;
        end
        wr_en = 1'b1;
        wr_size = 2'(block_size[write_slot]);
        wr_beat = 5'(write_beat_index);
        wr_row = ROW_W'(ring_row);
        wr_data = row_beat(write_slot, write_beat_index);
        ring_row = (ring_row + 1) % RING_ROWS;
        live_rows++;
        if (write_beat_index == beats_of(block_size[write_slot]) - 1) begin
          write_beat_index = 0;
          write_slot = (write_slot + 1) % MAX_BLOCKS;
          written_blocks++;
        end else begin
          write_beat_index++;
        end
      end else if (want_read) begin
        rd_en = 1'b1;
        rd_size = 2'(block_size[read_slot]);
        rd_beat = 5'(read_beat_index);
        rd_base = ROW_W'(block_base[read_slot]);
        pending_expected = column_beat(read_slot, read_beat_index);
        if (block_base[read_slot] + beats_of(block_size[read_slot]) > RING_ROWS) wrapped_reads++;
        if (read_beat_index == beats_of(block_size[read_slot]) - 1) begin
          read_beat_index = 0;
          live_rows -= beats_of(block_size[read_slot]);
          read_slot = (read_slot + 1) % MAX_BLOCKS;
          read_blocks++;
          if (read_blocks % 500 == 0)
            $display("tb_tpm: %0d blocks read, %0d beats checked", read_blocks, checked_beats);
        end else begin
          read_beat_index++;
        end
      end

      // The memory answers a read at the clock edge that takes it
      @(posedge clk);
      #1;
      cycle++;
      if (rd_en) begin
        checked_beats++;
        if (rd_data !== pending_expected) begin
          errors++;
          if (errors <= 5)
            $display("tb_tpm: mismatch at cycle %0d: got %h expected %h", cycle, rd_data, pending_expected);
        end
      end
      if (cycle > WATCHDOG_CYCLES) begin
        $display("TEST FAILED: watchdog after %0d cycles", cycle);
        $finish;
      end
    end

    $display("tb_tpm: %0d blocks (4x4 pairs %0d, 8x8 %0d, 16x16 %0d, 32x32 %0d), %0d beats checked, %0d wrapped reads",
             read_blocks, size_count[0], size_count[1], size_count[2], size_count[3], checked_beats, wrapped_reads);
    if (errors == 0 && checked_beats > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
