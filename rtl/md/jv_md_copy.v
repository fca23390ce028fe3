// Prediction ring of the inter evaluations

module jv_md_copy (
    input  wire           clk,
    input  wire [7:0]     wr_en,
    input  wire [6:0]     wr_addr,
    input  wire [1279:0]  wr_data,
    input  wire           rd_en,
    input  wire [6:0]     rd_addr,
    input  wire           rd_lower,
    output wire [639:0]   rd_data
);

  reg lower_reg;

  always @(posedge clk) begin
    if (rd_en) begin
      lower_reg <= rd_lower;
    end
  end

  // A unit holds 8 rows of 16 samples in two sets of four banks, rows 0 to 3 in set 0 and rows 4 to 7 in set 1,
  // each bank a 4x4 sub-block by its column in the CTU, as in the source copy
  wire [1279:0] sets;

  genvar bank;
  generate
    for (bank = 0; bank < 8; bank = bank + 1) begin : g_bank
      jv_ram_1r1w #(
          .WIDTH(160),
          .DEPTH(128)
      ) u_ram (
          .clk  (clk),
          .we   (wr_en[bank]),
          .waddr(wr_addr),
          .wdata(wr_data[160*bank+:160]),
          .re   (rd_en),
          .raddr(rd_addr),
          .rdata(sets[160*bank+:160])
      );
    end
  endgenerate

  assign rd_data = lower_reg ? sets[1279:640] : sets[639:0];

endmodule
