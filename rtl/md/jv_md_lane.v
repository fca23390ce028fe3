// One prediction and residual lane

module jv_md_lane #(
    parameter LANE = 0
) (
    input  wire         clk,

    // Stage 0: the half-beat being issued
    input  wire [5:0]   issue_mode,
    input  wire [1:0]   issue_size,
    input  wire         issue_luma,
    input  wire [5:0]   issue_half,

    // Stage 1: extended reference of the TU
    input  wire [969:0] ref_array,

    // Stage 2: TU values and the source sample
    input  wire [9:0]   dc_value,
    input  wire [9:0]   top_n,
    input  wire [9:0]   left_n,
    input  wire [9:0]   corner,
    input  wire [9:0]   source,
    input  wire         ten_bit,
    input  wire         inter,
    input  wire [9:0]   prediction,

    // Stage 5: residual, sign-extended to a transform lane
    output wire [15:0]  residual
);

  localparam [3:0] LANE_ID = LANE;

  localparam [2:0] OP_ANGULAR  = 3'd0;
  localparam [2:0] OP_BOUNDARY = 3'd1;
  localparam [2:0] OP_PLANAR   = 3'd2;
  localparam [2:0] OP_DC       = 3'd3;
  localparam [2:0] OP_DC_CORNER = 3'd4;
  localparam [2:0] OP_DC_ROW   = 3'd5;
  localparam [2:0] OP_DC_COLUMN = 3'd6;

  // intraPredAngle of modes 2 to 34
  function signed [6:0] angle(input [5:0] mode);
    begin
      case (mode)
        6'd2, 6'd34: angle = 7'sd32;
        6'd3, 6'd33: angle = 7'sd26;
        6'd4, 6'd32: angle = 7'sd21;
        6'd5, 6'd31: angle = 7'sd17;
        6'd6, 6'd30: angle = 7'sd13;
        6'd7, 6'd29: angle = 7'sd9;
        6'd8, 6'd28: angle = 7'sd5;
        6'd9, 6'd27: angle = 7'sd2;
        6'd11, 6'd25: angle = -7'sd2;
        6'd12, 6'd24: angle = -7'sd5;
        6'd13, 6'd23: angle = -7'sd9;
        6'd14, 6'd22: angle = -7'sd13;
        6'd15, 6'd21: angle = -7'sd17;
        6'd16, 6'd20: angle = -7'sd21;
        6'd17, 6'd19: angle = -7'sd26;
        6'd18: angle = -7'sd32;
        default: angle = 7'sd0;
      endcase
    end
  endfunction

  // Stage 0: sample position in the TU
  reg [4:0] x;
  reg [4:0] y;

  always @(*) begin
    case (issue_size)
      2'd3: begin
        y = issue_half[5:1];
        x = {issue_half[0], LANE_ID};
      end
      2'd2: begin
        y = {1'b0, issue_half[3:0]};
        x = {1'b0, LANE_ID};
      end
      2'd1: begin
        y = {2'b00, issue_half[1:0], LANE_ID[3]};
        x = {2'b00, LANE_ID[2:0]};
      end
      default: begin
        y = {3'b000, LANE_ID[3:2]};
        x = {3'b000, LANE_ID[1:0]};
      end
    endcase
  end

  // Angular position along the main reference: E index p + ((d + 1) * angle >> 5) + 1 + 32
  wire               vertical = (issue_mode >= 6'd18);
  wire [4:0]         along = vertical ? x : y;
  wire [4:0]         depth = vertical ? y : x;
  wire signed [6:0]  mode_angle = angle(issue_mode);
  wire signed [12:0] product = $signed({7'd0, depth} + 13'd1) * $signed({{6{mode_angle[6]}}, mode_angle});
  wire signed [7:0]  whole = product[12:5];
  wire [4:0]         fraction = product[4:0];
  wire signed [8:0]  index_a = $signed({4'd0, along}) + $signed({whole[7], whole}) + 9'sd33;
  wire [6:0]         angular_a = index_a[6:0];
  wire [6:0]         angular_b = (angular_a == 7'd96) ? 7'd96 : angular_a + 7'd1;
  wire [6:0]         side_index = 7'd31 - {2'b00, depth};

  wire edge_mode = (issue_mode == 6'd26) || (issue_mode == 6'd10);
  wire boundary  = issue_luma && (issue_size != 2'd3) && edge_mode && (along == 5'd0);
  wire edge_filter = issue_luma && (issue_size != 2'd3);

  reg [2:0] op;
  reg [6:0] index_a_sel;
  reg [6:0] index_b_sel;

  always @(*) begin
    if (issue_mode >= 6'd2) begin
      op          = boundary ? OP_BOUNDARY : OP_ANGULAR;
      index_a_sel = angular_a;
      index_b_sel = boundary ? side_index : angular_b;
    end else begin
      index_a_sel = {2'b00, x} + 7'd33;
      index_b_sel = 7'd31 - {2'b00, y};
      if (issue_mode == 6'd0) begin
        op = OP_PLANAR;
      end else if (!edge_filter) begin
        op = OP_DC;
      end else if (x == 5'd0 && y == 5'd0) begin
        op = OP_DC_CORNER;
      end else if (y == 5'd0) begin
        op = OP_DC_ROW;
      end else if (x == 5'd0) begin
        op = OP_DC_COLUMN;
      end else begin
        op = OP_DC;
      end
    end
  end

  reg [6:0] s1_index_a_reg;
  reg [6:0] s1_index_b_reg;
  reg [4:0] s1_fraction_reg;
  reg [2:0] s1_op_reg;
  reg [4:0] s1_x_reg;
  reg [4:0] s1_y_reg;
  reg [1:0] s1_size_reg;

  always @(posedge clk) begin
    s1_index_a_reg  <= index_a_sel;
    s1_index_b_reg  <= index_b_sel;
    s1_fraction_reg <= fraction;
    s1_op_reg       <= op;
    s1_x_reg        <= x;
    s1_y_reg        <= y;
    s1_size_reg     <= issue_size;
  end

  // Stage 1: fetch the two reference samples
  reg [9:0] s2_a_reg;
  reg [9:0] s2_b_reg;
  reg [4:0] s2_fraction_reg;
  reg [2:0] s2_op_reg;
  reg [4:0] s2_x_reg;
  reg [4:0] s2_y_reg;
  reg [1:0] s2_size_reg;

  always @(posedge clk) begin
    s2_a_reg        <= ref_array[10*s1_index_a_reg+:10];
    s2_b_reg        <= ref_array[10*s1_index_b_reg+:10];
    s2_fraction_reg <= s1_fraction_reg;
    s2_op_reg       <= s1_op_reg;
    s2_x_reg        <= s1_x_reg;
    s2_y_reg        <= s1_y_reg;
    s2_size_reg     <= s1_size_reg;
  end

  // Stage 2: weights times samples, sum = w_a * a + w_b * b + w_t * top[N] + w_l * left[N] + bias
  wire [5:0] n_last = (6'd4 << s2_size_reg) - 6'd1;
  reg  [5:0] weight_a;
  reg  [5:0] weight_b;
  reg  [5:0] weight_top;
  reg  [5:0] weight_left;
  reg  [11:0] bias;
  reg  [2:0] shift;

  always @(*) begin
    weight_a    = 6'd0;
    weight_b    = 6'd0;
    weight_top  = 6'd0;
    weight_left = 6'd0;
    bias        = 12'd0;
    shift       = 3'd0;
    case (s2_op_reg)
      OP_ANGULAR: begin
        weight_a = 6'd32 - {1'b0, s2_fraction_reg};
        weight_b = {1'b0, s2_fraction_reg};
        bias     = 12'd16;
        shift    = 3'd5;
      end
      OP_PLANAR: begin
        weight_a    = n_last - {1'b0, s2_y_reg};
        weight_b    = n_last - {1'b0, s2_x_reg};
        weight_top  = {1'b0, s2_x_reg} + 6'd1;
        weight_left = {1'b0, s2_y_reg} + 6'd1;
        bias        = {6'd0, n_last} + 12'd1;
        shift       = {1'b0, s2_size_reg} + 3'd3;
      end
      OP_DC_CORNER: begin
        weight_a = 6'd1;
        weight_b = 6'd1;
        bias     = {1'b0, dc_value, 1'b0} + 12'd2;
        shift    = 3'd2;
      end
      OP_DC_ROW: begin
        weight_a = 6'd1;
        bias     = {2'b00, dc_value} + {1'b0, dc_value, 1'b0} + 12'd2;
        shift    = 3'd2;
      end
      OP_DC_COLUMN: begin
        weight_b = 6'd1;
        bias     = {2'b00, dc_value} + {1'b0, dc_value, 1'b0} + 12'd2;
        shift    = 3'd2;
      end
      default: begin
        bias = {2'b00, dc_value};
      end
    endcase
  end

  // Vertical and horizontal edge: top[0] + ((left[y] - corner) >> 1), or the transpose
  wire signed [11:0] edge_delta = $signed({2'b00, s2_b_reg}) - $signed({2'b00, corner});
  wire signed [11:0] edge_value = $signed({2'b00, s2_a_reg}) + (edge_delta >>> 1);

  reg [15:0] s3_term_a_reg;
  reg [15:0] s3_term_b_reg;
  reg [15:0] s3_term_top_reg;
  reg [15:0] s3_term_left_reg;
  reg [11:0] s3_bias_reg;
  reg [2:0]  s3_shift_reg;
  reg        s3_boundary_reg;
  reg [11:0] s3_edge_reg;
  reg [9:0]  s3_source_reg;
  reg        s3_inter_reg;
  reg [9:0]  s3_copy_reg;
  reg        s3_ten_bit_reg;

  always @(posedge clk) begin
    s3_term_a_reg    <= {10'd0, weight_a} * {6'd0, s2_a_reg};
    s3_term_b_reg    <= {10'd0, weight_b} * {6'd0, s2_b_reg};
    s3_term_top_reg  <= {10'd0, weight_top} * {6'd0, top_n};
    s3_term_left_reg <= {10'd0, weight_left} * {6'd0, left_n};
    s3_bias_reg      <= bias;
    s3_shift_reg     <= shift;
    s3_boundary_reg  <= (s2_op_reg == OP_BOUNDARY);
    s3_edge_reg      <= edge_value;
    s3_source_reg    <= source;
    s3_inter_reg     <= inter;
    s3_copy_reg      <= prediction;
    s3_ten_bit_reg   <= ten_bit;
  end

  // Stage 3: sum, shift and clip of the edge samples
  wire [17:0] sum = {2'b00, s3_term_a_reg} + {2'b00, s3_term_b_reg} + {2'b00, s3_term_top_reg}
                    + {2'b00, s3_term_left_reg} + {6'd0, s3_bias_reg};
  wire [17:0] scaled = sum >> s3_shift_reg;
  wire [9:0]  maximum = s3_ten_bit_reg ? 10'd1023 : 10'd255;
  wire [9:0]  edge_clipped = s3_edge_reg[11] ? 10'd0 :
                             (s3_edge_reg[10:0] > {1'b0, maximum}) ? maximum : s3_edge_reg[9:0];

  reg [9:0] s4_prediction_reg;
  reg [9:0] s4_source_reg;

  always @(posedge clk) begin
    s4_prediction_reg <= s3_inter_reg ? s3_copy_reg : s3_boundary_reg ? edge_clipped : scaled[9:0];
    s4_source_reg     <= s3_source_reg;
  end

  // Stage 4: residual
  wire [10:0] difference = {1'b0, s4_source_reg} - {1'b0, s4_prediction_reg};

  reg [15:0] s5_residual_reg;

  always @(posedge clk) begin
    s5_residual_reg <= {{5{difference[10]}}, difference};
  end

  assign residual = s5_residual_reg;

  wire unused_ok = &{1'b0, scaled[17:10], index_a[8:7]};

endmodule
