// Window word reader

`include "jv_defs.vh"

module jv_refc_read #(
    parameter LANE = 0
) (
    input wire clk,
    input wire rst_n,

    // Read request: middle column of a port read, or first sample of a lane read
    input wire                         rd_en,
    input wire                         rd_plane,
    input wire [    `JV_WIN_COL_W-1:0] rd_col,
    input wire [  `JV_WIN_LANE_X_W-1:0] rd_x,
    input wire [   `JV_WIN_WORD_W-1:0] rd_word,

    // Granted CTU
    input wire [`JV_CTU_COL_W-1:0] ctu_col,
    input wire [              3:0] ctu_slot,
    input wire [`JV_CTU_COL_W-1:0] last_col,

    // Store access
    output wire                                        ram_en,
    output wire                                        ram_chroma,
    output wire [                  `JV_WIN_WORD_W-1:0] ram_word,
    output wire [                                 2:0] ram_groups,
    output wire [                                 5:0] ram_subs,
    input  wire [`JV_WIN_GROUPS*`JV_WIN_PAIR_W-1:0] group_data,

    output wire [(LANE ? `JV_WIN_LANE_DATA_W : `JV_WIN_PAIR_DATA_W)-1:0] rd_data
);

  localparam SAMPLE_W = `JV_SAMPLE_W;
  localparam PW = `JV_WIN_PAIR_W;
  localparam ROW_W = 64 * SAMPLE_W;
  localparam OUT_ROW_W = LANE ? 72 * SAMPLE_W : 3 * ROW_W;
  localparam OUT_W = 2 * OUT_ROW_W;

  reg  [      3*2-1:0] group_reg;
  reg  [        3-1:0] left_reg;
  reg  [        3-1:0] right_reg;
  reg                  chroma_reg;
  reg  [          5:0] offset_reg;
  reg                  valid_reg;
  reg  [    OUT_W-1:0] data_reg;

  // Find the first column of the read
  wire signed [8:0] lane_first = $signed({3'b000, ctu_col}) + $signed({{5{rd_x[`JV_WIN_LANE_X_W-1]}}, rd_x[9:6]});
  wire signed [8:0] port_first = $signed({rd_col[`JV_WIN_COL_W-1], rd_col}) - 9'sd1;
  wire signed [8:0] first = LANE ? lane_first : port_first;
  wire        [5:0] offset = LANE ? rd_x[5:0] : 6'd0;

  // Map each column to its slot, a column outside the picture to the nearest one inside
  reg        [3*2-1:0] group;
  reg        [  3-1:0] left;
  reg        [  3-1:0] right;
  reg        [    2:0] groups;
  reg        [    5:0] subs;
  reg                  needed;
  reg signed [    8:0] column;
  reg signed [    8:0] clamped;
  reg signed [    8:0] slot;
  integer              position;
  always @(*) begin
    groups = 3'd0;
    subs   = 6'd0;
    for (position = 0; position < 3; position = position + 1) begin
      column = first + position[8:0];
      left[position] = column < 0;
      right[position] = column > $signed({3'b000, last_col});
      clamped = left[position] ? 9'sd0 : right[position] ? $signed({3'b000, last_col}) : column;
      slot = $signed({5'b00000, ctu_slot}) + clamped - $signed({3'b000, ctu_col});
      if (slot < 0) begin
        slot = slot + 9'sd12;
      end else if (slot > 9'sd11) begin
        slot = slot - 9'sd12;
      end

      // A lane read reaches its third column only from sample 57 of the first
      needed = (position < 2) || !LANE || (offset >= 6'd57);
      group[position*2+:2] = (slot == 9'sd0 || slot == 9'sd3 || slot == 9'sd6 || slot == 9'sd9) ? 2'd0 :
          (slot == 9'sd1 || slot == 9'sd4 || slot == 9'sd7 || slot == 9'sd10) ? 2'd1 : 2'd2;
      if (needed) begin
        groups[group[position*2+:2]] = 1'b1;
        subs[group[position*2+:2]*2+:2] = (slot < 9'sd3) ? 2'd0 : (slot < 9'sd6) ? 2'd1 : (slot < 9'sd9) ? 2'd2 : 2'd3;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= rd_en;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      group_reg  <= group;
      left_reg   <= left;
      right_reg  <= right;
      chroma_reg <= rd_plane;
      offset_reg <= offset;
    end
  end

  // Pick each column and replicate the edge sample outside the picture
  reg     [2*3*ROW_W-1:0] rows;
  reg     [       PW-1:0] raw;
  reg     [ SAMPLE_W-1:0] left_even;
  reg     [ SAMPLE_W-1:0] left_odd;
  reg     [ SAMPLE_W-1:0] right_even;
  reg     [ SAMPLE_W-1:0] right_odd;
  integer                 half;
  integer                 sample;
  always @(*) begin
    for (position = 0; position < 3; position = position + 1) begin
      case (group_reg[position*2+:2])
        2'd0: raw = group_data[0+:PW];
        2'd1: raw = group_data[PW+:PW];
        default: raw = group_data[2*PW+:PW];
      endcase
      for (half = 0; half < 2; half = half + 1) begin
        // Take the edge samples, as Cb and Cr pairs in chroma
        left_even  = raw[(half*64)*SAMPLE_W+:SAMPLE_W];
        left_odd   = chroma_reg ? raw[(half*64+1)*SAMPLE_W+:SAMPLE_W] : left_even;
        right_odd  = raw[(half*64+63)*SAMPLE_W+:SAMPLE_W];
        right_even = chroma_reg ? raw[(half*64+62)*SAMPLE_W+:SAMPLE_W] : right_odd;

        for (sample = 0; sample < 64; sample = sample + 1) begin
          if (left_reg[position]) begin
            rows[(half*192+position*64+sample)*SAMPLE_W+:SAMPLE_W] = (sample % 2 == 1) ? left_odd : left_even;
          end else if (right_reg[position]) begin
            rows[(half*192+position*64+sample)*SAMPLE_W+:SAMPLE_W] = (sample % 2 == 1) ? right_odd : right_even;
          end else begin
            rows[(half*192+position*64+sample)*SAMPLE_W+:SAMPLE_W] = raw[(half*64+sample)*SAMPLE_W+:SAMPLE_W];
          end
        end
      end
    end
  end

  // Cut the lane's 72 samples out of each row
  wire [OUT_W-1:0] data;
  generate
    if (LANE) begin : g_lane
      // Shift each row by one bit of the offset a stage, because a part-select at the offset would build a
      // shifter over every bit position of the three columns
      localparam CUT_W = (72 + 63) * SAMPLE_W;
      reg     [    CUT_W-1:0] cut;
      reg     [    OUT_W-1:0] lane_data;
      integer                 row_index;
      integer                 stage;
      always @(*) begin
        for (row_index = 0; row_index < 2; row_index = row_index + 1) begin
          cut = rows[row_index*3*ROW_W+:CUT_W];
          for (stage = 0; stage < 6; stage = stage + 1) begin
            if (offset_reg[stage]) begin
              cut = cut >> ((1 << stage) * SAMPLE_W);
            end
          end
          lane_data[row_index*OUT_ROW_W+:OUT_ROW_W] = cut[0+:OUT_ROW_W];
        end
      end
      assign data = lane_data;
    end else begin : g_port
      wire unused_offset = &{1'b0, offset_reg};
      assign data = rows;
    end
  endgenerate

  always @(posedge clk) begin
    if (valid_reg) begin
      data_reg <= data;
    end
  end

  wire unused_inputs = &{1'b0, LANE ? rd_col : 8'd0, LANE ? 10'd0 : rd_x};

  assign ram_en     = rd_en;
  assign ram_chroma = rd_plane;
  assign ram_word   = rd_word;
  assign ram_groups = rd_en ? groups : 3'd0;
  assign ram_subs   = subs;
  assign rd_data    = data_reg;

endmodule
