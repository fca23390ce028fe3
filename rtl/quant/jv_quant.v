// Quantization and dequantization
`include "jv_defs.vh"

module jv_quant #(
    parameter USER_W = 8
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_valid,
    input  wire [`JV_XFM_BEAT_W-1:0] s_coeff,
    input  wire [`JV_XFM_SIZE_W-1:0] s_size,
    input  wire                      s_last,
    input  wire [        USER_W-1:0] s_user,
    input  wire [      `JV_QP_W-1:0] s_qp,
    input  wire                      s_chroma,
    input  wire                      s_ten_bit,
    input  wire                      s_intra,
    output wire                      m_valid,
    output wire [`JV_XFM_BEAT_W-1:0] m_level,
    output wire [`JV_XFM_BEAT_W-1:0] m_dequant,
    output wire                      m_last,
    output wire [`JV_XFM_SIZE_W-1:0] m_size,
    output wire [        USER_W-1:0] m_user,
    output wire                      m_est_valid,
    output wire [  2*`JV_RATE_W-1:0] m_est_rate,
    output wire [  2*`JV_DIST_W-1:0] m_est_dist,
    output wire [               1:0] m_est_nonzero,
    output wire [        USER_W-1:0] m_est_user
);

  localparam LATENCY = 6;
  localparam LANES = `JV_XFM_LANES;
  localparam COEF_W = `JV_COEF_W;
  localparam BEAT_W = `JV_XFM_BEAT_W;
  localparam SIZE_W = `JV_XFM_SIZE_W;

  // Beat attributes that travel with the levels
  localparam ATTR_LAST = 0;
  localparam ATTR_SIZE = ATTR_LAST + 1;
  localparam ATTR_TEN_BIT = ATTR_SIZE + SIZE_W;
  localparam ATTR_USER = ATTR_TEN_BIT + 1;
  localparam ATTR_W = ATTR_USER + USER_W;

  wire [ATTR_W-1:0] s_attr;

  assign s_attr[ATTR_SIZE+:SIZE_W] = s_size;
  assign s_attr[ATTR_LAST] = s_last;
  assign s_attr[ATTR_TEN_BIT] = s_ten_bit;
  assign s_attr[ATTR_USER+:USER_W] = s_user;

  // Parameter units for both directions
  wire [14:0] forward_factor;
  wire [26:0] forward_offset_pos;
  wire [26:0] forward_offset_neg;
  wire [4:0] forward_shift;
  wire [14:0] inverse_factor;
  wire [26:0] inverse_offset;
  wire [26:0] unused_inverse_offset_neg;
  wire [4:0] inverse_shift;

  jv_quant_param u_forward_param (
      .s_qp        (s_qp),
      .s_chroma    (s_chroma),
      .s_ten_bit   (s_ten_bit),
      .s_size      (s_size),
      .s_intra     (s_intra),
      .s_inverse   (1'b0),
      .m_factor    (forward_factor),
      .m_offset_pos(forward_offset_pos),
      .m_offset_neg(forward_offset_neg),
      .m_shift     (forward_shift)
  );

  jv_quant_param u_inverse_param (
      .s_qp        (s_qp),
      .s_chroma    (s_chroma),
      .s_ten_bit   (s_ten_bit),
      .s_size      (s_size),
      .s_intra     (s_intra),
      .s_inverse   (1'b1),
      .m_factor    (inverse_factor),
      .m_offset_pos(inverse_offset),
      .m_offset_neg(unused_inverse_offset_neg),
      .m_shift     (inverse_shift)
  );

  // Input stage
  reg              in_valid_reg;
  reg [BEAT_W-1:0] in_coeff_reg;
  reg [ATTR_W-1:0] in_attr_reg;
  reg [      26:0] in_forward_offset_pos_reg;
  reg [      26:0] in_forward_offset_neg_reg;
  reg [       4:0] in_forward_shift_reg;
  reg [      14:0] in_inverse_factor_reg;
  reg [      26:0] in_inverse_offset_reg;
  reg [       4:0] in_inverse_shift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      in_coeff_reg              <= s_coeff;
      in_attr_reg               <= s_attr;
      in_forward_offset_pos_reg <= forward_offset_pos;
      in_forward_offset_neg_reg <= forward_offset_neg;
      in_forward_shift_reg      <= forward_shift;
      in_inverse_factor_reg     <= inverse_factor;
      in_inverse_offset_reg     <= inverse_offset;
      in_inverse_shift_reg      <= inverse_shift;
    end
  end

  // Lane schedule. A beat quantizes in the multiply stage one cycle after it arrives. Its
  // dequantization takes the multiply stage as soon as the levels are back, or one cycle later
  // when the next beat quantizes in that cycle. Beats are at least two cycles apart, so the
  // wait is never longer.
  reg  quant_add_reg;
  reg  level_new_reg;
  reg  dequant_wait_reg;
  reg  dequant_add_reg;

  wire quant_mul = in_valid_reg;
  wire dequant_mul = dequant_wait_reg || (level_new_reg && !in_valid_reg);
  wire dequant_wait_next = level_new_reg && in_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      quant_add_reg    <= 1'b0;
      level_new_reg    <= 1'b0;
      dequant_wait_reg <= 1'b0;
      dequant_add_reg  <= 1'b0;
    end else begin
      quant_add_reg    <= quant_mul;
      level_new_reg    <= quant_add_reg;
      dequant_wait_reg <= dequant_wait_next;
      dequant_add_reg  <= dequant_mul;
    end
  end

  // Level hold, written by the quantize add stage
  reg  [BEAT_W-1:0] level_reg;
  reg  [BEAT_W-1:0] hold_coeff_reg;
  reg  [ATTR_W-1:0] hold_attr_reg;
  reg  [      14:0] hold_inverse_factor_reg;
  reg  [      26:0] hold_inverse_offset_reg;
  reg  [       4:0] hold_inverse_shift_reg;

  // Multiply operands, loaded one cycle ahead so that no select sits in front of the multipliers
  reg  [BEAT_W-1:0] operand_reg;
  reg  [      14:0] factor_reg;
  reg               operand_inverse_reg;
  wire [BEAT_W-1:0] lane_result;

  always @(posedge clk) begin
    if (s_valid) begin
      operand_reg         <= s_coeff;
      factor_reg          <= forward_factor;
      operand_inverse_reg <= 1'b0;
    end else if (quant_add_reg) begin
      operand_reg         <= lane_result;
      factor_reg          <= in_inverse_factor_reg;
      operand_inverse_reg <= 1'b1;
    end else if (dequant_wait_next) begin
      operand_reg         <= level_reg;
      factor_reg          <= hold_inverse_factor_reg;
      operand_inverse_reg <= 1'b1;
    end
  end

  // Stage-two parameters, shared by the lanes
  reg [26:0] add_offset_pos_reg;
  reg [26:0] add_offset_neg_reg;
  reg [ 4:0] add_shift_reg;

  always @(posedge clk) begin
    if (quant_mul) begin
      add_offset_pos_reg <= in_forward_offset_pos_reg;
      add_offset_neg_reg <= in_forward_offset_neg_reg;
      add_shift_reg      <= in_forward_shift_reg;
    end else if (dequant_mul) begin
      add_offset_pos_reg <= hold_inverse_offset_reg;
      add_offset_neg_reg <= hold_inverse_offset_reg;
      add_shift_reg      <= hold_inverse_shift_reg;
    end
  end

  // Lanes

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [COEF_W-1:0] result;
      wire signed [30:0] unused_product;

      jv_quant_lane u_lane (
          .clk         (clk),
          .s_inverse   (operand_inverse_reg),
          .s_value     (operand_reg[COEF_W*lane+:COEF_W]),
          .s_factor    (factor_reg),
          .a_offset_pos(add_offset_pos_reg),
          .a_offset_neg(add_offset_neg_reg),
          .a_shift     (add_shift_reg),
          .m_product   (unused_product),
          .m_result    (result)
      );

      assign lane_result[COEF_W*lane+:COEF_W] = result;
    end
  endgenerate

  // Capture the levels and what the dequantization needs
  always @(posedge clk) begin
    if (quant_add_reg) begin
      level_reg               <= lane_result;
      hold_coeff_reg          <= in_coeff_reg;
      hold_attr_reg           <= in_attr_reg;
      hold_inverse_factor_reg <= in_inverse_factor_reg;
      hold_inverse_offset_reg <= in_inverse_offset_reg;
      hold_inverse_shift_reg  <= in_inverse_shift_reg;
    end
  end

  // Carry the beat through the dequantize multiply
  reg [BEAT_W-1:0] copy_level_reg;
  reg [BEAT_W-1:0] copy_coeff_reg;
  reg [ATTR_W-1:0] copy_attr_reg;

  always @(posedge clk) begin
    if (dequant_mul) begin
      copy_level_reg <= operand_reg;
      copy_coeff_reg <= hold_coeff_reg;
      copy_attr_reg  <= hold_attr_reg;
    end
  end

  // Output registers. An early dequantization result waits here one extra cycle, and no later beat
  // reaches this stage before the output cycle, so both cases leave at the same latency.
  reg [BEAT_W-1:0] out_level_reg;
  reg [BEAT_W-1:0] out_dequant_reg;
  reg [BEAT_W-1:0] out_coeff_reg;
  reg [ATTR_W-1:ATTR_SIZE] out_attr_reg;
  reg out_last_reg;

  always @(posedge clk) begin
    if (dequant_add_reg) begin
      out_level_reg   <= copy_level_reg;
      out_dequant_reg <= lane_result;
      out_coeff_reg   <= copy_coeff_reg;
      out_attr_reg    <= copy_attr_reg[ATTR_W-1:ATTR_SIZE];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_last_reg <= 1'b0;
    end else if (dequant_add_reg) begin
      out_last_reg <= copy_attr_reg[ATTR_LAST];
    end
  end

  // Fixed output latency
  reg [LATENCY-4:0] valid_delay_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_delay_reg <= {(LATENCY - 3) {1'b0}};
    end else begin
      valid_delay_reg <= {valid_delay_reg[LATENCY-5:0], level_new_reg};
    end
  end

  assign m_valid   = valid_delay_reg[LATENCY-4];
  assign m_level   = out_level_reg;
  assign m_dequant = out_dequant_reg;
  assign m_size    = out_attr_reg[ATTR_SIZE+:SIZE_W];
  assign m_last    = out_last_reg;
  assign m_user    = out_attr_reg[ATTR_USER+:USER_W];

  // Rate and distortion estimates
  jv_quant_est #(
      .USER_W(USER_W)
  ) u_est (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (m_valid),
      .s_last   (m_last),
      .s_size   (m_size),
      .s_ten_bit(out_attr_reg[ATTR_TEN_BIT]),
      .s_user   (m_user),
      .s_level  (out_level_reg),
      .s_dequant(out_dequant_reg),
      .s_coeff  (out_coeff_reg),
      .m_valid  (m_est_valid),
      .m_rate   (m_est_rate),
      .m_dist   (m_est_dist),
      .m_nonzero(m_est_nonzero),
      .m_user   (m_est_user)
  );

endmodule
