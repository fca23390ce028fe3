// One-read one-write RAM

module jv_ram_1r1w #(
    parameter WIDTH  = 8,
    parameter DEPTH  = 16,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // Write port
  always @(posedge clk) begin
    if (we) begin
      memory[waddr] <= wdata;
    end
  end

  // Read port, old data on a same-address write
  always @(posedge clk) begin
    if (re) begin
      rdata_reg <= memory[raddr];
    end
  end

  assign rdata = rdata_reg;

endmodule
