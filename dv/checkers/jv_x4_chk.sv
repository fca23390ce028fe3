// 4x4 path checker

module jv_x4_chk #(
    parameter int USER_W = 8,
    parameter int X4_LATENCY = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s_valid,
    input logic [     159:0] s_pred,
    input logic              s_ten_bit,
    input logic              s_no_residual,
    input logic [USER_W-1:0] s_user,
    input logic              m_valid,
    input logic [     255:0] m_level,
    input logic [     159:0] m_recon,
    input logic [      15:0] m_rate,
    input logic [      31:0] m_dist,
    input logic              m_nonzero,
    input logic [USER_W-1:0] m_user
);

  // Keep the input history for the fixed latency
  logic [X4_LATENCY-1:0] valid_history;
  logic [USER_W-1:0] user_history[X4_LATENCY];
  logic [159:0] pred_history[X4_LATENCY];
  logic [X4_LATENCY-1:0] ten_bit_history;
  logic [X4_LATENCY-1:0] no_residual_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_history <= '0;
    end else begin
      valid_history <= {valid_history[X4_LATENCY-2:0], s_valid};
    end
    user_history[0]     <= s_user;
    pred_history[0]     <= s_pred;
    ten_bit_history     <= {ten_bit_history[X4_LATENCY-2:0], s_ten_bit};
    no_residual_history <= {no_residual_history[X4_LATENCY-2:0], s_no_residual};
    for (int stage = 1; stage < X4_LATENCY; stage++) begin
      user_history[stage] <= user_history[stage-1];
      pred_history[stage] <= pred_history[stage-1];
    end
  end

  // Results leave exactly X4_LATENCY cycles after their block, in order
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == valid_history[X4_LATENCY-1])
  else $error("jv_x4_chk: m_valid is not %0d cycles after s_valid", X4_LATENCY);

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_valid |-> (m_user == user_history[X4_LATENCY-1]))
  else $error("jv_x4_chk: result tag differs from its block");

  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> !$isunknown(
      {m_level, m_recon, m_rate, m_dist, m_nonzero, m_user}
  ))
  else $error("jv_x4_chk: unknown bits in a result");

  // The nonzero flag and the rate agree with the levels
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> (m_nonzero == (m_level != '0)))
  else $error("jv_x4_chk: nonzero flag disagrees with the levels");

  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_nonzero |-> (m_rate == 16'd1))
  else $error("jv_x4_chk: rate of an all-zero block is not 1");

  // Without residual the reconstruction is the prediction
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_valid && no_residual_history[X4_LATENCY-1] |->
                   !m_nonzero && (m_recon == pred_history[X4_LATENCY-1]))
  else $error("jv_x4_chk: block without residual has levels or a changed reconstruction");

  // Reconstructed 8-bit samples stay below 256
  logic recon_in_range;

  always_comb begin
    recon_in_range = 1'b1;
    for (int sample = 0; sample < 16; sample ++) begin
      if (!ten_bit_history[X4_LATENCY-1] && m_recon[10*sample+8+:2] != 2'b00) recon_in_range = 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> recon_in_range)
  else $error("jv_x4_chk: 8-bit reconstruction above 255");

endmodule
