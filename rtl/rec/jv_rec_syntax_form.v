// Record forming from the level RAM

`include "jv_defs.vh"

module jv_rec_syntax_form (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      flush,

    // Commands of the sequencer, one cycle ahead of their levels
    input  wire                      cmd_valid,
    input  wire [1:0]                cmd_kind,
    input  wire [`JV_SE_TYPE_W-1:0]  cmd_type,
    input  wire [`JV_SE_DATA_W-1:0]  cmd_data,
    input  wire [1:0]                cmd_scan,
    input  wire                      cmd_last,
    input  wire [16*`JV_COEF_W-1:0]  levels,

    // Formed records
    output wire                      out_valid,
    output wire [`JV_SE_TYPE_W-1:0]  out_type,
    output reg  [`JV_SE_DATA_W-1:0]  out_data,
    output wire                      out_last,
    output wire                      busy
);

  localparam [1:0] KIND_DIRECT   = 2'd0;
  localparam [1:0] KIND_RESIDUAL = 2'd1;
  localparam [1:0] KIND_LOW      = 2'd2;
  localparam [1:0] SCAN_HORIZONTAL = 2'd1;
  localparam [1:0] SCAN_VERTICAL   = 2'd2;

  // Up-right diagonal scan of a 4x4 group, {y, x} per position
  function [63:0] diag_table;
    input integer size;
    integer sum, row, column, count;
    begin
      diag_table = 64'd0;
      count = 0;
      for (sum = 0; sum < 2 * size - 1; sum = sum + 1) begin
        for (row = 3; row >= 0; row = row - 1) begin
          column = sum - row;
          if (row <= sum && row < size && column < size) begin
            diag_table[4*count+:4] = {row[1:0], column[1:0]};
            count = count + 1;
          end
        end
      end
    end
  endfunction

  localparam [63:0] DIAG4 = diag_table(4);

  reg                      valid_reg;
  reg [1:0]                kind_reg;
  reg [`JV_SE_TYPE_W-1:0]  type_reg;
  reg [`JV_SE_DATA_W-1:0]  data_reg;
  reg [1:0]                scan_reg;
  reg                      last_reg;

  // Hold the command while its levels are read
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= cmd_valid;
    end
  end

  always @(posedge clk) begin
    if (cmd_valid) begin
      kind_reg <= cmd_kind;
      type_reg <= cmd_type;
      data_reg <= cmd_data;
      scan_reg <= cmd_scan;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_reg <= 1'b0;
    end else if (cmd_valid) begin
      last_reg <= cmd_last;
    end
  end

  // Find the last nonzero level of the group in scan order
  reg [15:0] nonzero;
  reg [15:0] ordered;
  reg [3:0]  position;
  reg [3:0]  lane;
  reg [1:0]  last_x;
  reg [1:0]  last_y;
  integer    k;

  always @(*) begin
    for (k = 0; k < 16; k = k + 1) begin
      nonzero[k] = |levels[`JV_COEF_W*k+:`JV_COEF_W];
    end
    for (k = 0; k < 16; k = k + 1) begin
      if (scan_reg == SCAN_HORIZONTAL) begin
        lane = k[3:0];
      end else if (scan_reg == SCAN_VERTICAL) begin
        lane = {k[1:0], k[3:2]};
      end else begin
        lane = {DIAG4[4*k+2+:2], DIAG4[4*k+:2]};
      end
      ordered[k] = nonzero[lane];
    end
    position = 4'd0;
    for (k = 0; k < 16; k = k + 1) begin
      if (ordered[k]) begin
        position = k[3:0];
      end
    end
    if (scan_reg == SCAN_HORIZONTAL) begin
      last_x = position[1:0];
      last_y = position[3:2];
    end else if (scan_reg == SCAN_VERTICAL) begin
      last_x = position[3:2];
      last_y = position[1:0];
    end else begin
      last_x = DIAG4[4*position+:2];
      last_y = DIAG4[4*position+2+:2];
    end
  end

  // Fill in the record, the last position inside the group below the group's own position
  wire [4:0] group_last_x = data_reg[`JV_SE_RES_LAST_X];
  wire [4:0] group_last_y = data_reg[`JV_SE_RES_LAST_Y];
  wire       unused_group = &{1'b0, group_last_x[1:0], group_last_y[1:0]};

  always @(*) begin
    out_data = data_reg;
    case (kind_reg)
      KIND_DIRECT: out_data = data_reg;
      KIND_RESIDUAL: begin
        out_data[`JV_SE_RES_LAST_X] = {group_last_x[4:2], last_x};
        out_data[`JV_SE_RES_LAST_Y] = {group_last_y[4:2], last_y};
      end
      KIND_LOW: out_data = levels[8*`JV_COEF_W-1:0];
      default: out_data = levels[16*`JV_COEF_W-1:8*`JV_COEF_W];
    endcase
  end

  assign out_valid = valid_reg;
  assign out_type  = type_reg;
  assign out_last  = last_reg;
  assign busy      = valid_reg;

endmodule
