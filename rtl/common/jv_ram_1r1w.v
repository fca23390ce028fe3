// One-read one-write RAM

module jv_ram_1r1w #(
    parameter WIDTH = 8,
    parameter DEPTH = 16,
    parameter LANES = 1,
    parameter ALWAYS_MACRO = 0,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire [ LANES-1:0] we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [ WIDTH-1:0] rdata
);

  localparam BITS = WIDTH * DEPTH;

  // Each bit of we writes one lane of WIDTH / LANES bits, which must divide exactly
  localparam LANE_W = WIDTH / LANES;

  // Register-file shapes: 0 is 128x64, 1 is 64x64, 2 is 32x46
  function integer shape_depth(input integer shape);
    begin
      shape_depth = (shape == 0) ? 128 : (shape == 1) ? 64 : 32;
    end
  endfunction

  function integer shape_width(input integer shape);
    begin
      shape_width = (shape == 2) ? 46 : 64;
    end
  endfunction

  // Footprint with the 2 um placement halo, in units of 0.01 um2
  function integer shape_footprint(input integer shape);
    begin
      shape_footprint = (shape == 0) ? 46474 : (shape == 1) ? 39552 : 20966;
    end
  endfunction

  function integer shape_tiles(input integer shape);
    begin
      shape_tiles = ((DEPTH + shape_depth(shape) - 1) / shape_depth(shape)) *
          ((WIDTH + shape_width(shape) - 1) / shape_width(shape));
    end
  endfunction

  // Pick the shape whose tiling covers the array in the least area
  function integer best_shape(input integer shapes);
    integer shape;
    integer chosen;
    begin
      chosen = 0;
      for (shape = 1; shape < shapes; shape = shape + 1) begin
        if (shape_tiles(shape) * shape_footprint(shape) <
            shape_tiles(chosen) * shape_footprint(chosen)) begin
          chosen = shape;
        end
      end
      best_shape = chosen;
    end
  endfunction

  // Map arrays over 4,096 bits, and smaller ones with ALWAYS_MACRO set, to macros only when the synthesis
  // flow asks for it
`ifdef JV_ASAP7_MACROS
  localparam MACROS = 1;
`else
  localparam MACROS = 0;
`endif
  localparam USE_MACRO = MACROS && (BITS > 4096 || ALWAYS_MACRO != 0);

  generate
    if (USE_MACRO) begin : g_macro
`ifdef JV_ASAP7_MACROS
      localparam SHAPE = best_shape(3);
      localparam MACRO_DEPTH = shape_depth(SHAPE);
      localparam MACRO_WIDTH = shape_width(SHAPE);
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      wire [COLUMNS*MACRO_WIDTH-1:0] wide_wdata;
      wire [COLUMNS*MACRO_WIDTH-1:0] wide_wmask;
      wire any_we = |we;
      wire [ROWS*COLUMNS*MACRO_WIDTH-1:0] wide_rdata;
      wire [ROW_W-1:0] write_row;
      wire [ROW_W-1:0] read_row;
      wire [MACRO_ADDR_W-1:0] macro_waddr;
      wire [MACRO_ADDR_W-1:0] macro_raddr;
      reg [ROW_W-1:0] read_row_reg;

      // Pad the data to whole macros
      if (COLUMNS * MACRO_WIDTH > WIDTH) begin : g_pad_data
        assign wide_wdata = {{(COLUMNS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata};
      end else begin : g_full_data
        assign wide_wdata = wdata;
      end

      // Spread the lane enables over the macro bit mask, padding bits always written
      genvar mask_bit;
      for (mask_bit = 0; mask_bit < COLUMNS * MACRO_WIDTH; mask_bit = mask_bit + 1) begin : g_mask
        if (mask_bit < WIDTH) begin : g_lane_bit
          assign wide_wmask[mask_bit] = we[mask_bit/LANE_W];
        end else begin : g_pad_bit
          assign wide_wmask[mask_bit] = 1'b1;
        end
      end

      // Split the addresses into macro row and word
      if (ROWS > 1) begin : g_rows
        assign write_row   = waddr[ADDR_W-1:MACRO_ADDR_W];
        assign read_row    = raddr[ADDR_W-1:MACRO_ADDR_W];
        assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
        assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
      end else if (MACRO_ADDR_W > ADDR_W) begin : g_pad_address
        assign write_row   = 1'b0;
        assign read_row    = 1'b0;
        assign macro_waddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, waddr};
        assign macro_raddr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, raddr};
      end else begin : g_full_address
        assign write_row   = 1'b0;
        assign read_row    = 1'b0;
        assign macro_waddr = waddr;
        assign macro_raddr = raddr;
      end

      // Remember which row answers the read
      always @(posedge clk) begin
        if (re) begin
          read_row_reg <= read_row;
        end
      end

      genvar row, column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_selected = write_row == row;
        wire row_re = re && (read_row == row);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam COLUMN_END = ((column + 1) * MACRO_WIDTH < WIDTH) ? (column + 1) * MACRO_WIDTH : WIDTH;
          localparam FIRST_LANE = column * MACRO_WIDTH / LANE_W;
          localparam LAST_LANE = (COLUMN_END - 1) / LANE_W;

          wire macro_we;
          wire [MACRO_WIDTH-1:0] macro_wdata;
          wire [MACRO_WIDTH-1:0] macro_wmask;
          wire [MACRO_WIDTH-1:0] macro_rdata;

          // Write a column inside one lane with that lane's enable and the mask tied high. On the mask, the
          // lane enable would drive every mask pin of the RAM from one gate, far too slow before placement.
          if (FIRST_LANE == LAST_LANE) begin : g_whole_lane
            assign macro_we    = row_selected && we[FIRST_LANE];
            assign macro_wmask = {MACRO_WIDTH{1'b1}};
          end else begin : g_lanes
            assign macro_we    = row_selected && any_we;
            assign macro_wmask = wide_wmask[column*MACRO_WIDTH+:MACRO_WIDTH];
          end

          // Gate the data with the write enable and mask. The macro data pins then sit behind a gate and hold
          // still while the column is not written, which also meets their flat hold time when the data comes
          // straight from a flop.
          assign macro_wdata = wide_wdata[column*MACRO_WIDTH+:MACRO_WIDTH] & macro_wmask &
              {MACRO_WIDTH{macro_we}};

          if (SHAPE == 0) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (macro_we),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in (macro_wmask),
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata)
            );
          end else if (SHAPE == 1) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (macro_we),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in (macro_wmask),
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata)
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (macro_we),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in (macro_wmask),
                .rclk     (clk),
                .ren_in   (row_re),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata)
            );
          end

          assign wide_rdata[(row*COLUMNS+column)*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;
        end
      end

      assign rdata = wide_rdata[read_row_reg*COLUMNS*MACRO_WIDTH+:WIDTH];
`endif
    end else begin : g_model
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;
      integer lane;

      // Write the enabled lanes
      always @(posedge clk) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if (we[lane]) begin
            memory[waddr][lane*LANE_W+:LANE_W] <= wdata[lane*LANE_W+:LANE_W];
          end
        end
      end

      // Read port, old data on a same-address write
      always @(posedge clk) begin
        if (re) begin
          rdata_reg <= memory[raddr];
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
