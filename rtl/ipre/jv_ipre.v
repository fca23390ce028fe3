// SEARCH intra preselection

`include "jv_defs.vh"

module jv_ipre (
    input  wire clk,
    input  wire rst_n,
    // The port name matches a C library function, which Verilator only renames
    /* verilator lint_off SYMRSVDWORD */
    input  wire abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire idle,

    // Picture parameters
    input wire [`JV_DIM_W-1:0] pic_width,
    input wire                 pic_ten_bit,

    // Loaded CTUs from LOAD
    input  wire                  in_valid,
    output wire                  in_ready,
    input  wire [`JV_DESC_W-1:0] in_desc,
    input  wire [           2:0] in_src_slot,

    // Searched CTUs to the next stage
    output wire                  out_valid,
    input  wire                  out_ready,
    output wire [`JV_DESC_W-1:0] out_desc,
    output wire [           2:0] out_src_slot,
    output wire [           1:0] out_cand_slot,

    // Source slot block read port 0
    output wire         rd_en,
    output wire [  2:0] rd_slot,
    output wire [  1:0] rd_plane,
    output wire [  2:0] rd_block_x,
    output wire [  2:0] rd_block_y,
    input  wire [639:0] rd_data,

    // Source slot neighbor port 0
    output wire        nb_en,
    output wire [ 2:0] nb_slot,
    output wire [ 2:0] nb_line,
    output wire [ 4:0] nb_group,
    input  wire [79:0] nb_data,

    // Intra-candidate read port for DECIDE
    input  wire                  cand_rd_en,
    input  wire [           1:0] cand_rd_slot,
    input  wire [  `JV_PU_W-1:0] cand_rd_pu,
    output wire [`JV_CAND_W-1:0] cand_rd_data,
    input  wire                  cand_release,

    // Busy cycles of the last CTU
    output wire                         stat_valid,
    output wire [`JV_CYCLE_COUNT_W-1:0] stat_cycles
);

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_RUN = 2'd1;
  localparam [1:0] STATE_HOLD = 2'd2;

  // Stages of the sweep pipeline, counted from the cycle a job leaves the sequencer
  localparam integer STAGE_REFS = 1;
  localparam integer STAGE_FORM = 3;
  localparam integer STAGE_SOURCE = 9;
  localparam integer STAGE_SATD = 10;
  localparam integer STAGE_RANK = 18;

  reg [1:0] state_reg;
  reg [`JV_DESC_W-1:0] desc_reg;
  reg [2:0] src_slot_reg;
  reg [1:0] cand_slot_reg;
  reg out_valid_reg;
  reg [`JV_DESC_W-1:0] out_desc_reg;
  reg [2:0] out_src_slot_reg;
  reg [1:0] out_cand_slot_reg;

  // CTU geometry
  reg column_zero_reg;
  reg row_zero_reg;
  reg [6:0] width_reg;
  reg [6:0] height_reg;
  reg [7:0] right_room_reg;
  reg ten_bit_reg;
  reg [15:0] group_valid_reg;
  reg [15:0] pu16_valid_reg;
  reg [3:0] pu32_valid_reg;
  reg [63:0] block_valid_reg;
  reg ctu64_valid_reg;

  wire prod_ready;
  wire [1:0] prod_slot;
  wire rank_done;

  wire accept = state_reg == STATE_IDLE && in_valid && in_ready;
  wire finished = state_reg == STATE_HOLD || (state_reg == STATE_RUN && rank_done);
  wire commit = finished && !abort && (!out_valid_reg || out_ready);

  // ---------------------------------------------------------------------------------------------
  // CTU sequence
  // ---------------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      state_reg <= STATE_IDLE;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (accept) begin
            state_reg <= STATE_RUN;
          end
        end
        STATE_RUN: begin
          if (rank_done) begin
            state_reg <= commit ? STATE_IDLE : STATE_HOLD;
          end
        end
        STATE_HOLD: begin
          if (commit) begin
            state_reg <= STATE_IDLE;
          end
        end
        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  // Geometry of the accepted CTU
  wire [6:0] accept_width = in_desc[`JV_DESC_WIDTH];
  wire [6:0] accept_height = in_desc[`JV_DESC_HEIGHT];
  wire [5:0] accept_column = in_desc[`JV_DESC_COL];
  wire [`JV_DIM_W-1:0] accept_x = {accept_column, 6'd0};
  wire [`JV_DIM_W-1:0] accept_room = pic_width - accept_x;

  reg [15:0] group_valid;
  reg [15:0] pu16_valid;
  reg [3:0] pu32_valid;
  reg [63:0] block_valid;
  integer index;
  reg [2:0] block_x;
  reg [2:0] block_y;
  always @(*) begin
    for (index = 0; index < 64; index = index + 1) begin
      block_x = {index[4], index[2], index[0]};
      block_y = {index[5], index[3], index[1]};
      block_valid[index] = {1'b0, block_x, 3'd0} < accept_width && {1'b0, block_y, 3'd0} < accept_height;
    end
    for (index = 0; index < 16; index = index + 1) begin
      group_valid[index] = block_valid[4*index];
      pu16_valid[index] = &block_valid[4*index+:4]
          && {1'b0, index[2], index[0], 4'd0} + 7'd16 <= accept_width
          && {1'b0, index[3], index[1], 4'd0} + 7'd16 <= accept_height;
    end
    for (index = 0; index < 4; index = index + 1) begin
      pu32_valid[index] = {1'b0, index[0], 5'd0} + 7'd32 <= accept_width
          && {1'b0, index[1], 5'd0} + 7'd32 <= accept_height;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      desc_reg        <= in_desc;
      src_slot_reg    <= in_src_slot;
      cand_slot_reg   <= prod_slot;
      column_zero_reg <= accept_column == 6'd0;
      row_zero_reg    <= in_desc[`JV_DESC_ROW] == 6'd0;
      width_reg       <= accept_width;
      height_reg      <= accept_height;
      right_room_reg  <= (accept_room > 12'd128) ? 8'd128 : accept_room[7:0];
      ten_bit_reg     <= pic_ten_bit;
      group_valid_reg <= group_valid;
      pu16_valid_reg  <= pu16_valid;
      pu32_valid_reg  <= pu32_valid;
      block_valid_reg <= block_valid;
      ctu64_valid_reg <= accept_width == 7'd64 && accept_height == 7'd64;
    end
  end

  // Output register
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      out_valid_reg <= 1'b0;
    end else if (commit) begin
      out_valid_reg <= 1'b1;
    end else if (out_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (commit) begin
      out_desc_reg      <= desc_reg;
      out_src_slot_reg  <= src_slot_reg;
      out_cand_slot_reg <= cand_slot_reg;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Copy of the CTU luma and its neighbor lines
  // ---------------------------------------------------------------------------------------------

  wire block_we;
  wire [5:0] block_index;
  wire [639:0] block_data;
  wire line_we;
  wire line_left;
  wire [4:0] line_group;
  wire [79:0] line_data;
  wire [6:0] blocks_done;
  wire [4:0] lines_done;

  jv_ipre_copy u_copy (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (abort),
      .start      (accept),
      .src_slot   (in_src_slot),
      .rd_en      (rd_en),
      .rd_slot    (rd_slot),
      .rd_plane   (rd_plane),
      .rd_block_x (rd_block_x),
      .rd_block_y (rd_block_y),
      .rd_data    (rd_data),
      .nb_en      (nb_en),
      .nb_slot    (nb_slot),
      .nb_line    (nb_line),
      .nb_group   (nb_group),
      .nb_data    (nb_data),
      .block_we   (block_we),
      .block_index(block_index),
      .block_data (block_data),
      .line_we    (line_we),
      .line_left  (line_left),
      .line_group (line_group),
      .line_data  (line_data),
      .blocks_done(blocks_done),
      .lines_done (lines_done)
  );

  wire [4*64*10-1:0] columns;
  wire [ 129*10-1:0] above;
  wire [3*64*10-1:0] rows;

  jv_ipre_lines u_lines (
      .clk        (clk),
      .block_we   (block_we),
      .block_index(block_index),
      .block_data (block_data),
      .line_we    (line_we),
      .line_left  (line_left),
      .line_group (line_group),
      .line_data  (line_data),
      .columns    (columns),
      .above      (above),
      .rows       (rows)
  );

  // ---------------------------------------------------------------------------------------------
  // Sweep: sequencer and the job tag along the pipeline
  // ---------------------------------------------------------------------------------------------

  wire [15:0] p8_final;
  wire [64*18-1:0] rank_modes;
  wire job_valid;
  wire [1:0] job_kind;
  wire [3:0] job_group;
  wire [5:0] job_mode;
  wire [1:0] job_rank;
  wire [23:0] job_modes4;
  wire [3:0] job_qvalid;
  wire job_last;

  jv_ipre_seq u_seq (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (abort),
      .start      (accept),
      .group_valid(group_valid_reg),
      .pu16_valid (pu16_valid_reg),
      .pu32_valid (pu32_valid_reg),
      .block_valid(block_valid_reg),
      .blocks_done(blocks_done),
      .lines_done (lines_done),
      .p8_final   (p8_final),
      .rank_modes (rank_modes),
      .job_valid  (job_valid),
      .job_kind   (job_kind),
      .job_group  (job_group),
      .job_mode   (job_mode),
      .job_rank   (job_rank),
      .job_modes4 (job_modes4),
      .job_qvalid (job_qvalid),
      .job_last   (job_last)
  );

  // Tag {last, qvalid, modes4, rank, mode, group, kind, valid}
  localparam integer TAG_W = 44;
  reg [TAG_W-1:0] tag[1:STAGE_RANK];
  wire [TAG_W-1:0] tag_issue = {
    job_last, job_qvalid, job_modes4, job_rank, job_mode, job_group, job_kind, job_valid
  };
  integer stage;
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      for (stage = 1; stage <= STAGE_RANK; stage = stage + 1) begin
        tag[stage][0] <= 1'b0;
      end
    end else begin
      tag[1][0] <= tag_issue[0];
      for (stage = 2; stage <= STAGE_RANK; stage = stage + 1) begin
        tag[stage][0] <= tag[stage-1][0];
      end
    end
  end

  always @(posedge clk) begin
    tag[1][TAG_W-1:1] <= tag_issue[TAG_W-1:1];
    for (stage = 2; stage <= STAGE_RANK; stage = stage + 1) begin
      tag[stage][TAG_W-1:1] <= tag[stage-1][TAG_W-1:1];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sweep datapath
  // ---------------------------------------------------------------------------------------------

  wire [2559:0] source_data;
  wire [1279:0] edge_data;

  jv_ipre_store u_store (
      .clk         (clk),
      .block_we    (block_we),
      .block_index (block_index),
      .block_data  (block_data),
      .source_re   (tag[STAGE_SOURCE][0]),
      .source_group(tag[STAGE_SOURCE][6:3]),
      .source_data (source_data),
      .edge_re     (job_valid),
      .edge_group  (job_group),
      .edge_data   (edge_data)
  );

  wire [64*10-1:0] big_left;
  wire [64*10-1:0] big_top;
  wire [10-1:0] big_corner;
  wire [4*16*10-1:0] p8_left;
  wire [4*16*10-1:0] p8_top;
  wire [4*10-1:0] p8_corner;
  wire [16*8*10-1:0] p4_left;
  wire [16*8*10-1:0] p4_top;
  wire [16*10-1:0] p4_corner;

  jv_ipre_refs u_refs (
      .clk        (clk),
      .column_zero(column_zero_reg),
      .row_zero   (row_zero_reg),
      .ctu_width  (width_reg),
      .ctu_height (height_reg),
      .right_room (right_room_reg),
      .ten_bit    (ten_bit_reg),
      .kind       (tag[STAGE_REFS][2:1]),
      .group      (tag[STAGE_REFS][6:3]),
      .edge_data  (edge_data),
      .columns    (columns),
      .above      (above),
      .rows       (rows),
      .big_left   (big_left),
      .big_top    (big_top),
      .big_corner (big_corner),
      .p8_left    (p8_left),
      .p8_top     (p8_top),
      .p8_corner  (p8_corner),
      .p4_left    (p4_left),
      .p4_top     (p4_top),
      .p4_corner  (p4_corner)
  );

  wire [1:0] form_kind;
  wire [1:0] form_sub;
  wire [98*10-1:0] big_main;
  wire [33*10-1:0] big_side;
  wire [10-1:0] big_corner_form;
  wire [10-1:0] big_dc;
  wire [`JV_IPRE_INFO_W-1:0] big_info;
  wire [32*12-1:0] big_rows;
  wire [4*26*10-1:0] p8_main;
  wire [4*9*10-1:0] p8_side;
  wire [4*10-1:0] p8_corner_form;
  wire [4*10-1:0] p8_dc;
  wire [`JV_IPRE_INFO_W-1:0] p8_info;
  wire [8*12-1:0] p8_rows;
  wire [16*14*10-1:0] p4_main;
  wire [16*5*10-1:0] p4_side;
  wire [16*10-1:0] p4_corner_form;
  wire [16*10-1:0] p4_dc;
  wire [4*`JV_IPRE_INFO_W-1:0] p4_info;
  wire [4*4*12-1:0] p4_rows;

  jv_ipre_form u_form (
      .clk           (clk),
      .kind          (tag[STAGE_FORM][2:1]),
      .sub           (tag[STAGE_FORM][4:3]),
      .mode          (tag[STAGE_FORM][12:7]),
      .modes4        (tag[STAGE_FORM][38:15]),
      .big_left      (big_left),
      .big_top       (big_top),
      .big_corner    (big_corner),
      .p8_left       (p8_left),
      .p8_top        (p8_top),
      .p8_corner     (p8_corner),
      .p4_left       (p4_left),
      .p4_top        (p4_top),
      .p4_corner     (p4_corner),
      .out_kind      (form_kind),
      .out_sub       (form_sub),
      .big_main      (big_main),
      .big_side      (big_side),
      .big_corner_out(big_corner_form),
      .big_dc        (big_dc),
      .big_info      (big_info),
      .big_rows      (big_rows),
      .p8_main       (p8_main),
      .p8_side       (p8_side),
      .p8_corner_out (p8_corner_form),
      .p8_dc         (p8_dc),
      .p8_info       (p8_info),
      .p8_rows       (p8_rows),
      .p4_main       (p4_main),
      .p4_side       (p4_side),
      .p4_corner_out (p4_corner_form),
      .p4_dc         (p4_dc),
      .p4_info       (p4_info),
      .p4_rows       (p4_rows)
  );

  // Tile 4 * y + x of the group; 8x8 quadrant (x / 2) + 2 * (y / 2), 4x4 PU in z-order
  wire [16*16*10-1:0] pred;
  genvar tile;
  generate
    for (tile = 0; tile < 16; tile = tile + 1) begin : g_tile
      localparam integer TX = tile % 4;
      localparam integer TY = tile / 4;
      localparam integer QUADRANT = (TX / 2) + 2 * (TY / 2);
      localparam integer PU4 = 4 * QUADRANT + 2 * (TY % 2) + (TX % 2);
      localparam [1:0] TILE_X = TX[1:0];
      localparam [1:0] TILE_Y = TY[1:0];
      jv_ipre_tile u_tile (
          .clk       (clk),
          .ten_bit   (ten_bit_reg),
          .tile_x    (TILE_X),
          .tile_y    (TILE_Y),
          .kind      (form_kind),
          .sub       (form_sub),
          .big_main  (big_main),
          .big_side  (big_side),
          .big_corner(big_corner_form),
          .big_dc    (big_dc),
          .big_info  (big_info),
          .big_rows  (big_rows),
          .p8_main   (p8_main[26*10*QUADRANT+:26*10]),
          .p8_side   (p8_side[9*10*QUADRANT+:9*10]),
          .p8_corner (p8_corner_form[10*QUADRANT+:10]),
          .p8_dc     (p8_dc[10*QUADRANT+:10]),
          .p8_info   (p8_info),
          .p8_rows   (p8_rows),
          .p4_main   (p4_main[14*10*PU4+:14*10]),
          .p4_side   (p4_side[5*10*PU4+:5*10]),
          .p4_corner (p4_corner_form[10*PU4+:10]),
          .p4_dc     (p4_dc[10*PU4+:10]),
          .p4_info   (p4_info[`JV_IPRE_INFO_W*QUADRANT+:`JV_IPRE_INFO_W]),
          .p4_rows   (p4_rows[4*12*QUADRANT+:4*12]),
          .pred      (pred[16*10*tile+:16*10])
      );
    end
  endgenerate

  // SATD of 8x8 block q over tiles 4 * y + x, with y / 2 = q / 2 and x / 2 = q % 2
  wire [ 4*21-1:0] satd8;
  wire [16*17-1:0] satd4;
  genvar block;
  generate
    for (block = 0; block < 4; block = block + 1) begin : g_satd
      localparam integer FIRST = 8 * (block / 2) + 2 * (block % 2);
      wire [64*10-1:0] block_pred = {
        pred[16*10*(FIRST+5)+:16*10],
        pred[16*10*(FIRST+4)+:16*10],
        pred[16*10*(FIRST+1)+:16*10],
        pred[16*10*FIRST+:16*10]
      };

      jv_ipre_satd u_satd (
          .clk   (clk),
          .kind  (tag[STAGE_SATD][2:1]),
          .pred  (block_pred),
          .source(source_data[64*10*block+:64*10]),
          .satd8 (satd8[21*block+:21]),
          .satd4 (satd4[4*17*block+:4*17])
      );
    end
  endgenerate

  wire [3:0] best_we;
  wire [4*7-1:0] best_pu;
  wire [4*`JV_IPRE_BEST_W-1:0] best_data;
  wire [3:0] nxn_we;
  wire [3:0] nxn_group;
  wire [4*`JV_IPRE_NXN_W-1:0] nxn_data;

  jv_ipre_rank u_rank (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (abort),
      .start      (accept),
      .ctu64_valid(ctu64_valid_reg),
      .job_valid  (tag[STAGE_RANK][0]),
      .job_kind   (tag[STAGE_RANK][2:1]),
      .job_group  (tag[STAGE_RANK][6:3]),
      .job_mode   (tag[STAGE_RANK][12:7]),
      .job_rank   (tag[STAGE_RANK][14:13]),
      .job_qvalid (tag[STAGE_RANK][42:39]),
      .job_last   (tag[STAGE_RANK][43]),
      .satd8      (satd8),
      .satd4      (satd4),
      .p8_final   (p8_final),
      .rank_modes (rank_modes),
      .best_we    (best_we),
      .best_pu    (best_pu),
      .best_data  (best_data),
      .nxn_we     (nxn_we),
      .nxn_group  (nxn_group),
      .nxn_data   (nxn_data),
      .done       (rank_done)
  );

  // ---------------------------------------------------------------------------------------------
  // Candidate ring
  // ---------------------------------------------------------------------------------------------

  jv_ipre_cand u_cand (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (abort),
      .prod_ready  (prod_ready),
      .prod_slot   (prod_slot),
      .prod_commit (commit),
      .clear       (accept),
      .fill_slot   (accept ? prod_slot : cand_slot_reg),
      .best_we     (best_we),
      .best_pu     (best_pu),
      .best_data   (best_data),
      .nxn_we      (nxn_we),
      .nxn_group   (nxn_group),
      .nxn_data    (nxn_data),
      .cand_rd_en  (cand_rd_en),
      .cand_rd_slot(cand_rd_slot),
      .cand_rd_pu  (cand_rd_pu),
      .cand_rd_data(cand_rd_data),
      .cand_release(cand_release)
  );

  // ---------------------------------------------------------------------------------------------
  // Busy cycles: from the accept to the commit, less the cycles held by a full output register
  // ---------------------------------------------------------------------------------------------

  jv_busy u_busy (
      .clk        (clk),
      .rst_n      (rst_n && !abort),
      .start      (accept),
      .busy       (accept || state_reg == STATE_RUN || commit),
      .done       (commit),
      .stat_valid (stat_valid),
      .stat_cycles(stat_cycles)
  );

  assign in_ready      = rst_n && state_reg == STATE_IDLE && prod_ready && !abort;
  assign idle          = state_reg == STATE_IDLE && !out_valid_reg;
  assign out_valid     = rst_n && out_valid_reg;
  assign out_desc      = out_desc_reg;
  assign out_src_slot  = out_src_slot_reg;
  assign out_cand_slot = out_cand_slot_reg;

endmodule
