// Cost keeping and best position

module jv_fme_decide (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // One evaluated position, with the SATD8 of the four lanes
    input wire        in_valid,
    input wire        in_marker,
    input wire        in_quarter,
    input wire        in_state,
    input wire [ 3:0] in_step,
    input wire        in_first,
    input wire        in_last,
    input wire        in_eight,
    input wire [ 3:0] in_lanes,
    input wire [ 6:0] in_pu,
    input wire [23:0] in_delta,
    input wire [79:0] in_mv,
    input wire [ 3:0] in_allowed,
    input wire [51:0] in_rate,
    input wire [83:0] in_satd,

    // Best half position of each lane, at the end of the half pass, with the unit's decision state
    output wire        half_done,
    output wire        half_state,
    output wire [23:0] half_delta,

    // Result words of the unit: one, or four for the 8x8 PUs
    output wire         push_valid,
    output wire         push_four,
    output wire [  6:0] push_pu,
    output wire [195:0] push_words,

    output wire busy
);

  localparam integer CW = 28;

  // Stage 1: sum the lanes of a group
  reg         s1_valid;
  reg         s1_marker;
  reg         s1_quarter;
  reg         s1_state;
  reg  [ 3:0] s1_step;
  reg         s1_first;
  reg         s1_last;
  reg         s1_eight;
  reg  [ 3:0] s1_lanes;
  reg  [ 6:0] s1_pu;
  reg  [23:0] s1_delta;
  reg  [79:0] s1_mv;
  reg  [ 3:0] s1_allowed;
  reg  [51:0] s1_rate;
  reg  [83:0] s1_satd;
  reg  [22:0] s1_sum;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
    s1_marker  <= in_marker;
    s1_quarter <= in_quarter;
    s1_state   <= in_state;
    s1_step    <= in_step;
    s1_first   <= in_first;
    s1_last    <= in_last;
    s1_eight   <= in_eight;
    s1_lanes   <= in_lanes;
    s1_pu      <= in_pu;
    s1_delta   <= in_delta;
    s1_mv      <= in_mv;
    s1_allowed <= in_allowed;
    s1_rate    <= in_rate;
    s1_satd    <= in_satd;
    s1_sum     <= {2'd0, in_satd[0+:21]} + {2'd0, in_satd[21+:21]} + {2'd0, in_satd[42+:21]}
        + {2'd0, in_satd[63+:21]};
  end

  // Stage 2: accumulate over the groups of a PU, one sum per step
  reg [9*CW-1:0] sums_reg;
  wire [CW-1:0] running = s1_first ? {5'd0, s1_sum} : sums_reg[CW*s1_step+:CW] + {5'd0, s1_sum};

  reg         s2_valid;
  reg         s2_marker;
  reg         s2_quarter;
  reg         s2_state;
  reg  [ 3:0] s2_step;
  reg         s2_eight;
  reg  [ 3:0] s2_lanes;
  reg  [ 6:0] s2_pu;
  reg  [23:0] s2_delta;
  reg  [79:0] s2_mv;
  reg  [ 3:0] s2_allowed;
  reg  [51:0] s2_rate;
  reg  [4*CW-1:0] s2_satd;

  always @(posedge clk) begin
    if (s1_valid && !s1_marker) begin
      sums_reg[CW*s1_step+:CW] <= running;
    end
  end

  integer k;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid && (s1_last || s1_marker);
    end
    s2_marker  <= s1_marker;
    s2_quarter <= s1_quarter;
    s2_state   <= s1_state;
    s2_step    <= s1_step;
    s2_eight   <= s1_eight;
    s2_lanes   <= s1_lanes;
    s2_pu      <= s1_pu;
    s2_delta   <= s1_delta;
    s2_mv      <= s1_mv;
    s2_allowed <= s1_allowed;
    s2_rate    <= s1_rate;
    for (k = 0; k < 4; k = k + 1) begin
      s2_satd[CW*k+:CW] <= s1_eight ? {7'd0, s1_satd[21*k+:21]} : running;
    end
  end

  // Stage 3: add the rate term
  reg         s3_valid;
  reg         s3_marker;
  reg         s3_quarter;
  reg         s3_state;
  reg  [ 3:0] s3_step;
  reg         s3_eight;
  reg  [ 3:0] s3_lanes;
  reg  [ 6:0] s3_pu;
  reg  [23:0] s3_delta;
  reg  [79:0] s3_mv;
  reg  [ 3:0] s3_allowed;
  reg  [4*CW-1:0] s3_satd;
  reg  [4*CW-1:0] s3_cost;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
    s3_marker  <= s2_marker;
    s3_quarter <= s2_quarter;
    s3_state   <= s2_state;
    s3_step    <= s2_step;
    s3_eight   <= s2_eight;
    s3_lanes   <= s2_lanes;
    s3_pu      <= s2_pu;
    s3_delta   <= s2_delta;
    s3_mv      <= s2_mv;
    s3_allowed <= s2_allowed;
    s3_satd    <= s2_satd;
    for (k = 0; k < 4; k = k + 1) begin
      s3_cost[CW*k+:CW] <= s2_satd[CW*k+:CW] + {15'd0, s2_rate[13*k+:13]};
    end
  end

  // Stage 4: keep the first lowest cost of each lane, in one of two decision states so that the half pass
  // of the next unit can run while a unit waits for its quarter pass
  reg [8*CW-1:0] best_cost_reg;
  reg [8*CW-1:0] best_satd_reg;
  reg [    47:0] best_delta_reg;
  reg [   159:0] best_mv_reg;
  reg [4*CW-1:0] best_cost_next;
  reg [4*CW-1:0] best_satd_next;
  reg [    23:0] best_delta_next;
  reg [    79:0] best_mv_next;
  reg            half_done_reg;
  reg            half_state_reg;
  reg            push_valid_reg;
  reg            push_four_reg;
  reg [     6:0] push_pu_reg;
  reg [   195:0] push_words_reg;
  wire [4*CW-1:0] best_cost = best_cost_reg[4*CW*s3_state+:4*CW];

  always @(*) begin
    best_cost_next  = best_cost;
    best_satd_next  = best_satd_reg[4*CW*s3_state+:4*CW];
    best_delta_next = best_delta_reg[24*s3_state+:24];
    best_mv_next    = best_mv_reg[80*s3_state+:80];
    for (k = 0; k < 4; k = k + 1) begin
      if ((!s3_quarter && s3_step == 4'd0)
          || (s3_allowed[k] && s3_cost[CW*k+:CW] < best_cost[CW*k+:CW])) begin
        best_cost_next[CW*k+:CW] = s3_cost[CW*k+:CW];
        best_satd_next[CW*k+:CW] = s3_satd[CW*k+:CW];
        best_delta_next[6*k+:6]  = s3_delta[6*k+:6];
        best_mv_next[20*k+:20]   = s3_mv[20*k+:20];
      end
    end
  end

  always @(posedge clk) begin
    if (s3_valid && !s3_marker) begin
      best_cost_reg[4*CW*s3_state+:4*CW] <= best_cost_next;
      best_satd_reg[4*CW*s3_state+:4*CW] <= best_satd_next;
      best_delta_reg[24*s3_state+:24]    <= best_delta_next;
      best_mv_reg[80*s3_state+:80]       <= best_mv_next;
    end
  end

  // Emit the half result, then the unit words a cycle after the last update, from the kept best
  reg       ready_reg;
  reg       ready_state_reg;
  reg       ready_four_reg;
  reg [6:0] ready_pu_reg;
  reg [3:0] ready_lanes_reg;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      half_done_reg  <= 1'b0;
      ready_reg      <= 1'b0;
      push_valid_reg <= 1'b0;
    end else begin
      half_done_reg  <= s3_valid && !s3_marker && !s3_quarter && s3_step == 4'd8;
      ready_reg      <= s3_valid && (s3_marker || (s3_quarter && s3_step == 4'd7));
      push_valid_reg <= ready_reg;
    end
    half_state_reg  <= s3_state;
    ready_state_reg <= s3_state;
    ready_four_reg  <= s3_eight;
    ready_pu_reg    <= s3_pu;
    ready_lanes_reg <= s3_marker ? 4'd0 : s3_lanes;
    push_four_reg   <= ready_four_reg;
    push_pu_reg     <= ready_pu_reg;
    for (k = 0; k < 4; k = k + 1) begin
      if (ready_lanes_reg[k]) begin
        push_words_reg[49*k+:49] <= {best_satd_reg[4*CW*ready_state_reg+CW*k+:CW],
                                     best_mv_reg[80*ready_state_reg+20*k+11+:9],
                                     best_mv_reg[80*ready_state_reg+20*k+:11], 1'b1};
      end else begin
        push_words_reg[49*k+:49] <= 49'd0;
      end
    end
  end

  assign half_done  = half_done_reg;
  assign half_state = half_state_reg;
  assign half_delta = best_delta_reg[24*half_state_reg+:24];
  assign push_valid = push_valid_reg;
  assign push_four  = push_four_reg;
  assign push_pu    = push_pu_reg;
  assign push_words = push_words_reg;
  assign busy       = s1_valid || s2_valid || s3_valid || half_done_reg || ready_reg || push_valid_reg;

endmodule
