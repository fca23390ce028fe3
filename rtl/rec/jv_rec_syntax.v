// RECON syntax side: level store, syntax records and side data

`include "jv_defs.vh"

module jv_rec_syntax (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        aborting,
    output wire                        idle,

    // Picture parameters
    input  wire                        pic_ten_bit,
    input  wire [`JV_QP_W-1:0]         pic_qp,

    // Level store
    input  wire                        lv_wr_en,
    input  wire                        lv_wr_bank,
    input  wire [1:0]                  lv_wr_comp,
    input  wire [3:0]                  lv_wr_x4,
    input  wire [3:0]                  lv_wr_y4,
    input  wire [16*`JV_COEF_W-1:0]    lv_wr_data,
    output wire [1:0]                  lv_bank_free,

    // CU and CTU events
    input  wire                        cu_valid,
    output wire                        cu_ready,
    input  wire                        cu_bank,
    input  wire [2:0]                  cu_x8,
    input  wire [2:0]                  cu_y8,
    input  wire [2:0]                  cu_log2,
    input  wire [2:0]                  cu_pred,
    input  wire                        cu_tu_split,
    input  wire [23:0]                 cu_modes,
    input  wire [15:0]                 cu_cbf_y,
    input  wire [15:0]                 cu_cbf_cb,
    input  wire [15:0]                 cu_cbf_cr,
    input  wire [`JV_MV_W-1:0]         cu_mv_x,
    input  wire [`JV_MV_W-1:0]         cu_mv_y,
    input  wire                        ctu_start_valid,
    output wire                        ctu_start_ready,
    input  wire [`JV_DESC_W-1:0]       ctu_desc,
    input  wire                        ctu_end_valid,
    output wire                        ctu_end_ready,

    // Side data
    output wire                        ro_side_en,
    output wire [1:0]                  ro_side_beat,
    output wire [`JV_AXI_DATA_W-1:0]   ro_side_data,
    output wire                        side_done,

    // Syntax records
    output wire                        se_valid,
    input  wire                        se_ready,
    output wire [`JV_SE_DATA_W-1:0]    se_data,
    output wire [`JV_SE_TYPE_W-1:0]    se_type,
    output wire                        se_last
);

  localparam [5:0] DC = 6'd1;
  localparam OUT_DEPTH = 4;
  localparam OUT_W = `JV_SE_DATA_W + `JV_SE_TYPE_W + 1;

  wire ev_full;
  wire side_idle;
  wire seq_idle;
  wire mv_idle;
  wire mv_loading;

  // Take no event while in reset or abort, and no CU while the above motion loads
  assign ctu_start_ready = rst_n && !ev_full && side_idle && mv_idle && !aborting;
  assign cu_ready        = rst_n && !ev_full && !mv_loading && !aborting;

  wire start_take = ctu_start_valid && ctu_start_ready;
  wire cu_take = cu_valid && cu_ready;

  // QP of the CTU and of each CU
  reg [`JV_QP_W-1:0] qp_n_reg;
  reg [`JV_QP_W-1:0] qp_pred_reg;
  reg [`JV_QP_W-1:0] qp_cur_reg;
  reg                seen_reg;
  reg                left_ctu_reg;
  reg [3:0]          w8_reg;
  reg [3:0]          h8_reg;

  wire [`JV_QP_W-1:0] start_qp = ctu_desc[`JV_DESC_QP];
  wire [6:0]          ctu_width = ctu_desc[`JV_DESC_WIDTH];
  wire [6:0]          ctu_height = ctu_desc[`JV_DESC_HEIGHT];
  wire [`JV_CTU_ADDR_W-1:0] ctu_addr = ctu_desc[`JV_DESC_ADDR];
  wire                unused_geometry = &{1'b0, ctu_width[2:0], ctu_height[2:0], ctu_addr[`JV_CTU_ADDR_W-1:1]};
  wire [`JV_QP_W-1:0] start_pred = ctu_desc[`JV_DESC_FIRST] ? pic_qp : qp_cur_reg;

  // Wrap the delta into the range of cu_qp_delta
  wire signed [8:0] delta_half = pic_ten_bit ? 9'sd32 : 9'sd26;
  wire signed [8:0] delta_modulus = pic_ten_bit ? 9'sd64 : 9'sd52;
  wire signed [8:0] delta_shifted = {{2{start_qp[`JV_QP_W-1]}}, start_qp} - {{2{start_pred[`JV_QP_W-1]}}, start_pred}
                                    + delta_half;
  wire signed [8:0] delta_wrapped = (delta_shifted < 9'sd0) ? delta_shifted + delta_modulus :
                                    (delta_shifted >= delta_modulus) ? delta_shifted - delta_modulus : delta_shifted;
  wire signed [8:0] delta_full = delta_wrapped - delta_half;
  wire [`JV_QP_W-1:0] start_delta = delta_full[`JV_QP_W-1:0];
  wire [1:0] unused_delta = delta_full[8:7];

  wire cu_residual = (|cu_cbf_y) || (|cu_cbf_cb) || (|cu_cbf_cr);
  wire cu_seen = seen_reg || cu_residual;
  wire [`JV_QP_W-1:0] cu_qp = cu_seen ? qp_n_reg : qp_pred_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      qp_n_reg     <= {`JV_QP_W{1'b0}};
      qp_pred_reg  <= {`JV_QP_W{1'b0}};
      qp_cur_reg   <= {`JV_QP_W{1'b0}};
      seen_reg     <= 1'b0;
      left_ctu_reg <= 1'b0;
      w8_reg       <= 4'd0;
      h8_reg       <= 4'd0;
    end else if (start_take) begin
      qp_n_reg     <= start_qp;
      qp_pred_reg  <= start_pred;
      qp_cur_reg   <= start_pred;
      seen_reg     <= 1'b0;
      left_ctu_reg <= (ctu_desc[`JV_DESC_COL] != {`JV_CTU_COL_W{1'b0}});
      w8_reg       <= ctu_width[6:3];
      h8_reg       <= ctu_height[6:3];
    end else if (cu_take) begin
      qp_cur_reg <= cu_qp;
      seen_reg   <= cu_seen;
    end
  end

  // Neighbor modes: left column and above line of 4x4 blocks
  reg [5:0] left_mode_reg [0:15];
  reg [5:0] above_mode_reg [0:15];

  wire [3:0] cu_x4 = {cu_x8, 1'b0};
  wire [3:0] cu_y4 = {cu_y8, 1'b0};
  wire [3:0] cu_x4_next = cu_x4 + 4'd1;
  wire [3:0] cu_y4_next = cu_y4 + 4'd1;
  wire       cu_intra = (cu_pred == `JV_PRED_INTRA) || (cu_pred == `JV_PRED_INTRA_NXN);
  wire       cu_nxn = (cu_pred == `JV_PRED_INTRA_NXN);
  wire [5:0] mode0 = cu_modes[5:0];
  wire [5:0] mode1 = cu_modes[11:6];
  wire [5:0] mode2 = cu_modes[17:12];
  wire [5:0] mode3 = cu_modes[23:18];
  wire       left_ok = (cu_x8 != 3'd0) || left_ctu_reg;
  wire       above_ok = (cu_y8 != 3'd0);

  wire [5:0] left0 = left_ok ? left_mode_reg[cu_y4] : DC;
  wire [5:0] left2 = left_ok ? left_mode_reg[cu_y4_next] : DC;
  wire [5:0] above0 = above_ok ? above_mode_reg[cu_x4] : DC;
  wire [5:0] above1 = above_ok ? above_mode_reg[cu_x4_next] : DC;

  wire [3:0]  pu_prev;
  wire [7:0]  pu_idx;
  wire [19:0] pu_rem;

  jv_rec_syntax_mpm u_mpm0 (
      .left_mode (left0),
      .above_mode(above0),
      .mode      (mode0),
      .prev_flag (pu_prev[0]),
      .mpm_idx   (pu_idx[1:0]),
      .rem_mode  (pu_rem[4:0])
  );

  jv_rec_syntax_mpm u_mpm1 (
      .left_mode (mode0),
      .above_mode(above1),
      .mode      (mode1),
      .prev_flag (pu_prev[1]),
      .mpm_idx   (pu_idx[3:2]),
      .rem_mode  (pu_rem[9:5])
  );

  jv_rec_syntax_mpm u_mpm2 (
      .left_mode (left2),
      .above_mode(mode0),
      .mode      (mode2),
      .prev_flag (pu_prev[2]),
      .mpm_idx   (pu_idx[5:4]),
      .rem_mode  (pu_rem[14:10])
  );

  jv_rec_syntax_mpm u_mpm3 (
      .left_mode (mode2),
      .above_mode(mode1),
      .mode      (mode3),
      .prev_flag (pu_prev[3]),
      .mpm_idx   (pu_idx[7:6]),
      .rem_mode  (pu_rem[19:15])
  );

  // Record the CU's modes for later neighbors
  wire [4:0] cu_span4 = 5'd1 << (cu_log2 - 3'd2);
  integer line;

  always @(posedge clk) begin
    if (cu_take) begin
      for (line = 0; line < 16; line = line + 1) begin
        if ({1'b0, line[3:0]} >= {1'b0, cu_y4} && {1'b0, line[3:0]} < {1'b0, cu_y4} + cu_span4) begin
          left_mode_reg[line] <= !cu_intra ? DC : !cu_nxn ? mode0 : (line[3:0] == cu_y4) ? mode1 : mode3;
        end
        if ({1'b0, line[3:0]} >= {1'b0, cu_x4} && {1'b0, line[3:0]} < {1'b0, cu_x4} + cu_span4) begin
          above_mode_reg[line] <= !cu_intra ? DC : !cu_nxn ? mode0 : (line[3:0] == cu_x4) ? mode2 : mode3;
        end
      end
    end
  end

  // Spot the CTU's last CU, the one that holds its bottom-right 8x8 block
  wire [3:0] cu_span8 = 4'd1 << (cu_log2 - 3'd3);
  wire       cu_last = ({1'b0, cu_x8} + cu_span8 == w8_reg) && ({1'b0, cu_y8} + cu_span8 == h8_reg);

  // Merge and AMVP coding from the motion of earlier CUs
  wire [7:0]          left_differs;
  wire [7:0]          top_differs;
  wire                merge_hit;
  wire [1:0]          merge_idx;
  wire                mvp_flag;
  wire [`JV_MV_W-1:0] mvd_x;
  wire [`JV_MV_W-1:0] mvd_y;

  jv_rec_mv u_mv (
      .clk            (clk),
      .rst_n          (rst_n),
      .aborting       (aborting),
      .idle           (mv_idle),
      .loading        (mv_loading),
      .start_take     (start_take),
      .start_col      (ctu_desc[`JV_DESC_COL]),
      .start_first_row(ctu_desc[`JV_DESC_ROW] == {`JV_CTU_ROW_W{1'b0}}),
      .start_last_col (ctu_desc[`JV_DESC_ROW_LAST]),
      .start_w8       (ctu_width[6:3]),
      .start_h8       (ctu_height[6:3]),
      .end_take       (ctu_end_valid && ctu_end_ready),
      .cu_take        (cu_take),
      .cu_x8          (cu_x8),
      .cu_y8          (cu_y8),
      .cu_log2        (cu_log2),
      .cu_inter       (!cu_intra),
      .cu_mv_x        (cu_mv_x),
      .cu_mv_y        (cu_mv_y),
      .left_differs   (left_differs),
      .top_differs    (top_differs),
      .merge_hit      (merge_hit),
      .merge_idx      (merge_idx),
      .mvp_flag       (mvp_flag),
      .mvd_x          (mvd_x),
      .mvd_y          (mvd_y)
  );

  // Level flags per 4x4 block, cleared when a bank is taken
  reg [255:0] flag_y_reg [0:1];
  reg [63:0]  flag_cb_reg [0:1];
  reg [63:0]  flag_cr_reg [0:1];
  wire        level_any = |lv_wr_data;
  wire [7:0]  flag_luma = {lv_wr_y4, lv_wr_x4};
  wire [5:0]  flag_chroma = {lv_wr_y4[2:0], lv_wr_x4[2:0]};
  integer     bank_index;

  always @(posedge clk) begin
    for (bank_index = 0; bank_index < 2; bank_index = bank_index + 1) begin
      if (!rst_n || (start_take && ctu_addr[0] == bank_index[0])) begin
        flag_y_reg[bank_index]  <= 256'd0;
        flag_cb_reg[bank_index] <= 64'd0;
        flag_cr_reg[bank_index] <= 64'd0;
      end else if (lv_wr_en && lv_wr_bank == bank_index[0]) begin
        if (lv_wr_comp == 2'd0) begin
          flag_y_reg[bank_index][flag_luma] <= level_any;
        end else if (lv_wr_comp == 2'd1) begin
          flag_cb_reg[bank_index][flag_chroma] <= level_any;
        end else begin
          flag_cr_reg[bank_index][flag_chroma] <= level_any;
        end
      end
    end
  end

  // Bank ownership
  reg  [1:0] free_reg;
  wire       release_bank;
  wire       seq_bank;

  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      free_reg <= 2'b11;
    end else begin
      if (start_take) begin
        free_reg[ctu_addr[0]] <= 1'b0;
      end
      if (release_bank) begin
        free_reg[seq_bank] <= 1'b1;
      end
    end
  end

  assign lv_bank_free = free_reg;

  // Level RAM, 384 blocks of 16 levels per bank
  wire        rd_en;
  wire [1:0]  rd_comp;
  wire [3:0]  rd_x4;
  wire [3:0]  rd_y4;
  wire [255:0] rd_data;

  function [9:0] level_address;
    input       bank_sel;
    input [1:0] comp;
    input [3:0] x4;
    input [3:0] y4;
    reg   [8:0] local_address;
    begin
      local_address = (comp == 2'd0) ? {1'b0, y4, x4} : {2'b10, comp == 2'd2, y4[2:0], x4[2:0]};
      level_address = {1'b0, local_address} + (bank_sel ? 10'd384 : 10'd0);
    end
  endfunction

  // Register the level write before the RAM. The port would otherwise drive the macro inputs with no logic in
  // between and miss their hold time at the fast corner. The CU event that reads these levels comes at least
  // two cycles after the write, through the written count and the event FIFO.
  reg                     level_we_reg;
  reg [9:0]               level_waddr_reg;
  reg [16*`JV_COEF_W-1:0] level_wdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      level_we_reg <= 1'b0;
    end else begin
      level_we_reg <= lv_wr_en;
    end
    if (lv_wr_en) begin
      level_waddr_reg <= level_address(lv_wr_bank, lv_wr_comp, lv_wr_x4, lv_wr_y4);
      level_wdata_reg <= lv_wr_data;
    end
  end

  jv_ram_1r1w #(
      .WIDTH(16 * `JV_COEF_W),
      .DEPTH(768)
  ) u_levels (
      .clk  (clk),
      .we   (level_we_reg),
      .waddr(level_waddr_reg),
      .wdata(level_wdata_reg),
      .re   (rd_en),
      .raddr(level_address(seq_bank, rd_comp, rd_x4, rd_y4)),
      .rdata(rd_data)
  );

  // Record sequencer
  wire                     issue_ok;
  wire                     cmd_valid;
  wire [1:0]               cmd_kind;
  wire [`JV_SE_TYPE_W-1:0] cmd_type;
  wire [`JV_SE_DATA_W-1:0] cmd_data;
  wire [1:0]               cmd_scan;
  wire                     cmd_last;

  jv_rec_syntax_seq u_seq (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (aborting),
      .idle        (seq_idle),
      .ev_push     (start_take || cu_take),
      .ev_start    (start_take),
      .ev_desc     (ctu_desc),
      .ev_qp_pred  (start_pred),
      .ev_delta    (start_delta),
      .ev_x8       (cu_x8),
      .ev_y8       (cu_y8),
      .ev_log2     (cu_log2),
      .ev_pred     (cu_pred),
      .ev_split    (cu_tu_split),
      .ev_modes    (cu_modes),
      .ev_cbf_y    (cu_cbf_y),
      .ev_cbf_cb   (cu_cbf_cb),
      .ev_cbf_cr   (cu_cbf_cr),
      .ev_qp       (cu_qp),
      .ev_prev     (pu_prev),
      .ev_mpm_idx  (pu_idx),
      .ev_rem      (pu_rem),
      .ev_last     (cu_last),
      .ev_full     (ev_full),
      .ev_merge_hit(merge_hit),
      .ev_merge_idx(merge_idx),
      .ev_mvp_flag (mvp_flag),
      .ev_mvd_x    (mvd_x),
      .ev_mvd_y    (mvd_y),
      .bank        (seq_bank),
      .flags_y     (flag_y_reg[seq_bank]),
      .flags_cb    (flag_cb_reg[seq_bank]),
      .flags_cr    (flag_cr_reg[seq_bank]),
      .rd_en       (rd_en),
      .rd_comp     (rd_comp),
      .rd_x4       (rd_x4),
      .rd_y4       (rd_y4),
      .issue_ok    (issue_ok),
      .cmd_valid   (cmd_valid),
      .cmd_kind    (cmd_kind),
      .cmd_type    (cmd_type),
      .cmd_data    (cmd_data),
      .cmd_scan    (cmd_scan),
      .cmd_last    (cmd_last),
      .release_bank(release_bank)
  );

  // Record forming
  wire                     form_valid;
  wire [`JV_SE_TYPE_W-1:0] form_type;
  wire [`JV_SE_DATA_W-1:0] form_data;
  wire                     form_last;
  wire                     form_busy;

  jv_rec_syntax_form u_form (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (aborting),
      .cmd_valid(cmd_valid),
      .cmd_kind (cmd_kind),
      .cmd_type (cmd_type),
      .cmd_data (cmd_data),
      .cmd_scan (cmd_scan),
      .cmd_last (cmd_last),
      .levels   (rd_data),
      .out_valid(form_valid),
      .out_type (form_type),
      .out_data (form_data),
      .out_last (form_last),
      .busy     (form_busy)
  );

  // Output queue, with room kept for the record in forming
  wire [OUT_W-1:0] out_head;
  wire             out_empty;
  wire             unused_out_full;
  wire [2:0]       out_count;

  jv_rec_syntax_fifo #(
      .WIDTH (OUT_W),
      .DEPTH (OUT_DEPTH),
      .FLAG_W(1)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (aborting),
      .keep_head(1'b1),
      .push     (form_valid),
      .push_data({form_type, form_data, form_last}),
      .pop      (se_ready),
      .head     (out_head),
      .empty    (out_empty),
      .full     (unused_out_full),
      .count    (out_count)
  );

  assign issue_ok = !aborting && (out_count + {2'b00, form_busy} < OUT_DEPTH[2:0]);

  assign se_valid = rst_n && !out_empty;
  assign se_data  = out_head[1+:`JV_SE_DATA_W];
  assign se_type  = out_head[1+`JV_SE_DATA_W+:`JV_SE_TYPE_W];
  assign se_last  = out_head[0];

  // Side data
  jv_rec_side u_side (
      .clk          (clk),
      .rst_n        (rst_n),
      .aborting        (aborting),
      .idle         (side_idle),
      .start_take   (start_take),
      .start_desc   (ctu_desc),
      .cu_take      (cu_take),
      .cu_x8        (cu_x8),
      .cu_y8        (cu_y8),
      .cu_log2      (cu_log2),
      .cu_pred      (cu_pred),
      .cu_tu_split  (cu_tu_split),
      .cu_cbf_y     (cu_cbf_y),
      .cu_residual  (cu_residual),
      .cu_qp        (cu_qp),
      .cu_left_differs(left_differs),
      .cu_top_differs (top_differs),
      .end_valid    (ctu_end_valid),
      .end_ready    (ctu_end_ready),
      .ro_side_en   (ro_side_en),
      .ro_side_beat (ro_side_beat),
      .ro_side_data (ro_side_data),
      .side_done    (side_done)
  );

  assign idle = seq_idle && !form_busy && out_empty && side_idle && mv_idle;

  // The bank of a CU event is implied by the CTU order
  wire unused_cu_bank = cu_bank;

endmodule
