// Two-row store banks

`include "jv_defs.vh"

module jv_stream_src_rows #(
    parameter MAX_WIDTH  = `JV_MAX_WIDTH,
    parameter COLUMNS    = MAX_WIDTH / 64,
    parameter DEPTH      = 192 * COLUMNS,
    parameter ROW_ADDR_W = $clog2(DEPTH)
) (
    input wire clk,

    // Intake writes, each bank at its own address
    input wire [             7:0] wr_en,
    input wire [8*ROW_ADDR_W-1:0] wr_addr,
    input wire [           639:0] wr_data,

    // Fill engine writes, to banks the intake leaves free in the same cycle
    input wire [           7:0] fill_we,
    input wire [ROW_ADDR_W-1:0] fill_addr,
    input wire [         639:0] fill_data,

    // LOAD reads, one address per bank
    input  wire [             7:0] rd_en,
    input  wire [8*ROW_ADDR_W-1:0] rd_addr,
    output wire [           639:0] rd_data
);

  localparam integer GW = 8 * `JV_SAMPLE_W;

  genvar bank;
  generate
    for (bank = 0; bank < 8; bank = bank + 1) begin : g_bank
      wire write_fill = fill_we[bank];
      wire write = wr_en[bank] || write_fill;
      wire [ROW_ADDR_W-1:0] write_addr = write_fill ? fill_addr : wr_addr[ROW_ADDR_W*bank+:ROW_ADDR_W];
      wire [GW-1:0] write_data = write_fill ? fill_data[GW*bank+:GW] : wr_data[GW*bank+:GW];

      jv_ram_sp #(
          .WIDTH(GW),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (write || rd_en[bank]),
          .we   (write),
          .addr (write ? write_addr : rd_addr[ROW_ADDR_W*bank+:ROW_ADDR_W]),
          .wdata(write_data),
          .rdata(rd_data[GW*bank+:GW])
      );
    end
  endgenerate

endmodule
