// Deblocking side data of a CTU

`include "jv_defs.vh"

module jv_rec_side (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        aborting,
    output wire                        idle,

    // CTU and CU events
    input  wire                        start_take,
    input  wire [`JV_DESC_W-1:0]       start_desc,
    input  wire                        cu_take,
    input  wire [2:0]                  cu_x8,
    input  wire [2:0]                  cu_y8,
    input  wire [2:0]                  cu_log2,
    input  wire [2:0]                  cu_pred,
    input  wire                        cu_tu_split,
    input  wire [15:0]                 cu_cbf_y,
    input  wire                        cu_residual,
    input  wire [`JV_QP_W-1:0]         cu_qp,
    input  wire [7:0]                  cu_left_differs,
    input  wire [7:0]                  cu_top_differs,
    input  wire                        end_valid,
    output wire                        end_ready,

    // Side-data beats
    output wire                        ro_side_en,
    output wire [1:0]                  ro_side_beat,
    output wire [`JV_AXI_DATA_W-1:0]   ro_side_data,
    output wire                        side_done
);

  localparam [1:0] S_IDLE  = 2'd0;
  localparam [1:0] S_WRITE = 2'd1;
  localparam [1:0] S_DONE  = 2'd2;

  reg [1:0] state_reg;
  reg [1:0] beat_reg;

  wire end_take = end_valid && end_ready;

  // CTU position and size
  reg [`JV_CTU_COL_W-1:0] col_reg;
  reg                     first_col_reg;
  reg                     first_row_reg;
  reg [3:0]               w8_reg;
  reg [3:0]               h8_reg;
  reg                     above_load_reg;
  wire [6:0]              start_width = start_desc[`JV_DESC_WIDTH];
  wire [6:0]              start_height = start_desc[`JV_DESC_HEIGHT];
  wire                    unused_desc = &{1'b0, start_desc[`JV_DESC_W-1:`JV_DESC_FIRST], start_desc[`JV_DESC_PIC],
                                          start_desc[`JV_DESC_QP], start_desc[`JV_DESC_ADDR], start_width[2:0],
                                          start_height[2:0]};

  always @(posedge clk) begin
    if (start_take) begin
      col_reg       <= start_desc[`JV_DESC_COL];
      first_col_reg <= (start_desc[`JV_DESC_COL] == {`JV_CTU_COL_W{1'b0}});
      first_row_reg <= (start_desc[`JV_DESC_ROW] == {`JV_CTU_ROW_W{1'b0}});
      w8_reg        <= start_width[6:3];
      h8_reg        <= start_height[6:3];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      above_load_reg <= 1'b0;
    end else begin
      above_load_reg <= start_take;
    end
  end

  // Luma transform block of the CU: one block for an inter CU without residual
  wire       cu_intra = (cu_pred == `JV_PRED_INTRA) || (cu_pred == `JV_PRED_INTRA_NXN);
  wire [2:0] cu_largest = (cu_log2 == 3'd6) ? 3'd5 : cu_log2;
  wire [2:0] cu_tb_log2 = (cu_pred == `JV_PRED_INTRA_NXN) ? 3'd2 :
                          (!cu_intra && !cu_residual) ? cu_log2 : cu_largest - {2'b00, cu_tu_split};
  wire [2:0] tb_shift = cu_tb_log2 - 3'd2;
  wire [3:0] cu_span8 = 4'd1 << (cu_log2 - 3'd3);

  // Per 8x8 block: QpY, intra and transform block size. Per 4x4 block: nonzero luma transform block
  reg [`JV_QP_W-1:0] qp_reg [0:63];
  reg [63:0]         intra_reg;
  reg [2:0]          tb_reg [0:63];
  reg [255:0]        nonzero_reg;
  reg [63:0]         left_far_reg;
  reg [63:0]         top_far_reg;

  // Nonzero flag of the transform block over each 4x4 block of the CU
  reg  [255:0] nonzero_next;
  reg  [3:0]   rel_x;
  reg  [3:0]   rel_y;
  reg  [3:0]   tb_x;
  reg  [3:0]   tb_y;
  reg  [3:0]   unused_tb;
  integer      quarter;

  always @(*) begin
    for (quarter = 0; quarter < 256; quarter = quarter + 1) begin
      rel_x = quarter[3:0] - {cu_x8, 1'b0};
      rel_y = quarter[7:4] - {cu_y8, 1'b0};
      tb_x  = rel_x >> tb_shift;
      tb_y  = rel_y >> tb_shift;
      unused_tb = {tb_x[3:2], tb_y[3:2]};
      nonzero_next[quarter] = cu_cbf_y[{tb_y[1], tb_x[1], tb_y[0], tb_x[0]}];
    end
  end

  integer block;

  always @(posedge clk) begin
    if (cu_take) begin
      for (block = 0; block < 64; block = block + 1) begin
        if ({1'b0, block[2:0]} >= {1'b0, cu_x8} && {1'b0, block[2:0]} < {1'b0, cu_x8} + cu_span8
            && {1'b0, block[5:3]} >= {1'b0, cu_y8} && {1'b0, block[5:3]} < {1'b0, cu_y8} + cu_span8) begin
          qp_reg[block]    <= cu_qp;
          intra_reg[block] <= cu_intra;
          tb_reg[block]    <= cu_tb_log2;
          left_far_reg[block] <= (block[2:0] == cu_x8) && cu_left_differs[block[5:3]];
          top_far_reg[block]  <= (block[5:3] == cu_y8) && cu_top_differs[block[2:0]];
          nonzero_reg[2*block[2:0]+32*block[5:3]]      <= nonzero_next[2*block[2:0]+32*block[5:3]];
          nonzero_reg[2*block[2:0]+32*block[5:3]+1]    <= nonzero_next[2*block[2:0]+32*block[5:3]+1];
          nonzero_reg[2*block[2:0]+32*block[5:3]+16]   <= nonzero_next[2*block[2:0]+32*block[5:3]+16];
          nonzero_reg[2*block[2:0]+32*block[5:3]+17]   <= nonzero_next[2*block[2:0]+32*block[5:3]+17];
        end
      end
    end
  end

  // Neighbor CTUs: intra per 8x8 and nonzero per 4x4 along the shared edge
  reg  [7:0]  left_intra_reg;
  reg  [15:0] left_nonzero_reg;
  reg  [7:0]  above_intra_reg;
  reg  [15:0] above_nonzero_reg;
  wire [23:0] above_rdata;
  wire [7:0]  bottom_intra = intra_reg[63:56];
  wire [15:0] bottom_nonzero = nonzero_reg[255:240];
  reg  [7:0]  right_intra;
  reg  [15:0] right_nonzero;
  integer     row;

  always @(*) begin
    for (row = 0; row < 8; row = row + 1) begin
      right_intra[row] = intra_reg[8*row+7];
    end
    for (row = 0; row < 16; row = row + 1) begin
      right_nonzero[row] = nonzero_reg[16*row+15];
    end
  end

  wire finish = (state_reg == S_DONE);

  jv_ram_sp #(
      .WIDTH(24),
      .DEPTH(64)
  ) u_above (
      .clk  (clk),
      .en   (start_take || finish),
      .we   (finish),
      .addr (finish ? col_reg : start_desc[`JV_DESC_COL]),
      .wdata({bottom_nonzero, bottom_intra}),
      .rdata(above_rdata)
  );

  always @(posedge clk) begin
    if (above_load_reg) begin
      above_intra_reg   <= above_rdata[7:0];
      above_nonzero_reg <= above_rdata[23:8];
    end
    if (finish) begin
      left_intra_reg   <= right_intra;
      left_nonzero_reg <= right_nonzero;
    end
  end

  // Boundary strengths of the left and top edges of every 8x8 block
  function [1:0] strength;
    input same_block;
    input p_intra;
    input q_intra;
    input p_nonzero;
    input q_nonzero;
    input vectors_far;
    begin
      if (same_block) begin
        strength = 2'd0;
      end else if (p_intra || q_intra) begin
        strength = 2'd2;
      end else if (p_nonzero || q_nonzero) begin
        strength = 2'd1;
      end else if (vectors_far) begin
        strength = 2'd1;
      end else begin
        strength = 2'd0;
      end
    end
  endfunction

  reg [1023:0] side_bytes;
  reg [3:0]    left_edge [0:63];
  reg [3:0]    top_edge [0:63];
  integer      b;
  integer      s;
  reg [2:0]    bx;
  reg [2:0]    by;
  reg          in_picture;
  reg          same;
  reg          p_intra;
  reg          p_nonzero;
  reg [3:0]    line4;
  reg [2:0]    tb_mask;

  always @(*) begin
    side_bytes = 1024'd0;
    for (b = 0; b < 64; b = b + 1) begin
      bx = b[2:0];
      by = b[5:3];
      in_picture = ({1'b0, bx} < w8_reg) && ({1'b0, by} < h8_reg);
      tb_mask = (tb_reg[b] == 3'd4) ? 3'd1 : (tb_reg[b] == 3'd5) ? 3'd3 : 3'd7;

      // Left edge, upper then lower segment
      same = (bx != 3'd0) && (tb_reg[b] >= 3'd4) && ((bx & tb_mask) != 3'd0);
      left_edge[b] = 4'd0;
      for (s = 0; s < 2; s = s + 1) begin
        line4 = {by, s[0]};
        p_intra = (bx == 3'd0) ? left_intra_reg[by] : intra_reg[b-1];
        p_nonzero = (bx == 3'd0) ? left_nonzero_reg[line4] : nonzero_reg[{line4, bx, 1'b0} - 8'd1];
        if (in_picture && !(bx == 3'd0 && first_col_reg)) begin
          left_edge[b][2*s+:2] = strength(same, p_intra, intra_reg[b], p_nonzero, nonzero_reg[{line4, bx, 1'b0}],
                                          left_far_reg[b]);
        end
      end

      // Top edge, left then right segment
      same = (by != 3'd0) && (tb_reg[b] >= 3'd4) && ((by & tb_mask) != 3'd0);
      top_edge[b] = 4'd0;
      for (s = 0; s < 2; s = s + 1) begin
        line4 = {bx, s[0]};
        p_intra = (by == 3'd0) ? above_intra_reg[bx] : intra_reg[b-8];
        p_nonzero = (by == 3'd0) ? above_nonzero_reg[line4] : nonzero_reg[{by - 3'd1, 1'b1, line4}];
        if (in_picture && !(by == 3'd0 && first_row_reg)) begin
          top_edge[b][2*s+:2] = strength(same, p_intra, intra_reg[b], p_nonzero, nonzero_reg[{by, 1'b0, line4}],
                                         top_far_reg[b]);
        end
      end

      if (in_picture) begin
        side_bytes[8*b+:8] = {qp_reg[b][`JV_QP_W-1], qp_reg[b]};
      end
      side_bytes[512+4*b+:4] = left_edge[b];
      side_bytes[768+4*b+:4] = top_edge[b];
    end
  end

  // Write four beats after the CTU end, then report
  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      state_reg <= S_IDLE;
      beat_reg  <= 2'd0;
    end else begin
      case (state_reg)
        S_IDLE: begin
          beat_reg <= 2'd0;
          if (end_take) begin
            state_reg <= S_WRITE;
          end
        end
        S_WRITE: begin
          beat_reg <= beat_reg + 2'd1;
          if (beat_reg == 2'd3) begin
            state_reg <= S_DONE;
          end
        end
        default: state_reg <= S_IDLE;
      endcase
    end
  end

  assign idle         = (state_reg == S_IDLE);
  assign end_ready    = rst_n && (state_reg == S_IDLE) && !aborting;
  assign ro_side_en   = (state_reg == S_WRITE);
  assign ro_side_beat = beat_reg;
  assign ro_side_data = side_bytes[256*beat_reg+:256];
  assign side_done    = finish;

endmodule
