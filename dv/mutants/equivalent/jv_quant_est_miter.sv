// Output miter of jv_quant_est and a mutant

`include "jv_defs.vh"

module jv_quant_est_miter (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      s_valid,
    input wire                      s_last,
    input wire [`JV_XFM_SIZE_W-1:0] s_size,
    input wire                      s_ten_bit,
    input wire [               7:0] s_user,
    input wire [`JV_XFM_BEAT_W-1:0] s_level,
    input wire [`JV_XFM_BEAT_W-1:0] s_dequant,
    input wire [`JV_XFM_BEAT_W-1:0] s_coeff
);

  // The copies keep their default tag width, because a parameter would elaborate them again without the
  // exposed registers
  localparam USER_W = 8;
  localparam ACC_DIST_W = 2 * `JV_COEF_W + 10;

  // Outputs and block accumulators of the design
  wire                    gold_valid;
  wire [2*`JV_RATE_W-1:0] gold_rate;
  wire [2*`JV_DIST_W-1:0] gold_dist;
  wire [             1:0] gold_nonzero;
  wire [      USER_W-1:0] gold_user;
  wire                    gold_first;
  wire [  `JV_RATE_W-1:0] gold_acc_rate;
  wire [  ACC_DIST_W-1:0] gold_acc_dist;
  wire                    gold_acc_nonzero;

  // Outputs and block accumulators of the mutant
  wire                    gate_valid;
  wire [2*`JV_RATE_W-1:0] gate_rate;
  wire [2*`JV_DIST_W-1:0] gate_dist;
  wire [             1:0] gate_nonzero;
  wire [      USER_W-1:0] gate_user;
  wire                    gate_first;
  wire [  `JV_RATE_W-1:0] gate_acc_rate;
  wire [  ACC_DIST_W-1:0] gate_acc_dist;
  wire                    gate_acc_nonzero;

  jv_quant_est_gold u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (s_valid),
      .s_last         (s_last),
      .s_size         (s_size),
      .s_ten_bit      (s_ten_bit),
      .s_user         (s_user),
      .s_level        (s_level),
      .s_dequant      (s_dequant),
      .s_coeff        (s_coeff),
      .m_valid        (gold_valid),
      .m_rate         (gold_rate),
      .m_dist         (gold_dist),
      .m_nonzero      (gold_nonzero),
      .m_user         (gold_user),
      .first_reg      (gold_first),
      .acc_rate_reg   (gold_acc_rate),
      .acc_dist_reg   (gold_acc_dist),
      .acc_nonzero_reg(gold_acc_nonzero)
  );

  jv_quant_est_gate u_gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (s_valid),
      .s_last         (s_last),
      .s_size         (s_size),
      .s_ten_bit      (s_ten_bit),
      .s_user         (s_user),
      .s_level        (s_level),
      .s_dequant      (s_dequant),
      .s_coeff        (s_coeff),
      .m_valid        (gate_valid),
      .m_rate         (gate_rate),
      .m_dist         (gate_dist),
      .m_nonzero      (gate_nonzero),
      .m_user         (gate_user),
      .first_reg      (gate_first),
      .acc_rate_reg   (gate_acc_rate),
      .acc_dist_reg   (gate_acc_dist),
      .acc_nonzero_reg(gate_acc_nonzero)
  );

  // Hold reset in the first cycle
  reg first_reg = 1'b1;

  always @(posedge clk) begin
    first_reg <= 1'b0;
  end

  always @(*) begin
    if (first_reg) begin
      assume (!rst_n);
    end
  end

  // Compare the valid in every cycle and the estimates while it is high
  always @(*) begin
    if (!first_reg) begin
      assert (gold_valid == gate_valid);
      if (gold_valid) begin
        assert (gold_rate == gate_rate);
        assert (gold_dist == gate_dist);
        assert (gold_nonzero == gate_nonzero);
        assert (gold_user == gate_user);
      end
    end
  end

  // Match the block accumulators of the copies while a block is open, which makes the comparison inductive
  always @(*) begin
    if (!first_reg) begin
      assert (gold_first == gate_first);
      if (!gold_first) begin
        assert (gold_acc_rate == gate_acc_rate);
        assert (gold_acc_dist == gate_acc_dist);
        assert (gold_acc_nonzero == gate_acc_nonzero);
      end
    end
  end

endmodule
