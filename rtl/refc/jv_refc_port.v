// Window read port

`include "jv_defs.vh"

module jv_refc_port #(
    parameter PORT  = 1,
    parameter LANES = 1
) (
    input wire clk,
    input wire rst_n,

    // Read request
    input wire                           rd_en,
    input wire                           rd_plane,
    input wire [      `JV_WIN_COL_W-1:0] rd_col,
    input wire [LANES*`JV_WIN_ROW_W-1:0] rd_row,

    // Granted CTU
    input wire [`JV_CTU_COL_W-1:0] ctu_col,
    input wire [              3:0] ctu_slot,
    input wire [`JV_CTU_COL_W-1:0] last_col,

    // Slot RAM access
    output wire                                          ram_en,
    output wire [                           LANES*6-1:0] ram_addr,
    output wire [                     `JV_WIN_SLOTS-1:0] ram_slots,
    input  wire [LANES*`JV_WIN_SLOTS*((PORT == 0) ? 180 : 640)-1:0] slot_data,

    output wire [LANES*`JV_WIN_DATA_W-1:0] rd_data
);

  localparam SAMPLE_W = `JV_SAMPLE_W;
  localparam POSITIONS = (PORT == 0) ? 5 : 3;
  localparam HALF = (PORT == 0) ? 2 : 1;
  localparam SLOT_W = (PORT == 0) ? 180 : 640;
  localparam POSITION_W = (PORT == 0) ? 160 : 640;

  reg        [         POSITIONS*4-1:0] select_reg;
  reg        [           POSITIONS-1:0] left_reg;
  reg        [           POSITIONS-1:0] right_reg;
  reg                                   chroma_reg;
  reg                                   valid_reg;
  reg        [LANES*`JV_WIN_DATA_W-1:0] data_reg;

  // Map each column to its slot, a column outside the picture to the nearest one inside
  reg        [         POSITIONS*4-1:0] select;
  reg        [           POSITIONS-1:0] left;
  reg        [           POSITIONS-1:0] right;
  reg        [         `JV_WIN_SLOTS-1:0] slots;
  reg signed [                     8:0] column;
  reg signed [                     7:0] clamped;
  reg signed [                     7:0] slot;
  integer                               position;
  always @(*) begin
    slots = {`JV_WIN_SLOTS{1'b0}};
    for (position = 0; position < POSITIONS; position = position + 1) begin
      column = $signed({rd_col[`JV_WIN_COL_W-1], rd_col}) + position[8:0] - HALF[8:0];
      left[position] = column < 0;
      right[position] = column > $signed({3'b000, last_col});
      clamped = left[position] ? 8'sd0 : right[position] ? $signed({2'b00, last_col}) : column[7:0];
      slot = $signed({4'b0000, ctu_slot}) + clamped - $signed({2'b00, ctu_col});
      if (slot < 0) begin
        slot = slot + 8'sd12;
      end else if (slot > 8'sd11) begin
        slot = slot - 8'sd12;
      end
      select[position*4+:4] = slot[3:0];
      slots = slots | ({{(`JV_WIN_SLOTS - 1) {1'b0}}, 1'b1} << slot[3:0]);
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
      select_reg <= select;
      left_reg   <= left;
      right_reg  <= right;
      chroma_reg <= rd_plane && (PORT != 0);
    end
  end

  // Pick each column and replicate the edge sample outside the picture
  reg [LANES*`JV_WIN_DATA_W-1:0] data;
  reg [SLOT_W-1:0] raw;
  integer lane;
  integer base;
  integer sample;
  integer slot_index;
  always @(*) begin
    data = {LANES * `JV_WIN_DATA_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      base = lane * `JV_WIN_DATA_W;
      for (position = 0; position < POSITIONS; position = position + 1) begin
        // Select the slot as a whole word, to avoid a shifter over the twelve slots
        raw = {SLOT_W{1'b0}};
        for (slot_index = 0; slot_index < `JV_WIN_SLOTS; slot_index = slot_index + 1) begin
          if (select_reg[position*4+:4] == slot_index[3:0]) begin
            raw = slot_data[(lane*`JV_WIN_SLOTS+slot_index)*SLOT_W+:SLOT_W];
          end
        end
        for (sample = 0; sample < POSITION_W / SAMPLE_W; sample = sample + 1) begin
          if (PORT == 0) begin
            data[base+(position*16+sample)*SAMPLE_W+:SAMPLE_W] = left_reg[position] ? raw[16*SAMPLE_W+:SAMPLE_W] :
                right_reg[position] ? raw[17*SAMPLE_W+:SAMPLE_W] : raw[sample*SAMPLE_W+:SAMPLE_W];
          end else if (left_reg[position]) begin
            data[base+(position*64+sample)*SAMPLE_W+:SAMPLE_W] = raw[((chroma_reg?sample%2 : 0))*SAMPLE_W+:SAMPLE_W];
          end else if (right_reg[position]) begin
            data[base+(position*64+sample)*SAMPLE_W+:SAMPLE_W] =
                raw[((chroma_reg?62+sample%2 : 63))*SAMPLE_W+:SAMPLE_W];
          end else begin
            data[base+(position*64+sample)*SAMPLE_W+:SAMPLE_W] = raw[sample*SAMPLE_W+:SAMPLE_W];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (valid_reg) begin
      data_reg <= data;
    end
  end

  // Address each lane's row, chroma rows above the luma
  genvar address_lane;
  generate
    for (address_lane = 0; address_lane < LANES; address_lane = address_lane + 1) begin : g_address
      wire [`JV_WIN_ROW_W-1:0] row = rd_row[address_lane*`JV_WIN_ROW_W+:`JV_WIN_ROW_W];
      assign ram_addr[address_lane*6+:6] = (PORT == 0) ? row[5:0] : (rd_plane ? 6'd42 : 6'd0) + row[7:2];
    end
  endgenerate

  assign ram_en    = rd_en;
  assign ram_slots = rd_en ? slots : {`JV_WIN_SLOTS{1'b0}};
  assign rd_data   = data_reg;

endmodule
