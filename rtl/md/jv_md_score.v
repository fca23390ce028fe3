// Scores of the merge candidates

`include "jv_defs.vh"

module jv_md_score (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        flush,
    input  wire                        start,
    input  wire [22:0]                 lambda_satd,
    input  wire [28:0]                 lambda_sse,

    // Candidates of each CU in post-order
    input  wire                        cu_valid,
    input  wire [`JV_PU_W-1:0]         cu_pu,
    input  wire [7:0]                  cu_place,
    input  wire [2:0]                  cu_merge_exists,
    input  wire [3*`JV_MD_MV_W-1:0]    cu_merge_mv,
    input  wire                        cu_amvp_valid,
    input  wire [`JV_SATD_W-1:0]       cu_amvp_satd,
    input  wire [5:0]                  cu_amvp_header,
    output wire [2:0]                  cu_space,

    // Score requests to the prediction service
    output wire                        pred_req_valid,
    input  wire                        pred_req_ready,
    output wire [`JV_PRED_POS_W-1:0]   pred_req_x,
    output wire [`JV_PRED_POS_W-1:0]   pred_req_y,
    output wire [`JV_PRED_SIZE_W-1:0]  pred_req_size,
    output wire [`JV_PRED_MVX_W-1:0]   pred_req_mvx,
    output wire [`JV_PRED_MVY_W-1:0]   pred_req_mvy,
    input  wire                        pred_score_valid,
    output wire                        pred_score_ready,
    input  wire [`JV_SATD_W-1:0]       pred_score_satd,
    input  wire [33:0]                 pred_score_sse_y,
    input  wire [33:0]                 pred_score_sse_cb,
    input  wire [33:0]                 pred_score_sse_cr,

    // J_satd of every merge candidate and of AMVP, and J_skip of every merge candidate
    output wire                        out_valid,
    output wire [`JV_PU_W-1:0]         out_pu,
    output wire [2:0]                  out_merge_exists,
    output wire [3*29-1:0]             out_merge_cost,
    output wire [3*40-1:0]             out_skip_cost,
    output wire                        out_amvp_valid,
    output wire [28:0]                 out_amvp_cost,
    output wire [5:0]                  out_amvp_header,
    output wire                        idle
);

  localparam integer DEPTH = 4;
  localparam integer MV_W = `JV_MD_MV_W;

  // Round the header terms of the CTU, rnd(lambda, R) = (lambda * R + 2^15) >> 16: merge with residual 5
  // and 6 bins, skip 2 and 3 bins
  wire [25:0] satd_times5 = {3'd0, lambda_satd} * 26'd5;
  wire [25:0] satd_times6 = {3'd0, lambda_satd} * 26'd6;
  wire [30:0] sse_times2  = {1'b0, lambda_sse, 1'b0};
  wire [30:0] sse_times3  = {2'd0, lambda_sse} * 31'd3;

  reg [9:0]  merge_term_reg[0:1];
  reg [14:0] skip_term_reg[0:1];

  always @(posedge clk) begin
    merge_term_reg[0] <= satd_times5[25:16] + {9'd0, satd_times5[15]};
    merge_term_reg[1] <= satd_times6[25:16] + {9'd0, satd_times6[15]};
    skip_term_reg[0]  <= sse_times2[30:16] + {14'd0, sse_times2[15]};
    skip_term_reg[1]  <= sse_times3[30:16] + {14'd0, sse_times3[15]};
  end

  // Queue the CUs: requests go out from the issue entry, scores return to the oldest entry
  reg [2:0]                pending_reg;
  reg [2:0]                fill_reg;
  reg [1:0]                head_reg;
  reg [1:0]                tail_reg;
  reg [1:0]                issue_reg;
  reg [2:0]                issued_reg;
  reg [`JV_PU_W-1:0]       pu_reg[0:DEPTH-1];
  reg [7:0]                place_reg[0:DEPTH-1];
  reg [2:0]                exists_reg[0:DEPTH-1];
  reg [3*MV_W-1:0]         mv_reg[0:DEPTH-1];
  reg                      amvp_valid_reg[0:DEPTH-1];
  reg [28:0]               amvp_cost_reg[0:DEPTH-1];
  reg [5:0]                amvp_header_reg[0:DEPTH-1];

  wire [28:0] amvp_product = {6'd0, lambda_satd} * {23'd0, cu_amvp_header};
  wire [12:0] amvp_term    = amvp_product[28:16] + {12'd0, amvp_product[15]};

  always @(posedge clk) begin
    if (cu_valid) begin
      pu_reg[tail_reg]         <= cu_pu;
      place_reg[tail_reg]      <= cu_place;
      exists_reg[tail_reg]     <= cu_merge_exists;
      mv_reg[tail_reg]         <= cu_merge_mv;
      amvp_cost_reg[tail_reg]  <= {1'b0, cu_amvp_satd} + {16'd0, amvp_term};
      amvp_header_reg[tail_reg] <= cu_amvp_header;
    end
  end

  // Reset the AMVP flags, which reach out_amvp_valid in every cycle
  integer entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin
        amvp_valid_reg[entry] <= 1'b0;
      end
    end else if (cu_valid) begin
      amvp_valid_reg[tail_reg] <= cu_amvp_valid;
    end
  end

  // Issue the existing merge candidates of each entry in index order
  wire [2:0] issue_exists = exists_reg[issue_reg];
  wire [2:0] issue_left   = issue_exists & ~issued_reg;
  wire       issue_entry  = (fill_reg > pending_reg);
  wire [1:0] issue_pick   = issue_left[0] ? 2'd0 : issue_left[1] ? 2'd1 : 2'd2;
  wire       issue_any    = issue_entry && (issue_left != 3'd0);
  wire       issue_next   = issue_entry && (issue_left == 3'd0 || (pred_req_ready && issue_any
                                                                  && (issue_left & ~(3'd1 << issue_pick)) == 3'd0));
  wire [MV_W-1:0] issue_mv = mv_reg[issue_reg][MV_W*issue_pick+:MV_W];
  wire [7:0]      issue_place = place_reg[issue_reg];

  assign pred_req_valid = issue_any;
  assign pred_req_x     = issue_place[5:3];
  assign pred_req_y     = issue_place[2:0];
  assign pred_req_size  = issue_place[7:6];
  assign pred_req_mvx   = issue_mv[`JV_PRED_MVX_W-1:0];
  assign pred_req_mvy   = issue_mv[MV_W/2+:`JV_PRED_MVY_W];

  // Pair each returning score with the oldest entry, in the order of its existing candidates
  reg  [2:0]  scored_reg;
  reg  [28:0] merge_cost_reg[0:2];
  reg  [39:0] skip_cost_reg[0:2];

  wire [2:0]  head_exists = exists_reg[head_reg];
  wire [2:0]  head_left   = head_exists & ~scored_reg;
  wire [1:0]  head_pick   = head_left[0] ? 2'd0 : head_left[1] ? 2'd1 : 2'd2;
  wire        take_score  = pred_score_valid && (head_left != 3'd0) && (fill_reg != 3'd0);
  wire [35:0] sse_sum     = {2'd0, pred_score_sse_y} + {2'd0, pred_score_sse_cb} + {2'd0, pred_score_sse_cr}
                            + {21'd0, skip_term_reg[head_pick != 2'd0]};
  wire [39:0] skip_cost   = {4'd0, sse_sum};
  wire [28:0] merge_cost  = {1'b0, pred_score_satd} + {19'd0, merge_term_reg[head_pick != 2'd0]};
  wire        head_done   = (fill_reg != 3'd0) && ((head_left == 3'd0)
                                                  || (take_score && (head_left & ~(3'd1 << head_pick)) == 3'd0));

  assign pred_score_ready = take_score;

  integer m;

  always @(posedge clk) begin
    if (take_score) begin
      merge_cost_reg[head_pick] <= merge_cost;
      skip_cost_reg[head_pick]  <= skip_cost;
    end
  end

  // Present each finished CU for one cycle
  reg                  out_valid_reg;
  reg [`JV_PU_W-1:0]   out_pu_reg;
  reg [2:0]            out_exists_reg;
  reg [3*29-1:0]       out_merge_reg;
  reg [3*40-1:0]       out_skip_reg;
  reg                  out_amvp_valid_reg;
  reg [28:0]           out_amvp_reg;
  reg [5:0]            out_header_reg;

  wire head_retire = head_done && (pending_reg != 3'd0);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= head_retire;
    end
    out_pu_reg         <= pu_reg[head_reg];
    out_exists_reg     <= head_exists;
    out_amvp_reg       <= amvp_cost_reg[head_reg];
    out_header_reg     <= amvp_header_reg[head_reg];
    for (m = 0; m < 3; m = m + 1) begin
      out_merge_reg[29*m+:29] <= (take_score && head_pick == m[1:0]) ? merge_cost : merge_cost_reg[m];
      out_skip_reg[40*m+:40]  <= (take_score && head_pick == m[1:0]) ? skip_cost : skip_cost_reg[m];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_amvp_valid_reg <= 1'b0;
    end else begin
      out_amvp_valid_reg <= amvp_valid_reg[head_reg];
    end
  end

  // Advance the queue pointers
  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      fill_reg    <= 3'd0;
      pending_reg <= 3'd0;
      head_reg    <= 2'd0;
      tail_reg    <= 2'd0;
      issue_reg   <= 2'd0;
      issued_reg  <= 3'd0;
      scored_reg  <= 3'd0;
    end else begin
      fill_reg    <= fill_reg + {2'd0, cu_valid} - {2'd0, head_retire};
      pending_reg <= pending_reg + {2'd0, issue_next} - {2'd0, head_retire};
      if (cu_valid) begin
        tail_reg <= tail_reg + 2'd1;
      end
      if (head_retire) begin
        head_reg   <= head_reg + 2'd1;
        scored_reg <= 3'd0;
      end else if (take_score) begin
        scored_reg <= scored_reg | (3'd1 << head_pick);
      end
      if (issue_next) begin
        issue_reg  <= issue_reg + 2'd1;
        issued_reg <= 3'd0;
      end else if (pred_req_valid && pred_req_ready) begin
        issued_reg <= issued_reg | (3'd1 << issue_pick);
      end
    end
  end

  assign cu_space         = 3'd4 - fill_reg;
  assign out_valid        = out_valid_reg;
  assign out_pu           = out_pu_reg;
  assign out_merge_exists = out_exists_reg;
  assign out_merge_cost   = out_merge_reg;
  assign out_skip_cost    = out_skip_reg;
  assign out_amvp_valid   = out_amvp_valid_reg;
  assign out_amvp_cost    = out_amvp_reg;
  assign out_amvp_header  = out_header_reg;
  assign idle             = (fill_reg == 3'd0) && !out_valid_reg;

  // Allowed vectors fit the request fields, and the low product bits only round
  wire unused_bits = &{1'b0, satd_times5[14:0], satd_times6[14:0], sse_times2[14:0], sse_times3[14:0],
                       amvp_product[14:0], issue_mv[MV_W-1:MV_W/2+`JV_PRED_MVY_W], issue_mv[MV_W/2-1:`JV_PRED_MVX_W]};

endmodule
