// Odd-part matrix-vector block
module jv_xfm_r #(
    parameter POINTS = 16,
    parameter W_IN   = 20,
    parameter W_MUL  = 23,
    parameter W_OUT  = 28
) (
    input  wire                    clk,
    input  wire [ POINTS*W_IN-1:0] x,
    input  wire [POINTS*W_MUL-1:0] x3,
    input  wire [POINTS*W_MUL-1:0] x5,
    input  wire [POINTS*W_MUL-1:0] x9,
    output wire [POINTS*W_OUT-1:0] y
);

  localparam LEVELS = $clog2(POINTS);
  localparam CONSTANTS = (POINTS == 16) ? 15 : POINTS;
  localparam NODES = POINTS - 1;

  // First column of the 32-point DCT matrix, T32[angle][0]
  function integer cosine(input integer angle);
    begin
      case (angle)
        1, 2, 3: cosine = 90;
        4: cosine = 89;
        5: cosine = 88;
        6: cosine = 87;
        7: cosine = 85;
        8: cosine = 83;
        9: cosine = 82;
        10: cosine = 80;
        11: cosine = 78;
        12: cosine = 75;
        13: cosine = 73;
        14: cosine = 70;
        15: cosine = 67;
        16: cosine = 64;
        17: cosine = 61;
        18: cosine = 57;
        19: cosine = 54;
        20: cosine = 50;
        21: cosine = 46;
        22: cosine = 43;
        23: cosine = 38;
        24: cosine = 36;
        25: cosine = 31;
        26: cosine = 25;
        27: cosine = 22;
        28: cosine = 18;
        29: cosine = 13;
        30: cosine = 9;
        31: cosine = 4;
        default: cosine = 0;
      endcase
    end
  endfunction

  // R[n][i] = T_2K[2n + 1][i] = T32[(2n + 1) * 16 / K][i], folded onto the first column
  function integer coefficient(input integer n, input integer i);
    integer angle;
    begin
      angle = ((2 * n + 1) * (16 / POINTS) * (2 * i + 1)) % 128;
      if (angle > 64) angle = 128 - angle;
      if (angle <= 32) coefficient = cosine(angle);
      else coefficient = -cosine(64 - angle);
    end
  endfunction

  // Distinct magnitudes of the block, one shift-add product each
  function integer magnitude(input integer index);
    begin
      magnitude = 0;
      if (POINTS == 16) begin
        case (index)
          0: magnitude = 90;
          1: magnitude = 88;
          2: magnitude = 85;
          3: magnitude = 82;
          4: magnitude = 78;
          5: magnitude = 73;
          6: magnitude = 67;
          7: magnitude = 61;
          8: magnitude = 54;
          9: magnitude = 46;
          10: magnitude = 38;
          11: magnitude = 31;
          12: magnitude = 22;
          13: magnitude = 13;
          default: magnitude = 4;
        endcase
      end else if (POINTS == 8) begin
        case (index)
          0: magnitude = 90;
          1: magnitude = 87;
          2: magnitude = 80;
          3: magnitude = 70;
          4: magnitude = 57;
          5: magnitude = 43;
          6: magnitude = 25;
          default: magnitude = 9;
        endcase
      end else begin
        case (index)
          0: magnitude = 89;
          1: magnitude = 75;
          2: magnitude = 50;
          default: magnitude = 18;
        endcase
      end
    end
  endfunction

  function integer product_index(input integer n, input integer i);
    integer index;
    integer value;
    begin
      value = coefficient(n, i);
      if (value < 0) value = -value;
      product_index = 0;
      for (index = 0; index < CONSTANTS; index = index + 1) begin
        if (magnitude(index) == value) product_index = index;
      end
    end
  endfunction

  // A tree node is negative when every term below it is
  function negative(input integer n, input integer node);
    integer depth;
    integer span;
    integer first;
    integer i;
    begin
      depth = 0;
      while ((node >> (depth + 1)) != 0) depth = depth + 1;
      span = POINTS >> depth;
      first = node * span - POINTS;
      negative = 1;
      for (i = first; i < first + span; i = i + 1) begin
        if (coefficient(n, i) > 0) negative = 0;
      end
    end
  endfunction

  // Registers sit after the first adder level and, in the 16-point block, after the third
  function registered(input integer node);
    integer depth;
    begin
      depth = 0;
      while ((node >> (depth + 1)) != 0) depth = depth + 1;
      registered = (depth == LEVELS - 1) || (POINTS == 16 && depth == 1);
    end
  endfunction

  genvar i, j, n, node;

  // Multiply every input by every magnitude
  wire signed [W_OUT-1:0] products[0:POINTS*CONSTANTS-1];

  for (i = 0; i < POINTS; i = i + 1) begin : g_input
    wire signed [W_OUT-1:0] v1 = {{(W_OUT - W_IN) {x[i*W_IN+W_IN-1]}}, x[i*W_IN+:W_IN]};
    wire signed [W_OUT-1:0] v3 = {{(W_OUT - W_MUL) {x3[i*W_MUL+W_MUL-1]}}, x3[i*W_MUL+:W_MUL]};
    wire signed [W_OUT-1:0] v5 = {{(W_OUT - W_MUL) {x5[i*W_MUL+W_MUL-1]}}, x5[i*W_MUL+:W_MUL]};
    wire signed [W_OUT-1:0] v9 = {{(W_OUT - W_MUL) {x9[i*W_MUL+W_MUL-1]}}, x9[i*W_MUL+:W_MUL]};

    // The 8-point odd constants are built from 3x, 5x and 9x alone
    if (POINTS == 4) begin : g_no_single
      wire unused_ok = &{1'b0, v1};
    end

    for (j = 0; j < CONSTANTS; j = j + 1) begin : g_constant
      localparam M = magnitude(j);
      wire signed [W_OUT-1:0] p;

      if (M == 90) begin : g_90
        assign p = (v9 <<< 3) + (v9 <<< 1);
      end else if (M == 89) begin : g_89
        assign p = (v5 <<< 4) + v9;
      end else if (M == 88) begin : g_88
        assign p = (v5 <<< 4) + (v1 <<< 3);
      end else if (M == 87) begin : g_87
        assign p = (v3 <<< 5) - v9;
      end else if (M == 85) begin : g_85
        assign p = (v5 <<< 4) + v5;
      end else if (M == 82) begin : g_82
        assign p = (v5 <<< 4) + (v1 <<< 1);
      end else if (M == 80) begin : g_80
        assign p = v5 <<< 4;
      end else if (M == 78) begin : g_78
        assign p = (v5 <<< 4) - (v1 <<< 1);
      end else if (M == 75) begin : g_75
        assign p = (v9 <<< 3) + v3;
      end else if (M == 73) begin : g_73
        assign p = (v9 <<< 3) + v1;
      end else if (M == 70) begin : g_70
        assign p = (v9 <<< 3) - (v1 <<< 1);
      end else if (M == 67) begin : g_67
        assign p = (v1 <<< 6) + v3;
      end else if (M == 61) begin : g_61
        assign p = (v1 <<< 6) - v3;
      end else if (M == 57) begin : g_57
        assign p = (v3 <<< 4) + v9;
      end else if (M == 54) begin : g_54
        assign p = (v9 <<< 2) + (v9 <<< 1);
      end else if (M == 50) begin : g_50
        assign p = (v5 <<< 3) + (v5 <<< 1);
      end else if (M == 46) begin : g_46
        assign p = (v5 <<< 3) + (v3 <<< 1);
      end else if (M == 43) begin : g_43
        assign p = (v5 <<< 3) + v3;
      end else if (M == 38) begin : g_38
        assign p = (v5 <<< 3) - (v1 <<< 1);
      end else if (M == 31) begin : g_31
        assign p = (v1 <<< 5) - v1;
      end else if (M == 25) begin : g_25
        assign p = (v3 <<< 3) + v1;
      end else if (M == 22) begin : g_22
        assign p = (v5 <<< 2) + (v1 <<< 1);
      end else if (M == 18) begin : g_18
        assign p = v9 <<< 1;
      end else if (M == 13) begin : g_13
        assign p = (v5 <<< 1) + v3;
      end else if (M == 9) begin : g_9
        assign p = v9;
      end else begin : g_4
        assign p = v1 <<< 2;
      end

      assign products[i*CONSTANTS+j] = p;
    end
  end

  // Sum the terms of every output in a tree whose nodes add or subtract by sign
  wire signed [W_OUT-1:0] node_sum[0:POINTS*NODES-1];
  wire signed [W_OUT-1:0] node_out[0:POINTS*NODES-1];

  for (n = 0; n < POINTS; n = n + 1) begin : g_output
    for (node = 1; node < POINTS; node = node + 1) begin : g_node
      localparam LEFT = 2 * node;
      localparam RIGHT = 2 * node + 1;
      localparam LEFT_NEGATIVE = negative(n, LEFT);
      localparam RIGHT_NEGATIVE = negative(n, RIGHT);
      localparam INDEX = n * NODES + node - 1;
      wire signed [W_OUT-1:0] left;
      wire signed [W_OUT-1:0] right;

      if (LEFT >= POINTS) begin : g_leaves
        assign left  = products[(LEFT-POINTS)*CONSTANTS+product_index(n, LEFT-POINTS)];
        assign right = products[(RIGHT-POINTS)*CONSTANTS+product_index(n, RIGHT-POINTS)];
      end else begin : g_inner
        assign left  = node_out[n*NODES+LEFT-1];
        assign right = node_out[n*NODES+RIGHT-1];
      end

      if (LEFT_NEGATIVE == RIGHT_NEGATIVE) begin : g_add
        assign node_sum[INDEX] = left + right;
      end else if (LEFT_NEGATIVE) begin : g_left_sub
        assign node_sum[INDEX] = right - left;
      end else begin : g_right_sub
        assign node_sum[INDEX] = left - right;
      end

      // Keep each pipeline register in its own block, so synthesis never sees a memory
      if (registered(node)) begin : g_reg
        reg signed [W_OUT-1:0] sum_reg;

        always @(posedge clk) begin
          sum_reg <= node_sum[INDEX];
        end

        assign node_out[INDEX] = sum_reg;
      end else begin : g_comb
        assign node_out[INDEX] = node_sum[INDEX];
      end
    end

    assign y[n*W_OUT+:W_OUT] = node_sum[n*NODES];
  end

endmodule
