// Motion neighbors of the syntax side

`include "jv_defs.vh"

module jv_rec_mv (
    input  wire clk,
    input  wire rst_n,
    input  wire aborting,
    output wire idle,
    output wire loading,

    // CTU events
    input wire                     start_take,
    input wire [`JV_CTU_COL_W-1:0] start_col,
    input wire                     start_first_row,
    input wire                     start_last_col,
    input wire [              3:0] start_w8,
    input wire [              3:0] start_h8,
    input wire                     end_take,

    // CU event
    input wire                cu_take,
    input wire [         2:0] cu_x8,
    input wire [         2:0] cu_y8,
    input wire [         2:0] cu_log2,
    input wire                cu_inter,
    input wire [`JV_MV_W-1:0] cu_mv_x,
    input wire [`JV_MV_W-1:0] cu_mv_y,

    // Vector edges of the CU, in the cycle of the take
    output reg [7:0] left_differs,
    output reg [7:0] top_differs,

    // Coding of the CU, two cycles after the take
    output wire                merge_hit,
    output wire [         1:0] merge_idx,
    output wire                mvp_flag,
    output wire [`JV_MV_W-1:0] mvd_x,
    output wire [`JV_MV_W-1:0] mvd_y
);

  localparam MV_W = `JV_MV_W;
  localparam ENTRY_W = 2 * MV_W + 1;
  localparam INTER = 2 * MV_W;
  localparam LINE_W = 8 * ENTRY_W;
  localparam DIAG_W = 15 * ENTRY_W;

  // Neighbor order of the merge list
  localparam A1 = 0;
  localparam B1 = 1;
  localparam B0 = 2;
  localparam A0 = 3;
  localparam B2 = 4;

  // CTU registers
  reg [`JV_CTU_COL_W-1:0] col_reg;
  reg                     first_col_reg;
  reg                     first_row_reg;
  reg                     right_ok_reg;
  reg [              3:0] w8_reg;
  reg [              3:0] h8_reg;
  reg                     load_reg;
  reg                     store_reg;

  always @(posedge clk) begin
    if (start_take) begin
      col_reg       <= start_col;
      first_col_reg <= (start_col == {`JV_CTU_COL_W{1'b0}});
      first_row_reg <= start_first_row;
      right_ok_reg  <= !start_first_row && !start_last_col;
      w8_reg        <= start_w8;
      h8_reg        <= start_h8;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      load_reg  <= 1'b0;
      store_reg <= 1'b0;
    end else begin
      load_reg  <= start_take;
      store_reg <= end_take;
    end
  end

  // Last entry written into each CTU row, column and diagonal (x - y + 7) of 8x8 blocks
  reg  [ LINE_W-1:0] row_reg;
  reg  [ LINE_W-1:0] column_reg;
  reg  [ DIAG_W-1:0] diag_reg;
  reg  [ENTRY_W-1:0] above_right_reg;
  reg  [ENTRY_W-1:0] corner_reg;

  // Bottom rows of the CTU row above, one word per CTU column
  wire [ LINE_W-1:0] above_rdata;
  wire [ENTRY_W-1:0] right_rdata;

  jv_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(64)
  ) u_above (
      .clk  (clk),
      .we   (store_reg),
      .waddr(col_reg),
      .wdata(column_reg),
      .re   (start_take),
      .raddr(start_col),
      .rdata(above_rdata)
  );

  // First block of each bottom row, kept at the address of the column to its left
  jv_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(64)
  ) u_above_right (
      .clk  (clk),
      .we   (store_reg && !first_col_reg),
      .waddr(col_reg - 1'b1),
      .wdata(column_reg[ENTRY_W-1:0]),
      .re   (start_take),
      .raddr(start_col),
      .rdata(right_rdata)
  );

  // Place the CU's entry on its rows, columns and diagonals
  wire    [ENTRY_W-1:0] cu_entry = {cu_inter, cu_mv_y, cu_mv_x};
  wire    [        3:0] span = 4'd1 << (cu_log2 - 3'd3);
  wire    [        3:0] x_end = {1'b0, cu_x8} + span;
  wire    [        3:0] y_end = {1'b0, cu_y8} + span;
  wire    [        3:0] diag_index = {1'b0, cu_x8} - {1'b0, cu_y8} + 4'd7;
  integer               k;

  always @(posedge clk) begin
    if (load_reg) begin
      // Seed the diagonals with the blocks just outside the CTU's top-left edges
      for (k = 0; k < 7; k = k + 1) begin
        diag_reg[k*ENTRY_W+:ENTRY_W]     <= row_reg[(6-k)*ENTRY_W+:ENTRY_W];
        diag_reg[(k+8)*ENTRY_W+:ENTRY_W] <= above_rdata[k*ENTRY_W+:ENTRY_W];
      end
      diag_reg[7*ENTRY_W+:ENTRY_W] <= corner_reg;
      column_reg                   <= above_rdata;
      above_right_reg              <= right_rdata;
      corner_reg                   <= above_rdata[7*ENTRY_W+:ENTRY_W];
    end else if (cu_take) begin
      for (k = 0; k < 8; k = k + 1) begin
        if (k[3:0] >= {1'b0, cu_y8} && k[3:0] < y_end) begin
          row_reg[k*ENTRY_W+:ENTRY_W] <= cu_entry;
        end
        if (k[3:0] >= {1'b0, cu_x8} && k[3:0] < x_end) begin
          column_reg[k*ENTRY_W+:ENTRY_W] <= cu_entry;
        end
      end
      for (k = 0; k < 15; k = k + 1) begin
        if ({1'b0, k[3:0]} + {1'b0, span} > {1'b0, diag_index}
            && {1'b0, k[3:0]} < {1'b0, diag_index} + {1'b0, span}) begin
          diag_reg[k*ENTRY_W+:ENTRY_W] <= cu_entry;
        end
      end
    end
  end

  // Z-scan order of two blocks of the CTU
  function z_before;
    input [2:0] xa;
    input [2:0] ya;
    input [2:0] xb;
    input [2:0] yb;
    begin
      z_before = {ya[2], xa[2], ya[1], xa[1], ya[0], xa[0]} < {yb[2], xb[2], yb[1], xb[1], yb[0], xb[0]};
    end
  endfunction

  // Look up the five neighbors and their availability
  wire [2:0] x_left = cu_x8 - 3'd1;
  wire [2:0] y_up = cu_y8 - 3'd1;
  wire [2:0] x_last = x_end[2:0] - 3'd1;
  wire [2:0] y_last = y_end[2:0] - 3'd1;
  wire left_ok = (cu_x8 != 3'd0) || !first_col_reg;
  wire up_ok = (cu_y8 != 3'd0) || !first_row_reg;

  wire [ENTRY_W-1:0] entry_a1 = row_reg[y_last*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] entry_b1 = column_reg[x_last*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] entry_b0 = x_end[3] ? above_right_reg : column_reg[x_end[2:0]*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] entry_a0 = row_reg[y_end[2:0]*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] entry_b2 = diag_reg[diag_index*ENTRY_W+:ENTRY_W];

  wire place_b0 = x_end[3] ? (cu_y8 == 3'd0) && right_ok_reg :
                  (x_end < w8_reg) && ((cu_y8 == 3'd0) ? !first_row_reg : z_before(
      x_end[2:0], y_up, cu_x8, cu_y8
  ));
  wire place_a0 = (y_end < h8_reg) && ((cu_x8 == 3'd0) ? !first_col_reg : z_before(x_left, y_end[2:0], cu_x8, cu_y8));

  wire [4:0] found;
  assign found[A1] = left_ok && entry_a1[INTER];
  assign found[B1] = up_ok && entry_b1[INTER];
  assign found[B0] = place_b0 && entry_b0[INTER];
  assign found[A0] = place_a0 && entry_a0[INTER];
  assign found[B2] = left_ok && up_ok && entry_b2[INTER];

  // Compare the vector with the left and above neighbor of every row and column
  function far_apart;
    input [2*MV_W-1:0] first;
    input [2*MV_W-1:0] second;
    reg signed [MV_W:0] dx;
    reg signed [MV_W:0] dy;
    begin
      dx = $signed({first[MV_W-1], first[MV_W-1:0]}) - $signed({second[MV_W-1], second[MV_W-1:0]});
      dy = $signed({first[2*MV_W-1], first[2*MV_W-1:MV_W]}) - $signed({second[2*MV_W-1], second[2*MV_W-1:MV_W]});
      far_apart = (dx >= 4) || (dx <= -4) || (dy >= 4) || (dy <= -4);
    end
  endfunction

  always @(*) begin
    for (k = 0; k < 8; k = k + 1) begin
      left_differs[k] = far_apart(cu_entry[2*MV_W-1:0], row_reg[k*ENTRY_W+:2*MV_W]);
      top_differs[k]  = far_apart(cu_entry[2*MV_W-1:0], column_reg[k*ENTRY_W+:2*MV_W]);
    end
  end

  // Hold the neighbors for the list stage
  reg               look_valid_reg;
  reg [        4:0] found_reg;
  reg [10*MV_W-1:0] neighbor_reg;
  reg [ 2*MV_W-1:0] vector_reg;

  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      look_valid_reg <= 1'b0;
    end else begin
      look_valid_reg <= cu_take;
    end
    if (cu_take) begin
      found_reg <= found;
      neighbor_reg <= {
        entry_b2[2*MV_W-1:0], entry_a0[2*MV_W-1:0], entry_b0[2*MV_W-1:0], entry_b1[2*MV_W-1:0], entry_a1[2*MV_W-1:0]
      };
      vector_reg <= cu_entry[2*MV_W-1:0];
    end
  end

  wire list_busy;

  jv_rec_mv_list u_list (
      .clk      (clk),
      .rst_n    (rst_n),
      .aborting (aborting),
      .busy     (list_busy),
      .in_valid (look_valid_reg),
      .found    (found_reg),
      .neighbors(neighbor_reg),
      .vector   (vector_reg),
      .merge_hit(merge_hit),
      .merge_idx(merge_idx),
      .mvp_flag (mvp_flag),
      .mvd_x    (mvd_x),
      .mvd_y    (mvd_y)
  );

  assign loading = load_reg;
  assign idle    = !load_reg && !store_reg && !look_valid_reg && !list_busy;

endmodule
