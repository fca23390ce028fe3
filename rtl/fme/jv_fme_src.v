// Source copy of the DECIDE CTU

module jv_fme_src (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // Copy request for the CTU in the given slot
    input wire       start,
    input wire [2:0] slot,
    input wire [6:0] width,
    input wire [6:0] height,

    // Source slot block port 2, granted on alternate cycles
    input  wire         grant,
    output wire         rd_en,
    output wire [  2:0] rd_slot,
    output wire [  1:0] rd_plane,
    output wire [  2:0] rd_block_x,
    output wire [  2:0] rd_block_y,
    input  wire [639:0] rd_data,

    // Every block of the CTU copied, the groups copied so far in z-order, and a block written in this cycle
    output wire       copied,
    output wire [4:0] groups_ready,
    output wire       source_write,

    // The four 8x8 blocks of one group, one cycle after the read, once every group is copied
    input  wire          group_re,
    input  wire [   3:0] group_addr,
    output wire [2559:0] group_data
);

  reg        active_reg;
  reg [2:0]  slot_reg;
  reg [6:0]  issued_reg;
  reg [1:0]  pend_valid;
  reg [5:0]  pend_block0;
  reg [5:0]  pend_block1;
  reg [6:0]  landed0_reg;
  reg [6:0]  landed1_reg;

  // Block b is quadrant b mod 4 of group b / 4 in z-order
  wire [5:0] block = issued_reg[5:0];
  wire [2:0] block_x = {block[4], block[2], block[0]};
  wire [2:0] block_y = {block[5], block[3], block[1]};
  wire outside = ({1'b0, block[4], block[2], 4'd0} >= width) || ({1'b0, block[5], block[3], 4'd0} >= height);
  wire issue = active_reg && grant && !outside;

  // Pass over groups outside the picture, which no PU evaluates
  wire skip = active_reg && outside;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      active_reg <= 1'b0;
      issued_reg <= 7'd0;
      pend_valid <= 2'b00;
      landed0_reg <= 7'd0;
      landed1_reg <= 7'd0;
    end else begin
      pend_valid <= {pend_valid[0], issue};
      landed0_reg <= start ? 7'd0 : issued_reg;
      landed1_reg <= start ? 7'd0 : landed0_reg;
      if (start) begin
        active_reg <= 1'b1;
        issued_reg <= 7'd0;
      end else if (issue || skip) begin
        issued_reg <= issued_reg + 7'd1;
        if (issued_reg == 7'd63) begin
          active_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      slot_reg <= slot;
    end
    pend_block0 <= block;
    pend_block1 <= pend_block0;
  end

  assign rd_en      = issue;
  assign rd_slot    = slot_reg;
  assign rd_plane   = 2'd0;
  assign rd_block_x = block_x;
  assign rd_block_y = block_y;
  assign copied     = issued_reg[6] && pend_valid == 2'b00;

  // Blocks land two cycles after their read, so the count two cycles old is written
  assign groups_ready = landed1_reg[6:2];
  assign source_write = pend_valid[1];
  wire unused_landed = &{1'b0, landed1_reg[1:0]};

  // One bank per quadrant, addressed by group
  genvar quadrant;
  generate
    for (quadrant = 0; quadrant < 4; quadrant = quadrant + 1) begin : g_bank
      wire write = pend_valid[1] && pend_block1[1:0] == quadrant;
      jv_ram_sp #(
          .WIDTH(640),
          .DEPTH(16)
      ) u_blocks (
          .clk  (clk),
          .en   (write || group_re),
          .we   (write),
          .addr (write ? pend_block1[5:2] : group_addr),
          .wdata(rd_data),
          .rdata(group_data[640*quadrant+:640])
      );
    end
  endgenerate

endmodule
