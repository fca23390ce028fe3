// Source slot RAM banks

`include "jv_defs.vh"

module jv_src_slot (
    input  wire         clk,
    input  wire [  7:0] main_we,
    input  wire [ 63:0] main_waddr,
    input  wire [639:0] main_wdata,
    input  wire         main_re,
    input  wire [ 63:0] main_raddr,
    output wire [639:0] main_rdata,
    input  wire [  3:0] nb_we,
    input  wire [ 15:0] nb_waddr,
    input  wire [319:0] nb_wdata,
    input  wire         nb_re,
    input  wire [  3:0] nb_raddr,
    output wire [319:0] nb_rdata
);

  localparam integer GW = 8 * `JV_SAMPLE_W;

  // Eight banks of 8-sample words: luma, Cb, Cr and decimated luma
  genvar bank;
  generate
    for (bank = 0; bank < 8; bank = bank + 1) begin : g_main
      jv_ram_1r1w #(
          .WIDTH(GW),
          .DEPTH(132)
      ) u_ram (
          .clk  (clk),
          .we   (main_we[bank]),
          .waddr(main_waddr[8*bank+:8]),
          .wdata(main_wdata[GW*bank+:GW]),
          .re   (main_re),
          .raddr(main_raddr[8*bank+:8]),
          .rdata(main_rdata[GW*bank+:GW])
      );
    end

    // Four banks of neighbor groups. Each takes its own write address in a cycle, so they stay four RAMs,
    // and each is placed as a macro although it is under the threshold, because the 24 banks of the store
    // hold 30,720 bits.
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_neighbor
      jv_ram_1r1w #(
          .WIDTH(GW),
          .DEPTH(16),
          .ALWAYS_MACRO(1)
      ) u_ram (
          .clk  (clk),
          .we   (nb_we[bank]),
          .waddr(nb_waddr[4*bank+:4]),
          .wdata(nb_wdata[GW*bank+:GW]),
          .re   (nb_re),
          .raddr(nb_raddr),
          .rdata(nb_rdata[GW*bank+:GW])
      );
    end
  endgenerate

endmodule
