// LOAD stage, frame build

`include "jv_defs.vh"

module jv_src (
    input wire clk,
    input wire rst_n,

    // Picture parameters
    input wire [   `JV_DIM_W-1:0] pic_width,
    input wire                    pic_ten_bit,
    input wire [  `JV_ADDR_W-1:0] pic_src_luma,
    input wire [  `JV_ADDR_W-1:0] pic_src_chroma,
    input wire [`JV_STRIDE_W-1:0] pic_src_luma_stride,
    input wire [`JV_STRIDE_W-1:0] pic_src_chroma_stride,

    // CTU descriptors in
    input  wire                  ctu_valid,
    output wire                  ctu_ready,
    input  wire [`JV_DESC_W-1:0] ctu_desc,

    // Loaded CTUs out to SEARCH
    output wire                  out_valid,
    input  wire                  out_ready,
    output wire [`JV_DESC_W-1:0] out_desc,
    output wire [           2:0] out_slot,

    // Slot release by RECON
    input  wire       src_release,
    output wire       src_cons_valid,
    output wire [2:0] src_cons_slot,

    // AXI read client, ID 1
    output wire                      src_ar_valid,
    input  wire                      src_ar_ready,
    output wire [    `JV_ADDR_W-1:0] src_ar_addr,
    output wire [               3:0] src_ar_len,
    input  wire                      src_r_valid,
    input  wire [`JV_AXI_DATA_W-1:0] src_r_data,
    input  wire                      src_r_last,
    input  wire                      src_r_error,

    // Block read ports: 0 SEARCH, 1 REFINE, 2 DECIDE, 3 RECON
    input  wire [   3:0] rd_en,
    input  wire [  11:0] rd_slot,
    input  wire [   7:0] rd_plane,
    input  wire [  11:0] rd_block_x,
    input  wire [  11:0] rd_block_y,
    output wire [2559:0] rd_data,

    // Neighbor read ports
    input  wire [  3:0] nb_en,
    input  wire [ 11:0] nb_slot,
    input  wire [ 11:0] nb_line,
    input  wire [ 19:0] nb_group,
    output wire [319:0] nb_data,

    // Busy cycles of the last CTU
    output wire                         stat_valid,
    output wire [`JV_CYCLE_COUNT_W-1:0] stat_cycles,

    input  wire aborting,
    output wire idle
);

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_SETUP = 3'd1;
  localparam [2:0] STATE_LEFT = 3'd2;
  localparam [2:0] STATE_FETCH = 3'd3;
  localparam [2:0] STATE_DRAIN = 3'd4;
  localparam [2:0] STATE_COMMIT = 3'd5;
  localparam [2:0] STATE_ABORT = 3'd6;

  reg [2:0] state_reg;
  reg [`JV_DESC_W-1:0] desc_reg;
  reg [2:0] slot_reg;
  reg ten_bit_reg;
  reg first_col_reg;
  reg [7:0] first_beat_reg;
  reg [7:0] last_beat_reg;
  reg [1:0] luma_pad_reg;
  reg [1:0] chroma_pad_reg;
  reg [5:0] height_last_reg;
  reg [5:0] width_last_reg;
  reg [9:0] outstanding_reg;
  reg out_valid_reg;
  reg [`JV_DESC_W-1:0] out_desc_reg;
  reg [2:0] out_slot_reg;

  wire prod_ready;
  wire [2:0] prod_slot;
  wire [2:0] ring_count;
  wire fetch_busy;
  wire unpack_active;
  wire unpack_busy;
  wire assemble_busy;
  wire left_done;
  wire drain_done;

  wire s2_valid;
  wire [1:0] s2_region;
  wire [5:0] s2_line;
  wire [3:0] s2_step;
  wire s2_line_last;
  wire [319:0] s2_sample;

  wire [2:0] wr_slot;
  wire [7:0] wr_main_we;
  wire [63:0] wr_main_addr;
  wire [639:0] wr_main_data;
  wire [3:0] wr_nb_we;
  wire [15:0] wr_nb_addr;
  wire [319:0] wr_nb_data;

  wire [5:0] desc_col = desc_reg[`JV_DESC_COL];
  wire [5:0] desc_row = desc_reg[`JV_DESC_ROW];
  wire [5:0] accept_col = ctu_desc[`JV_DESC_COL];
  wire [6:0] accept_height = ctu_desc[`JV_DESC_HEIGHT];
  wire [6:0] accept_width = ctu_desc[`JV_DESC_WIDTH];
  wire [5:0] accept_width_last = accept_width[5:0] - 6'd1;
  wire [5:0] accept_height_last = accept_height[5:0] - 6'd1;

  wire accept = state_reg == STATE_IDLE && ctu_valid && ctu_ready;
  wire commit = state_reg == STATE_COMMIT && !aborting && (!out_valid_reg || out_ready);
  wire fetch_go   = !aborting && ((state_reg == STATE_SETUP && first_col_reg) || (state_reg == STATE_LEFT && left_done));
  wire left_go = !aborting && state_reg == STATE_SETUP && !first_col_reg;
  wire loaded = !unpack_active && !unpack_busy && !assemble_busy && !fetch_busy;
  wire drain_go = !aborting && state_reg == STATE_FETCH && loaded;
  wire beat_in = src_r_valid && state_reg == STATE_FETCH && !aborting;
  wire ar_taken = src_ar_valid && src_ar_ready;

  // Locate the picture edge, the width being a multiple of 8
  wire [`JV_DIM_W-1:0] width_last = pic_width - 1'b1;
  wire [`JV_DIM_W-1:0] chroma_last = {1'b0, pic_width[`JV_DIM_W-1:1]} - 1'b1;

  // Leave the response flags unused, because data is used as returned and beats are counted
  wire unused_inputs = &{1'b0, src_r_last, src_r_error, ring_count, accept_height[6], accept_width[6],
                         width_last[2:0], chroma_last[11:4], chroma_last[1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
    end else if (aborting && state_reg != STATE_IDLE && state_reg != STATE_ABORT) begin
      state_reg <= STATE_ABORT;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (accept) begin
            state_reg <= STATE_SETUP;
          end
        end
        STATE_SETUP: begin
          state_reg <= first_col_reg ? STATE_FETCH : STATE_LEFT;
        end
        STATE_LEFT: begin
          if (left_done) begin
            state_reg <= STATE_FETCH;
          end
        end
        STATE_FETCH: begin
          if (loaded) begin
            state_reg <= STATE_DRAIN;
          end
        end
        STATE_DRAIN: begin
          if (drain_done) begin
            state_reg <= STATE_COMMIT;
          end
        end
        STATE_COMMIT: begin
          if (commit) begin
            state_reg <= STATE_IDLE;
          end
        end
        STATE_ABORT: begin
          if (!fetch_busy && outstanding_reg == 10'd0) begin
            state_reg <= STATE_IDLE;
          end
        end
        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  // Latch the CTU and derive its beat geometry
  always @(posedge clk) begin
    if (accept) begin
      desc_reg        <= ctu_desc;
      slot_reg        <= prod_slot;
      first_col_reg   <= accept_col == 6'd0;
      ten_bit_reg     <= pic_ten_bit;
      first_beat_reg  <= pic_ten_bit ? {accept_col, 2'b00} : {1'b0, accept_col, 1'b0};
      last_beat_reg   <= pic_ten_bit ? width_last[11:4] : {1'b0, width_last[11:5]};
      luma_pad_reg    <= pic_ten_bit ? {1'b0, width_last[3]} : width_last[4:3];
      chroma_pad_reg  <= pic_ten_bit ? {1'b0, chroma_last[2]} : chroma_last[3:2];
      height_last_reg <= accept_height_last;
      width_last_reg  <= accept_width_last;
    end
  end

  // Count beats requested and not yet returned
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 10'd0;
    end else begin
      outstanding_reg <= outstanding_reg + (ar_taken ? {6'd0, src_ar_len} + 10'd1 : 10'd0)
                       - {9'd0, src_r_valid};
    end
  end

  // Offer the loaded CTU
  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      out_valid_reg <= 1'b0;
    end else if (commit) begin
      out_valid_reg <= 1'b1;
    end else if (out_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (commit) begin
      out_desc_reg <= desc_reg;
      out_slot_reg <= slot_reg;
    end
  end

  jv_ring #(
      .SLOTS(6)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .prod_ready  (prod_ready),
      .prod_slot   (prod_slot),
      .prod_commit (commit),
      .cons_valid  (src_cons_valid),
      .cons_slot   (src_cons_slot),
      .cons_release(src_release),
      .flush       (aborting),
      .count       (ring_count)
  );

  jv_src_fetch u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (fetch_go),
      .stop         (aborting),
      .ten_bit      (ten_bit_reg),
      .col          (desc_col),
      .row          (desc_row),
      .height_last  (height_last_reg),
      .first_beat   (first_beat_reg),
      .last_beat    (last_beat_reg),
      .luma_base    (pic_src_luma),
      .chroma_base  (pic_src_chroma),
      .luma_stride  (pic_src_luma_stride),
      .chroma_stride(pic_src_chroma_stride),
      .ar_valid     (src_ar_valid),
      .ar_ready     (src_ar_ready),
      .ar_addr      (src_ar_addr),
      .ar_len       (src_ar_len),
      .busy         (fetch_busy)
  );

  jv_src_unpack u_unpack (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (fetch_go),
      .clear       (aborting),
      .beat_valid  (beat_in),
      .beat_data   (src_r_data),
      .ten_bit     (ten_bit_reg),
      .first_col   (first_col_reg),
      .first_beat  (first_beat_reg),
      .last_beat   (last_beat_reg),
      .height_last (height_last_reg),
      .luma_pad    (luma_pad_reg),
      .chroma_pad  (chroma_pad_reg),
      .active      (unpack_active),
      .busy        (unpack_busy),
      .s2_valid    (s2_valid),
      .s2_region   (s2_region),
      .s2_line     (s2_line),
      .s2_step     (s2_step),
      .s2_line_last(s2_line_last),
      .s2_sample   (s2_sample)
  );

  jv_src_assemble u_assemble (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (aborting),
      .ten_bit     (ten_bit_reg),
      .first_col   (first_col_reg),
      .slot        (slot_reg),
      .width_last  (width_last_reg),
      .height_last (height_last_reg),
      .s2_valid    (s2_valid),
      .s2_region   (s2_region),
      .s2_line     (s2_line),
      .s2_step     (s2_step),
      .s2_line_last(s2_line_last),
      .s2_sample   (s2_sample),
      .left_start  (left_go),
      .left_done   (left_done),
      .drain_start (drain_go),
      .drain_done  (drain_done),
      .busy        (assemble_busy),
      .wr_slot     (wr_slot),
      .main_we     (wr_main_we),
      .main_addr   (wr_main_addr),
      .main_data   (wr_main_data),
      .nb_we       (wr_nb_we),
      .nb_addr     (wr_nb_addr),
      .nb_data     (wr_nb_data)
  );

  jv_src_store u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_slot     (wr_slot),
      .wr_main_we  (wr_main_we),
      .wr_main_addr(wr_main_addr),
      .wr_main_data(wr_main_data),
      .wr_nb_we    (wr_nb_we),
      .wr_nb_addr  (wr_nb_addr),
      .wr_nb_data  (wr_nb_data),
      .geom_we     (accept),
      .geom_slot   (prod_slot),
      .geom_width_last(accept_width_last),
      .geom_height_last(accept_height_last),
      .rd_en       (rd_en),
      .rd_slot     (rd_slot),
      .rd_plane    (rd_plane),
      .rd_block_x  (rd_block_x),
      .rd_block_y  (rd_block_y),
      .rd_data     (rd_data),
      .nb_en       (nb_en),
      .nb_slot     (nb_slot),
      .nb_line     (nb_line),
      .nb_group    (nb_group),
      .nb_data     (nb_data)
  );

  // Busy cycles exclude waits on AXI data and on the output slot
  wire busy = accept || state_reg == STATE_SETUP || state_reg == STATE_LEFT
              || state_reg == STATE_DRAIN || commit
              || (state_reg == STATE_FETCH && (beat_in || (!unpack_active && (unpack_busy || assemble_busy))));

  jv_busy u_busy (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (accept),
      .busy       (busy),
      .done       (commit),
      .stat_valid (stat_valid),
      .stat_cycles(stat_cycles)
  );

  assign ctu_ready = state_reg == STATE_IDLE && prod_ready && !aborting;
  assign out_valid = out_valid_reg;
  assign out_desc = out_desc_reg;
  assign out_slot = out_slot_reg;
  assign idle      = state_reg == STATE_IDLE && outstanding_reg == 10'd0 && !out_valid_reg && !fetch_busy;

endmodule
