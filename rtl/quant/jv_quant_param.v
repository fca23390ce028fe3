// Quantization parameter unit
`include "jv_defs.vh"

module jv_quant_param (
    input  wire [      `JV_QP_W-1:0] s_qp,
    input  wire                      s_chroma,
    input  wire                      s_ten_bit,
    input  wire [`JV_XFM_SIZE_W-1:0] s_size,
    input  wire                      s_intra,
    input  wire                      s_inverse,
    output reg  [              14:0] m_factor,
    output reg  [              26:0] m_offset_pos,
    output reg  [              26:0] m_offset_neg,
    output reg  [               4:0] m_shift
);

  // Clamp QpY to the range of the bit depth
  wire signed [7:0] qp_signed = {s_qp[`JV_QP_W-1], s_qp};
  wire signed [7:0] qp_low = s_ten_bit ? -8'sd12 : 8'sd0;
  wire signed [7:0] qp_clamped = (qp_signed < qp_low) ? qp_low :
                                 (qp_signed > 8'sd51) ? 8'sd51 : qp_signed;

  // Map chroma QP with the 4:2:0 table, in six bits modulo 64
  reg [5:0] qp_chroma;
  always @(*) begin
    case (qp_clamped)
      8'sd30:  qp_chroma = 6'd29;
      8'sd31:  qp_chroma = 6'd30;
      8'sd32:  qp_chroma = 6'd31;
      8'sd33:  qp_chroma = 6'd32;
      8'sd34:  qp_chroma = 6'd33;
      8'sd35:  qp_chroma = 6'd33;
      8'sd36:  qp_chroma = 6'd34;
      8'sd37:  qp_chroma = 6'd34;
      8'sd38:  qp_chroma = 6'd35;
      8'sd39:  qp_chroma = 6'd35;
      8'sd40:  qp_chroma = 6'd36;
      8'sd41:  qp_chroma = 6'd36;
      8'sd42:  qp_chroma = 6'd37;
      8'sd43:  qp_chroma = 6'd37;
      default: qp_chroma = qp_clamped[5:0] - ((qp_clamped > 8'sd43) ? 6'd6 : 6'd0);
    endcase
  end

  // Add the bit-depth offset
  wire [5:0] qp_component = s_chroma ? qp_chroma : qp_clamped[5:0];
  wire [5:0] qp = qp_component + (s_ten_bit ? 6'd12 : 6'd0);

  // Split qP into qP / 6 and qP % 6
  wire [3:0] qp_period = {3'd0, qp >= 6'd6} + {3'd0, qp >= 6'd12} + {3'd0, qp >= 6'd18}
                       + {3'd0, qp >= 6'd24} + {3'd0, qp >= 6'd30} + {3'd0, qp >= 6'd36}
                       + {3'd0, qp >= 6'd42} + {3'd0, qp >= 6'd48} + {3'd0, qp >= 6'd54}
                       + {3'd0, qp >= 6'd60};
  wire [2:0] period_times_6 = {qp_period[0], 2'b00} + {qp_period[1:0], 1'b0};
  wire [2:0] qp_phase = qp[2:0] - period_times_6;

  // Look up the scale factors
  reg [14:0] forward_scale;
  reg [6:0] level_scale;
  always @(*) begin
    case (qp_phase)
      3'd0:    forward_scale = 15'd26214;
      3'd1:    forward_scale = 15'd23302;
      3'd2:    forward_scale = 15'd20560;
      3'd3:    forward_scale = 15'd18396;
      3'd4:    forward_scale = 15'd16384;
      default: forward_scale = 15'd14564;
    endcase
    case (qp_phase)
      3'd0:    level_scale = 7'd40;
      3'd1:    level_scale = 7'd45;
      3'd2:    level_scale = 7'd51;
      3'd3:    level_scale = 7'd57;
      3'd4:    level_scale = 7'd64;
      default: level_scale = 7'd72;
    endcase
  end

  // Derive the forward shift and rounding offsets. The negative offset 2^shift - 1 - offset is
  // formed as (511 - round) << (shift - 9) with ones below, so it needs no subtractor.
  wire [4:0] size_log2 = {3'd0, s_size} + 5'd2;
  wire [4:0] forward_round_shift = (s_ten_bit ? 5'd10 : 5'd12) - size_log2 + {1'b0, qp_period};
  wire [4:0] forward_shift = forward_round_shift + 5'd9;
  wire [8:0] forward_round = s_intra ? 9'd171 : 9'd85;
  wire [8:0] forward_round_rest = s_intra ? 9'd340 : 9'd426;
  wire [26:0] forward_low_ones = ~(27'h7ff_ffff << forward_round_shift);
  wire [26:0] forward_offset = {18'd0, forward_round} << forward_round_shift;
  wire [26:0] forward_rest_high = {18'd0, forward_round_rest} << forward_round_shift;
  wire [26:0] forward_offset_rest = forward_rest_high | forward_low_ones;

  // Derive the inverse scale, shift and rounding offset
  wire [4:0] inverse_bd_shift = (s_ten_bit ? 5'd5 : 5'd3) + size_log2;
  wire [4:0] period_wide = {1'b0, qp_period};
  wire inverse_left = period_wide > inverse_bd_shift;
  wire [1:0] inverse_left_shift = period_wide[1:0] - inverse_bd_shift[1:0];
  wire [4:0] inverse_right_shift = inverse_bd_shift - period_wide;
  wire [1:0] inverse_scale_shift = inverse_left ? inverse_left_shift : 2'd0;
  wire [14:0] inverse_scale = {4'd0, level_scale, 4'd0} << inverse_scale_shift;
  wire [4:0] inverse_shift = inverse_left ? 5'd0 : inverse_right_shift;
  wire [26:0] inverse_low_ones = ~(27'h7ff_ffff << (inverse_shift - 5'd1));
  wire [26:0] inverse_offset = (inverse_shift == 5'd0) ? 27'd0 : (27'd1 << (inverse_shift - 5'd1));
  wire [26:0] inverse_offset_rest = (inverse_shift == 5'd0) ? 27'd0 : inverse_low_ones;

  // Select the direction
  always @(*) begin
    if (s_inverse) begin
      m_factor     = inverse_scale;
      m_offset_pos = inverse_offset;
      m_offset_neg = inverse_offset_rest;
      m_shift      = inverse_shift;
    end else begin
      m_factor     = forward_scale;
      m_offset_pos = forward_offset;
      m_offset_neg = forward_offset_rest;
      m_shift      = forward_shift;
    end
  end

endmodule
