// Reference window

`include "jv_defs.vh"

module jv_refc (
    input wire clk,
    input wire rst_n,

    // Picture
    input wire                    aborting,
    input wire                    pic_start,
    input wire                    pic_inter,
    input wire [   `JV_DIM_W-1:0] pic_width,
    input wire [   `JV_DIM_W-1:0] pic_height,
    input wire                    pic_ten_bit,
    input wire [  `JV_ADDR_W-1:0] pic_ref_luma,
    input wire [  `JV_ADDR_W-1:0] pic_ref_chroma,
    input wire [`JV_STRIDE_W-1:0] pic_ref_luma_stride,
    input wire [`JV_STRIDE_W-1:0] pic_ref_chroma_stride,

    // Reference progress
    input wire [`JV_CTU_ROW_W:0] ref_rows,
    input wire                   ref_last,
    input wire                   pic_ref_complete,

    // AXI read client, ID 0
    output wire                      ref_ar_valid,
    input  wire                      ref_ar_ready,
    output wire [    `JV_ADDR_W-1:0] ref_ar_addr,
    output wire [               3:0] ref_ar_len,
    input  wire                      ref_r_valid,
    input  wire [`JV_AXI_DATA_W-1:0] ref_r_data,
    input  wire                      ref_r_last,

    // Consumer ports, port 2 reading on the lanes
    input  wire [                     3:0] win_req,
    input  wire [     4*`JV_CTU_COL_W-1:0] win_req_col,
    input  wire [     4*`JV_CTU_ROW_W-1:0] win_req_row,
    output wire [                     3:0] win_grant,
    input  wire [                     3:0] win_free,
    input  wire [                     3:0] win_rd_en,
    input  wire [                     3:0] win_rd_plane,
    input  wire [     4*`JV_WIN_COL_W-1:0] win_rd_col,
    input  wire [     4*`JV_WIN_ROW_W-1:0] win_rd_row,
    output wire [4*`JV_WIN_PAIR_DATA_W-1:0] win_rd_data,
    output wire [   `JV_WIN_PHASE_W-1:0] win_phase,
    output wire                          win_frame,

    // DECIDE lanes
    input  wire [                       `JV_WIN_LANES-1:0] win_lane_rd_en,
    input  wire [                       `JV_WIN_LANES-1:0] win_lane_rd_plane,
    input  wire [     `JV_WIN_LANES*`JV_WIN_LANE_X_W-1:0] win_lane_rd_x,
    input  wire [       `JV_WIN_LANES*`JV_WIN_WORD_W-1:0] win_lane_rd_word,
    output wire [`JV_WIN_LANES*`JV_WIN_LANE_DATA_W-1:0] win_lane_rd_data,

    output wire idle
);

  localparam CW = `JV_CTU_COL_W;
  localparam RW = `JV_CTU_ROW_W;
  localparam PHW = `JV_WIN_PHASE_W;
  localparam WW = `JV_WIN_WORD_W;
  localparam PW = `JV_WIN_PAIR_W;
  localparam GW = `JV_WIN_GROUPS * PW;
  localparam PDW = `JV_WIN_PAIR_DATA_W;

  reg  [          PHW:0] turn_reg;

  wire [         CW-1:0] last_col = pic_width[`JV_DIM_W-1:6] - (pic_width[5:0] == 6'd0);
  wire [         RW-1:0] last_row = pic_height[`JV_DIM_W-1:6] - (pic_height[5:0] == 6'd0);

  wire                   room;
  wire                   column_start;
  wire                   fetch_idle;
  wire                   recv_idle;
  wire                   fill_idle;
  wire                   pad_idle;

  wire                   row_en;
  wire [            3:0] row_slot;
  wire                   row_chroma;
  wire [            7:0] row_k;
  wire [          639:0] row_data;
  wire                   row_last;
  wire                   dec_wr_en;
  wire [            3:0] dec_wr_slot;
  wire [            5:0] dec_wr_row;
  wire [          179:0] dec_wr_data;

  wire                   fill_wr_en;
  wire [            3:0] fill_wr_slot;
  wire                   fill_wr_chroma;
  wire [         WW-1:0] fill_wr_word;
  wire [         PW-1:0] fill_wr_data;
  wire                   column_written;
  wire                   fill_full;

  wire                   pad_rd_en;
  wire [            3:0] pad_slot;
  wire                   pad_chroma;
  wire [         WW-1:0] pad_word;
  wire [         PW-1:0] pad_rdata;
  wire                   pad_wr_en;
  wire [         PW-1:0] pad_wr_data;
  wire                   pad_dec_wr_en;
  wire [            5:0] pad_dec_wr_row;
  wire [          179:0] pad_dec_wr_data;
  wire [         RW-1:0] done_row;
  wire [         CW-1:0] done_col;
  wire                   column_filled;

  wire [            3:0] held;
  wire [       4*CW-1:0] port_col;
  wire [       4*RW-1:0] port_row;
  wire [        4*4-1:0] port_slot;

  wire                   dec_en;
  wire [            5:0] dec_row;
  wire [`JV_WIN_SLOTS-1:0] dec_slots;
  wire [`JV_WIN_SLOTS*180-1:0] dec_data;

  wire [            7:0] reader_en;
  wire [            7:0] reader_chroma;
  wire [         8*WW-1:0] reader_word;
  wire [          8*3-1:0] reader_groups;
  wire [          8*6-1:0] reader_subs;
  wire [         8*GW-1:0] reader_data;

  wire                   refine_en;
  wire                   refine_chroma;
  wire [         WW-1:0] refine_word;
  wire [            2:0] refine_groups;
  wire [            5:0] refine_subs;

  // Count the bank phase and the frame of reader 0
  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg <= {(PHW + 1) {1'b0}};
    end else begin
      turn_reg <= turn_reg + 1'b1;
    end
  end

  wire [PHW:0] turn_next = turn_reg + 1'b1;

  jv_refc_fetch u_fetch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .aborting             (aborting),
      .pic_start            (pic_start),
      .pic_inter            (pic_inter),
      .pic_width            (pic_width),
      .pic_height           (pic_height),
      .pic_ten_bit          (pic_ten_bit),
      .pic_ref_luma         (pic_ref_luma),
      .pic_ref_chroma       (pic_ref_chroma),
      .pic_ref_luma_stride  (pic_ref_luma_stride),
      .pic_ref_chroma_stride(pic_ref_chroma_stride),
      .last_col             (last_col),
      .last_row             (last_row),
      .ref_rows             (ref_rows),
      .ref_last             (ref_last),
      .pic_ref_complete     (pic_ref_complete),
      .room                 (room),
      .column_start         (column_start),
      .ar_valid             (ref_ar_valid),
      .ar_ready             (ref_ar_ready),
      .ar_addr              (ref_ar_addr),
      .ar_len               (ref_ar_len),
      .r_valid              (ref_r_valid),
      .r_last               (ref_r_last),
      .idle                 (fetch_idle)
  );

  jv_refc_recv u_recv (
      .clk           (clk),
      .rst_n         (rst_n),
      .aborting      (aborting),
      .pic_start     (pic_start),
      .pic_width     (pic_width),
      .pic_height    (pic_height),
      .pic_ten_bit   (pic_ten_bit),
      .last_col      (last_col),
      .r_valid       (ref_r_valid),
      .r_data        (ref_r_data),
      .wr_en         (row_en),
      .wr_slot       (row_slot),
      .wr_chroma     (row_chroma),
      .wr_k          (row_k),
      .wr_data       (row_data),
      .dec_wr_en     (dec_wr_en),
      .dec_wr_slot   (dec_wr_slot),
      .dec_wr_row    (dec_wr_row),
      .dec_wr_data   (dec_wr_data),
      .column_arrived(row_last),
      .idle          (recv_idle)
  );

  jv_refc_fill u_fill (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (aborting || pic_start),
      .turn_next     (turn_next),
      .row_en        (row_en),
      .row_slot      (row_slot),
      .row_chroma    (row_chroma),
      .row_k         (row_k),
      .row_data      (row_data),
      .row_last      (row_last),
      .wr_en         (fill_wr_en),
      .wr_slot       (fill_wr_slot),
      .wr_chroma     (fill_wr_chroma),
      .wr_word       (fill_wr_word),
      .wr_data       (fill_wr_data),
      .column_written(column_written),
      .full          (fill_full),
      .idle          (fill_idle)
  );

  jv_refc_pad u_pad (
      .clk            (clk),
      .rst_n          (rst_n),
      .aborting       (aborting),
      .pic_start      (pic_start),
      .pic_width      (pic_width),
      .pic_height     (pic_height),
      .pic_ten_bit    (pic_ten_bit),
      .last_col       (last_col),
      .column_arrived (column_written),
      .turn           (turn_reg),
      .fill_write     (fill_wr_en),
      .pad_rd_en      (pad_rd_en),
      .pad_slot       (pad_slot),
      .pad_chroma     (pad_chroma),
      .pad_word       (pad_word),
      .pad_rdata      (pad_rdata),
      .pad_wr_en      (pad_wr_en),
      .pad_wr_data    (pad_wr_data),
      .pad_dec_wr_en  (pad_dec_wr_en),
      .pad_dec_wr_row (pad_dec_wr_row),
      .pad_dec_wr_data(pad_dec_wr_data),
      .done_row       (done_row),
      .done_col       (done_col),
      .column_filled  (column_filled),
      .idle           (pad_idle)
  );

  jv_refc_own u_own (
      .clk         (clk),
      .rst_n       (rst_n),
      .aborting    (aborting),
      .pic_start   (pic_start),
      .last_col    (last_col),
      .win_req     (win_req),
      .win_req_col (win_req_col),
      .win_req_row (win_req_row),
      .win_grant   (win_grant),
      .win_free    (win_free),
      .column_start(column_start),
      .done_row    (done_row),
      .done_col    (done_col),
      .held        (held),
      .port_col    (port_col),
      .port_row    (port_row),
      .port_slot   (port_slot),
      .room        (room)
  );

  // Read the decimated store on port 0
  wire [`JV_WIN_DATA_W-1:0] search_data;

  jv_refc_port #(
      .PORT(0)
  ) u_port0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .rd_en    (win_rd_en[0]),
      .rd_plane (win_rd_plane[0]),
      .rd_col   (win_rd_col[0+:`JV_WIN_COL_W]),
      .rd_row   (win_rd_row[0+:`JV_WIN_ROW_W]),
      .ctu_col  (port_col[0+:CW]),
      .ctu_slot (port_slot[0+:4]),
      .last_col (last_col),
      .ram_en   (dec_en),
      .ram_addr (dec_row),
      .ram_slots(dec_slots),
      .slot_data(dec_data),
      .rd_data  (search_data)
  );

  // Read words of REFINE on reader 0 and of RECON on reader 1
  wire [PDW-1:0] refine_data;
  wire [PDW-1:0] recon_data;
  wire           recon_en;
  wire           recon_chroma;
  wire [ WW-1:0] recon_word;
  wire [    2:0] recon_groups;
  wire [    5:0] recon_subs;

  jv_refc_read #(
      .LANE(0)
  ) u_refine_read (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (win_rd_en[`JV_WIN_PORT_REFINE]),
      .rd_plane  (win_rd_plane[`JV_WIN_PORT_REFINE]),
      .rd_col    (win_rd_col[`JV_WIN_PORT_REFINE*`JV_WIN_COL_W+:`JV_WIN_COL_W]),
      .rd_x      ({`JV_WIN_LANE_X_W{1'b0}}),
      .rd_word   (win_rd_row[`JV_WIN_PORT_REFINE*`JV_WIN_ROW_W+:WW]),
      .ctu_col   (port_col[`JV_WIN_PORT_REFINE*CW+:CW]),
      .ctu_slot  (port_slot[`JV_WIN_PORT_REFINE*4+:4]),
      .last_col  (last_col),
      .ram_en    (refine_en),
      .ram_chroma(refine_chroma),
      .ram_word  (refine_word),
      .ram_groups(refine_groups),
      .ram_subs  (refine_subs),
      .group_data(reader_data[0+:GW]),
      .rd_data   (refine_data)
  );

  jv_refc_read #(
      .LANE(0)
  ) u_recon_read (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (win_rd_en[`JV_WIN_PORT_RECON]),
      .rd_plane  (win_rd_plane[`JV_WIN_PORT_RECON]),
      .rd_col    (win_rd_col[`JV_WIN_PORT_RECON*`JV_WIN_COL_W+:`JV_WIN_COL_W]),
      .rd_x      ({`JV_WIN_LANE_X_W{1'b0}}),
      .rd_word   (win_rd_row[`JV_WIN_PORT_RECON*`JV_WIN_ROW_W+:WW]),
      .ctu_col   (port_col[`JV_WIN_PORT_RECON*CW+:CW]),
      .ctu_slot  (port_slot[`JV_WIN_PORT_RECON*4+:4]),
      .last_col  (last_col),
      .ram_en    (recon_en),
      .ram_chroma(recon_chroma),
      .ram_word  (recon_word),
      .ram_groups(recon_groups),
      .ram_subs  (recon_subs),
      .group_data(reader_data[GW+:GW]),
      .rd_data   (recon_data)
  );

  genvar reader;
  generate
    // Read the lanes of DECIDE on readers 2 to 7
    for (reader = 2; reader < 8; reader = reader + 1) begin : g_lane
      localparam LANE = reader - 2;

      jv_refc_read #(
          .LANE(1)
      ) u_read (
          .clk       (clk),
          .rst_n     (rst_n),
          .rd_en     (win_lane_rd_en[LANE]),
          .rd_plane  (win_lane_rd_plane[LANE]),
          .rd_col    ({`JV_WIN_COL_W{1'b0}}),
          .rd_x      (win_lane_rd_x[LANE*`JV_WIN_LANE_X_W+:`JV_WIN_LANE_X_W]),
          .rd_word   (win_lane_rd_word[LANE*WW+:WW]),
          .ctu_col   (port_col[`JV_WIN_PORT_DECIDE*CW+:CW]),
          .ctu_slot  (port_slot[`JV_WIN_PORT_DECIDE*4+:4]),
          .last_col  (last_col),
          .ram_en    (reader_en[reader]),
          .ram_chroma(reader_chroma[reader]),
          .ram_word  (reader_word[reader*WW+:WW]),
          .ram_groups(reader_groups[reader*3+:3]),
          .ram_subs  (reader_subs[reader*6+:6]),
          .group_data(reader_data[reader*GW+:GW]),
          .rd_data   (win_lane_rd_data[LANE*`JV_WIN_LANE_DATA_W+:`JV_WIN_LANE_DATA_W])
      );
    end
  endgenerate

  // Address the store for the two port readers
  wire [1:0] pad_group;
  wire [1:0] pad_sub;
  jv_refc_slot u_pad_slot (
      .slot (pad_slot),
      .group(pad_group),
      .sub  (pad_sub)
  );

  // Give reader 0 to REFINE, otherwise to the padding reads
  assign reader_en[0] = refine_en || pad_rd_en;
  assign reader_chroma[0] = refine_en ? refine_chroma : pad_chroma;
  assign reader_word[0+:WW] = refine_en ? refine_word : pad_word;
  assign reader_groups[0+:3] = refine_en ? refine_groups : (pad_rd_en ? 3'd1 << pad_group : 3'd0);
  assign reader_subs[0+:6] = refine_en ? refine_subs : {3{pad_sub}};
  assign reader_en[1] = recon_en;
  assign reader_chroma[1] = recon_chroma;
  assign reader_word[WW+:WW] = recon_word;
  assign reader_groups[3+:3] = recon_groups;
  assign reader_subs[6+:6] = recon_subs;

  reg [1:0] pad_group_reg;
  always @(posedge clk) begin
    if (pad_rd_en) begin
      pad_group_reg <= pad_group;
    end
  end

  assign pad_rdata = (pad_group_reg == 2'd0) ? reader_data[0+:PW] :
                     (pad_group_reg == 2'd1) ? reader_data[PW+:PW] : reader_data[2*PW+:PW];

  // Write the fill, or the padding when the fill leaves reader 0 free
  wire          store_wr_en = fill_wr_en || pad_wr_en;
  wire [3:0]    store_wr_slot = pad_wr_en ? pad_slot : fill_wr_slot;
  wire          store_wr_chroma = pad_wr_en ? pad_chroma : fill_wr_chroma;
  wire [WW-1:0] store_wr_word = pad_wr_en ? pad_word : fill_wr_word;
  wire [PW-1:0] store_wr_data = pad_wr_en ? pad_wr_data : fill_wr_data;

  jv_refc_store u_store (
      .clk            (clk),
      .phase          (turn_reg[PHW-1:0]),
      .rd_en          (reader_en),
      .rd_chroma      (reader_chroma),
      .rd_word        (reader_word),
      .rd_groups      (reader_groups),
      .rd_subs        (reader_subs),
      .rd_data        (reader_data),
      .wr_en          (store_wr_en),
      .wr_slot        (store_wr_slot),
      .wr_chroma      (store_wr_chroma),
      .wr_word        (store_wr_word),
      .wr_data        (store_wr_data),
      .dec_rd_en      (dec_en),
      .dec_rd_row     (dec_row),
      .dec_rd_slots   (dec_slots),
      .dec_rd_data    (dec_data),
      .dec_wr_en      (dec_wr_en),
      .dec_wr_slot    (dec_wr_slot),
      .dec_wr_row     (dec_wr_row),
      .dec_wr_data    (dec_wr_data),
      .pad_dec_wr_en  (pad_dec_wr_en),
      .pad_dec_wr_slot(pad_slot),
      .pad_dec_wr_row (pad_dec_wr_row),
      .pad_dec_wr_data(pad_dec_wr_data)
  );

  // Keep the ownership state visible to the checker
  wire unused_state = &{1'b0, held, port_row, column_filled, fill_full, search_data[`JV_WIN_DATA_W-1:`JV_WIN_DEC_DATA_W]};

  // Ignore the read fields of port 2, which reads on the lanes, and the word fields' top bit
  wire unused_decide = &{1'b0, win_rd_en[`JV_WIN_PORT_DECIDE], win_rd_plane[`JV_WIN_PORT_DECIDE],
                         win_rd_col[`JV_WIN_PORT_DECIDE*`JV_WIN_COL_W+:`JV_WIN_COL_W],
                         win_rd_row[`JV_WIN_PORT_DECIDE*`JV_WIN_ROW_W+:`JV_WIN_ROW_W],
                         win_rd_row[`JV_WIN_PORT_REFINE*`JV_WIN_ROW_W+WW], win_rd_row[`JV_WIN_PORT_RECON*`JV_WIN_ROW_W+WW]};

  assign win_rd_data = {recon_data, {PDW{1'b0}}, refine_data,
                        {(PDW - `JV_WIN_DEC_DATA_W) {1'b0}}, search_data[0+:`JV_WIN_DEC_DATA_W]};
  assign win_phase   = turn_reg[PHW-1:0];
  assign win_frame   = turn_reg[PHW];
  assign idle        = fetch_idle && recv_idle && fill_idle && pad_idle;

endmodule
