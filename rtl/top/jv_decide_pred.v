// Prediction service of the DECIDE stage

`include "jv_defs.vh"

module jv_decide_pred (
    input  wire clk,
    input  wire rst_n,
    input  wire aborting,
    input  wire pic_ten_bit,
    output wire idle,

    // Block port 2 as seen by the source slots
    input wire         port_rd_en,
    input wire [  1:0] port_rd_plane,
    input wire [  2:0] port_rd_block_x,
    input wire [  2:0] port_rd_block_y,
    input wire [639:0] port_rd_data,

    // Requests of jv_md
    input  wire                        pred_req_valid,
    output wire                        pred_req_ready,
    input  wire [  `JV_PRED_POS_W-1:0] pred_req_x,
    input  wire [  `JV_PRED_POS_W-1:0] pred_req_y,
    input  wire [ `JV_PRED_SIZE_W-1:0] pred_req_size,
    input  wire [  `JV_PRED_MVX_W-1:0] pred_req_mvx,
    input  wire [  `JV_PRED_MVY_W-1:0] pred_req_mvy,
    input  wire                        pred_req_score,
    output wire                        pred_score_valid,
    input  wire                        pred_score_ready,
    output wire [ `JV_PRED_SATD_W-1:0] pred_score_satd,
    output wire [  `JV_PRED_SSE_W-1:0] pred_score_sse_y,
    output wire [  `JV_PRED_SSE_W-1:0] pred_score_sse_cb,
    output wire [  `JV_PRED_SSE_W-1:0] pred_score_sse_cr,
    output wire                        pred_valid,
    output wire                        pred_slot,
    input  wire                        pred_rd_en,
    input  wire                        pred_rd_slot,
    input  wire [`JV_PRED_PLANE_W-1:0] pred_rd_plane,
    input  wire [  `JV_PRED_POS_W-1:0] pred_rd_block_x,
    input  wire [  `JV_PRED_POS_W-1:0] pred_rd_block_y,
    output wire [ `JV_PRED_DATA_W-1:0] pred_rd_data,
    input  wire                        pred_release,

    // Lanes 0, 2 and 4 of jv_fme, and their lending once jv_fme is done with the CTU
    input wire                          all_lanes,
    input wire [                   2:0] fme_lane_rd_en,
    input wire [                   2:0] fme_lane_rd_plane,
    input wire [3*`JV_WIN_LANE_X_W-1:0] fme_lane_rd_x,
    input wire [  3*`JV_WIN_WORD_W-1:0] fme_lane_rd_word,

    // The six DECIDE lanes of the window
    input  wire [                  `JV_WIN_PHASE_W-1:0] win_phase,
    output wire [                    `JV_WIN_LANES-1:0] win_lane_rd_en,
    output wire [                    `JV_WIN_LANES-1:0] win_lane_rd_plane,
    output wire [   `JV_WIN_LANES*`JV_WIN_LANE_X_W-1:0] win_lane_rd_x,
    output wire [     `JV_WIN_LANES*`JV_WIN_WORD_W-1:0] win_lane_rd_word,
    input  wire [`JV_WIN_LANES*`JV_WIN_LANE_DATA_W-1:0] win_lane_rd_data
);

  localparam integer LANES = `JV_WIN_LANES;
  localparam integer X_W = `JV_WIN_LANE_X_W;
  localparam integer WORD_W = `JV_WIN_WORD_W;

  // Copy every block read on port 2 into the service's source store as it lands
  reg       read1_reg;
  reg       read2_reg;
  reg [1:0] plane1_reg;
  reg [1:0] plane2_reg;
  reg [2:0] x1_reg;
  reg [2:0] x2_reg;
  reg [2:0] y1_reg;
  reg [2:0] y2_reg;

  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      read1_reg <= 1'b0;
      read2_reg <= 1'b0;
    end else begin
      read1_reg <= port_rd_en;
      read2_reg <= read1_reg;
    end
  end

  always @(posedge clk) begin
    plane1_reg <= port_rd_plane;
    plane2_reg <= plane1_reg;
    x1_reg     <= port_rd_block_x;
    x2_reg     <= x1_reg;
    y1_reg     <= port_rd_block_y;
    y2_reg     <= y1_reg;
  end

  wire                    src_wr_en = read2_reg;
  wire [             1:0] src_wr_plane = plane2_reg;
  wire [             2:0] src_wr_block_x = x2_reg;
  wire [             2:0] src_wr_block_y = y2_reg;

  // Service
  wire [       LANES-1:0] service_rd_en;
  wire [       LANES-1:0] service_rd_plane;
  wire [   LANES*X_W-1:0] service_rd_x;
  wire [LANES*WORD_W-1:0] service_rd_word;

  jv_pred u_pred (
      .clk              (clk),
      .rst_n            (rst_n),
      .aborting         (aborting),
      .pic_ten_bit      (pic_ten_bit),
      .src_wr_en        (src_wr_en),
      .src_wr_plane     (src_wr_plane),
      .src_wr_block_x   (src_wr_block_x),
      .src_wr_block_y   (src_wr_block_y),
      .src_wr_data      (port_rd_data),
      .pred_req_valid   (pred_req_valid),
      .pred_req_ready   (pred_req_ready),
      .pred_req_x       (pred_req_x),
      .pred_req_y       (pred_req_y),
      .pred_req_size    (pred_req_size),
      .pred_req_mvx     (pred_req_mvx),
      .pred_req_mvy     (pred_req_mvy),
      .pred_req_score   (pred_req_score),
      .pred_score_valid (pred_score_valid),
      .pred_score_ready (pred_score_ready),
      .pred_score_satd  (pred_score_satd),
      .pred_score_sse_y (pred_score_sse_y),
      .pred_score_sse_cb(pred_score_sse_cb),
      .pred_score_sse_cr(pred_score_sse_cr),
      .pred_valid       (pred_valid),
      .pred_slot        (pred_slot),
      .pred_rd_en       (pred_rd_en),
      .pred_rd_slot     (pred_rd_slot),
      .pred_rd_plane    (pred_rd_plane),
      .pred_rd_block_x  (pred_rd_block_x),
      .pred_rd_block_y  (pred_rd_block_y),
      .pred_rd_data     (pred_rd_data),
      .pred_release     (pred_release),
      .all_lanes        (all_lanes),
      .win_phase        (win_phase),
      .win_lane_rd_en   (service_rd_en),
      .win_lane_rd_plane(service_rd_plane),
      .win_lane_rd_x    (service_rd_x),
      .win_lane_rd_word (service_rd_word),
      .win_lane_rd_data (win_lane_rd_data),
      .idle             (idle)
  );

  // Give each even lane to jv_fme when it reads, otherwise to the service
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      if (lane % 2 == 0) begin : g_shared
        wire fme_read = fme_lane_rd_en[lane/2];

        assign win_lane_rd_en[lane] = fme_read || service_rd_en[lane];
        assign win_lane_rd_plane[lane] = fme_read ? fme_lane_rd_plane[lane/2] : service_rd_plane[lane];
        assign win_lane_rd_x[X_W*lane+:X_W] = fme_read ? fme_lane_rd_x[X_W*(lane/2)+:X_W] :
            service_rd_x[X_W*lane+:X_W];
        assign win_lane_rd_word[WORD_W*lane+:WORD_W] = fme_read ? fme_lane_rd_word[WORD_W*(lane/2)+:WORD_W] :
            service_rd_word[WORD_W*lane+:WORD_W];
      end else begin : g_service
        assign win_lane_rd_en[lane] = service_rd_en[lane];
        assign win_lane_rd_plane[lane] = service_rd_plane[lane];
        assign win_lane_rd_x[X_W*lane+:X_W] = service_rd_x[X_W*lane+:X_W];
        assign win_lane_rd_word[WORD_W*lane+:WORD_W] = service_rd_word[WORD_W*lane+:WORD_W];
      end
    end
  endgenerate

endmodule
