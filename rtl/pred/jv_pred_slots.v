// Result slots of sample requests

module jv_pred_slots (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // Buffer for the next sample request
    input  wire       allocate,
    output wire       free_slot,
    output wire [1:0] next_slot,

    // Prediction writes of a step
    input wire         in_valid,
    input wire         in_chroma,
    input wire         in_small,
    input wire [  2:0] in_row,
    input wire [  1:0] in_column,
    input wire         in_last,
    input wire         in_score,
    input wire [  1:0] in_slot,
    input wire [639:0] in_pred_a,
    input wire [639:0] in_pred_b,

    // Result port
    output wire         pred_valid,
    output wire         pred_slot,
    input  wire         pred_rd_en,
    input  wire         pred_rd_slot,
    input  wire [  1:0] pred_rd_plane,
    input  wire [  2:0] pred_rd_block_x,
    input  wire [  2:0] pred_rd_block_y,
    output wire [639:0] pred_rd_data,
    input  wire         pred_release,
    output wire         slots_empty
);

  localparam integer ADDR_W = 8;
  localparam integer DEPTH = 144;
  localparam [1:0] BUFFERS = 2'd3;

  // Three buffers are taken and completed in order. The requester sees two slots used in turn, the names of
  // the oldest unreleased request and the one after it, so a third result can be formed while two wait
  reg  [1:0] allocate_ptr_reg;
  reg  [1:0] head_reg;
  reg        head_name_reg;
  reg  [1:0] taken_reg;
  reg  [1:0] complete_reg;

  wire       write = in_valid && !in_score;
  wire       complete = write && in_last;
  wire       release_slot = pred_release && pred_valid;
  wire [1:0] allocate_next = (allocate_ptr_reg == BUFFERS - 2'd1) ? 2'd0 : allocate_ptr_reg + 2'd1;
  wire [1:0] head_next = (head_reg == BUFFERS - 2'd1) ? 2'd0 : head_reg + 2'd1;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      allocate_ptr_reg <= 2'd0;
      head_reg <= 2'd0;
      head_name_reg <= 1'b0;
      taken_reg <= 2'd0;
      complete_reg <= 2'd0;
    end else begin
      if (allocate) begin
        allocate_ptr_reg <= allocate_next;
      end
      if (release_slot) begin
        head_reg <= head_next;
        head_name_reg <= !head_name_reg;
      end
      taken_reg <= taken_reg + {1'b0, allocate} - {1'b0, release_slot};
      complete_reg <= complete_reg + {1'b0, complete} - {1'b0, release_slot};
    end
  end

  assign free_slot   = (taken_reg != BUFFERS) && !clear;
  assign next_slot   = allocate_ptr_reg;
  assign pred_valid  = (complete_reg != 2'd0) && !clear;
  assign pred_slot   = head_name_reg;
  assign slots_empty = (taken_reg == 2'd0);

  // Bank 0 holds luma blocks of even column and Cb, bank 1 odd columns and Cr, 48 blocks a buffer each
  wire [ADDR_W-1:0] write_addr = {1'b0, in_slot, 5'd0} + {2'd0, in_slot, 4'd0} +
      (in_chroma ? {4'b0010, in_row[1:0], in_column} : {3'd0, in_row, in_column});
  wire write_b = write && !(in_small && !in_chroma);

  // Read the head buffer under the head's name, and the buffer after it under the other name
  wire [1:0] read_buffer = (pred_rd_slot == head_name_reg) ? head_reg : head_next;
  wire luma = (pred_rd_plane == 2'd0);
  wire [2:0] read_row = pred_rd_block_y;
  wire [1:0] read_column = luma ? pred_rd_block_x[2:1] : pred_rd_block_x[1:0];
  wire [ADDR_W-1:0] read_addr = {1'b0, read_buffer, 5'd0} + {2'd0, read_buffer, 4'd0} +
      (luma ? {3'd0, read_row, read_column} : {4'b0010, read_row[1:0], read_column});
  wire read_bank1 = luma ? pred_rd_block_x[0] : pred_rd_plane[1];

  wire [639:0] bank0_data;
  wire [639:0] bank1_data;

  jv_ram_1r1w #(
      .WIDTH(640),
      .DEPTH(DEPTH)
  ) u_bank0 (
      .clk  (clk),
      .we   (write),
      .waddr(write_addr),
      .wdata(in_pred_a),
      .re   (pred_rd_en),
      .raddr(read_addr),
      .rdata(bank0_data)
  );

  jv_ram_1r1w #(
      .WIDTH(640),
      .DEPTH(DEPTH)
  ) u_bank1 (
      .clk  (clk),
      .we   (write_b),
      .waddr(write_addr),
      .wdata(in_pred_b),
      .re   (pred_rd_en),
      .raddr(read_addr),
      .rdata(bank1_data)
  );

  // Return the block in the second cycle
  reg         bank1_reg;
  reg [639:0] data_reg;

  always @(posedge clk) begin
    bank1_reg <= read_bank1;
    data_reg  <= bank1_reg ? bank1_data : bank0_data;
  end

  assign pred_rd_data = data_reg;

endmodule
