// Window slot ownership

`include "jv_defs.vh"

module jv_refc_own (
    input wire clk,
    input wire rst_n,

    // Picture
    input wire                     aborting,
    input wire                     pic_start,
    input wire [`JV_CTU_COL_W-1:0] last_col,

    // Consumer handshakes
    input  wire [                3:0] win_req,
    input  wire [4*`JV_CTU_COL_W-1:0] win_req_col,
    input  wire [4*`JV_CTU_ROW_W-1:0] win_req_row,
    output wire [                3:0] win_grant,
    input  wire [                3:0] win_free,

    // Fill progress
    input wire                     column_start,
    input wire [`JV_CTU_ROW_W-1:0] done_row,
    input wire [`JV_CTU_COL_W-1:0] done_col,

    // Window of each port
    output wire [                3:0] held,
    output wire [4*`JV_CTU_COL_W-1:0] port_col,
    output wire [4*`JV_CTU_ROW_W-1:0] port_row,
    output wire [            4*4-1:0] port_slot,
    output wire                       room
);

  localparam CW = `JV_CTU_COL_W;
  localparam RW = `JV_CTU_ROW_W;

  reg [     3:0] grant_reg;
  reg [     3:0] held_reg;
  reg [4*CW-1:0] col_reg;
  reg [4*RW-1:0] row_reg;
  reg [ 4*4-1:0] slot_reg;
  reg [  CW-1:0] release_col_reg;
  reg [  RW-1:0] release_row_reg;
  reg [     3:0] occupied_reg;

  // Find the last column inside the picture that a CTU of the port needs
  function automatic [CW-1:0] reach;
    input [CW-1:0] col;
    input integer port;
    reg [CW:0] far;
    begin
      far   = {1'b0, col} + ((port >= `JV_WIN_PORT_DECIDE) ? 7'd3 : 7'd2);
      reach = (far > {1'b0, last_col}) ? last_col : far[CW-1:0];
    end
  endfunction

  // Grant once the columns are filled
  reg [3:0] grant_next;
  reg [3:0] passed;
  integer port;
  always @(*) begin
    for (port = 0; port < 4; port = port + 1) begin
      grant_next[port] = win_req[port] && !held_reg[port] && !grant_reg[port] && !aborting &&
          ((done_row > win_req_row[port*RW+:RW]) ||
           ((done_row == win_req_row[port*RW+:RW]) &&
            (done_col > reach(win_req_col[port*CW+:CW], port))));
      passed[port] = (row_reg[port*RW+:RW] > release_row_reg) ||
          ((row_reg[port*RW+:RW] == release_row_reg) &&
           (col_reg[port*CW+:CW] > reach(release_col_reg, port)));
    end
  end

  always @(posedge clk) begin
    if (!rst_n || aborting || pic_start) begin
      grant_reg <= 4'd0;
      held_reg  <= 4'd0;
    end else begin
      grant_reg <= grant_next;
      held_reg  <= (held_reg | grant_next) & ~win_free;
    end
  end

  // Step each port to its next CTU when it frees one
  always @(posedge clk) begin
    if (!rst_n || aborting || pic_start) begin
      col_reg  <= {4 * CW{1'b0}};
      row_reg  <= {4 * RW{1'b0}};
      slot_reg <= {4 * 4{1'b0}};
    end else begin
      for (port = 0; port < 4; port = port + 1) begin
        if (win_free[port]) begin
          slot_reg[port*4+:4] <= (slot_reg[port*4+:4] == 4'd11) ? 4'd0 : slot_reg[port*4+:4] + 4'd1;
          if (col_reg[port*CW+:CW] == last_col) begin
            col_reg[port*CW+:CW] <= {CW{1'b0}};
            row_reg[port*RW+:RW] <= row_reg[port*RW+:RW] + 1'b1;
          end else begin
            col_reg[port*CW+:CW] <= col_reg[port*CW+:CW] + 1'b1;
          end
        end
      end
    end
  end

  // Release the oldest column once every port has passed it
  wire release_column = (occupied_reg != 4'd0) && (&passed);
  always @(posedge clk) begin
    if (!rst_n || aborting || pic_start) begin
      release_col_reg <= {CW{1'b0}};
      release_row_reg <= {RW{1'b0}};
      occupied_reg <= 4'd0;
    end else begin
      occupied_reg <= occupied_reg + {3'd0, column_start} - {3'd0, release_column};
      if (release_column) begin
        if (release_col_reg == last_col) begin
          release_col_reg <= {CW{1'b0}};
          release_row_reg <= release_row_reg + 1'b1;
        end else begin
          release_col_reg <= release_col_reg + 1'b1;
        end
      end
    end
  end

  assign win_grant = grant_reg;
  assign held      = held_reg;
  assign port_col  = col_reg;
  assign port_row  = row_reg;
  assign port_slot = slot_reg;
  assign room      = occupied_reg < 4'd12;

endmodule
