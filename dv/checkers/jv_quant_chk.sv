// Quantizer checker

module jv_quant_chk #(
    parameter int USER_W = 8,
    parameter int LATENCY = 6,
    parameter int EST_DELAY = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s_valid,
    input logic [       1:0] s_size,
    input logic              s_last,
    input logic [USER_W-1:0] s_user,
    input logic              m_valid,
    input logic [     511:0] m_level,
    input logic [     511:0] m_dequant,
    input logic              m_last,
    input logic [       1:0] m_size,
    input logic [USER_W-1:0] m_user,
    input logic              m_est_valid,
    input logic [      31:0] m_est_rate,
    input logic [      63:0] m_est_dist,
    input logic [       1:0] m_est_nonzero,
    input logic [USER_W-1:0] m_est_user
);

  localparam int BEAT_ATTR_W = USER_W + 3;

  // Input beats are at least two cycles apart
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |=> !s_valid)
  else $error("jv_quant_chk: s_valid in two consecutive cycles");

  // Count the beats of the block on the input
  logic [       5:0] beat_count;
  logic              in_block;
  logic [       1:0] block_size;
  logic [USER_W-1:0] block_user;
  logic [       5:0] last_beat;

  always_comb begin
    case (s_size)
      2'd0: last_beat = 6'd0;
      2'd1: last_beat = 6'd1;
      2'd2: last_beat = 6'd7;
      default: last_beat = 6'd31;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= 6'd0;
      in_block   <= 1'b0;
    end else if (s_valid) begin
      beat_count <= s_last ? 6'd0 : beat_count + 6'd1;
      in_block   <= !s_last;
      block_size <= s_size;
      block_user <= s_user;
    end
  end

  // The last beat closes the block at its size, and a block keeps its size and tag
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_valid |-> (s_last == (beat_count == last_beat)))
  else $error("jv_quant_chk: s_last at beat %0d of a size-%0d block", beat_count, s_size);

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_valid && in_block |-> (s_size == block_size) && (s_user == block_user))
  else $error("jv_quant_chk: block attributes changed within a block");

  // Keep the input history for the fixed latency
  logic [LATENCY-1:0] valid_history;
  logic [BEAT_ATTR_W-1:0] attr_history[LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_history <= '0;
    end else begin
      valid_history <= {valid_history[LATENCY-2:0], s_valid};
    end
    attr_history[0] <= {s_user, s_last, s_size};
    for (int stage = 1; stage < LATENCY; stage++) begin
      attr_history[stage] <= attr_history[stage-1];
    end
  end

  // Results leave a fixed number of cycles after their beat, with its attributes
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == valid_history[LATENCY-1])
  else $error("jv_quant_chk: m_valid is not %0d cycles after s_valid", LATENCY);

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_valid |-> ({m_user, m_last, m_size} == attr_history[LATENCY-1]))
  else $error("jv_quant_chk: result attributes differ from the input beat");

  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> !$isunknown(
      {m_level, m_dequant, m_last, m_size, m_user}
  ))
  else $error("jv_quant_chk: unknown bits in a result beat");

  // Keep the result history for the estimates
  logic [EST_DELAY-1:0] block_end_history;
  logic [USER_W-1:0] user_history[EST_DELAY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_end_history <= '0;
    end else begin
      block_end_history <= {block_end_history[EST_DELAY-2:0], m_valid && m_last};
    end
    user_history[0] <= m_user;
    for (int stage = 1; stage < EST_DELAY; stage++) begin
      user_history[stage] <= user_history[stage-1];
    end
  end

  // One estimate per block, in order, a fixed delay after its last result beat
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_est_valid == block_end_history[EST_DELAY-1])
  else $error("jv_quant_chk: m_est_valid is not %0d cycles after the last result beat", EST_DELAY);

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_est_valid |-> (m_est_user == user_history[EST_DELAY-1]))
  else $error("jv_quant_chk: estimate tag differs from its block");

  assert property (@(posedge clk) disable iff (!rst_n) m_est_valid |-> !$isunknown(
      {m_est_rate, m_est_dist, m_est_nonzero, m_est_user}
  ))
  else $error("jv_quant_chk: unknown bits in an estimate");

  // A TU without a nonzero level costs one bit
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_est_valid && !m_est_nonzero[0] |-> (m_est_rate[15:0] == 16'd1))
  else $error("jv_quant_chk: rate of an all-zero TU is not 1");

endmodule
