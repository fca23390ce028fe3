// Unified 1D transform datapath
`include "jv_defs.vh"

module jv_xfm_core #(
    parameter TAG_W  = 1,
    parameter FLAG_W = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_valid,
    input  wire [`JV_XFM_BEAT_W-1:0] s_data,
    input  wire [`JV_XFM_SIZE_W-1:0] s_size,
    input  wire                      s_inverse,
    input  wire                      s_dst,
    input  wire [               3:0] s_shift,
    input  wire [         TAG_W-1:0] s_tag,
    output wire                      m_valid,
    output wire [`JV_XFM_BEAT_W-1:0] m_data,
    output wire [`JV_XFM_SIZE_W-1:0] m_size,
    output wire                      m_inverse,
    output wire                      m_dst,
    output wire [         TAG_W-1:0] m_tag
);

  localparam LANES = `JV_XFM_LANES;
  localparam W_IN = `JV_COEF_W;
  localparam W_S1 = W_IN + 2;
  localparam W_S2 = W_IN + 4;
  localparam W_MUL = W_IN + 7;
  localparam W_ACC = 28;
  localparam STAGES = 7;

  // Tell whether the butterfly of a lane group works on a vector of the block size
  function group_active(input [`JV_XFM_SIZE_W-1:0] size, input integer points, input integer group);
    begin
      case (size)
        `JV_XFM_SIZE_32: group_active = (points * group) % 32 == 0;
        `JV_XFM_SIZE_16: group_active = (points <= 16) && ((points * group) % 16 == 0);
        `JV_XFM_SIZE_8: group_active = (points <= 8) && ((points * group) % 8 == 0);
        default: group_active = (points <= 4) && ((points * group) % 4 == 0);
      endcase
    end
  endfunction

  genvar lane, group, stage;

  // Carry the control fields along
  reg                      valid_reg  [0:STAGES-1];
  reg [`JV_XFM_SIZE_W-1:0] size_reg   [0:STAGES-1];
  reg                      inverse_reg[0:STAGES-1];
  reg                      dst_reg    [0:STAGES-1];
  reg [               3:0] shift_reg  [0:STAGES-1];
  reg [    TAG_W-1:FLAG_W] tag_reg    [0:STAGES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg[0] <= 1'b0;
    end else begin
      valid_reg[0] <= s_valid;
    end
  end

  always @(posedge clk) begin
    size_reg[0] <= s_size;
    inverse_reg[0] <= s_inverse;
    dst_reg[0] <= s_dst;
    shift_reg[0] <= s_shift;
    tag_reg[0] <= s_tag[TAG_W-1:FLAG_W];
  end

  for (stage = 1; stage < STAGES; stage = stage + 1) begin : g_control
    always @(posedge clk) begin
      if (!rst_n) begin
        valid_reg[stage] <= 1'b0;
      end else begin
        valid_reg[stage] <= valid_reg[stage-1];
      end
    end

    always @(posedge clk) begin
      size_reg[stage] <= size_reg[stage-1];
      inverse_reg[stage] <= inverse_reg[stage-1];
      dst_reg[stage] <= dst_reg[stage-1];
      shift_reg[stage] <= shift_reg[stage-1];
      tag_reg[stage] <= tag_reg[stage-1];
    end
  end

  // Keep the low FLAG_W tag bits in reset flops and clear them in cycles without a beat, so that the flags on
  // m_tag are known from reset. They are therefore zero whenever m_valid is low.
  if (FLAG_W > 0) begin : g_flags
    reg [FLAG_W-1:0] flag_reg[0:STAGES-1];
    integer index;

    always @(posedge clk) begin
      if (!rst_n) begin
        for (index = 0; index < STAGES; index = index + 1) begin
          flag_reg[index] <= {FLAG_W{1'b0}};
        end
      end else begin
        flag_reg[0] <= s_valid ? s_tag[FLAG_W-1:0] : {FLAG_W{1'b0}};
        for (index = 1; index < STAGES; index = index + 1) begin
          flag_reg[index] <= flag_reg[index-1];
        end
      end
    end

    assign m_tag = {tag_reg[STAGES-1], flag_reg[STAGES-1]};
  end else begin : g_no_flags
    assign m_tag = tag_reg[STAGES-1];
  end

  // Register the input beat (stage 0)
  reg [LANES*W_IN-1:0] data_s0_reg;

  always @(posedge clk) begin
    data_s0_reg <= s_data;
  end

  // Split B32 and B16 forward, or put inverse coefficients on block lanes (stage 1)
  wire forward_0 = !inverse_reg[0];
  wire [LANES*(W_IN+1)-1:0] b32_out;
  wire [LANES*W_S1-1:0] b16_out;
  wire [LANES*W_IN-1:0] unit_order;
  wire [LANES*W_S1-1:0] unit_order_wide;

  jv_xfm_b #(
      .POINTS(32),
      .MERGE (0),
      .W_IN  (W_IN),
      .W_OUT (W_IN + 1)
  ) u_b32_split (
      .enable  (forward_0 && group_active(size_reg[0], 32, 0)),
      .in_data (data_s0_reg),
      .out_data(b32_out)
  );

  for (group = 0; group < 2; group = group + 1) begin : g_b16_split
    jv_xfm_b #(
        .POINTS(16),
        .MERGE (0),
        .W_IN  (W_IN + 1),
        .W_OUT (W_S1)
    ) u_b16 (
        .enable  (forward_0 && group_active(size_reg[0], 16, group)),
        .in_data (b32_out[group*16*(W_IN+1)+:16*(W_IN+1)]),
        .out_data(b16_out[group*16*W_S1+:16*W_S1])
    );
  end

  jv_xfm_p #(
      .W       (W_IN),
      .TO_UNITS(1)
  ) u_p_in (
      .size    (size_reg[0]),
      .dst     (dst_reg[0]),
      .in_data (data_s0_reg),
      .out_data(unit_order)
  );

  for (lane = 0; lane < LANES; lane = lane + 1) begin : g_unit_order
    assign unit_order_wide[lane*W_S1+:W_S1] = {
      {(W_S1 - W_IN) {unit_order[lane*W_IN+W_IN-1]}}, unit_order[lane*W_IN+:W_IN]
    };
  end

  reg [LANES*W_S1-1:0] data_s1_reg;

  always @(posedge clk) begin
    data_s1_reg <= forward_0 ? b16_out : unit_order_wide;
  end

  // Split B8 and B4 forward, and form 3x, 5x and 9x of every lane (stage 2)
  wire forward_1 = !inverse_reg[1];
  wire [LANES*(W_S1+1)-1:0] b8_out;
  wire [LANES*W_S2-1:0] b4_out;
  wire [LANES*W_MUL-1:0] times3;
  wire [LANES*W_MUL-1:0] times5;
  wire [LANES*W_MUL-1:0] times9;

  for (group = 0; group < 4; group = group + 1) begin : g_b8_split
    jv_xfm_b #(
        .POINTS(8),
        .MERGE (0),
        .W_IN  (W_S1),
        .W_OUT (W_S1 + 1)
    ) u_b8 (
        .enable  (forward_1 && group_active(size_reg[1], 8, group)),
        .in_data (data_s1_reg[group*8*W_S1+:8*W_S1]),
        .out_data(b8_out[group*8*(W_S1+1)+:8*(W_S1+1)])
    );
  end

  for (group = 0; group < 8; group = group + 1) begin : g_b4_split
    jv_xfm_b #(
        .POINTS(4),
        .MERGE (0),
        .W_IN  (W_S1 + 1),
        .W_OUT (W_S2)
    ) u_b4 (
        .enable  (forward_1 && !dst_reg[1] && group_active(size_reg[1], 4, group)),
        .in_data (b8_out[group*4*(W_S1+1)+:4*(W_S1+1)]),
        .out_data(b4_out[group*4*W_S2+:4*W_S2])
    );
  end

  for (lane = 0; lane < LANES; lane = lane + 1) begin : g_times
    wire signed [W_MUL-1:0] value = {{(W_MUL - W_S1 - 1) {b8_out[lane*(W_S1+1)+W_S1]}}, b8_out[lane*(W_S1+1)+:W_S1+1]};
    assign times3[lane*W_MUL+:W_MUL] = (value <<< 1) + value;
    assign times5[lane*W_MUL+:W_MUL] = (value <<< 2) + value;
    assign times9[lane*W_MUL+:W_MUL] = (value <<< 3) + value;
  end

  reg [ LANES*W_S2-1:0] data_s2_reg;
  reg [LANES*W_MUL-1:0] times3_s2_reg;
  reg [LANES*W_MUL-1:0] times5_s2_reg;
  reg [LANES*W_MUL-1:0] times9_s2_reg;

  always @(posedge clk) begin
    data_s2_reg   <= b4_out;
    times3_s2_reg <= times3;
    times5_s2_reg <= times5;
    times9_s2_reg <= times9;
  end

  // Add the inverse rounding offset, divided by 64, to the A outputs
  reg [5:0] round_a;

  always @* begin
    round_a = 6'd0;
    if (inverse_reg[2] && !dst_reg[2]) begin
      case (shift_reg[2])
        4'd7: round_a = 6'd1;
        4'd8: round_a = 6'd2;
        4'd9: round_a = 6'd4;
        4'd10: round_a = 6'd8;
        4'd11: round_a = 6'd16;
        4'd12: round_a = 6'd32;
        default: round_a = 6'd0;
      endcase
    end
  end

  // Multiply in the A, R and DST blocks (stages 3 and 4)
  wire [LANES*W_ACC-1:0] a_out;
  wire [LANES*W_ACC-1:0] r2_out;
  wire [LANES*W_ACC-1:0] r4_out;
  wire [LANES*W_ACC-1:0] r8_out;
  wire [16*W_ACC-1:0] r16_out;
  wire [LANES*W_ACC-1:0] dst_out;

  for (group = 0; group < 8; group = group + 1) begin : g_four
    jv_xfm_a #(
        .W_IN (W_S2),
        .W_OUT(W_ACC)
    ) u_a (
        .clk  (clk),
        .x0   (data_s2_reg[(4*group)*W_S2+:W_S2]),
        .x1   (data_s2_reg[(4*group+1)*W_S2+:W_S2]),
        .round(round_a),
        .y0   (a_out[(4*group)*W_ACC+:W_ACC]),
        .y1   (a_out[(4*group+1)*W_ACC+:W_ACC])
    );

    jv_xfm_r2 #(
        .W_IN (W_S2),
        .W_OUT(W_ACC)
    ) u_r2 (
        .clk(clk),
        .x0 (data_s2_reg[(4*group+2)*W_S2+:W_S2]),
        .x1 (data_s2_reg[(4*group+3)*W_S2+:W_S2]),
        .y0 (r2_out[(4*group+2)*W_ACC+:W_ACC]),
        .y1 (r2_out[(4*group+3)*W_ACC+:W_ACC])
    );

    jv_xfm_dst #(
        .W_IN (W_S2),
        .W_MUL(W_MUL),
        .W_OUT(W_ACC)
    ) u_dst (
        .clk(clk),
        .x  (data_s2_reg[4*group*W_S2+:4*W_S2]),
        .x3 (times3_s2_reg[4*group*W_MUL+:4*W_MUL]),
        .x5 (times5_s2_reg[4*group*W_MUL+:4*W_MUL]),
        .x9 (times9_s2_reg[4*group*W_MUL+:4*W_MUL]),
        .y  (dst_out[4*group*W_ACC+:4*W_ACC])
    );

    assign a_out[(4*group+2)*W_ACC+:2*W_ACC] = {2 * W_ACC{1'b0}};
    assign r2_out[(4*group)*W_ACC+:2*W_ACC]  = {2 * W_ACC{1'b0}};
  end

  for (group = 0; group < 4; group = group + 1) begin : g_eight
    jv_xfm_r #(
        .POINTS(4),
        .W_IN  (W_S2),
        .W_MUL (W_MUL),
        .W_OUT (W_ACC)
    ) u_r4 (
        .clk(clk),
        .x  (data_s2_reg[(8*group+4)*W_S2+:4*W_S2]),
        .x3 (times3_s2_reg[(8*group+4)*W_MUL+:4*W_MUL]),
        .x5 (times5_s2_reg[(8*group+4)*W_MUL+:4*W_MUL]),
        .x9 (times9_s2_reg[(8*group+4)*W_MUL+:4*W_MUL]),
        .y  (r4_out[(8*group+4)*W_ACC+:4*W_ACC])
    );

    assign r4_out[8*group*W_ACC+:4*W_ACC] = {4 * W_ACC{1'b0}};
  end

  for (group = 0; group < 2; group = group + 1) begin : g_sixteen
    jv_xfm_r #(
        .POINTS(8),
        .W_IN  (W_S2),
        .W_MUL (W_MUL),
        .W_OUT (W_ACC)
    ) u_r8 (
        .clk(clk),
        .x  (data_s2_reg[(16*group+8)*W_S2+:8*W_S2]),
        .x3 (times3_s2_reg[(16*group+8)*W_MUL+:8*W_MUL]),
        .x5 (times5_s2_reg[(16*group+8)*W_MUL+:8*W_MUL]),
        .x9 (times9_s2_reg[(16*group+8)*W_MUL+:8*W_MUL]),
        .y  (r8_out[(16*group+8)*W_ACC+:8*W_ACC])
    );

    assign r8_out[16*group*W_ACC+:8*W_ACC] = {8 * W_ACC{1'b0}};
  end

  jv_xfm_r #(
      .POINTS(16),
      .W_IN  (W_S2),
      .W_MUL (W_MUL),
      .W_OUT (W_ACC)
  ) u_r16 (
      .clk(clk),
      .x  (data_s2_reg[16*W_S2+:16*W_S2]),
      .x3 (times3_s2_reg[16*W_MUL+:16*W_MUL]),
      .x5 (times5_s2_reg[16*W_MUL+:16*W_MUL]),
      .x9 (times9_s2_reg[16*W_MUL+:16*W_MUL]),
      .y  (r16_out)
  );

  // Collect every lane from the block that owns it at this size, and merge B4 (stage 4)
  wire [LANES*W_ACC-1:0] four_point;
  wire [LANES*W_ACC-1:0] b4_merge_out;
  wire [LANES*W_ACC-1:0] stage4_data;

  for (lane = 0; lane < LANES; lane = lane + 1) begin : g_four_point
    assign four_point[lane*W_ACC+:W_ACC] = (lane % 4 >= 2) ? r2_out[lane*W_ACC+:W_ACC] : a_out[lane*W_ACC+:W_ACC];
  end

  // The merge reads the A and R2 outputs directly, so no path chains an R tree into it
  for (group = 0; group < 8; group = group + 1) begin : g_b4_merge
    jv_xfm_b #(
        .POINTS(4),
        .MERGE (1),
        .W_IN  (W_ACC),
        .W_OUT (W_ACC)
    ) u_b4 (
        .enable  (1'b1),
        .in_data (four_point[group*4*W_ACC+:4*W_ACC]),
        .out_data(b4_merge_out[group*4*W_ACC+:4*W_ACC])
    );
  end

  for (lane = 0; lane < LANES; lane = lane + 1) begin : g_collect
    localparam GROUP = lane / 4;
    wire [W_ACC-1:0] from_4 = four_point[lane*W_ACC+:W_ACC];
    wire [W_ACC-1:0] from_8 = (lane % 8 >= 4) ? r4_out[lane*W_ACC+:W_ACC] : from_4;
    wire [W_ACC-1:0] from_16 = (lane % 16 >= 8) ? r8_out[lane*W_ACC+:W_ACC] : from_8;
    wire merge = inverse_reg[3] && !dst_reg[3] && group_active(size_reg[3], 4, GROUP);
    reg [W_ACC-1:0] collected;

    // The 32-point R16 lanes are filled one stage later
    always @* begin
      if (dst_reg[3]) begin
        collected = dst_out[lane*W_ACC+:W_ACC];
      end else if (merge) begin
        collected = b4_merge_out[lane*W_ACC+:W_ACC];
      end else begin
        case (size_reg[3])
          `JV_XFM_SIZE_4: collected = from_4;
          `JV_XFM_SIZE_8: collected = from_8;
          default: collected = from_16;
        endcase
      end
    end

    assign stage4_data[lane*W_ACC+:W_ACC] = collected;
  end

  reg [LANES*W_ACC-1:0] data_s4_reg;

  always @(posedge clk) begin
    data_s4_reg <= stage4_data;
  end

  // Merge B8 and B16 inverse, or put forward coefficients in natural order (stage 5)
  wire [LANES*W_ACC-1:0] full_units;
  wire [LANES*W_ACC-1:0] b8_merge_out;
  wire [LANES*W_ACC-1:0] b16_merge_out;
  wire [LANES*W_ACC-1:0] merged;
  wire [LANES*W_ACC-1:0] natural_order;
  wire size_32_4 = (size_reg[4] == `JV_XFM_SIZE_32);
  wire merge_4 = inverse_reg[4] && !dst_reg[4];

  // Join the R16 outputs
  assign full_units[0+:16*W_ACC] = data_s4_reg[0+:16*W_ACC];
  assign full_units[16*W_ACC+:16*W_ACC] = size_32_4 ? r16_out : data_s4_reg[16*W_ACC+:16*W_ACC];

  for (group = 0; group < 4; group = group + 1) begin : g_b8_merge
    jv_xfm_b #(
        .POINTS(8),
        .MERGE (1),
        .W_IN  (W_ACC),
        .W_OUT (W_ACC)
    ) u_b8 (
        .enable  (group_active(size_reg[4], 8, group)),
        .in_data (data_s4_reg[group*8*W_ACC+:8*W_ACC]),
        .out_data(b8_merge_out[group*8*W_ACC+:8*W_ACC])
    );
  end

  for (group = 0; group < 2; group = group + 1) begin : g_b16_merge
    jv_xfm_b #(
        .POINTS(16),
        .MERGE (1),
        .W_IN  (W_ACC),
        .W_OUT (W_ACC)
    ) u_b16 (
        .enable  (group_active(size_reg[4], 16, group)),
        .in_data (b8_merge_out[group*16*W_ACC+:16*W_ACC]),
        .out_data(b16_merge_out[group*16*W_ACC+:16*W_ACC])
    );
  end

  assign merged[0+:16*W_ACC] = b16_merge_out[0+:16*W_ACC];
  assign merged[16*W_ACC+:16*W_ACC] = size_32_4 ? r16_out : b16_merge_out[16*W_ACC+:16*W_ACC];

  jv_xfm_p #(
      .W       (W_ACC),
      .TO_UNITS(0)
  ) u_p_out (
      .size    (size_reg[4]),
      .dst     (dst_reg[4]),
      .in_data (full_units),
      .out_data(natural_order)
  );

  reg [LANES*W_ACC-1:0] data_s5_reg;

  always @(posedge clk) begin
    if (merge_4) begin
      data_s5_reg <= merged;
    end else if (dst_reg[4] && !inverse_reg[4]) begin
      data_s5_reg <= full_units;
    end else begin
      data_s5_reg <= natural_order;
    end
  end

  // Merge B32 inverse or add the rounding offset, then shift and clip (stage 6)
  wire merge_5 = inverse_reg[5] && !dst_reg[5];
  wire [LANES*W_ACC-1:0] b32_merge_out;
  wire signed [W_ACC-1:0] round_offset = {{(W_ACC - 1) {1'b0}}, 1'b1} <<< (shift_reg[5] - 4'd1);

  jv_xfm_b #(
      .POINTS(32),
      .MERGE (1),
      .W_IN  (W_ACC),
      .W_OUT (W_ACC)
  ) u_b32_merge (
      .enable  (merge_5 && group_active(size_reg[5], 32, 0)),
      .in_data (data_s5_reg),
      .out_data(b32_merge_out)
  );

  wire [LANES*W_IN-1:0] clipped;

  for (lane = 0; lane < LANES; lane = lane + 1) begin : g_clip
    wire signed [W_ACC-1:0] rounded = data_s5_reg[lane*W_ACC+:W_ACC] + round_offset;
    wire signed [W_ACC-1:0] value = merge_5 ? b32_merge_out[lane*W_ACC+:W_ACC] : rounded;
    wire signed [W_ACC-1:0] shifted = value >>> shift_reg[5];
    wire too_high = !shifted[W_ACC-1] && (shifted[W_ACC-2:W_IN-1] != {(W_ACC - W_IN) {1'b0}});
    wire too_low = shifted[W_ACC-1] && (shifted[W_ACC-2:W_IN-1] != {(W_ACC - W_IN) {1'b1}});

    assign clipped[lane*W_IN+:W_IN] = too_high ? {1'b0, {(W_IN - 1) {1'b1}}} :
                                      too_low ? {1'b1, {(W_IN - 1) {1'b0}}} : shifted[W_IN-1:0];
  end

  reg [LANES*W_IN-1:0] data_s6_reg;

  always @(posedge clk) begin
    data_s6_reg <= clipped;
  end

  assign m_valid = valid_reg[STAGES-1];
  assign m_data = data_s6_reg;
  assign m_size = size_reg[STAGES-1];
  assign m_inverse = inverse_reg[STAGES-1];
  assign m_dst = dst_reg[STAGES-1];

endmodule
