// Dedicated 4x4 reconstruction path
`include "jv_defs.vh"

module jv_x4 #(
    parameter USER_W = 8
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_valid,
    input  wire [16*`JV_SAMPLE_W-1:0] s_source,
    input  wire [16*`JV_SAMPLE_W-1:0] s_pred,
    input  wire                       s_dst,
    input  wire [       `JV_QP_W-1:0] s_qp,
    input  wire                       s_chroma,
    input  wire                       s_ten_bit,
    input  wire                       s_intra,
    input  wire                       s_no_residual,
    input  wire [         USER_W-1:0] s_user,
    output wire                       m_valid,
    output wire [  16*`JV_COEF_W-1:0] m_level,
    output wire [16*`JV_SAMPLE_W-1:0] m_recon,
    output wire [     `JV_RATE_W-1:0] m_rate,
    output wire [     `JV_DIST_W-1:0] m_dist,
    output wire                       m_nonzero,
    output wire [         USER_W-1:0] m_user
);

  localparam X4_LATENCY = 8;
  localparam SAMPLE_W = `JV_SAMPLE_W;
  localparam COEF_W = `JV_COEF_W;
  localparam QP_W = `JV_QP_W;
  localparam PIXELS_W = 16 * SAMPLE_W;
  localparam BLOCK_W = 16 * COEF_W;
  localparam RESIDUAL_W = SAMPLE_W + 1;
  localparam ROW_W = 20;
  localparam COLUMN_W = 25;
  localparam ERROR_W = COEF_W + 1;

  // Block attributes travel as {user, no_residual, intra, ten_bit, chroma, dst, qp}
  localparam ATTR_W = USER_W + QP_W + 5;
  localparam A_QP = 0;
  localparam A_DST = QP_W;
  localparam A_CHROMA = QP_W + 1;
  localparam A_TEN_BIT = QP_W + 2;
  localparam A_INTRA = QP_W + 3;
  localparam A_NO_RESIDUAL = QP_W + 4;
  localparam A_USER = QP_W + 5;

  function [COEF_W-1:0] clip16;
    input [COLUMN_W-1:0] value;
    begin
      if (value[COLUMN_W-1:COEF_W-1] != {(COLUMN_W - COEF_W + 1) {value[COLUMN_W-1]}}) begin
        clip16 = value[COLUMN_W-1] ? 16'h8000 : 16'h7fff;
      end else begin
        clip16 = value[COEF_W-1:0];
      end
    end
  endfunction

  // Valid and attribute pipeline
  reg [X4_LATENCY-1:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {X4_LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[X4_LATENCY-2:0], s_valid};
    end
  end

  reg [  ATTR_W*(X4_LATENCY-1)-1:0] attr_pipe_reg;
  reg [PIXELS_W*(X4_LATENCY-1)-1:0] pred_pipe_reg;
  reg [                 USER_W-1:0] user_reg;

  always @(posedge clk) begin
    attr_pipe_reg <= {
      attr_pipe_reg[ATTR_W*(X4_LATENCY-2)-1:0],
      s_user,
      s_no_residual,
      s_intra,
      s_ten_bit,
      s_chroma,
      s_dst,
      s_qp
    };
    pred_pipe_reg <= {pred_pipe_reg[PIXELS_W*(X4_LATENCY-2)-1:0], s_pred};
    user_reg <= attr_pipe_reg[ATTR_W*(X4_LATENCY-2)+A_USER+:USER_W];
  end

  // Attributes of the block in the registers of each stage
  wire [ATTR_W-1:0] attr1 = attr_pipe_reg[0+:ATTR_W];
  wire [ATTR_W-1:0] attr3 = attr_pipe_reg[2*ATTR_W+:ATTR_W];
  wire [ATTR_W-1:0] attr5 = attr_pipe_reg[4*ATTR_W+:ATTR_W];
  wire [ATTR_W-1:0] attr6 = attr_pipe_reg[5*ATTR_W+:ATTR_W];
  wire [ATTR_W-1:0] attr7 = attr_pipe_reg[6*ATTR_W+:ATTR_W];
  wire [PIXELS_W-1:0] pred7 = pred_pipe_reg[6*PIXELS_W+:PIXELS_W];

  // Stage 1: residual and forward row pass
  wire [16*ROW_W-1:0] row_sum;
  wire [ROW_W-1:0] row_round = s_ten_bit ? 20'd4 : 20'd1;

  genvar y;
  genvar x;
  generate
    for (y = 0; y < 4; y = y + 1) begin : g_row
      wire [4*RESIDUAL_W-1:0] residual;

      for (x = 0; x < 4; x = x + 1) begin : g_sample
        wire [SAMPLE_W-1:0] source = s_source[SAMPLE_W*(4*y+x)+:SAMPLE_W];
        wire [SAMPLE_W-1:0] pred = s_pred[SAMPLE_W*(4*y+x)+:SAMPLE_W];

        assign residual[RESIDUAL_W*x+:RESIDUAL_W] = {1'b0, source} - {1'b0, pred};
      end

      jv_x4_kernel #(
          .IN_W   (RESIDUAL_W),
          .OUT_W  (ROW_W),
          .INVERSE(0)
      ) u_kernel (
          .s_dst (s_dst),
          .s_x   (residual),
          .s_bias({4{row_round}}),
          .m_y   (row_sum[4*ROW_W*y+:4*ROW_W])
      );
    end
  endgenerate

  reg [16*ROW_W-1:0] row_sum_reg;

  always @(posedge clk) begin
    row_sum_reg <= row_sum;
  end

  // Stage 2: forward column pass
  wire stage2_ten_bit = attr1[A_TEN_BIT];
  wire [BLOCK_W-1:0] row_coeff;
  wire [16*COLUMN_W-1:0] column_sum;

  genvar u;
  generate
    for (u = 0; u < 16; u = u + 1) begin : g_row_coeff
      wire signed [ROW_W-1:0] sum = row_sum_reg[ROW_W*u+:ROW_W];
      wire signed [ROW_W-1:0] scaled = stage2_ten_bit ? (sum >>> 3) : (sum >>> 1);

      assign row_coeff[COEF_W*u+:COEF_W] = clip16({{(COLUMN_W - ROW_W) {scaled[ROW_W-1]}}, scaled});
    end

    for (u = 0; u < 4; u = u + 1) begin : g_column
      wire [  4*COEF_W-1:0] column;
      wire [4*COLUMN_W-1:0] sum;

      for (y = 0; y < 4; y = y + 1) begin : g_gather
        assign column[COEF_W*y+:COEF_W] = row_coeff[COEF_W*(4*y+u)+:COEF_W];
      end

      jv_x4_kernel #(
          .IN_W   (COEF_W),
          .OUT_W  (COLUMN_W),
          .INVERSE(0)
      ) u_kernel (
          .s_dst (attr1[A_DST]),
          .s_x   (column),
          .s_bias({4{25'd128}}),
          .m_y   (sum)
      );

      for (y = 0; y < 4; y = y + 1) begin : g_scatter
        assign column_sum[COLUMN_W*(4*y+u)+:COLUMN_W] = sum[COLUMN_W*y+:COLUMN_W];
      end
    end
  endgenerate

  // Forward parameters for stage 3
  wire [14:0] forward_factor;
  wire [26:0] forward_offset_pos;
  wire [26:0] forward_offset_neg;
  wire [ 4:0] forward_shift;

  jv_quant_param u_forward_param (
      .s_qp        (attr1[A_QP+:QP_W]),
      .s_chroma    (attr1[A_CHROMA]),
      .s_ten_bit   (attr1[A_TEN_BIT]),
      .s_size      (`JV_XFM_SIZE_4),
      .s_intra     (attr1[A_INTRA]),
      .s_inverse   (1'b0),
      .m_factor    (forward_factor),
      .m_offset_pos(forward_offset_pos),
      .m_offset_neg(forward_offset_neg),
      .m_shift     (forward_shift)
  );

  reg [16*COLUMN_W-1:0] column_sum_reg;
  reg [14:0] forward_factor_reg;
  reg [26:0] forward_offset_pos_reg;
  reg [26:0] forward_offset_neg_reg;
  reg [4:0] forward_shift_reg;

  always @(posedge clk) begin
    column_sum_reg         <= column_sum;
    forward_factor_reg     <= forward_factor;
    forward_offset_pos_reg <= forward_offset_pos;
    forward_offset_neg_reg <= forward_offset_neg;
    forward_shift_reg      <= forward_shift;
  end

  // Stage 3: coefficients and quantize multiply
  wire [BLOCK_W-1:0] coeff;
  wire [BLOCK_W-1:0] quant_result;
  wire [BLOCK_W-1:0] dequant_result;
  wire [16*31-1:0] dequant_product;

  reg [26:0] quant_offset_pos_reg;
  reg [26:0] quant_offset_neg_reg;
  reg [4:0] quant_shift_reg;

  always @(posedge clk) begin
    quant_offset_pos_reg <= forward_offset_pos_reg;
    quant_offset_neg_reg <= forward_offset_neg_reg;
    quant_shift_reg      <= forward_shift_reg;
  end

  generate
    for (u = 0; u < 16; u = u + 1) begin : g_quant
      wire [COLUMN_W-1:0] sum = column_sum_reg[COLUMN_W*u+:COLUMN_W];

      assign coeff[COEF_W*u+:COEF_W] = clip16({{8{sum[COLUMN_W-1]}}, sum[COLUMN_W-1:8]});

      wire signed [30:0] unused_product;

      jv_quant_lane u_lane (
          .clk         (clk),
          .s_inverse   (1'b0),
          .s_value     (coeff[COEF_W*u+:COEF_W]),
          .s_factor    (forward_factor_reg),
          .a_offset_pos(quant_offset_pos_reg),
          .a_offset_neg(quant_offset_neg_reg),
          .a_shift     (quant_shift_reg),
          .m_product   (unused_product),
          .m_result    (quant_result[COEF_W*u+:COEF_W])
      );
    end
  endgenerate

  reg [BLOCK_W-1:0] coeff3_reg;
  reg [BLOCK_W-1:0] coeff4_reg;
  reg [BLOCK_W-1:0] coeff5_reg;

  always @(posedge clk) begin
    coeff3_reg <= coeff;
    coeff4_reg <= coeff3_reg;
    coeff5_reg <= coeff4_reg;
  end

  // Stage 4: levels, forced to zero without residual
  reg [               BLOCK_W-1:0] level4_reg;
  reg [BLOCK_W*(X4_LATENCY-4)-1:0] level_pipe_reg;

  always @(posedge clk) begin
    level4_reg     <= attr3[A_NO_RESIDUAL] ? {BLOCK_W{1'b0}} : quant_result;
    level_pipe_reg <= {level_pipe_reg[BLOCK_W*(X4_LATENCY-5)-1:0], level4_reg};
  end

  // Inverse parameters for stage 5
  wire [14:0] inverse_factor;
  wire [26:0] inverse_offset;
  wire [26:0] inverse_offset_rest;
  wire [ 4:0] inverse_shift;

  jv_quant_param u_inverse_param (
      .s_qp        (attr3[A_QP+:QP_W]),
      .s_chroma    (attr3[A_CHROMA]),
      .s_ten_bit   (attr3[A_TEN_BIT]),
      .s_size      (`JV_XFM_SIZE_4),
      .s_intra     (attr3[A_INTRA]),
      .s_inverse   (1'b1),
      .m_factor    (inverse_factor),
      .m_offset_pos(inverse_offset),
      .m_offset_neg(inverse_offset_rest),
      .m_shift     (inverse_shift)
  );

  reg [14:0] inverse_factor_reg;
  reg [26:0] inverse_offset_reg;
  reg [26:0] inverse_offset_rest_reg;
  reg [ 4:0] inverse_shift_reg;

  always @(posedge clk) begin
    inverse_factor_reg      <= inverse_factor;
    inverse_offset_reg      <= inverse_offset;
    inverse_offset_rest_reg <= inverse_offset_rest;
    inverse_shift_reg       <= inverse_shift;
  end

  // Stage 5: dequantize multiply, and the coefficient scaled for the error
  wire [31:0] inverse_rest_wide = {5'd0, inverse_offset_rest_reg};
  reg [26:0] dequant_offset_reg;
  reg [4:0] dequant_shift_reg;
  reg [16*32-1:0] coeff_scaled_reg;

  always @(posedge clk) begin
    dequant_offset_reg <= inverse_offset_reg;
    dequant_shift_reg  <= inverse_shift_reg;
  end

  generate
    for (u = 0; u < 16; u = u + 1) begin : g_dequant
      wire signed [31:0] coeff_wide = {
        {16{coeff4_reg[COEF_W*u+COEF_W-1]}}, coeff4_reg[COEF_W*u+:COEF_W]
      };

      always @(posedge clk) begin
        coeff_scaled_reg[32*u+:32] <= (coeff_wide <<< inverse_shift_reg) + inverse_rest_wide;
      end

      jv_quant_lane u_lane (
          .clk         (clk),
          .s_inverse   (1'b1),
          .s_value     (level4_reg[COEF_W*u+:COEF_W]),
          .s_factor    (inverse_factor_reg),
          .a_offset_pos(dequant_offset_reg),
          .a_offset_neg(dequant_offset_reg),
          .a_shift     (dequant_shift_reg),
          .m_product   (dequant_product[31*u+:31]),
          .m_result    (dequant_result[COEF_W*u+:COEF_W])
      );
    end
  endgenerate

  // Stage 6: dequantized coefficients and their error. The error c - c' is taken from the product
  // directly, because a subtractor after the lane would not fit the stage. A clipped c' takes the
  // error against the clip bound instead.
  reg [BLOCK_W-1:0] dequant_reg;
  wire [16*ERROR_W-1:0] error;

  function [ERROR_W-1:0] shifted_error;
    input [31:0] scaled;
    input [30:0] product;
    input [4:0] shift;
    reg signed [31:0] difference;
    begin
      difference = $signed(scaled) - $signed({product[30], product});
      difference = difference >>> shift;
      shifted_error = difference[ERROR_W-1:0];
    end
  endfunction

  generate
    for (u = 0; u < 16; u = u + 1) begin : g_error
      wire signed [ COEF_W-1:0] c = coeff5_reg[COEF_W*u+:COEF_W];
      wire signed [ COEF_W-1:0] result = dequant_result[COEF_W*u+:COEF_W];
      wire signed [ERROR_W-1:0] c_wide = {c[COEF_W-1], c};

      assign error[ERROR_W*u+:ERROR_W] =
          (result == 16'sh7fff) ? c_wide - 17'sd32767 :
          (result == 16'sh8000) ? c_wide + 17'sd32768 :
          shifted_error(
          coeff_scaled_reg[32*u+:32], dequant_product[31*u+:31], dequant_shift_reg
      );
    end
  endgenerate

  always @(posedge clk) begin
    dequant_reg <= dequant_result;
  end

  // Stage 7: inverse column pass
  reg [BLOCK_W-1:0] column_coeff_reg;

  generate
    for (u = 0; u < 4; u = u + 1) begin : g_inverse_column
      wire [  4*COEF_W-1:0] column;
      wire [4*COLUMN_W-1:0] sum;

      for (y = 0; y < 4; y = y + 1) begin : g_gather
        assign column[COEF_W*y+:COEF_W] = dequant_reg[COEF_W*(4*y+u)+:COEF_W];
      end

      jv_x4_kernel #(
          .IN_W   (COEF_W),
          .OUT_W  (COLUMN_W),
          .INVERSE(1)
      ) u_kernel (
          .s_dst (attr6[A_DST]),
          .s_x   (column),
          .s_bias({4{25'd64}}),
          .m_y   (sum)
      );

      for (y = 0; y < 4; y = y + 1) begin : g_scatter
        wire [COLUMN_W-1:0] value = sum[COLUMN_W*y+:COLUMN_W];

        always @(posedge clk) begin
          column_coeff_reg[COEF_W*(4*y+u)+:COEF_W] <=
              clip16({{7{value[COLUMN_W-1]}}, value[COLUMN_W-1:7]});
        end
      end
    end
  endgenerate

  // Stage 8: inverse row pass and reconstruction. The prediction enters the row sum scaled by the
  // final shift, which adds it exactly. The residual clip never acts here because the column values
  // are already clipped to 16 bits.
  wire stage8_ten_bit = attr7[A_TEN_BIT];
  wire [SAMPLE_W-1:0] sample_max = stage8_ten_bit ? 10'd1023 : 10'd255;
  reg [PIXELS_W-1:0] recon_reg;

  generate
    for (y = 0; y < 4; y = y + 1) begin : g_inverse_row
      wire [4*COLUMN_W-1:0] bias;
      wire [4*COLUMN_W-1:0] sum;

      for (x = 0; x < 4; x = x + 1) begin : g_bias
        wire [SAMPLE_W-1:0] pred = pred7[SAMPLE_W*(4*y+x)+:SAMPLE_W];

        assign bias[COLUMN_W*x+:COLUMN_W] = stage8_ten_bit ? {5'd0, pred, 10'h200}
                                                             : {3'd0, pred, 12'h800};
      end

      jv_x4_kernel #(
          .IN_W   (COEF_W),
          .OUT_W  (COLUMN_W),
          .INVERSE(1)
      ) u_kernel (
          .s_dst (attr7[A_DST]),
          .s_x   (column_coeff_reg[4*COEF_W*y+:4*COEF_W]),
          .s_bias(bias),
          .m_y   (sum)
      );

      for (x = 0; x < 4; x = x + 1) begin : g_clip
        wire signed [COLUMN_W-1:0] value = sum[COLUMN_W*x+:COLUMN_W];
        wire signed [COLUMN_W-1:0] sample = stage8_ten_bit ? (value >>> 10) : (value >>> 12);
        wire above = (sample[COLUMN_W-2:0] > {{(COLUMN_W - 1 - SAMPLE_W) {1'b0}}, sample_max});

        always @(posedge clk) begin
          recon_reg[SAMPLE_W*(4*y+x)+:SAMPLE_W] <= sample[COLUMN_W-1] ? {SAMPLE_W{1'b0}} :
                                                   above ? sample_max : sample[SAMPLE_W-1:0];
        end
      end
    end
  endgenerate

  // Rate and distortion
  jv_x4_est u_est (
      .clk      (clk),
      .s_level  (level4_reg),
      .s_error  (error),
      .s_ten_bit(attr5[A_TEN_BIT]),
      .m_rate   (m_rate),
      .m_dist   (m_dist),
      .m_nonzero(m_nonzero)
  );

  assign m_valid = valid_reg[X4_LATENCY-1];
  assign m_level = level_pipe_reg[BLOCK_W*(X4_LATENCY-5)+:BLOCK_W];
  assign m_recon = recon_reg;
  assign m_user  = user_reg;

endmodule
