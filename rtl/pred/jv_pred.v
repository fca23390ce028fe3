// Prediction service of mode decision

`include "jv_defs.vh"

module jv_pred #(
    parameter [`JV_PRED_LANES-1:0] LANE_SET = `JV_PRED_LANE_SET
) (
    input wire clk,
    input wire rst_n,
    input wire aborting,
    input wire pic_ten_bit,

    // Source of the DECIDE CTU, one 8x8 block a write
    input wire                        src_wr_en,
    input wire [`JV_PRED_PLANE_W-1:0] src_wr_plane,
    input wire [  `JV_PRED_POS_W-1:0] src_wr_block_x,
    input wire [  `JV_PRED_POS_W-1:0] src_wr_block_y,
    input wire [ `JV_PRED_DATA_W-1:0] src_wr_data,

    // Requests
    input  wire                       pred_req_valid,
    output wire                       pred_req_ready,
    input  wire [ `JV_PRED_POS_W-1:0] pred_req_x,
    input  wire [ `JV_PRED_POS_W-1:0] pred_req_y,
    input  wire [`JV_PRED_SIZE_W-1:0] pred_req_size,
    input  wire [ `JV_PRED_MVX_W-1:0] pred_req_mvx,
    input  wire [ `JV_PRED_MVY_W-1:0] pred_req_mvy,
    input  wire                       pred_req_score,

    // Scores
    output wire                       pred_score_valid,
    input  wire                       pred_score_ready,
    output wire [`JV_PRED_SATD_W-1:0] pred_score_satd,
    output wire [ `JV_PRED_SSE_W-1:0] pred_score_sse_y,
    output wire [ `JV_PRED_SSE_W-1:0] pred_score_sse_cb,
    output wire [ `JV_PRED_SSE_W-1:0] pred_score_sse_cr,

    // Sample slots
    output wire                        pred_valid,
    output wire                        pred_slot,
    input  wire                        pred_rd_en,
    input  wire                        pred_rd_slot,
    input  wire [`JV_PRED_PLANE_W-1:0] pred_rd_plane,
    input  wire [  `JV_PRED_POS_W-1:0] pred_rd_block_x,
    input  wire [  `JV_PRED_POS_W-1:0] pred_rd_block_y,
    output wire [ `JV_PRED_DATA_W-1:0] pred_rd_data,
    input  wire                        pred_release,

    // Window lanes, packed by lane, and the lending of the other lanes
    input  wire                                         all_lanes,
    input  wire [                 `JV_PRED_PHASE_W-1:0] win_phase,
    output wire [                    `JV_PRED_LANES-1:0] win_lane_rd_en,
    output wire [                    `JV_PRED_LANES-1:0] win_lane_rd_plane,
    output wire [ `JV_PRED_LANES*`JV_PRED_LANE_X_W-1:0] win_lane_rd_x,
    output wire [`JV_PRED_LANES*`JV_PRED_LANE_WORD_W-1:0] win_lane_rd_word,
    input  wire [`JV_PRED_LANES*`JV_PRED_LANE_DATA_W-1:0] win_lane_rd_data,
    output wire                                         idle
);

  localparam integer REQ_W = 29;
  localparam integer QUEUE_DEPTH = 2;
  localparam [2:0] BUFFERS = 3'd4;
  localparam integer BANK_DEPTH = 40;
  localparam integer BANK_ADDR_W = 6;
  localparam integer LANE_DATA_W = `JV_PRED_LANE_DATA_W;
  localparam [4:0] SCORE_DEPTH = `JV_PRED_SCORE_DEPTH;
  localparam integer OUTSTANDING_W = 6;

  wire clear = aborting;

  // Request queue
  reg [REQ_W-1:0] queue_reg[0:QUEUE_DEPTH-1];
  reg             queue_read_reg;
  reg             queue_write_reg;
  reg [      1:0] queue_count_reg;
  reg [      4:0] reserved_reg;
  reg [OUTSTANDING_W-1:0] outstanding_reg;

  assign pred_req_ready = rst_n && !aborting && (queue_count_reg != 2'd2) && (reserved_reg != SCORE_DEPTH);
  wire accept = pred_req_valid && pred_req_ready;

  wire [REQ_W-1:0] head = queue_reg[queue_read_reg];
  wire unused_head_score = &{1'b0, head[28]};
  wire [1:0] head_size = head[27:26];
  wire [2:0] head_x = head[25:23];
  wire [2:0] head_y = head[22:20];
  wire [10:0] head_mvx = head[19:9];
  wire [8:0] head_mvy = head[8:0];

  // Footprint buffers, taken in order by the fetch and given back by the evaluation
  reg [REQ_W-1:0] record_reg[0:3];
  reg [1:0] fetch_ptr_reg;
  reg [1:0] eval_ptr_reg;
  reg [2:0] in_use_reg;
  reg [2:0] fetched_reg;

  wire start_ready;
  wire start_valid = (queue_count_reg != 2'd0) && (in_use_reg != BUFFERS);
  wire start = start_valid && start_ready;
  wire fetched;
  wire begin_request;
  wire release_buffer;
  wire score_pop = pred_score_valid && pred_score_ready;
  wire slot_release = pred_release && pred_valid;

  always @(posedge clk) begin
    if (accept) begin
      queue_reg[queue_write_reg] <= {
        pred_req_score, pred_req_size, pred_req_x, pred_req_y, pred_req_mvx, pred_req_mvy
      };
    end
    if (start) begin
      record_reg[fetch_ptr_reg] <= head;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      queue_read_reg  <= 1'b0;
      queue_write_reg <= 1'b0;
      queue_count_reg <= 2'd0;
      reserved_reg    <= 5'd0;
      outstanding_reg <= {OUTSTANDING_W{1'b0}};
      fetch_ptr_reg   <= 2'd0;
      eval_ptr_reg    <= 2'd0;
      in_use_reg      <= 3'd0;
      fetched_reg     <= 3'd0;
    end else begin
      if (accept) begin
        queue_write_reg <= !queue_write_reg;
      end
      if (start) begin
        queue_read_reg <= !queue_read_reg;
        fetch_ptr_reg  <= fetch_ptr_reg + 2'd1;
      end
      if (begin_request) begin
        eval_ptr_reg <= eval_ptr_reg + 2'd1;
      end
      queue_count_reg <= queue_count_reg + {1'b0, accept} - {1'b0, start};
      reserved_reg <= reserved_reg + {4'd0, accept && pred_req_score} - {4'd0, score_pop};
      outstanding_reg <= outstanding_reg + {{(OUTSTANDING_W - 1) {1'b0}}, accept}
          - {{(OUTSTANDING_W - 1) {1'b0}}, score_pop} - {{(OUTSTANDING_W - 1) {1'b0}}, slot_release};
      in_use_reg <= in_use_reg + {2'd0, start} - {2'd0, release_buffer};
      fetched_reg <= fetched_reg + {2'd0, fetched} - {2'd0, begin_request};
    end
  end

  assign idle = (outstanding_reg == {OUTSTANDING_W{1'b0}});

  // Fetch the footprints over the lanes
  wire [      7:0] bank_we;
  wire [8*BANK_ADDR_W-1:0] bank_waddr;
  wire [8*LANE_DATA_W-1:0] bank_wdata;
  wire [      7:0] bank_re;
  wire [8*BANK_ADDR_W-1:0] bank_raddr;
  wire [8*LANE_DATA_W-1:0] bank_rdata;

  jv_pred_fetch #(
      .LANE_SET(LANE_SET)
  ) u_fetch (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .start_valid      (start_valid),
      .start_ready      (start_ready),
      .start_size       (head_size),
      .start_x          (head_x),
      .start_y          (head_y),
      .start_mvx        (head_mvx),
      .start_mvy        (head_mvy),
      .fetched          (fetched),
      .all_lanes        (all_lanes),
      .win_phase        (win_phase),
      .win_lane_rd_en   (win_lane_rd_en),
      .win_lane_rd_plane(win_lane_rd_plane),
      .win_lane_rd_x    (win_lane_rd_x),
      .win_lane_rd_word (win_lane_rd_word),
      .win_lane_rd_data (win_lane_rd_data),
      .bank_we          (bank_we),
      .bank_waddr       (bank_waddr),
      .bank_wdata       (bank_wdata)
  );

  // Footprint banks, word w in bank w mod 8
  genvar bank;
  generate
    for (bank = 0; bank < 8; bank = bank + 1) begin : g_bank
      jv_ram_1r1w #(
          .WIDTH(LANE_DATA_W),
          .DEPTH(BANK_DEPTH)
      ) u_footprint (
          .clk  (clk),
          .we   (bank_we[bank]),
          .waddr(bank_waddr[BANK_ADDR_W*bank+:BANK_ADDR_W]),
          .wdata(bank_wdata[LANE_DATA_W*bank+:LANE_DATA_W]),
          .re   (bank_re[bank]),
          .raddr(bank_raddr[BANK_ADDR_W*bank+:BANK_ADDR_W]),
          .rdata(bank_rdata[LANE_DATA_W*bank+:LANE_DATA_W])
      );
    end
  endgenerate

  // Interpolate the oldest fetched request once it has a slot or is a score request
  wire [REQ_W-1:0] record = record_reg[eval_ptr_reg];
  wire record_score = record[28];
  wire free_slot;
  wire [1:0] next_slot;
  wire go = (fetched_reg != 3'd0) && (record_score || free_slot);

  wire         src_re;
  wire [  5:0] src_addr;
  wire         out_valid;
  wire         out_chroma;
  wire         out_small;
  wire [  2:0] out_row;
  wire [  1:0] out_column;
  wire         out_first;
  wire         out_last;
  wire         out_score;
  wire [  1:0] out_slot;
  wire         out_swap;
  wire [  1:0] out_quadrant;
  wire [639:0] out_pred_a;
  wire [639:0] out_pred_b;

  jv_pred_eval u_eval (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .ten_bit       (pic_ten_bit),
      .go            (go),
      .begin_request (begin_request),
      .size          (record[27:26]),
      .x             (record[25:23]),
      .y             (record[22:20]),
      .mvx           (record[19:9]),
      .mvy           (record[8:0]),
      .score         (record_score),
      .buffer        (eval_ptr_reg),
      .slot          (next_slot),
      .release_buffer(release_buffer),
      .bank_re       (bank_re),
      .bank_raddr    (bank_raddr),
      .bank_rdata    (bank_rdata),
      .src_re        (src_re),
      .src_addr      (src_addr),
      .out_valid     (out_valid),
      .out_chroma    (out_chroma),
      .out_small     (out_small),
      .out_row       (out_row),
      .out_column    (out_column),
      .out_first     (out_first),
      .out_last      (out_last),
      .out_score     (out_score),
      .out_slot      (out_slot),
      .out_swap      (out_swap),
      .out_quadrant  (out_quadrant),
      .out_pred_a    (out_pred_a),
      .out_pred_b    (out_pred_b)
  );

  // Source store: luma blocks of even column and Cb in bank 0, odd columns and Cr in bank 1
  wire src_luma = (src_wr_plane == `JV_PRED_PLANE_LUMA);
  wire src_bank1 = src_luma ? src_wr_block_x[0] : (src_wr_plane == `JV_PRED_PLANE_CR);
  wire [5:0] src_waddr = src_luma ? {1'b0, src_wr_block_y, src_wr_block_x[2:1]} :
      {2'b10, src_wr_block_y[1:0], src_wr_block_x[1:0]};
  wire [639:0] src_bank0_data;
  wire [639:0] src_bank1_data;

  jv_ram_1r1w #(
      .WIDTH(`JV_PRED_DATA_W),
      .DEPTH(48)
  ) u_source0 (
      .clk  (clk),
      .we   (src_wr_en && !src_bank1),
      .waddr(src_waddr),
      .wdata(src_wr_data),
      .re   (src_re),
      .raddr(src_addr),
      .rdata(src_bank0_data)
  );

  jv_ram_1r1w #(
      .WIDTH(`JV_PRED_DATA_W),
      .DEPTH(48)
  ) u_source1 (
      .clk  (clk),
      .we   (src_wr_en && src_bank1),
      .waddr(src_waddr),
      .wdata(src_wr_data),
      .re   (src_re),
      .raddr(src_addr),
      .rdata(src_bank1_data)
  );

  // Scores
  wire score_empty;

  jv_pred_score #(
      .DEPTH(`JV_PRED_SCORE_DEPTH)
  ) u_score (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .in_valid    (out_valid),
      .in_chroma   (out_chroma),
      .in_small    (out_small),
      .in_first    (out_first),
      .in_last     (out_last),
      .in_score    (out_score),
      .in_swap     (out_swap),
      .in_quadrant (out_quadrant),
      .in_pred_a   (out_pred_a),
      .in_pred_b   (out_pred_b),
      .src_bank0   (src_bank0_data),
      .src_bank1   (src_bank1_data),
      .score_valid (pred_score_valid),
      .score_ready (pred_score_ready),
      .score_satd  (pred_score_satd),
      .score_sse_y (pred_score_sse_y),
      .score_sse_cb(pred_score_sse_cb),
      .score_sse_cr(pred_score_sse_cr),
      .score_empty (score_empty)
  );

  // Sample slots
  wire slots_empty;

  jv_pred_slots u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .allocate       (begin_request && !record_score),
      .free_slot      (free_slot),
      .next_slot      (next_slot),
      .in_valid       (out_valid),
      .in_chroma      (out_chroma),
      .in_small       (out_small),
      .in_row         (out_row),
      .in_column      (out_column),
      .in_last        (out_last),
      .in_score       (out_score),
      .in_slot        (out_slot),
      .in_pred_a      (out_pred_a),
      .in_pred_b      (out_pred_b),
      .pred_valid     (pred_valid),
      .pred_slot      (pred_slot),
      .pred_rd_en     (pred_rd_en),
      .pred_rd_slot   (pred_rd_slot),
      .pred_rd_plane  (pred_rd_plane),
      .pred_rd_block_x(pred_rd_block_x),
      .pred_rd_block_y(pred_rd_block_y),
      .pred_rd_data   (pred_rd_data),
      .pred_release   (pred_release),
      .slots_empty    (slots_empty)
  );

  wire unused_empty = &{1'b0, score_empty, slots_empty};

endmodule
