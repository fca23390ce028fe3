// Recon-out slot store

`include "jv_defs.vh"

module jv_recw_store (
    input wire clk,

    // Sample writes from RECON
    input wire                       wr_en,
    input wire                       wr_slot,
    input wire [                1:0] wr_plane,
    input wire [                5:0] wr_y,
    input wire [                1:0] wr_x16,
    input wire [               15:0] wr_mask,
    input wire [16*`JV_SAMPLE_W-1:0] wr_data,

    // Side-data writes from RECON
    input wire                      side_wr_en,
    input wire                      side_wr_slot,
    input wire [               1:0] side_wr_beat,
    input wire [`JV_AXI_DATA_W-1:0] side_wr_data,

    // Sample reads, one bank pair a cycle
    input  wire                       rd_en,
    input  wire                       rd_slot,
    input  wire                       rd_chroma,
    input  wire [                5:0] rd_y,
    input  wire                       rd_pair,
    output wire [16*`JV_SAMPLE_W-1:0] rd_bank_a,
    output wire [16*`JV_SAMPLE_W-1:0] rd_bank_b,

    // Side-data reads
    input  wire                      side_rd_en,
    input  wire                      side_rd_slot,
    input  wire [               1:0] side_rd_beat,
    output wire [`JV_AXI_DATA_W-1:0] side_rd_data
);

  // Bank A holds even luma groups and Cb, bank B odd luma groups and Cr, so that one address serves a beat
  localparam integer DEPTH = 384;
  localparam integer ADDR_W = 9;
  localparam [1:0] PLANE_LUMA = 2'd0;
  localparam [1:0] PLANE_CB = 2'd1;

  reg  [ADDR_W-1:0] write_addr;
  reg               write_bank_b;
  wire [ADDR_W-1:0] read_addr;

  // Decode the write address
  always @(*) begin
    if (wr_plane == PLANE_LUMA) begin
      write_addr   = {1'b0, wr_slot, wr_y, wr_x16[1]};
      write_bank_b = wr_x16[0];
    end else begin
      write_addr   = {2'b10, wr_slot, wr_y[4:0], wr_x16[0]};
      write_bank_b = wr_plane != PLANE_CB;
    end
  end

  assign read_addr = rd_chroma ? {2'b10, rd_slot, rd_y[4:0], rd_pair} : {1'b0, rd_slot, rd_y, rd_pair};

  // Write the enabled samples into one bank, a lane per sample
  wire [15:0] write_lanes = wr_en ? wr_mask : 16'd0;

  jv_ram_1r1w #(
      .WIDTH(16 * `JV_SAMPLE_W),
      .DEPTH(DEPTH),
      .LANES(16)
  ) u_bank_a (
      .clk  (clk),
      .we   (write_bank_b ? 16'd0 : write_lanes),
      .waddr(write_addr),
      .wdata(wr_data),
      .re   (rd_en),
      .raddr(read_addr),
      .rdata(rd_bank_a)
  );

  jv_ram_1r1w #(
      .WIDTH(16 * `JV_SAMPLE_W),
      .DEPTH(DEPTH),
      .LANES(16)
  ) u_bank_b (
      .clk  (clk),
      .we   (write_bank_b ? write_lanes : 16'd0),
      .waddr(write_addr),
      .wdata(wr_data),
      .re   (rd_en),
      .raddr(read_addr),
      .rdata(rd_bank_b)
  );

  // Side data, four beats per slot
  jv_ram_1r1w #(
      .WIDTH(`JV_AXI_DATA_W),
      .DEPTH(8)
  ) u_side (
      .clk  (clk),
      .we   (side_wr_en),
      .waddr({side_wr_slot, side_wr_beat}),
      .wdata(side_wr_data),
      .re   (side_rd_en),
      .raddr({side_rd_slot, side_rd_beat}),
      .rdata(side_rd_data)
  );

endmodule
