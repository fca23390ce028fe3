// Transpose memory checker
module jv_tpm_chk #(
    parameter LANE_W = 16,
    parameter ROW_W  = 6
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 wr_en,
    input logic [          1:0] wr_size,
    input logic [          4:0] wr_beat,
    input logic [    ROW_W-1:0] wr_row,
    input logic [32*LANE_W-1:0] wr_data,
    input logic                 rd_en,
    input logic [          1:0] rd_size,
    input logic [          4:0] rd_beat,
    input logic [    ROW_W-1:0] rd_base,
    input logic [32*LANE_W-1:0] rd_data
);

  localparam ROWS = 1 << ROW_W;

  // Shadow copy of the memory by ring row and beat lane, independent of the bank mapping
  logic [LANE_W-1:0] shadow[ROWS][32];
  logic [ROWS-1:0] written = '0;

  always_ff @(posedge clk) begin
    if (rst_n && wr_en) begin
      for (int lane = 0; lane < 32; lane++) begin
        shadow[wr_row][lane] <= wr_data[lane*LANE_W+:LANE_W];
      end
      written[wr_row] <= 1'b1;
    end
  end

  // Expected transposed beat: lane j*N + v holds element (v, beat*p + j) of the block
  logic [32*LANE_W-1:0] expected;
  logic known;

  always_comb begin
    int points;
    int per_beat;
    int row_offset;
    int column;
    int source_lane;
    logic [ROW_W-1:0] row;

    points = 4 << rd_size;
    per_beat = 32 / points;
    known = 1'b1;
    expected = '0;
    for (int lane = 0; lane < 32; lane++) begin
      column = 0;
      if (points == 4) begin
        row_offset  = 0;
        source_lane = (lane & 16) | ((lane & 3) << 2) | ((lane >> 2) & 3);
      end else begin
        column = rd_beat * per_beat + lane / points;
        row_offset = (lane % points) / per_beat;
        source_lane = ((lane % points) % per_beat) * points + column;
      end
      row = rd_base + ROW_W'(row_offset);
      expected[lane*LANE_W+:LANE_W] = shadow[row][source_lane];
      if (!written[row]) known = 1'b0;
    end
  end

  logic check_q = 1'b0;
  logic [32*LANE_W-1:0] expected_q;
  logic [1:0] size_q;

  always_ff @(posedge clk) begin
    check_q <= rst_n && rd_en && known;
    expected_q <= expected;
    size_q <= rd_size;
  end

  // One bank port: a write and a read never share a cycle
  a_single_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_en && rd_en));

  // Every read returns the transpose of what was written, so no two elements met in one bank
  a_transpose :
  assert property (@(posedge clk) disable iff (!rst_n) check_q |-> (rd_data == expected_q));

  c_read_4 :
  cover property (@(posedge clk) check_q && size_q == 2'd0);
  c_read_8 :
  cover property (@(posedge clk) check_q && size_q == 2'd1);
  c_read_16 :
  cover property (@(posedge clk) check_q && size_q == 2'd2);
  c_read_32 :
  cover property (@(posedge clk) check_q && size_q == 2'd3);
  c_read_wraps :
  cover property (@(posedge clk) rd_en && rd_size == 2'd3 && rd_base > ROW_W'(ROWS - 32));

endmodule

bind jv_tpm jv_tpm_chk #(
    .LANE_W(LANE_W),
    .ROW_W (ROW_W)
) u_jv_tpm_chk (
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
