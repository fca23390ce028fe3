// Reconstruction write data

`include "jv_defs.vh"

module jv_recw_beat (
    input wire clk,
    input wire rst_n,
    input wire ten_bit,

    // CTU widths of both slots
    input wire [6:0] width0,
    input wire [6:0] width1,

    // Oldest burst waiting for data
    input  wire       burst_valid,
    input  wire       burst_slot,
    input  wire       burst_chroma,
    input  wire [5:0] burst_y,
    input  wire [1:0] burst_beat,
    input  wire [1:0] burst_len_m1,
    output wire       burst_pop,

    // Store read port
    output wire                       rd_en,
    output wire                       rd_slot,
    output wire                       rd_chroma,
    output wire [                5:0] rd_y,
    output wire                       rd_pair,
    input  wire [16*`JV_SAMPLE_W-1:0] rd_bank_a,
    input  wire [16*`JV_SAMPLE_W-1:0] rd_bank_b,

    // Write data of the rec_ client
    output wire                      w_valid,
    input  wire                      w_ready,
    output wire [`JV_AXI_DATA_W-1:0] w_data,
    output wire [`JV_AXI_STRB_W-1:0] w_strb,
    output wire                      w_last,
    output wire                      idle
);

  localparam integer BEAT_W = `JV_AXI_DATA_W + `JV_AXI_STRB_W + 1;
  localparam integer SW = `JV_SAMPLE_W;

  reg [1:0] part_reg;
  reg read_valid_reg;
  reg read_chroma_reg;
  reg read_odd_reg;
  reg read_last_reg;
  reg [`JV_AXI_STRB_W-1:0] read_strb_reg;

  wire [2:0] beat_count;
  wire beat_head_valid;
  wire [BEAT_W-1:0] beat_head;

  // Issue one read a cycle while the beat buffer has room for it
  wire room = {1'b0, beat_count} + {3'd0, read_valid_reg} <= 4'd2;
  wire issue = burst_valid && room;
  wire [1:0] beat = burst_beat + part_reg;
  wire last = part_reg == burst_len_m1;

  always @(posedge clk) begin
    if (!rst_n) begin
      part_reg <= 2'd0;
    end else if (issue) begin
      part_reg <= last ? 2'd0 : part_reg + 1'b1;
    end
  end

  // Set the strobes of the bytes inside the CTU width
  wire [6:0] width = burst_slot ? width1 : width0;
  wire [7:0] row_bytes = ten_bit ? {width, 1'b0} : {1'b0, width};
  reg [`JV_AXI_STRB_W-1:0] strb;
  integer b;

  always @(*) begin
    for (b = 0; b < `JV_AXI_STRB_W; b = b + 1) begin
      strb[b] = {2'b00, beat, 5'd0} + {2'b00, b[6:0]} < {1'b0, row_bytes};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      read_chroma_reg <= burst_chroma;
      read_odd_reg    <= beat[0];
      read_last_reg   <= last;
      read_strb_reg   <= strb;
    end
  end

  // Pack the samples in the memory format
  reg [`JV_AXI_DATA_W-1:0] data;
  integer i;

  always @(*) begin
    data = {`JV_AXI_DATA_W{1'b0}};
    if (ten_bit && !read_chroma_reg) begin
      for (i = 0; i < 16; i = i + 1) begin
        data[16*i+:16] = {6'd0, read_odd_reg ? rd_bank_b[SW*i+:SW] : rd_bank_a[SW*i+:SW]};
      end
    end else if (ten_bit) begin
      for (i = 0; i < 8; i = i + 1) begin
        data[32*i+:16] = {6'd0, rd_bank_a[SW*(8*read_odd_reg+i)+:SW]};
        data[32*i+16+:16] = {6'd0, rd_bank_b[SW*(8*read_odd_reg+i)+:SW]};
      end
    end else if (!read_chroma_reg) begin
      for (i = 0; i < 16; i = i + 1) begin
        data[8*i+:8] = rd_bank_a[SW*i+:8];
        data[128+8*i+:8] = rd_bank_b[SW*i+:8];
      end
    end else begin
      for (i = 0; i < 16; i = i + 1) begin
        data[16*i+:8] = rd_bank_a[SW*i+:8];
        data[16*i+8+:8] = rd_bank_b[SW*i+:8];
      end
    end
  end

  jv_recw_fifo #(
      .WIDTH (BEAT_W),
      .DEPTH (4),
      .FLAG_W(1)
  ) u_beats (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push      (read_valid_reg),
      .push_data ({data, read_strb_reg, read_last_reg}),
      .pop       (w_ready),
      .head_valid(beat_head_valid),
      .head_data (beat_head),
      .count     (beat_count)
  );

  assign burst_pop = issue && last;
  assign rd_en     = issue;
  assign rd_slot   = burst_slot;
  assign rd_chroma = burst_chroma;
  assign rd_y      = burst_y;
  assign rd_pair   = ten_bit ? beat[1] : beat[0];
  assign w_valid   = beat_head_valid;
  assign w_data    = beat_head[BEAT_W-1:`JV_AXI_STRB_W+1];
  assign w_strb    = beat_head[`JV_AXI_STRB_W:1];
  assign w_last    = beat_head[0];
  assign idle      = !beat_head_valid && !read_valid_reg && part_reg == 2'd0;

endmodule
