// Source copy of one CTU

module jv_md_store (
    input  wire           clk,
    input  wire [3:0]     wr_en,
    input  wire [6:0]     wr_addr,
    input  wire [639:0]   wr_data,
    input  wire           rd_en,
    input  wire [6:0]     rd_addr,
    output wire [639:0]   rd_data
);

  // Four banks of 4x4 sub-blocks, bank = sub-block column mod 4, so a row segment of 16 samples, two rows of
  // 8 or one 4x4 block come out in one read
  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      jv_ram_1r1w #(
          .WIDTH(160),
          .DEPTH(96)
      ) u_ram (
          .clk  (clk),
          .we   (wr_en[bank]),
          .waddr(wr_addr),
          .wdata(wr_data[160*bank+:160]),
          .re   (rd_en),
          .raddr(rd_addr),
          .rdata(rd_data[160*bank+:160])
      );
    end
  endgenerate

endmodule
