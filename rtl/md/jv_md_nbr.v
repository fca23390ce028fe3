// Final decisions of earlier CTUs

`include "jv_defs.vh"

module jv_md_nbr (
    input  wire                        clk,

    // Left column: the last 4x4 column of the previous CTU, one record per 4-row unit
    input  wire                        left_wr_en,
    input  wire [3:0]                  left_wr_unit,
    input  wire [4*`JV_MD_LEFT_W-1:0]  left_wr_data,
    output wire [16*`JV_MD_LEFT_W-1:0] left_units,

    // Above line: the last 4x4 row of the CTU row above, one 16-column group a word
    input  wire                        above_wr_en,
    input  wire [7:0]                  above_wr_addr,
    input  wire [2*`JV_MD_ABOVE_W-1:0] above_wr_data,
    input  wire                        above_rd_en,
    input  wire [7:0]                  above_rd_addr,
    output wire [2*`JV_MD_ABOVE_W-1:0] above_rd_data
);

  reg [39:0] left_reg[0:15];

  // Write four units of one 16x16 group row
  always @(posedge clk) begin
    if (left_wr_en) begin
      left_reg[left_wr_unit]        <= left_wr_data[0+:`JV_MD_LEFT_W];
      left_reg[left_wr_unit + 4'd1] <= left_wr_data[`JV_MD_LEFT_W+:`JV_MD_LEFT_W];
      left_reg[left_wr_unit + 4'd2] <= left_wr_data[2*`JV_MD_LEFT_W+:`JV_MD_LEFT_W];
      left_reg[left_wr_unit + 4'd3] <= left_wr_data[3*`JV_MD_LEFT_W+:`JV_MD_LEFT_W];
    end
  end

  genvar unit;
  generate
    for (unit = 0; unit < 16; unit = unit + 1) begin : g_left
      assign left_units[`JV_MD_LEFT_W*unit+:`JV_MD_LEFT_W] = left_reg[unit];
    end
  endgenerate

  // One word per 16 columns of a 3840-sample picture
  jv_ram_1r1w #(
      .WIDTH(2 * `JV_MD_ABOVE_W),
      .DEPTH(240)
  ) u_above (
      .clk  (clk),
      .we   (above_wr_en),
      .waddr(above_wr_addr),
      .wdata(above_wr_data),
      .re   (above_rd_en),
      .raddr(above_rd_addr),
      .rdata(above_rd_data)
  );

endmodule
