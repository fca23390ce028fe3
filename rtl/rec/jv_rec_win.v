// RECON window hold

`include "jv_defs.vh"

module jv_rec_win (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     aborting,
    input  wire                     pic_inter,

    // CTU accept and commit
    input  wire                     start,
    input  wire [`JV_CTU_COL_W-1:0] start_col,
    input  wire [`JV_CTU_ROW_W-1:0] start_row,
    input  wire                     finish,
    output wire                     ready,
    output wire                     granted,

    // CTU handshake of window port 3
    output wire                     win_req,
    output wire [`JV_CTU_COL_W-1:0] win_req_col,
    output wire [`JV_CTU_ROW_W-1:0] win_req_row,
    input  wire                     win_grant,
    output wire                     win_free,

    output wire                     idle
);

  localparam [1:0] STATE_IDLE    = 2'd0;
  localparam [1:0] STATE_REQUEST = 2'd1;
  localparam [1:0] STATE_HOLD    = 2'd2;

  reg [1:0]               state_reg;
  reg                     finished_reg;
  reg [`JV_CTU_COL_W-1:0] col_reg;
  reg [`JV_CTU_ROW_W-1:0] row_reg;

  // A CTU without inter CUs can commit before its grant, and then frees the window once granted
  wire release_now = (state_reg == STATE_HOLD) && (finished_reg || finish);

  // Request at the accept, free after the commit
  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      state_reg    <= STATE_IDLE;
      finished_reg <= 1'b0;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          finished_reg <= 1'b0;
          if (start && pic_inter) begin
            state_reg <= STATE_REQUEST;
          end
        end
        STATE_REQUEST: begin
          if (finish) begin
            finished_reg <= 1'b1;
          end
          if (win_grant) begin
            state_reg <= STATE_HOLD;
          end
        end
        STATE_HOLD: begin
          if (finish) begin
            finished_reg <= 1'b1;
          end
          if (release_now) begin
            state_reg    <= STATE_IDLE;
            finished_reg <= 1'b0;
          end
        end
        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (start && state_reg == STATE_IDLE) begin
      col_reg <= start_col;
      row_reg <= start_row;
    end
  end

  assign ready       = (state_reg == STATE_IDLE);
  assign granted     = (state_reg == STATE_HOLD);
  assign win_req     = (state_reg == STATE_REQUEST);
  assign win_req_col = col_reg;
  assign win_req_row = row_reg;
  assign win_free    = release_now;
  assign idle        = (state_reg == STATE_IDLE);

endmodule
