// Merge and AMVP lists of one CU

`include "jv_defs.vh"

module jv_rec_mv_list (
    input  wire clk,
    input  wire rst_n,
    input  wire aborting,
    output wire busy,

    // Neighbors A1, B1, B0, A0 and B2, and the CU's vector
    input wire                   in_valid,
    input wire [            4:0] found,
    input wire [10*`JV_MV_W-1:0] neighbors,
    input wire [ 2*`JV_MV_W-1:0] vector,

    // Coding of the CU, one cycle after the input
    output wire                merge_hit,
    output wire [         1:0] merge_idx,
    output wire                mvp_flag,
    output wire [`JV_MV_W-1:0] mvd_x,
    output wire [`JV_MV_W-1:0] mvd_y
);

  localparam MV_W = `JV_MV_W;
  localparam PAIR_W = 2 * MV_W;
  localparam DIFF_W = MV_W + 1;

  localparam A1 = 0;
  localparam B1 = 1;
  localparam B0 = 2;
  localparam A0 = 3;
  localparam B2 = 4;

  wire [PAIR_W-1:0] mv_a1 = neighbors[A1*PAIR_W+:PAIR_W];
  wire [PAIR_W-1:0] mv_b1 = neighbors[B1*PAIR_W+:PAIR_W];
  wire [PAIR_W-1:0] mv_b0 = neighbors[B0*PAIR_W+:PAIR_W];
  wire [PAIR_W-1:0] mv_a0 = neighbors[A0*PAIR_W+:PAIR_W];
  wire [PAIR_W-1:0] mv_b2 = neighbors[B2*PAIR_W+:PAIR_W];

  // Prune the spatial candidates as clause 8.5.3.2.3 compares them. B2 is left out of the clause when the four
  // others are listed, but then it would be fifth in a list of three, so that test is not built.
  wire [4:0] listed;
  assign listed[A1] = found[A1];
  assign listed[B1] = found[B1] && !(found[A1] && mv_a1 == mv_b1);
  assign listed[B0] = found[B0] && !(found[B1] && mv_b1 == mv_b0);
  assign listed[A0] = found[A0] && !(found[A1] && mv_a1 == mv_a0);
  assign listed[B2] = found[B2] && !(found[A1] && mv_a1 == mv_b2) && !(found[B1] && mv_b1 == mv_b2);

  // Find the first list entry equal to the vector, zero candidates filling the list to three
  reg           hit;
  reg     [1:0] hit_index;
  reg     [2:0] filled;
  integer       k;

  always @(*) begin
    hit       = 1'b0;
    hit_index = 2'd0;
    filled    = 3'd0;
    for (k = 0; k < 5; k = k + 1) begin
      if (listed[k] && filled < 3'd3) begin
        if (!hit && neighbors[k*PAIR_W+:PAIR_W] == vector) begin
          hit       = 1'b1;
          hit_index = filled[1:0];
        end
        filled = filled + 3'd1;
      end
    end
    if (!hit && filled < 3'd3 && vector == {PAIR_W{1'b0}}) begin
      hit       = 1'b1;
      hit_index = filled[1:0];
    end
  end

  // Build the AMVP list of clause 8.5.3.2.6, where B takes the place of a missing A
  wire              a_found = found[A0] || found[A1];
  wire              b_found = found[B0] || found[B1] || found[B2];
  wire [PAIR_W-1:0] mv_a = found[A0] ? mv_a0 : mv_a1;
  wire [PAIR_W-1:0] mv_b = found[B0] ? mv_b0 : found[B1] ? mv_b1 : mv_b2;
  wire [PAIR_W-1:0] first = a_found ? mv_a : mv_b;
  wire [PAIR_W-1:0] predictor0 = (a_found || b_found) ? first : {PAIR_W{1'b0}};
  wire [PAIR_W-1:0] predictor1 = (a_found && b_found && mv_b != mv_a) ? mv_b : {PAIR_W{1'b0}};

  // Take the differences to both predictors
  function [DIFF_W-1:0] minus;
    input [MV_W-1:0] value;
    input [MV_W-1:0] base;
    begin
      minus = {value[MV_W-1], value} - {base[MV_W-1], base};
    end
  endfunction

  reg              valid_reg;
  reg              hit_reg;
  reg [       1:0] hit_index_reg;
  reg [DIFF_W-1:0] diff0_x_reg;
  reg [DIFF_W-1:0] diff0_y_reg;
  reg [DIFF_W-1:0] diff1_x_reg;
  reg [DIFF_W-1:0] diff1_y_reg;

  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= in_valid;
    end
    if (in_valid) begin
      hit_reg       <= hit;
      hit_index_reg <= hit_index;
      diff0_x_reg   <= minus(vector[MV_W-1:0], predictor0[MV_W-1:0]);
      diff0_y_reg   <= minus(vector[PAIR_W-1:MV_W], predictor0[PAIR_W-1:MV_W]);
      diff1_x_reg   <= minus(vector[MV_W-1:0], predictor1[MV_W-1:0]);
      diff1_y_reg   <= minus(vector[PAIR_W-1:MV_W], predictor1[PAIR_W-1:MV_W]);
    end
  end

  // Bins of one difference component, R_mvd of the encoding specification
  function [5:0] mvd_bits;
    input [DIFF_W-1:0] difference;
    reg     [DIFF_W-1:0] magnitude;
    reg     [       4:0] length;
    integer              bit_index;
    begin
      magnitude = difference[DIFF_W-1] ? -difference : difference;
      length    = 5'd0;
      for (bit_index = 1; bit_index < DIFF_W; bit_index = bit_index + 1) begin
        if (magnitude[bit_index]) begin
          length = bit_index[4:0];
        end
      end
      if (magnitude == {DIFF_W{1'b0}}) begin
        mvd_bits = 6'd1;
      end else if (magnitude == {{(DIFF_W - 1) {1'b0}}, 1'b1}) begin
        mvd_bits = 6'd3;
      end else begin
        mvd_bits = 6'd3 + {length, 1'b0};
      end
    end
  endfunction

  // Choose the predictor with fewer bins, ties to index 0
  wire [6:0] bits0 = {1'b0, mvd_bits(diff0_x_reg)} + {1'b0, mvd_bits(diff0_y_reg)};
  wire [6:0] bits1 = {1'b0, mvd_bits(diff1_x_reg)} + {1'b0, mvd_bits(diff1_y_reg)};
  wire       second = bits1 < bits0;

  assign busy      = valid_reg;
  assign merge_hit = hit_reg;
  assign merge_idx = hit_index_reg;
  assign mvp_flag  = second;
  assign mvd_x     = second ? diff1_x_reg[MV_W-1:0] : diff0_x_reg[MV_W-1:0];
  assign mvd_y     = second ? diff1_y_reg[MV_W-1:0] : diff0_y_reg[MV_W-1:0];

endmodule
