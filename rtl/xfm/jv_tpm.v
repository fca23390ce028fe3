// Transpose memory
`include "jv_defs.vh"

module jv_tpm #(
    parameter LANE_W = `JV_COEF_W,
    parameter ROW_W  = 6
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            wr_en,
    input  wire [      `JV_XFM_SIZE_W-1:0] wr_size,
    input  wire [                     4:0] wr_beat,
    input  wire [               ROW_W-1:0] wr_row,
    input  wire [`JV_XFM_LANES*LANE_W-1:0] wr_data,
    input  wire                            rd_en,
    input  wire [      `JV_XFM_SIZE_W-1:0] rd_size,
    input  wire [                     4:0] rd_beat,
    input  wire [               ROW_W-1:0] rd_base,
    output wire [`JV_XFM_LANES*LANE_W-1:0] rd_data
);

  localparam BANKS = `JV_XFM_LANES;
  localparam ROWS = 1 << ROW_W;

  // Index of a lane rotated by amount inside its group of points lanes
  function integer rotate_index(input integer index, input integer amount, input integer points);
    begin
      rotate_index = (index - (index % points)) + ((index + amount + BANKS) % points);
    end
  endfunction

  // Find where an output lane sits in the rotated read beat
  function integer swap_index(input integer lane, input integer points);
    begin
      case (points)
        16: swap_index = ((lane & 1) << 4) | (lane & 14) | ((lane >> 4) & 1);
        8: swap_index = ((lane & 3) << 3) | (lane & 4) | ((lane >> 3) & 3);
        4: swap_index = (lane & 16) | ((lane & 3) << 2) | ((lane >> 2) & 3);
        default: swap_index = lane;
      endcase
    end
  endfunction

  // Rotate by p times the beat index
  function [4:0] beat_shift(input [`JV_XFM_SIZE_W-1:0] size, input [4:0] beat);
    begin
      case (size)
        `JV_XFM_SIZE_32: beat_shift = beat;
        `JV_XFM_SIZE_16: beat_shift = {1'b0, beat[2:0], 1'b0};
        `JV_XFM_SIZE_8: beat_shift = {2'b00, beat[0], 2'b00};
        default: beat_shift = 5'd0;
      endcase
    end
  endfunction

  genvar stage, lane, bank;

  // Rotate every vector group of the row beat onto its banks
  wire [4:0] write_shift = beat_shift(wr_size, wr_beat);
  wire [BANKS*LANE_W-1:0] write_stage[0:5];

  assign write_stage[0] = wr_data;

  for (stage = 0; stage < 5; stage = stage + 1) begin : g_write_stage
    for (lane = 0; lane < BANKS; lane = lane + 1) begin : g_lane
      wire [LANE_W-1:0] keep = write_stage[stage][lane*LANE_W+:LANE_W];
      wire [LANE_W-1:0] from_32 = write_stage[stage][rotate_index(lane, -(1<<stage), 32)*LANE_W+:LANE_W];
      wire [LANE_W-1:0] rotated;

      // Only the sizes whose rotation amount has this bit see a shorter segment
      if (stage == 2) begin : g_three
        wire [LANE_W-1:0] from_16 = write_stage[stage][rotate_index(lane, -(1<<stage), 16)*LANE_W+:LANE_W];
        wire [LANE_W-1:0] from_8 = write_stage[stage][rotate_index(lane, -(1<<stage), 8)*LANE_W+:LANE_W];
        assign rotated = (wr_size == `JV_XFM_SIZE_32) ? from_32 : (wr_size == `JV_XFM_SIZE_16) ? from_16 : from_8;
      end else if (stage == 1 || stage == 3) begin : g_two
        wire [LANE_W-1:0] from_16 = write_stage[stage][rotate_index(lane, -(1<<stage), 16)*LANE_W+:LANE_W];
        assign rotated = (wr_size == `JV_XFM_SIZE_32) ? from_32 : from_16;
      end else begin : g_one
        assign rotated = from_32;
      end

      assign write_stage[stage+1][lane*LANE_W+:LANE_W] = write_shift[stage] ? rotated : keep;
    end
  end

  // Compute the ring row that every bank reads
  wire [ROW_W-1:0] read_row[0:BANKS-1];

  for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_read_row
    localparam [4:0] BANK_ID = bank;
    reg [4:0] relative;

    always @* begin
      case (rd_size)
        `JV_XFM_SIZE_32: relative = BANK_ID - rd_beat;
        `JV_XFM_SIZE_16: relative = {2'b00, BANK_ID[3:1] - rd_beat[2:0]};
        `JV_XFM_SIZE_8: relative = {4'b0000, BANK_ID[2] ^ rd_beat[0]};
        default: relative = 5'd0;
      endcase
    end

    assign read_row[bank] = rd_base + {{(ROW_W - 5) {1'b0}}, relative};
  end

  // Keep the banks idle in reset
  wire [BANKS*LANE_W-1:0] bank_rdata;
  wire bank_enable = rst_n && (wr_en || rd_en);

  for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
    jv_ram_sp #(
        .WIDTH(LANE_W),
        .DEPTH(ROWS)
    ) u_bank (
        .clk  (clk),
        .en   (bank_enable),
        .we   (wr_en),
        .addr (wr_en ? wr_row : read_row[bank]),
        .wdata(write_stage[5][bank*LANE_W+:LANE_W]),
        .rdata(bank_rdata[bank*LANE_W+:LANE_W])
    );
  end

  // Hold the read selection for the data that returns next cycle
  reg [`JV_XFM_SIZE_W-1:0] read_size_reg;
  reg [4:0] read_shift_reg;

  always @(posedge clk) begin
    if (rd_en) begin
      read_size_reg  <= rd_size;
      read_shift_reg <= beat_shift(rd_size, rd_beat);
    end
  end

  // Rotate every segment back by p * beat
  wire [BANKS*LANE_W-1:0] read_stage[0:5];

  assign read_stage[0] = bank_rdata;

  for (stage = 0; stage < 5; stage = stage + 1) begin : g_read_stage
    for (lane = 0; lane < BANKS; lane = lane + 1) begin : g_lane
      wire [LANE_W-1:0] keep = read_stage[stage][lane*LANE_W+:LANE_W];
      wire [LANE_W-1:0] from_32 = read_stage[stage][rotate_index(lane, 1<<stage, 32)*LANE_W+:LANE_W];
      wire [LANE_W-1:0] rotated;

      if (stage == 2) begin : g_three
        wire [LANE_W-1:0] from_16 = read_stage[stage][rotate_index(lane, 1<<stage, 16)*LANE_W+:LANE_W];
        wire [LANE_W-1:0] from_8 = read_stage[stage][rotate_index(lane, 1<<stage, 8)*LANE_W+:LANE_W];
        assign rotated = (read_size_reg == `JV_XFM_SIZE_32) ? from_32 :
                         (read_size_reg == `JV_XFM_SIZE_16) ? from_16 : from_8;
      end else if (stage == 1 || stage == 3) begin : g_two
        wire [LANE_W-1:0] from_16 = read_stage[stage][rotate_index(lane, 1<<stage, 16)*LANE_W+:LANE_W];
        assign rotated = (read_size_reg == `JV_XFM_SIZE_32) ? from_32 : from_16;
      end else begin : g_one
        assign rotated = from_32;
      end

      assign read_stage[stage+1][lane*LANE_W+:LANE_W] = read_shift_reg[stage] ? rotated : keep;
    end
  end

  // Gather the transposed vectors into beat order
  for (lane = 0; lane < BANKS; lane = lane + 1) begin : g_gather
    wire [LANE_W-1:0] from_32 = read_stage[5][swap_index(lane, 32)*LANE_W+:LANE_W];
    wire [LANE_W-1:0] from_16 = read_stage[5][swap_index(lane, 16)*LANE_W+:LANE_W];
    wire [LANE_W-1:0] from_8 = read_stage[5][swap_index(lane, 8)*LANE_W+:LANE_W];
    wire [LANE_W-1:0] from_4 = read_stage[5][swap_index(lane, 4)*LANE_W+:LANE_W];
    reg  [LANE_W-1:0] gathered;

    always @* begin
      case (read_size_reg)
        `JV_XFM_SIZE_32: gathered = from_32;
        `JV_XFM_SIZE_16: gathered = from_16;
        `JV_XFM_SIZE_8: gathered = from_8;
        default: gathered = from_4;
      endcase
    end

    assign rd_data[lane*LANE_W+:LANE_W] = gathered;
  end

endmodule
