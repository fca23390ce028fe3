// RECON TU generator of one component

`include "jv_defs.vh"

module jv_rec_tu #(
    parameter COMP     = 0,
    parameter CU_SLOTS = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     flush,

    // CU table
    input  wire [CU_SLOTS*`JV_REC_CU_W-1:0] table_cu,
    input  wire [8:0]               table_count,

    // Geometry and intra flags
    input  wire [`JV_DIM_W-1:0]     pic_width,
    input  wire [`JV_DIM_W-1:0]     pic_height,
    input  wire                     pic_constrained_intra,
    input  wire [`JV_CTU_COL_W-1:0] ctu_col,
    input  wire [`JV_CTU_ROW_W-1:0] ctu_row,
    input  wire [63:0]              flags_ctu,
    input  wire [7:0]               flags_left,
    input  wire [16:0]              flags_above,

    // Jobs in decoding order
    output wire                     job_valid,
    output wire [`JV_REC_JOB_W-1:0] job_data,
    input  wire                     job_pop,

    // Source fetches in the same order
    output wire                     fetch_valid,
    output wire [`JV_REC_FETCH_W-1:0] fetch_data,
    input  wire                     fetch_pop
);

  localparam SLOT_W = $clog2(CU_SLOTS);
  localparam SCALE = (COMP == 0) ? 0 : 1;

  reg [8:0] cu_count_reg;
  reg [3:0] tu_reg;

  // Current CU
  wire [`JV_REC_CU_W-1:0] entry = table_cu[`JV_REC_CU_W*cu_count_reg[SLOT_W-1:0]+:`JV_REC_CU_W];
  wire [2:0] cu_x8 = entry[`JV_REC_CU_X8];
  wire [2:0] cu_y8 = entry[`JV_REC_CU_Y8];
  wire [2:0] cu_log2 = entry[`JV_REC_CU_LOG2];
  wire [2:0] cu_pred = entry[`JV_REC_CU_PRED];
  wire [2:0] cu_tu = entry[`JV_REC_CU_TU];
  wire [23:0] cu_modes = entry[`JV_REC_CU_MODES];
  wire cu_present = (cu_count_reg != table_count);
  wire cu_nxn = (cu_pred == `JV_PRED_INTRA_NXN);
  wire cu_intra = (cu_pred == `JV_PRED_INTRA) || cu_nxn;
  wire [2:0] depth = cu_log2 - cu_tu;
  wire [3:0] last_luma = (depth == 3'd0) ? 4'd0 : (depth == 3'd1) ? 4'd3 : 4'd15;
  wire [3:0] last_tu = (COMP != 0 && cu_tu == 3'd2) ? 4'd0 : last_luma;

  // TU position in the component plane
  wire [3:0] step_x = {2'b00, tu_reg[2], tu_reg[0]};
  wire [3:0] step_y = {2'b00, tu_reg[3], tu_reg[1]};
  wire [2:0] tu_log2 = (COMP == 0) ? cu_tu : (cu_tu == 3'd2) ? 3'd2 : cu_tu - 3'd1;
  wire [5:0] base_x = (COMP == 0) ? {cu_x8, 3'b000} : {1'b0, cu_x8, 2'b00};
  wire [5:0] base_y = (COMP == 0) ? {cu_y8, 3'b000} : {1'b0, cu_y8, 2'b00};
  wire [5:0] tu_x = base_x + ({2'b00, step_x} << tu_log2);
  wire [5:0] tu_y = base_y + ({2'b00, step_y} << tu_log2);
  wire [5:0] tu_mode = (COMP == 0 && cu_nxn) ? cu_modes[6*tu_reg[1:0]+:6] : cu_modes[5:0];

  // Availability by position, z-order and intra flags, in luma units of the CTU
  // Compare z-order positions of 4x4 blocks given by their column and row in the CTU
  function z_before;
    input [3:0] xa;
    input [3:0] ya;
    input [3:0] xb;
    input [3:0] yb;
    begin
      z_before = ({ya[3], xa[3], ya[2], xa[2], ya[1], xa[1], ya[0], xa[0]}
                  < {yb[3], xb[3], yb[2], xb[2], yb[1], xb[1], yb[0], xb[0]});
    end
  endfunction

  // Intra flag of the 8x8 block at a column and row of the CTU's 8x8 grid, -1 for the neighbors
  function flag_at;
    input [4:0] column;
    input [3:0] row;
    input [63:0] ctu;
    input [7:0] left;
    input [16:0] above;
    begin
      if (row[3]) begin
        flag_at = above[column + 5'd1];
      end else if (column[4]) begin
        flag_at = left[row[2:0]];
      end else begin
        flag_at = ctu[{row[2:0], column[2:0]}];
      end
    end
  endfunction

  reg [15:0] avail_left;
  reg [15:0] avail_top;
  reg        avail_corner;

  wire [6:0] luma_x = {1'b0, tu_x} << SCALE;
  wire [6:0] luma_y = {1'b0, tu_y} << SCALE;
  wire [`JV_DIM_W-1:0] pic_x = {ctu_col, 6'd0} + {5'd0, luma_x};
  wire [`JV_DIM_W-1:0] pic_y = {ctu_row, 6'd0} + {5'd0, luma_y};
  wire [4:0] units = 5'd1 << (tu_log2 - 3'd1);
  wire has_left = (pic_x != {`JV_DIM_W{1'b0}});
  wire has_above = (pic_y != {`JV_DIM_W{1'b0}});

  integer unit;
  reg [7:0] row;
  reg [7:0] column;
  reg [`JV_DIM_W:0] pic_row;
  reg [`JV_DIM_W:0] pic_column;

  // Neighbor column and row on the 8x8 grid, -1 outside the CTU on the left or above
  wire [6:0] left_x = luma_x - 7'd1;
  wire [6:0] above_y = luma_y - 7'd1;
  wire [4:0] left_column = {left_x[6], left_x[6:3]};
  wire [3:0] above_row = above_y[6:3];
  wire [3:0] unit_x = luma_x[5:2];
  wire [3:0] unit_y = luma_y[5:2];

  always @(*) begin
    for (unit = 0; unit < 16; unit = unit + 1) begin
      row = {1'b0, luma_y} + ({unit[5:0], 2'b00} << SCALE);
      column = {1'b0, luma_x} + ({unit[5:0], 2'b00} << SCALE);
      pic_row = {1'b0, ctu_row, 6'd0} + {5'd0, row};
      pic_column = {1'b0, ctu_col, 6'd0} + {5'd0, column};

      avail_left[unit] = (unit[4:0] < units) && has_left && (row < 8'd64) && (pic_row < {1'b0, pic_height})
          && (luma_x == 7'd0 || z_before(unit_x - 4'd1, row[5:2], unit_x, unit_y))
          && (!pic_constrained_intra || flag_at(left_column, {1'b0, row[5:3]}, flags_ctu, flags_left, flags_above));

      avail_top[unit] = (unit[4:0] < units) && has_above && (pic_column < {1'b0, pic_width})
          && (luma_y == 7'd0 || (column < 8'd64 && z_before(column[5:2], unit_y - 4'd1, unit_x, unit_y)))
          && (!pic_constrained_intra || flag_at(column[7:3], above_row, flags_ctu, flags_left, flags_above));
    end
    avail_corner = has_left && has_above
        && (!pic_constrained_intra || flag_at(left_column, above_row, flags_ctu, flags_left, flags_above));
  end

  wire unused_bits = &{1'b0, entry[`JV_REC_CU_SPLIT], left_x[2:0], above_y[2:0], luma_x[6], luma_y[6]};

  // Queue jobs and fetches together
  wire       job_full;
  wire       fetch_full;
  wire [2:0] job_count;
  wire [2:0] fetch_count;
  wire       unused_counts = &{1'b0, job_count, fetch_count};
  wire emit = cu_present && !job_full && !fetch_full;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cu_count_reg <= 9'd0;
      tu_reg       <= 4'd0;
    end else if (emit) begin
      if (tu_reg == last_tu) begin
        tu_reg       <= 4'd0;
        cu_count_reg <= cu_count_reg + 1'b1;
      end else begin
        tu_reg <= tu_reg + 1'b1;
      end
    end
  end

  // Pack the job and the fetch
  wire [`JV_REC_JOB_W-1:0]   job_word;
  wire [`JV_REC_FETCH_W-1:0] fetch_word;

  assign job_word[`JV_REC_JOB_X]      = tu_x;
  assign job_word[`JV_REC_JOB_Y]      = tu_y;
  assign job_word[`JV_REC_JOB_LOG2]   = tu_log2;
  assign job_word[`JV_REC_JOB_MODE]   = tu_mode;
  assign job_word[`JV_REC_JOB_INTRA]  = cu_intra;
  assign job_word[`JV_REC_JOB_LEFT]   = avail_left;
  assign job_word[`JV_REC_JOB_CORNER] = avail_corner;
  assign job_word[`JV_REC_JOB_TOP]    = avail_top;
  assign job_word[`JV_REC_JOB_SKIP]   = (cu_pred == `JV_PRED_SKIP);

  assign fetch_word[`JV_REC_FETCH_X]    = tu_x;
  assign fetch_word[`JV_REC_FETCH_Y]    = tu_y;
  assign fetch_word[`JV_REC_FETCH_LOG2] = tu_log2;

  jv_rec_regfifo #(
      .WIDTH(`JV_REC_JOB_W),
      .DEPTH(4)
  ) u_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push      (emit),
      .push_data (job_word),
      .pop       (job_pop),
      .head_valid(job_valid),
      .head_data (job_data),
      .count     (job_count),
      .full      (job_full)
  );

  jv_rec_regfifo #(
      .WIDTH(`JV_REC_FETCH_W),
      .DEPTH(4)
  ) u_fetches (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push      (emit),
      .push_data (fetch_word),
      .pop       (fetch_pop),
      .head_valid(fetch_valid),
      .head_data (fetch_data),
      .count     (fetch_count),
      .full      (fetch_full)
  );

endmodule
