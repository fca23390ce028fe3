// CTU rate control

`include "jv_defs.vh"

module jv_rc_qp (
    input wire clk,
    input wire rst_n,
    // verilator lint_off SYMRSVDWORD
    input wire abort,
    // verilator lint_on SYMRSVDWORD

    // Picture parameters
    input wire                       pic_start,
    input wire [      `JV_DIM_W-1:0] pic_width,
    input wire [      `JV_DIM_W-1:0] pic_height,
    input wire [`JV_PIC_INDEX_W-1:0] pic_index,
    input wire [       `JV_QP_W-1:0] pic_qp,
    input wire [       `JV_QP_W-1:0] pic_qp_min,
    input wire [       `JV_QP_W-1:0] pic_qp_max,
    input wire [                3:0] pic_qp_step,
    input wire                       pic_rate_control,
    input wire [               31:0] pic_bits,

    // CTUs from LOAD and on to SEARCH
    input  wire                  in_valid,
    output wire                  in_ready,
    input  wire [`JV_DESC_W-1:0] in_desc,
    output wire                  out_valid,
    input  wire                  out_ready,
    output wire [`JV_DESC_W-1:0] out_desc,

    // Rate estimates from DECIDE
    input wire                  rctu_valid,
    input wire [`JV_RCTU_W-1:0] rctu_value,

    // Bit counts matched to their CTU packets
    input wire                       count_valid,
    input wire [               31:0] count_bits,
    input wire [ `JV_CTU_ADDR_W-1:0] count_addr,
    input wire [`JV_PIC_INDEX_W-1:0] count_pic
);

  localparam ADDR_W = `JV_CTU_ADDR_W;
  localparam QP_W = `JV_QP_W;
  localparam BLOCKS_W = 17;
  localparam DIVIDEND_W = 40;
  localparam TARGET_W = 40;
  localparam SPENT_W = 48;
  localparam ERROR_W = SPENT_W + 1;
  localparam HISTORY = 8;
  localparam [3:0] OFFSET_LIMIT = 4'd12;
  localparam [ADDR_W-1:0] COUNT_LAG = 8;
  localparam [ADDR_W-1:0] RATE_LAG = 3;

  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_SETUP = 4'd1;
  localparam [3:0] STATE_DIVIDE = 4'd2;
  localparam [3:0] STATE_TARGET = 4'd3;
  localparam [3:0] STATE_COUNT = 4'd4;
  localparam [3:0] STATE_BASE = 4'd5;
  localparam [3:0] STATE_RATE = 4'd6;
  localparam [3:0] STATE_OFFSET = 4'd7;
  localparam [3:0] STATE_QP = 4'd8;
  localparam [3:0] STATE_HOLD = 4'd9;

  reg [3:0] state_reg;
  reg rate_on_reg;
  reg [ADDR_W-1:0] ctu_reg;
  reg [ADDR_W-1:0] counts_reg;
  reg [ADDR_W-1:0] rates_reg;
  reg [5:0] target_column_reg;
  reg [5:0] target_row_reg;
  reg [5:0] steps_reg;
  reg [BLOCKS_W-1:0] blocks_reg;
  reg [4:0] shift_reg;
  reg [BLOCKS_W-1:0] remainder_reg;
  reg [DIVIDEND_W-1:0] dividend_reg;
  reg [DIVIDEND_W-1:0] per_block_reg;
  reg [TARGET_W-1:0] multiplicand_reg;
  reg [6:0] multiplier_reg;
  reg [TARGET_W-1:0] target_sum_reg;
  reg [SPENT_W-1:0] spent_reg;
  reg signed [ERROR_W-1:0] base_reg;
  reg signed [ERROR_W-1:0] base_negated_reg;
  reg signed [ERROR_W-1:0] error_reg;
  reg signed [ERROR_W-1:0] error_negated_reg;
  reg signed [4:0] offset_reg;
  reg signed [QP_W-1:0] previous_reg;
  reg [QP_W-1:0] qp_reg;
  reg qp_valid_reg;
  reg [31:0] count_store_reg[0:HISTORY-1];
  reg [`JV_RCTU_W-1:0] rate_store_reg[0:HISTORY-1];

  // Gate the CTU until its QP is ready
  wire gate_open = !rate_on_reg || qp_valid_reg;
  wire gate_fire = in_valid && out_ready && gate_open;
  wire ctu_taken = gate_fire && rate_on_reg && state_reg == STATE_HOLD;
  wire ctu_last = in_desc[`JV_DESC_LAST];

  reg [`JV_DESC_W-1:0] desc_with_qp;

  always @(*) begin
    desc_with_qp = in_desc;
    desc_with_qp[`JV_DESC_QP] = qp_reg;
  end

  assign in_ready  = out_ready && gate_open;
  assign out_valid = in_valid && gate_open;
  assign out_desc  = rate_on_reg ? desc_with_qp : in_desc;

  // Take the counts and estimates of the running picture
  wire running = state_reg != STATE_IDLE && !abort;
  wire count_take = running && count_valid && count_pic == pic_index;
  wire rate_take = running && rctu_valid;

  always @(posedge clk) begin
    if (count_take) begin
      count_store_reg[count_addr[2:0]] <= count_bits;
    end
    if (rate_take) begin
      rate_store_reg[rates_reg[2:0]] <= rctu_value;
    end
  end

  // Find the shift s = max(0, bitlen(F) - 5)
  reg [5:0] bit_length;
  integer i;

  always @(*) begin
    bit_length = 6'd0;
    for (i = 0; i < 32; i = i + 1) begin
      if (pic_bits[i]) begin
        bit_length = i[5:0] + 6'd1;
      end
    end
  end

  wire [5:0] shift_wide = bit_length > 6'd5 ? bit_length - 6'd5 : 6'd0;

  // Count the 8x8 blocks of the picture
  wire [8:0] width8 = pic_width[11:3];
  wire [8:0] height8 = pic_height[11:3];
  wire [17:0] blocks_product = width8 * height8;

  // Divide F * 256 by N8, one quotient bit a cycle
  wire [BLOCKS_W:0] remainder_shifted = {remainder_reg, dividend_reg[DIVIDEND_W-1]};
  wire [BLOCKS_W:0] remainder_reduced = remainder_shifted - {1'b0, blocks_reg};
  wire quotient_bit = remainder_shifted >= {1'b0, blocks_reg};
  wire divide_done = steps_reg == DIVIDEND_W - 1;

  // Size the target CTU k = n - 3
  wire [`JV_DIM_W-1:0] width_m1 = pic_width - 1'b1;
  wire [`JV_DIM_W-1:0] height_m1 = pic_height - 1'b1;
  wire target_last_column = target_column_reg == width_m1[11:6];
  wire target_last_row = target_row_reg == height_m1[11:6];
  wire [3:0] target_width8 = target_last_column ? {1'b0, width_m1[5:3]} + 4'd1 : 4'd8;
  wire [3:0] target_height8 = target_last_row ? {1'b0, height_m1[5:3]} + 4'd1 : 4'd8;
  wire [7:0] target_blocks = target_width8 * target_height8;
  wire target_active = ctu_reg >= RATE_LAG;
  wire target_next = ctu_reg >= RATE_LAG - 1'b1;

  // Wait for the count of CTU n - 8 and the estimate of CTU n - 3. Use an estimate in the cycle it arrives,
  // to shorten the wait of a CTU that waits only for DECIDE.
  wire [2:0] newest_slot = ctu_reg[2:0] - RATE_LAG[2:0];
  wire rate_bypass = rate_take && rates_reg[2:0] == newest_slot;
  wire [ADDR_W:0] counts_ahead = {1'b0, counts_reg} + COUNT_LAG - 1'b1;
  wire [ADDR_W:0] rates_ahead = {1'b0, rates_reg} + {{ADDR_W{1'b0}}, rate_take} + RATE_LAG - 1'b1;
  wire count_ready = counts_ahead >= {1'b0, ctu_reg};
  wire rate_ready = rates_ahead >= {1'b0, ctu_reg};
  wire window_full = ctu_reg >= COUNT_LAG;
  wire [`JV_RCTU_W-1:0] newest_rate = rate_bypass ? rctu_value : rate_store_reg[newest_slot];

  // Spent(n) = Spent(n - 1) + bits(n - 8) - R(n - 8) + R(n - 3)
  wire [SPENT_W-1:0] leaving_count = window_full ? {{(SPENT_W - 32) {1'b0}}, count_store_reg[ctu_reg[2:0]]} :
      {SPENT_W{1'b0}};
  wire [SPENT_W-1:0] leaving_rate = window_full ?
      {{(SPENT_W - `JV_RCTU_W) {1'b0}}, rate_store_reg[ctu_reg[2:0]]} : {SPENT_W{1'b0}};
  wire [SPENT_W-1:0] entering_rate = target_active ? {{(SPENT_W - `JV_RCTU_W) {1'b0}}, newest_rate} :
      {SPENT_W{1'b0}};
  wire [SPENT_W-1:0] target = {{(SPENT_W - TARGET_W + 8) {1'b0}}, target_sum_reg[TARGET_W-1:8]};
  wire signed [ERROR_W-1:0] spent_signed = {1'b0, spent_reg};
  wire signed [ERROR_W-1:0] target_signed = {1'b0, target};
  wire signed [ERROR_W-1:0] entering_signed = {1'b0, entering_rate};

  // Compare with T(n - 3) ahead of the estimate, so one adder follows its arrival
  wire signed [ERROR_W-1:0] base_next = spent_signed - target_signed;
  wire signed [ERROR_W-1:0] base_negated_next = target_signed - spent_signed;
  wire [SPENT_W-1:0] spent_next = spent_reg + entering_rate;
  wire signed [ERROR_W-1:0] error_next = base_reg + entering_signed;
  wire signed [ERROR_W-1:0] error_negated_next = base_negated_reg - entering_signed;

  // Scale the error and limit it to 12 steps
  wire error_negative = error_reg < 0;
  wire [ERROR_W-1:0] magnitude = error_negative ? error_negated_reg : error_reg;
  wire [ERROR_W-1:0] scaled = magnitude >> shift_reg;
  wire [3:0] limited = (|scaled[ERROR_W-1:4]) || scaled[3:0] > OFFSET_LIMIT ? OFFSET_LIMIT : scaled[3:0];
  wire signed [4:0] limited_signed = {1'b0, limited};
  wire signed [4:0] offset_next = error_negative ? -limited_signed : limited_signed;

  // Move from the previous QP by at most the step, then clip to the limits, low limit first
  wire signed [8:0] slice_qp = {{2{pic_qp[QP_W-1]}}, pic_qp};
  wire signed [8:0] previous = {{2{previous_reg[QP_W-1]}}, previous_reg};
  wire signed [8:0] step = {5'd0, pic_qp_step};
  wire signed [8:0] qp_min = {{2{pic_qp_min[QP_W-1]}}, pic_qp_min};
  wire signed [8:0] qp_max = {{2{pic_qp_max[QP_W-1]}}, pic_qp_max};
  wire signed [8:0] wanted = slice_qp + {{4{offset_reg[4]}}, offset_reg} - previous;
  wire signed [8:0] move = wanted > step ? step : wanted < -step ? -step : wanted;
  wire signed [8:0] moved = previous + move;
  wire signed [8:0] clipped = moved < qp_min ? qp_min : moved > qp_max ? qp_max : moved;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= STATE_IDLE;
      rate_on_reg  <= 1'b0;
      qp_valid_reg <= 1'b0;
      ctu_reg      <= {ADDR_W{1'b0}};
      counts_reg   <= {ADDR_W{1'b0}};
      rates_reg    <= {ADDR_W{1'b0}};
    end else if (pic_start) begin
      state_reg    <= pic_rate_control ? STATE_SETUP : STATE_IDLE;
      rate_on_reg  <= pic_rate_control;
      qp_valid_reg <= 1'b0;
      ctu_reg      <= {ADDR_W{1'b0}};
      counts_reg   <= {ADDR_W{1'b0}};
      rates_reg    <= {ADDR_W{1'b0}};
    end else if (abort) begin
      state_reg    <= STATE_IDLE;
      qp_valid_reg <= 1'b0;
    end else begin
      if (count_take) begin
        counts_reg <= counts_reg + 1'b1;
      end
      if (rate_take) begin
        rates_reg <= rates_reg + 1'b1;
      end

      case (state_reg)
        STATE_SETUP:  state_reg <= STATE_DIVIDE;
        STATE_DIVIDE: begin
          if (divide_done) begin
            state_reg <= STATE_TARGET;
          end
        end
        STATE_TARGET: begin
          if (multiplier_reg == 7'd0) begin
            state_reg <= STATE_COUNT;
          end
        end
        STATE_COUNT: begin
          if (count_ready) begin
            state_reg <= STATE_BASE;
          end
        end
        STATE_BASE:   state_reg <= STATE_RATE;
        STATE_RATE: begin
          if (rate_ready) begin
            state_reg <= STATE_OFFSET;
          end
        end
        STATE_OFFSET: state_reg <= STATE_QP;
        STATE_QP: begin
          state_reg    <= STATE_HOLD;
          qp_valid_reg <= 1'b1;
        end
        STATE_HOLD: begin
          if (ctu_taken) begin
            state_reg    <= ctu_last ? STATE_IDLE : STATE_TARGET;
            qp_valid_reg <= 1'b0;
            ctu_reg      <= ctu_reg + 1'b1;
          end
        end
        default:      state_reg <= STATE_IDLE;
      endcase
    end
  end

  // Picture setup and the per-block target b = floor(F * 256 / N8)
  always @(posedge clk) begin
    if (pic_start) begin
      steps_reg         <= 6'd0;
      remainder_reg     <= {BLOCKS_W{1'b0}};
      dividend_reg      <= {pic_bits, 8'd0};
      target_column_reg <= 6'd0;
      target_row_reg    <= 6'd0;
      target_sum_reg    <= {TARGET_W{1'b0}};
      spent_reg         <= {SPENT_W{1'b0}};
      previous_reg      <= pic_qp;
    end
    if (state_reg == STATE_SETUP) begin
      blocks_reg <= blocks_product[BLOCKS_W-1:0];
      shift_reg  <= shift_wide[4:0];
    end
    if (state_reg == STATE_DIVIDE) begin
      steps_reg <= steps_reg + 1'b1;
      remainder_reg <= quotient_bit ? remainder_reduced[BLOCKS_W-1:0] : remainder_shifted[BLOCKS_W-1:0];
      dividend_reg <= {dividend_reg[DIVIDEND_W-2:0], quotient_bit};
      if (divide_done) begin
        per_block_reg    <= {dividend_reg[DIVIDEND_W-2:0], quotient_bit};
        multiplicand_reg <= {dividend_reg[DIVIDEND_W-2:0], quotient_bit};
        multiplier_reg   <= 7'd0;
      end
    end

    // Add b * n8(k) to the running target one multiplier bit a cycle
    if (state_reg == STATE_TARGET && multiplier_reg != 7'd0) begin
      if (multiplier_reg[0]) begin
        target_sum_reg <= target_sum_reg + multiplicand_reg;
      end
      multiplicand_reg <= {multiplicand_reg[TARGET_W-2:0], 1'b0};
      multiplier_reg   <= {1'b0, multiplier_reg[6:1]};
    end

    // Retire CTU n - 8 from the window
    if (state_reg == STATE_COUNT && count_ready) begin
      spent_reg <= spent_reg + leaving_count - leaving_rate;
    end

    if (state_reg == STATE_BASE) begin
      base_reg         <= base_next;
      base_negated_reg <= base_negated_next;
    end

    // Add CTU n - 3
    if (state_reg == STATE_RATE && rate_ready) begin
      spent_reg         <= spent_next;
      error_reg         <= error_next;
      error_negated_reg <= error_negated_next;
    end

    if (state_reg == STATE_OFFSET) begin
      offset_reg <= offset_next;
    end

    if (state_reg == STATE_QP) begin
      qp_reg       <= clipped[QP_W-1:0];
      previous_reg <= clipped[QP_W-1:0];
    end

    // Load the multiplier for the next CTU's target
    if (ctu_taken) begin
      multiplicand_reg <= per_block_reg;
      multiplier_reg   <= target_next ? target_blocks[6:0] : 7'd0;
      if (target_next) begin
        target_column_reg <= target_last_column ? 6'd0 : target_column_reg + 1'b1;
        if (target_last_column) begin
          target_row_reg <= target_row_reg + 1'b1;
        end
      end
    end
  end

  // Keep the address bits above the slot for the checker
  wire unused_ok = &{1'b0, count_addr[ADDR_W-1:3], blocks_product[17], shift_wide[5], target_blocks[7],
                     width_m1[2:0], height_m1[2:0], remainder_reduced[BLOCKS_W],
                     clipped[8:QP_W]};

endmodule
