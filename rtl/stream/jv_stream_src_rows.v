// Two-row store banks

`include "jv_defs.vh"

module jv_stream_src_rows #(
    parameter MAX_WIDTH  = `JV_MAX_WIDTH,
    parameter COLUMNS    = MAX_WIDTH / 64,
    parameter DEPTH      = 192 * COLUMNS,
    parameter ROW_ADDR_W = $clog2(DEPTH)
) (
    input wire clk,

    // Intake writes: one word, or a Cb word and the Cr word four banks on
    input wire                  wr_en,
    input wire [           2:0] wr_bank,
    input wire [ROW_ADDR_W-1:0] wr_addr,
    input wire [          79:0] wr_data_a,
    input wire [          79:0] wr_data_b,
    input wire                  wr_two,

    // LOAD reads, one address per bank
    input  wire [             7:0] rd_en,
    input  wire [8*ROW_ADDR_W-1:0] rd_addr,
    output wire [           639:0] rd_data
);

  localparam integer GW = 8 * `JV_SAMPLE_W;

  wire [2:0] pair_bank = wr_bank + 3'd4;

  genvar bank;
  generate
    for (bank = 0; bank < 8; bank = bank + 1) begin : g_bank
      wire write_a = wr_en && wr_bank == bank;
      wire write_b = wr_en && wr_two && pair_bank == bank;
      wire write = write_a || write_b;

      jv_ram_sp #(
          .WIDTH(GW),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (write || rd_en[bank]),
          .we   (write),
          .addr (write ? wr_addr : rd_addr[ROW_ADDR_W*bank+:ROW_ADDR_W]),
          .wdata(write_b ? wr_data_b : wr_data_a),
          .rdata(rd_data[GW*bank+:GW])
      );
    end
  endgenerate

endmodule
