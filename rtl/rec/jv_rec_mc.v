// RECON motion compensation

`include "jv_defs.vh"

module jv_rec_mc #(
    parameter CU_SLOTS = 4
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             flush,
    input  wire                             ten_bit,

    // CU table and the CTU
    input  wire [CU_SLOTS*`JV_REC_CU_W-1:0] table_cu,
    input  wire [CU_SLOTS*32-1:0]           table_mv,
    input  wire [8:0]                       table_count,
    input  wire [`JV_CTU_COL_W-1:0]         ctu_col,
    input  wire                             granted,

    // Window port 3
    output wire                             win_rd_en,
    output wire                             win_rd_plane,
    output wire [7:0]                       win_rd_col,
    output wire [6:0]                       win_rd_word,
    input  wire [2*192*10-1:0]              win_rd_data,
    input  wire [2:0]                       win_phase,

    // Prediction beats of the inter TUs, per component in decoding order
    input  wire                             pred_read,
    input  wire [1:0]                       pred_comp,
    output wire [319:0]                     pred_data,
    output wire [3*6-1:0]                   pred_count,

    output wire                             grant_wait,
    output wire                             idle
);

  localparam SLOT_W = $clog2(CU_SLOTS);

  localparam [6:0] LUMA_WORD_LAST   = 7'd82;
  localparam [6:0] CHROMA_WORD_LAST = 7'd40;

  reg [8:0] cu_reg;
  reg [1:0] part_reg;
  reg       chroma_reg;
  reg       bank_reg;
  reg       reading_reg;
  reg [4:0] index_reg;

  // Current CU
  wire [`JV_REC_CU_W-1:0] entry = table_cu[`JV_REC_CU_W*cu_reg[SLOT_W-1:0]+:`JV_REC_CU_W];
  wire [31:0] motion = table_mv[32*cu_reg[SLOT_W-1:0]+:32];
  wire [2:0] cu_x8 = entry[`JV_REC_CU_X8];
  wire [2:0] cu_y8 = entry[`JV_REC_CU_Y8];
  wire [2:0] cu_log2 = entry[`JV_REC_CU_LOG2];
  wire [2:0] cu_pred = entry[`JV_REC_CU_PRED];
  wire [2:0] cu_tu = entry[`JV_REC_CU_TU];
  wire [15:0] mv_x = motion[15:0];
  wire [15:0] mv_y = motion[31:16];
  wire cu_present = (cu_reg != table_count);
  wire cu_intra = (cu_pred == `JV_PRED_INTRA) || (cu_pred == `JV_PRED_INTRA_NXN);

  // Split a 64x64 CU into four 32x32 quarters
  wire [2:0] block_log2 = (cu_log2 == 3'd6) ? 3'd5 : cu_log2;
  wire [1:0] part_last = (cu_log2 == 3'd6) ? 2'd3 : 2'd0;
  wire [6:0] block_x = {1'b0, cu_x8, 3'b000} + {1'b0, part_reg[0], 5'd0};
  wire [6:0] block_y = {1'b0, cu_y8, 3'b000} + {1'b0, part_reg[1], 5'd0};
  wire [2:0] chroma_tu = (cu_tu == 3'd2) ? 3'd2 : cu_tu - 3'd1;

  // Find the luma footprint, three samples left of and above the block
  wire signed [11:0] luma_start = $signed({5'd0, block_x}) + $signed(mv_x[13:2]) - 12'sd3;
  wire signed [11:0] luma_column = (luma_start >>> 6) + 12'sd1;
  wire               luma_clamp = (luma_column > 12'sd2);
  wire [6:0]         luma_offset = {luma_clamp, luma_start[5:0]};
  wire [8:0]         luma_row = {2'd0, block_y} + {{2{mv_y[15]}}, mv_y[8:2]} + 9'd48;

  // Find the chroma footprint, one sample left and above, its column in CbCr pairs
  wire [5:0] chroma_x = block_x[6:1];
  wire [5:0] chroma_y = block_y[6:1];
  wire signed [11:0] chroma_start = $signed({6'd0, chroma_x}) + $signed(mv_x[14:3]) - 12'sd1;
  wire signed [11:0] chroma_column = (chroma_start >>> 5) + 12'sd1;
  wire               chroma_clamp = (chroma_column > 12'sd2);
  wire [6:0]         chroma_offset = {chroma_clamp, chroma_start[4:0], 1'b0};
  wire [8:0]         chroma_row = {3'd0, chroma_y} + {{3{mv_y[15]}}, mv_y[8:3]} + 9'd24;

  wire signed [11:0] column_step = chroma_reg ? (chroma_clamp ? 12'sd2 : chroma_column)
                                              : (luma_clamp ? 12'sd2 : luma_column);
  wire [8:0] first_row = chroma_reg ? chroma_row : luma_row;
  wire [4:0] words = chroma_reg ? ((5'd1 << (block_log2 - 3'd2)) + 5'd2) : ((5'd1 << (block_log2 - 3'd1)) + 5'd4);
  wire [2:0] block_tu = chroma_reg ? chroma_tu : cu_tu;
  wire       block_four = chroma_reg ? (chroma_tu != block_log2 - 3'd1) : (cu_tu != block_log2);

  // Plan the block, then wait for the phase of its first word
  wire       bank_free_now;
  wire       plan = !reading_reg && cu_present && !cu_intra && granted && bank_free_now;
  wire       skip_cu = !reading_reg && cu_present && cu_intra;

  reg [6:0]  word_first_reg;
  reg [4:0]  word_count_reg;
  reg        odd_reg;
  reg [6:0]  offset_reg;
  reg [7:0]  column_reg;
  reg [2:0]  frac_x_reg;
  reg [2:0]  frac_y_reg;
  reg        block_chroma_reg;
  reg        block_bank_reg;

  wire [2:0] phase_gap = word_first_reg[2:0] - win_phase - 3'd1;
  wire       issue = reading_reg && ((index_reg != 5'd0) || (phase_gap == 3'd0));
  wire       issue_last = issue && (index_reg == word_count_reg - 5'd1);
  wire [4:0] emit_first = block_chroma_reg ? 5'd2 : 5'd4;

  always @(posedge clk) begin
    if (plan) begin
      word_first_reg   <= first_row[7:1];
      word_count_reg   <= words;
      odd_reg          <= first_row[0];
      offset_reg       <= chroma_reg ? chroma_offset : luma_offset;
      column_reg       <= {2'b00, ctu_col} + column_step[7:0];
      frac_x_reg       <= chroma_reg ? mv_x[2:0] : {1'b0, mv_x[1:0]};
      frac_y_reg       <= chroma_reg ? mv_y[2:0] : {1'b0, mv_y[1:0]};
      block_chroma_reg <= chroma_reg;
      block_bank_reg   <= bank_reg;
    end
  end

  // Step through the CUs, luma and chroma of each block in turn
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cu_reg      <= 9'd0;
      part_reg    <= 2'd0;
      chroma_reg  <= 1'b0;
      bank_reg    <= 1'b0;
      reading_reg <= 1'b0;
      index_reg   <= 5'd0;
    end else begin
      if (skip_cu) begin
        cu_reg <= cu_reg + 1'b1;
      end
      if (plan) begin
        reading_reg <= 1'b1;
        index_reg   <= 5'd0;
        bank_reg    <= !bank_reg;
        if (!chroma_reg) begin
          chroma_reg <= 1'b1;
        end else begin
          chroma_reg <= 1'b0;
          if (part_reg == part_last) begin
            part_reg <= 2'd0;
            cu_reg   <= cu_reg + 1'b1;
          end else begin
            part_reg <= part_reg + 1'b1;
          end
        end
      end
      if (issue) begin
        index_reg <= index_reg + 1'b1;
        if (issue_last) begin
          reading_reg <= 1'b0;
        end
      end
    end
  end

  // Words past the last row pair have zero weight, so read the word eight below in the same bank instead
  wire [6:0] word = word_first_reg + {2'd0, index_reg};
  wire [6:0] word_last = block_chroma_reg ? CHROMA_WORD_LAST : LUMA_WORD_LAST;
  wire [6:0] word_read = (word > word_last) ? word - 7'd8 : word;

  // Carry the read fields to the data two cycles later
  localparam F_W = 1 + 7 + 3 + 3 + 1 + 1 + 4 + 1 + 1;

  wire [F_W-1:0] fields = {block_chroma_reg, offset_reg, frac_x_reg, frac_y_reg, odd_reg,
                           index_reg >= emit_first, index_reg[3:0] - emit_first[3:0], block_bank_reg,
                           issue_last};
  reg  [F_W-1:0] fields_reg [0:1];
  reg  [1:0]     valid_reg;

  always @(posedge clk) begin
    fields_reg[0] <= fields;
    fields_reg[1] <= fields_reg[0];
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= 2'b00;
    end else begin
      valid_reg <= {valid_reg[0], issue};
    end
  end

  // Interpolate
  wire           filter_valid;
  wire [3:0]     filter_pair;
  wire           filter_bank;
  wire           filter_last;
  wire [639:0]   filter_rows;
  wire [F_W-1:0] arrived = fields_reg[1];

  jv_rec_mc_filter u_filter (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .ten_bit  (ten_bit),
      .in_valid (valid_reg[1]),
      .in_data  (win_rd_data),
      .in_chroma(arrived[F_W-1]),
      .in_offset(arrived[F_W-2-:7]),
      .in_frac_x(arrived[F_W-9-:3]),
      .in_frac_y(arrived[F_W-12-:3]),
      .in_odd   (arrived[F_W-15]),
      .in_emit  (arrived[F_W-16]),
      .in_pair  (arrived[F_W-17-:4]),
      .in_bank  (arrived[1]),
      .in_last  (arrived[0]),
      .out_valid(filter_valid),
      .out_pair (filter_pair),
      .out_bank (filter_bank),
      .out_last (filter_last),
      .out_rows (filter_rows)
  );

  // Hold the blocks and queue their beats
  wire [1:0] bank_free;
  wire       buffer_idle;

  assign bank_free_now = bank_free[bank_reg];

  jv_rec_mc_buf u_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .block_start  (plan),
      .block_bank   (bank_reg),
      .block_chroma (chroma_reg),
      .block_tu_log2(block_tu),
      .block_four   (block_four),
      .bank_free    (bank_free),
      .wr_valid     (filter_valid),
      .wr_pair      (filter_pair),
      .wr_bank      (filter_bank),
      .wr_last      (filter_last),
      .wr_rows      (filter_rows),
      .rd_en        (pred_read),
      .rd_comp      (pred_comp),
      .rd_data      (pred_data),
      .rd_count     (pred_count),
      .idle         (buffer_idle)
  );

  // Outputs
  assign win_rd_en    = issue;
  assign win_rd_plane = block_chroma_reg;
  assign win_rd_col   = column_reg;
  assign win_rd_word  = word_read;
  assign grant_wait   = !reading_reg && cu_present && !cu_intra && !granted;
  assign idle         = !reading_reg && buffer_idle && (valid_reg == 2'b00);

  wire unused_bits = &{1'b0, luma_start[11:6], chroma_start[11:5], first_row[8], column_step[11:8], mv_x[15:14],
                       mv_y[15:9], entry[`JV_REC_CU_MODES], entry[`JV_REC_CU_SPLIT]};

endmodule
