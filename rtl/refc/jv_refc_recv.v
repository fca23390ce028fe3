// Reference beat unpacking and decimation

`include "jv_defs.vh"

module jv_refc_recv (
    input wire clk,
    input wire rst_n,

    // Picture
    input wire                     aborting,
    input wire                     pic_start,
    input wire [    `JV_DIM_W-1:0] pic_width,
    input wire [    `JV_DIM_W-1:0] pic_height,
    input wire                     pic_ten_bit,
    input wire [`JV_CTU_COL_W-1:0] last_col,

    // Read data
    input wire                      r_valid,
    input wire [`JV_AXI_DATA_W-1:0] r_data,

    // Row writes
    output wire         wr_en,
    output wire [  3:0] wr_slot,
    output wire         wr_chroma,
    output wire [  7:0] wr_k,
    output wire [639:0] wr_data,

    // Decimated row writes
    output wire         dec_wr_en,
    output wire [  3:0] dec_wr_slot,
    output wire [  5:0] dec_wr_row,
    output wire [179:0] dec_wr_data,

    output wire column_arrived,
    output wire idle
);

  localparam SAMPLE_W = `JV_SAMPLE_W;
  localparam ROW_W = 64 * SAMPLE_W;
  localparam LANES = 18;
  localparam SUM_W = 14;

  reg  [ `JV_CTU_ROW_W-1:0] row_reg;
  reg  [ `JV_CTU_COL_W-1:0] col_reg;
  reg  [               3:0] slot_reg;
  reg                       chroma_reg;
  reg  [               7:0] count_reg;
  reg  [               2:0] beat_reg;
  reg  [         ROW_W-1:0] assembly_reg;

  reg                       complete_valid_reg;
  reg  [         ROW_W-1:0] complete_reg;
  reg  [               3:0] complete_slot_reg;
  reg                       complete_chroma_reg;
  reg  [               7:0] complete_k_reg;
  reg  [               6:0] complete_inside_reg;
  reg                       complete_end_reg;

  reg                       write_valid_reg;
  reg  [         ROW_W-1:0] write_data_reg;
  reg  [               3:0] write_slot_reg;
  reg                       write_chroma_reg;
  reg  [               7:0] write_k_reg;
  reg                       write_end_reg;

  reg                       sum_valid_reg;
  reg  [      LANES*12-1:0] sum_reg;
  reg  [               3:0] sum_slot_reg;
  reg  [               7:0] sum_k_reg;
  reg  [   LANES*SUM_W-1:0] accumulator_reg;

  reg                       dec_valid_reg;
  reg  [               3:0] dec_slot_reg;
  reg  [               5:0] dec_row_reg;
  reg  [LANES*SAMPLE_W-1:0] dec_data_reg;

  wire [               7:0] luma_rows;
  wire [               7:0] luma_first_k;
  wire [               7:0] chroma_rows;
  wire [               7:0] chroma_first_k;
  wire [               6:0] inside_width;
  wire [               2:0] beats;
  wire [     `JV_DIM_W-1:0] unused_luma_first_y;
  wire [     `JV_DIM_W-1:0] unused_chroma_first_y;
  wire [               7:0] unused_luma_last_k;
  wire [               7:0] unused_chroma_last_k;

  jv_refc_geom u_geom (
      .row           (row_reg),
      .col           (col_reg),
      .width         (pic_width),
      .height        (pic_height),
      .ten_bit       (pic_ten_bit),
      .luma_first_y  (unused_luma_first_y),
      .luma_rows     (luma_rows),
      .luma_first_k  (luma_first_k),
      .luma_last_k   (unused_luma_last_k),
      .chroma_first_y(unused_chroma_first_y),
      .chroma_rows   (chroma_rows),
      .chroma_first_k(chroma_first_k),
      .chroma_last_k (unused_chroma_last_k),
      .inside_width  (inside_width),
      .beats         (beats)
  );

  // Locate the beat in the column
  wire                take = r_valid && !aborting;
  wire                row_done = beat_reg == beats - 3'd1;
  wire    [      7:0] plane_rows = chroma_reg ? chroma_rows : luma_rows;
  wire                plane_done = row_done && (count_reg == plane_rows - 8'd1);
  wire                column_done = plane_done && chroma_reg;
  wire    [      7:0] beat_k = (chroma_reg ? chroma_first_k : luma_first_k) + count_reg;

  // Place the beat's samples into the row
  reg     [ROW_W-1:0] merged;
  integer             lane;
  always @(*) begin
    for (lane = 0; lane < 64; lane = lane + 1) begin
      merged[lane*SAMPLE_W+:SAMPLE_W] = assembly_reg[lane*SAMPLE_W+:SAMPLE_W];
      if (pic_ten_bit && (lane / 16 == {29'd0, beat_reg})) begin
        merged[lane*SAMPLE_W+:SAMPLE_W] = r_data[(lane%16)*16+:SAMPLE_W];
      end else if (!pic_ten_bit && (lane / 32 == {29'd0, beat_reg})) begin
        merged[lane*SAMPLE_W+:SAMPLE_W] = {2'b00, r_data[(lane%32)*8+:8]};
      end
    end
  end

  // Follow the columns in fetch order
  always @(posedge clk) begin
    if (!rst_n || aborting || pic_start) begin
      row_reg <= {`JV_CTU_ROW_W{1'b0}};
      col_reg <= {`JV_CTU_COL_W{1'b0}};
      slot_reg <= 4'd0;
      chroma_reg <= 1'b0;
      count_reg <= 8'd0;
      beat_reg <= 3'd0;
    end else if (take) begin
      beat_reg <= row_done ? 3'd0 : beat_reg + 3'd1;
      if (plane_done) begin
        count_reg  <= 8'd0;
        chroma_reg <= !chroma_reg;
      end else if (row_done) begin
        count_reg <= count_reg + 8'd1;
      end
      if (column_done) begin
        slot_reg <= (slot_reg == 4'd11) ? 4'd0 : slot_reg + 4'd1;
        if (col_reg == last_col) begin
          col_reg <= {`JV_CTU_COL_W{1'b0}};
          row_reg <= row_reg + 1'b1;
        end else begin
          col_reg <= col_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      assembly_reg <= merged;
    end
  end

  // Hand over each complete row
  always @(posedge clk) begin
    if (!rst_n || aborting || pic_start) begin
      complete_valid_reg <= 1'b0;
    end else begin
      complete_valid_reg <= take && row_done;
    end
  end

  always @(posedge clk) begin
    if (take && row_done) begin
      complete_reg <= merged;
      complete_slot_reg <= slot_reg;
      complete_chroma_reg <= chroma_reg;
      complete_k_reg <= beat_k;
      complete_inside_reg <= inside_width;
      complete_end_reg <= column_done;
    end
  end

  // Replicate the last sample or CbCr pair past the picture width
  wire [5:0] luma_edge = complete_inside_reg[5:0] - 6'd1;
  wire [5:0] pair_edge = complete_inside_reg[5:0] - 6'd2;
  wire [SAMPLE_W-1:0] edge_luma = complete_reg[luma_edge*SAMPLE_W+:SAMPLE_W];
  wire [SAMPLE_W-1:0] edge_cb = complete_reg[pair_edge*SAMPLE_W+:SAMPLE_W];
  wire [SAMPLE_W-1:0] edge_cr = complete_reg[luma_edge*SAMPLE_W+:SAMPLE_W];
  reg [ROW_W-1:0] padded;
  always @(*) begin
    for (lane = 0; lane < 64; lane = lane + 1) begin
      if (lane < complete_inside_reg) begin
        padded[lane*SAMPLE_W+:SAMPLE_W] = complete_reg[lane*SAMPLE_W+:SAMPLE_W];
      end else if (!complete_chroma_reg) begin
        padded[lane*SAMPLE_W+:SAMPLE_W] = edge_luma;
      end else begin
        padded[lane*SAMPLE_W+:SAMPLE_W] = (lane % 2 == 0) ? edge_cb : edge_cr;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || aborting || pic_start) begin
      write_valid_reg <= 1'b0;
      write_end_reg   <= 1'b0;
    end else begin
      write_valid_reg <= complete_valid_reg;
      write_end_reg   <= complete_valid_reg && complete_end_reg;
    end
  end

  always @(posedge clk) begin
    if (complete_valid_reg) begin
      write_data_reg <= padded;
      write_slot_reg <= complete_slot_reg;
      write_chroma_reg <= complete_chroma_reg;
      write_k_reg <= complete_k_reg;
    end
  end

  // Sum four samples per decimated lane, and the two edge samples four times
  wire decimate = write_valid_reg && !write_chroma_reg && (write_k_reg >= 8'd3) && (write_k_reg <= 8'd162);
  reg [LANES*12-1:0] sums;
  always @(*) begin
    for (lane = 0; lane < 16; lane = lane + 1) begin
      sums[lane*12+:12] = {2'b00, write_data_reg[(4*lane)*SAMPLE_W+:SAMPLE_W]} +
          {2'b00, write_data_reg[(4*lane+1)*SAMPLE_W+:SAMPLE_W]} +
          {2'b00, write_data_reg[(4*lane+2)*SAMPLE_W+:SAMPLE_W]} +
          {2'b00, write_data_reg[(4*lane+3)*SAMPLE_W+:SAMPLE_W]};
    end
    sums[16*12+:12] = {write_data_reg[0+:SAMPLE_W], 2'b00};
    sums[17*12+:12] = {write_data_reg[63*SAMPLE_W+:SAMPLE_W], 2'b00};
  end

  always @(posedge clk) begin
    if (!rst_n || aborting || pic_start) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= decimate;
    end
  end

  always @(posedge clk) begin
    if (decimate) begin
      sum_reg <= sums;
      sum_slot_reg <= write_slot_reg;
      sum_k_reg <= write_k_reg - 8'd3;
    end
  end

  // Accumulate four rows and round
  reg [LANES*SUM_W-1:0] totals;
  reg [LANES*SAMPLE_W-1:0] rounded;
  reg [SUM_W-1:0] rounding;
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      totals[lane*SUM_W+:SUM_W] = ((sum_k_reg[1:0] == 2'd0) ? {SUM_W{1'b0}} : accumulator_reg[lane*SUM_W+:SUM_W]) +
          {2'b00, sum_reg[lane*12+:12]};
      rounding = totals[lane*SUM_W+:SUM_W] + 14'd8;
      rounded[lane*SAMPLE_W+:SAMPLE_W] = rounding[SUM_W-1:4];
    end
  end

  wire unused_rounding = &{1'b0, rounding[3:0]};

  always @(posedge clk) begin
    if (sum_valid_reg) begin
      accumulator_reg <= totals;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || aborting || pic_start) begin
      dec_valid_reg <= 1'b0;
    end else begin
      dec_valid_reg <= sum_valid_reg && (sum_k_reg[1:0] == 2'd3);
    end
  end

  always @(posedge clk) begin
    if (sum_valid_reg) begin
      dec_slot_reg <= sum_slot_reg;
      dec_row_reg  <= sum_k_reg[7:2];
      dec_data_reg <= rounded;
    end
  end

  assign wr_en          = write_valid_reg;
  assign wr_slot        = write_slot_reg;
  assign wr_chroma      = write_chroma_reg;
  assign wr_k           = write_k_reg;
  assign wr_data        = write_data_reg;
  assign dec_wr_en      = dec_valid_reg;
  assign dec_wr_slot    = dec_slot_reg;
  assign dec_wr_row     = dec_row_reg;
  assign dec_wr_data    = dec_data_reg;
  assign column_arrived = write_end_reg;
  assign idle           = !complete_valid_reg && !write_valid_reg && !sum_valid_reg && !dec_valid_reg;

endmodule
