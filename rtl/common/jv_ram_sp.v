// Single-port RAM
module jv_ram_sp #(
    parameter WIDTH  = 16,
    parameter DEPTH  = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam BITS = WIDTH * DEPTH;

  // Map arrays over 4,096 bits to macros only when the synthesis flow asks for it
`ifdef JV_ASAP7_MACROS
  localparam MACROS = 1;
`else
  localparam MACROS = 0;
`endif
  localparam USE_MACRO = MACROS && (BITS > 4096);

  generate
    if (USE_MACRO) begin : g_macro
`ifdef JV_ASAP7_MACROS
      // Pick one macro shape and tile it, wide shapes for small depths
      localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 128) ? 128 : (DEPTH <= 256) ? 256 : 2048;
      localparam MACRO_WIDTH = (DEPTH <= 64) ? 256 : (DEPTH <= 128) ? 64 :
          (DEPTH <= 256) ? ((WIDTH <= 32) ? 32 : (WIDTH <= 34) ? 34 : 256) : 39;
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      wire [COLUMNS*MACRO_WIDTH-1:0] wide_wdata;
      wire [ROWS*COLUMNS*MACRO_WIDTH-1:0] wide_rdata;
      wire [ROW_W-1:0] row_select;
      wire [MACRO_ADDR_W-1:0] macro_addr;
      reg [ROW_W-1:0] row_select_reg;

      assign wide_wdata = {{(COLUMNS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata};

      if (ROWS > 1) begin : g_rows
        assign row_select = addr[ADDR_W-1:MACRO_ADDR_W];
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
      end else begin : g_one_row
        assign row_select = 1'b0;
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
      end

      // Remember which row answers the read. A write leaves it alone, because every macro holds its output
      // until its own next read.
      always @(posedge clk) begin
        if (en && !we) begin
          row_select_reg <= row_select;
        end
      end

      genvar row, column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          wire [MACRO_WIDTH-1:0] macro_rdata;
          wire macro_en = en && (row_select == row);

          if (MACRO_DEPTH == 64) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (macro_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wide_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (macro_rdata)
            );
          end else if (MACRO_DEPTH == 128) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (macro_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wide_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (macro_rdata)
            );
          end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (macro_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wide_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (macro_rdata)
            );
          end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 34) begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (macro_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wide_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (macro_rdata)
            );
          end else if (MACRO_DEPTH == 256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (macro_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wide_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (macro_rdata)
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (macro_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wide_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (macro_rdata)
            );
          end

          assign wide_rdata[(row*COLUMNS+column)*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;
        end
      end

      assign rdata = wide_rdata[row_select_reg*COLUMNS*MACRO_WIDTH+:WIDTH];
`endif
    end else begin : g_model
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (en && !we) begin
          rdata_reg <= mem[addr];
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
