// CTU luma and block edge store

module jv_ipre_store (
    input wire clk,

    // Landed block, in z-order
    input wire         block_we,
    input wire [  5:0] block_index,
    input wire [639:0] block_data,

    // Four blocks of a 16x16 group for the residual, z-order inside the group
    input  wire          source_re,
    input  wire [   3:0] source_group,
    output wire [2559:0] source_data,

    // Edge words of the four blocks of a group: {row 7, row 3, column 7, column 3} each
    input  wire          edge_re,
    input  wire [   3:0] edge_group,
    output wire [1279:0] edge_data
);

  localparam integer SW = 10;
  localparam integer BLOCK_W = 64 * SW;
  localparam integer EDGE_W = 32 * SW;

  wire [1:0] bank = block_index[1:0];
  wire [3:0] address = block_index[5:2];

  // Cut columns 3 and 7 and rows 3 and 7 out of the block
  reg [EDGE_W-1:0] edge_word;
  integer i;
  always @(*) begin
    for (i = 0; i < 8; i = i + 1) begin
      edge_word[SW*i+:SW]      = block_data[SW*(8*i+3)+:SW];
      edge_word[SW*(8+i)+:SW]  = block_data[SW*(8*i+7)+:SW];
      edge_word[SW*(16+i)+:SW] = block_data[SW*(24+i)+:SW];
      edge_word[SW*(24+i)+:SW] = block_data[SW*(56+i)+:SW];
    end
  end

  genvar b;
  generate
    for (b = 0; b < 4; b = b + 1) begin : g_bank
      jv_ram_1r1w #(
          .WIDTH(BLOCK_W),
          .DEPTH(16)
      ) u_source (
          .clk  (clk),
          .we   (block_we && bank == b),
          .waddr(address),
          .wdata(block_data),
          .re   (source_re),
          .raddr(source_group),
          .rdata(source_data[BLOCK_W*b+:BLOCK_W])
      );

      jv_ram_1r1w #(
          .WIDTH(EDGE_W),
          .DEPTH(16)
      ) u_edge (
          .clk  (clk),
          .we   (block_we && bank == b),
          .waddr(address),
          .wdata(edge_word),
          .re   (edge_re),
          .raddr(edge_group),
          .rdata(edge_data[EDGE_W*b+:EDGE_W])
      );
    end
  endgenerate

endmodule
