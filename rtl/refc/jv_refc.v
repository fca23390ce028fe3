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

    // Consumer ports
    input  wire [                 3:0] win_req,
    input  wire [ 4*`JV_CTU_COL_W-1:0] win_req_col,
    input  wire [ 4*`JV_CTU_ROW_W-1:0] win_req_row,
    output wire [                 3:0] win_grant,
    input  wire [                 3:0] win_free,
    input  wire [                 3:0] win_rd_en,
    input  wire [                 3:0] win_rd_plane,
    input  wire [ 4*`JV_WIN_COL_W-1:0] win_rd_col,
    input  wire [ 4*`JV_WIN_ROW_W-1:0] win_rd_row,
    output wire [4*`JV_WIN_DATA_W-1:0] win_rd_data,
    input  wire [   `JV_WIN_ROW_W-1:0] win_rd_row_b,
    output wire [  `JV_WIN_DATA_W-1:0] win_rd_data_b,
    output wire [                 1:0] win_phase,

    output wire idle
);

  localparam CW = `JV_CTU_COL_W;
  localparam RW = `JV_CTU_ROW_W;

  reg  [         1:0] phase_reg;

  wire [      CW-1:0] last_col = pic_width[`JV_DIM_W-1:6] - (pic_width[5:0] == 6'd0);
  wire [      RW-1:0] last_row = pic_height[`JV_DIM_W-1:6] - (pic_height[5:0] == 6'd0);

  wire                room;
  wire                column_start;
  wire                fetch_idle;
  wire                recv_idle;
  wire                pad_idle;

  wire                wr_en;
  wire [         3:0] wr_slot;
  wire [         1:0] wr_bank;
  wire [         5:0] wr_addr;
  wire [       639:0] wr_data;
  wire                dec_wr_en;
  wire [         3:0] dec_wr_slot;
  wire [         5:0] dec_wr_row;
  wire [       179:0] dec_wr_data;
  wire                column_arrived;

  wire                pad_rd_en;
  wire [         3:0] pad_slot;
  wire [         1:0] pad_bank;
  wire [         5:0] pad_addr;
  wire [       639:0] pad_rdata;
  wire                pad_wr_en;
  wire [         3:0] pad_wr_banks;
  wire [       639:0] pad_wr_data;
  wire                pad_dec_wr_en;
  wire [         5:0] pad_dec_wr_row;
  wire [       179:0] pad_dec_wr_data;
  wire [      RW-1:0] done_row;
  wire [      CW-1:0] done_col;
  wire                column_filled;

  wire [         3:0] held;
  wire [    4*CW-1:0] port_col;
  wire [    4*RW-1:0] port_row;
  wire [     4*4-1:0] port_slot;

  wire [         3:0] ram_en;
  wire [     4*6-1:0] ram_addr;
  wire [         5:0] lane_b_addr;
  wire [    4*10-1:0] ram_slots;
  wire [4*10*640-1:0] slot_data;
  wire [  10*180-1:0] dec_data;

  // Count the bank phase
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 2'd0;
    end else begin
      phase_reg <= phase_reg + 2'd1;
    end
  end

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
      .wr_en         (wr_en),
      .wr_slot       (wr_slot),
      .wr_bank       (wr_bank),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .dec_wr_en     (dec_wr_en),
      .dec_wr_slot   (dec_wr_slot),
      .dec_wr_row    (dec_wr_row),
      .dec_wr_data   (dec_wr_data),
      .column_arrived(column_arrived),
      .idle          (recv_idle)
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
      .column_arrived (column_arrived),
      .pad_rd_en      (pad_rd_en),
      .pad_slot       (pad_slot),
      .pad_bank       (pad_bank),
      .pad_addr       (pad_addr),
      .pad_rdata      (pad_rdata),
      .pad_wr_en      (pad_wr_en),
      .pad_wr_banks   (pad_wr_banks),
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

  // Read ports, port 0 on the decimated store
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
      .ram_en   (ram_en[0]),
      .ram_addr (ram_addr[0+:6]),
      .ram_slots(ram_slots[0+:10]),
      .slot_data(dec_data),
      .rd_data  (win_rd_data[0+:`JV_WIN_DATA_W])
  );

  genvar port;
  generate
    for (port = 1; port < 4; port = port + 1) begin : g_port
      if (port == `JV_WIN_PORT_DECIDE) begin : g_two_lanes
        // Read the second lane of DECIDE through the bank readers that port 0 leaves free
        jv_refc_port #(
            .PORT (port),
            .LANES(2)
        ) u_port (
            .clk      (clk),
            .rst_n    (rst_n),
            .rd_en    (win_rd_en[port]),
            .rd_plane (win_rd_plane[port]),
            .rd_col   (win_rd_col[port*`JV_WIN_COL_W+:`JV_WIN_COL_W]),
            .rd_row   ({win_rd_row_b, win_rd_row[port*`JV_WIN_ROW_W+:`JV_WIN_ROW_W]}),
            .ctu_col  (port_col[port*CW+:CW]),
            .ctu_slot (port_slot[port*4+:4]),
            .last_col (last_col),
            .ram_en   (ram_en[port]),
            .ram_addr ({lane_b_addr, ram_addr[port*6+:6]}),
            .ram_slots(ram_slots[port*10+:10]),
            .slot_data({slot_data[0+:6400], slot_data[port*6400+:6400]}),
            .rd_data  ({win_rd_data_b, win_rd_data[port*`JV_WIN_DATA_W+:`JV_WIN_DATA_W]})
        );
      end else begin : g_one_lane
        jv_refc_port #(
            .PORT(port)
        ) u_port (
            .clk      (clk),
            .rst_n    (rst_n),
            .rd_en    (win_rd_en[port]),
            .rd_plane (win_rd_plane[port]),
            .rd_col   (win_rd_col[port*`JV_WIN_COL_W+:`JV_WIN_COL_W]),
            .rd_row   (win_rd_row[port*`JV_WIN_ROW_W+:`JV_WIN_ROW_W]),
            .ctu_col  (port_col[port*CW+:CW]),
            .ctu_slot (port_slot[port*4+:4]),
            .last_col (last_col),
            .ram_en   (ram_en[port]),
            .ram_addr (ram_addr[port*6+:6]),
            .ram_slots(ram_slots[port*10+:10]),
            .slot_data(slot_data[port*6400+:6400]),
            .rd_data  (win_rd_data[port*`JV_WIN_DATA_W+:`JV_WIN_DATA_W])
        );
      end
    end
  endgenerate

  // Feed bank reader 0 from the second lane of DECIDE
  wire [ 3:0] bank_rd_en = {ram_en[3:1], ram_en[`JV_WIN_PORT_DECIDE]};
  wire [23:0] bank_rd_addr = {ram_addr[23:6], lane_b_addr};
  wire [39:0] bank_rd_slots = {ram_slots[39:10], ram_slots[`JV_WIN_PORT_DECIDE*10+:10]};

  jv_refc_store u_store (
      .clk            (clk),
      .phase          (phase_reg),
      .rd_en          (bank_rd_en),
      .rd_addr        (bank_rd_addr),
      .rd_slots       (bank_rd_slots),
      .rd_data        (slot_data),
      .dec_rd_en      (ram_en[0]),
      .dec_rd_row     (ram_addr[5:0]),
      .dec_rd_slots   (ram_slots[9:0]),
      .dec_rd_data    (dec_data),
      .wr_en          (wr_en),
      .wr_slot        (wr_slot),
      .wr_bank        (wr_bank),
      .wr_addr        (wr_addr),
      .wr_data        (wr_data),
      .dec_wr_en      (dec_wr_en),
      .dec_wr_slot    (dec_wr_slot),
      .dec_wr_row     (dec_wr_row),
      .dec_wr_data    (dec_wr_data),
      .pad_rd_en      (pad_rd_en),
      .pad_slot       (pad_slot),
      .pad_bank       (pad_bank),
      .pad_addr       (pad_addr),
      .pad_rdata      (pad_rdata),
      .pad_wr_en      (pad_wr_en),
      .pad_wr_banks   (pad_wr_banks),
      .pad_wr_data    (pad_wr_data),
      .pad_dec_wr_en  (pad_dec_wr_en),
      .pad_dec_wr_row (pad_dec_wr_row),
      .pad_dec_wr_data(pad_dec_wr_data)
  );

  // Keep the ownership state visible to the checker
  wire unused_state = &{1'b0, held, port_row, column_filled};

  assign win_phase = phase_reg;
  assign idle      = fetch_idle && recv_idle && pad_idle;

endmodule
