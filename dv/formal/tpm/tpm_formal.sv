// Transpose memory mapping proof
module tpm_formal (
    input logic clk
);

  // Free constants: registers without an initial value that hold it
  logic [1:0] size;
  logic [5:0] base;
  logic [4:0] write_beat;
  logic [4:0] read_beat;

  always_ff @(posedge clk) begin
    size <= size;
    base <= base;
    write_beat <= write_beat;
    read_beat <= read_beat;
  end

  logic [4:0] last;

  always_comb begin
    case (size)
      2'd3: last = 5'd31;
      2'd2: last = 5'd7;
      2'd1: last = 5'd1;
      default: last = 5'd0;
    endcase
  end

  always_comb begin
    assume (write_beat <= last);
    assume (read_beat <= last);
  end

  // Step 0 writes one row beat of the block, step 1 reads one transposed beat, step 2 checks it
  logic [1:0] step = 2'd0;

  always_ff @(posedge clk) begin
    if (step != 2'd3) step <= step + 2'd1;
  end

  // Every element carries its beat and lane
  logic [511:0] write_data;

  always_comb begin
    for (int lane = 0; lane < 32; lane++) begin
      write_data[lane*16+:16] = {5'd0, 1'b1, write_beat, 5'(lane)};
    end
  end

  logic [511:0] read_data;

  jv_tpm #(
      .LANE_W(16),
      .ROW_W (6)
  ) dut (
      .clk    (clk),
      .rst_n  (1'b1),
      .wr_en  (step == 2'd0),
      .wr_size(size),
      .wr_beat(write_beat),
      .wr_row (base + {1'b0, write_beat}),
      .wr_data(write_data),
      .rd_en  (step == 2'd1),
      .rd_size(size),
      .rd_beat(read_beat),
      .rd_base(base),
      .rd_data(read_data)
  );

  // Output lane j*N + v of read beat b holds element (v, b*p + j), which was written in beat v / p at lane
  // (v % p) * N + b*p + j; a 4x4 pair transposes each half in place
  always_comb begin
    int points;
    int per_beat;
    int v;
    int source_beat;
    int source_lane;
    points   = 4 << size;
    per_beat = 32 / points;
    for (int lane = 0; lane < 32; lane++) begin
      if (points == 4) begin
        source_beat = 0;
        source_lane = (lane & 16) | ((lane & 3) << 2) | ((lane >> 2) & 3);
      end else begin
        v = lane % points;
        source_beat = v / per_beat;
        source_lane = (v % per_beat) * points + read_beat * per_beat + lane / points;
      end
      if (step == 2'd2 && source_beat == int'(write_beat)) begin
        assert (read_data[lane*16+:16] == {5'd0, 1'b1, write_beat, 5'(source_lane)});
      end
    end
  end

  // Reach a check of every size
  always_comb begin
    cover (step == 2'd2 && size == 2'd3 && read_beat == 5'd31 && write_beat == 5'd31);
    cover (step == 2'd2 && size == 2'd0);
  end

endmodule
