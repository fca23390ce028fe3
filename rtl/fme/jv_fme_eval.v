// Position sweep of the fetched units

module jv_fme_eval (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // CTU parameters
    input wire        ten_bit,
    input wire [11:0] ctu_x,
    input wire [10:0] pmvx,
    input wire [ 8:0] pmvy,
    input wire [22:0] lambda,
    input wire        clean,
    input wire [12:0] clean_x,

    // Fetched unit, released once its footprint is no longer needed
    input  wire        unit_valid,
    output wire        unit_release,
    input  wire [ 1:0] unit_kind,
    input  wire [ 3:0] unit_lanes,
    input  wire [35:0] unit_vx,
    input  wire [27:0] unit_vy,
    input  wire [23:0] unit_x,
    input  wire [ 6:0] unit_pu,
    input  wire [ 3:0] unit_group,
    input  wire        unit_half,

    // Footprint buffer and source copy
    output wire          buf_re,
    output wire          buf_half,
    output wire [   3:0] buf_addr,
    input  wire [5759:0] buf_data,
    input  wire          copied,
    output wire          group_re,
    output wire [   3:0] group_addr,
    input  wire [2559:0] group_data,

    // Result words of each unit in post-order
    output wire         push_valid,
    output wire         push_four,
    output wire [  6:0] push_pu,
    output wire [195:0] push_words,

    output wire busy
);

  localparam [1:0] KIND_8 = 2'd0;
  localparam [1:0] KIND_16 = 2'd1;
  localparam [1:0] KIND_32 = 2'd2;
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_LOAD = 3'd1;
  localparam [2:0] STATE_SETTLE = 3'd2;
  localparam [2:0] STATE_STEP = 3'd3;
  localparam [2:0] STATE_HALF = 3'd4;
  localparam [2:0] STATE_MARK = 3'd5;
  localparam integer DELAY = 12;
  localparam integer CTL_W = 1 + 1 + 1 + 4 + 1 + 1 + 1 + 4 + 7 + 24 + 80;

  reg [2:0] state_reg;
  reg [1:0] kind_reg;
  reg [3:0] lanes_reg;
  reg [35:0] vx_reg;
  reg [27:0] vy_reg;
  reg [23:0] x_reg;
  reg [6:0] pu_reg;
  reg [3:0] group_reg;
  reg half_reg;
  reg quarter_reg;
  reg [3:0] visit_reg;
  reg [3:0] step_reg;
  reg [3:0] load_reg;
  reg [23:0] h_reg;
  reg parity_reg;
  reg released_reg;

  // Visits per pass and the group of the current visit
  wire [3:0] last_visit = (kind_reg == KIND_32) ? 4'd3 : (kind_reg == 2'd3) ? 4'd15 : 4'd0;
  wire [3:0] last_load = (kind_reg == KIND_8) ? 4'd7 : 4'd2;
  wire [3:0] last_step = quarter_reg ? 4'd7 : 4'd8;
  wire single = (kind_reg == KIND_8) || (kind_reg == KIND_16);

  // Load the next visit's tiles into the other buffer while the current visit runs
  reg [3:0] preload_reg;
  wire more_visits = (visit_reg != last_visit) || !quarter_reg;
  wire preload_window = !single && more_visits && (state_reg == STATE_STEP || state_reg == STATE_HALF);
  wire preload = preload_window && preload_reg <= last_load;
  wire preload_ready = preload_reg == last_load + 4'd1;
  wire [3:0] load_visit = (state_reg == STATE_LOAD) ? visit_reg : (visit_reg == last_visit) ? 4'd0 : visit_reg + 4'd1;
  wire load_quarter = (state_reg == STATE_LOAD) ? quarter_reg : quarter_reg || visit_reg == last_visit;
  wire [3:0] load_count = (state_reg == STATE_LOAD) ? load_reg : preload_reg;

  wire [3:0] visit_group = (kind_reg == KIND_32) ? {group_reg[1:0], load_visit[1:0]} :
      (kind_reg == 2'd3) ? load_visit : group_reg;
  wire [1:0] visit_gx = (kind_reg == 2'd3) ? {load_visit[2], load_visit[0]} : {1'b0, load_visit[0]};
  wire [1:0] visit_gy = (kind_reg == 2'd3) ? {load_visit[3], load_visit[1]} : {1'b0, load_visit[1]};
  wire source_ready = copied;
  wire unit_load = ((state_reg == STATE_LOAD) && source_ready) || preload;
  wire final_load = unit_load && load_count == last_load && (single || (load_quarter && load_visit == last_visit));

  // Load the next 8x8 or 16x16 unit into the other buffer while the current one waits for its half
  // decision. Started in that wait, the load ends before the current quarter pass does.
  reg next_loading_reg;
  reg next_ready_reg;
  reg [3:0] next_load_reg;
  reg [1:0] next_kind_reg;
  reg [3:0] next_lanes_reg;
  reg [35:0] next_vx_reg;
  reg [27:0] next_vy_reg;
  reg [23:0] next_x_reg;
  reg [6:0] next_pu_reg;
  reg [3:0] next_group_reg;
  reg next_half_reg;
  wire head_single = (unit_kind == KIND_8) || (unit_kind == KIND_16);
  wire next_start = single && (state_reg == STATE_HALF) && !next_loading_reg && !next_ready_reg && unit_valid
      && !released_reg && head_single && (unit_lanes != 4'd0);
  wire [3:0] next_last_load = (next_kind_reg == KIND_8) ? 4'd7 : 4'd2;
  wire next_final = next_loading_reg && next_load_reg == next_last_load;
  wire load_issue = unit_load || next_loading_reg;

  // Offsets of the eight neighbors in order O
  function [5:0] neighbor;
    input [2:0] index;
    begin
      case (index)
        3'd0: neighbor = {3'b111, 3'b111};
        3'd1: neighbor = {3'b111, 3'b000};
        3'd2: neighbor = {3'b111, 3'b001};
        3'd3: neighbor = {3'b000, 3'b111};
        3'd4: neighbor = {3'b000, 3'b001};
        3'd5: neighbor = {3'b001, 3'b111};
        3'd6: neighbor = {3'b001, 3'b000};
        default: neighbor = {3'b001, 3'b001};
      endcase
    end
  endfunction

  // Position of the current step in every lane
  wire [5:0] quarter_offset = neighbor(step_reg[2:0]);
  wire [5:0] half_offset = neighbor(step_reg[2:0] - 3'd1);
  wire unused_offset = &{1'b0, half_offset[5], half_offset[2]};
  reg  [23:0] step_delta;
  integer k;
  always @(*) begin
    for (k = 0; k < 4; k = k + 1) begin
      if (quarter_reg) begin
        step_delta[6*k+:3]   = h_reg[6*k+:3] + quarter_offset[2:0];
        step_delta[6*k+3+:3] = h_reg[6*k+3+:3] + quarter_offset[5:3];
      end else if (step_reg == 4'd0) begin
        step_delta[6*k+:6] = 6'd0;
      end else begin
        step_delta[6*k+:3]   = {half_offset[1:0], 1'b0};
        step_delta[6*k+3+:3] = {half_offset[4:3], 1'b0};
      end
    end
  end

  // The larger PUs use lane 0 in every lane
  wire eight = (kind_reg == KIND_8);
  reg [79:0] step_mv;
  reg [23:0] lane_delta;
  reg [47:0] lane_x;
  always @(*) begin
    for (k = 0; k < 4; k = k + 1) begin
      lane_delta[6*k+:6] = eight ? step_delta[6*k+:6] : step_delta[5:0];
      lane_x[12*k+:12] = ctu_x + {6'd0, eight ? x_reg[6*k+:6] : x_reg[5:0]};
      step_mv[20*k+:11] = {eight ? vx_reg[9*k+:9] : vx_reg[8:0], 2'b00}
          + {{8{lane_delta[6*k+2]}}, lane_delta[6*k+:3]};
      step_mv[20*k+11+:9] = {eight ? vy_reg[7*k+:7] : vy_reg[6:0], 2'b00}
          + {{6{lane_delta[6*k+5]}}, lane_delta[6*k+3+:3]};
    end
  end

  wire step_issue = (state_reg == STATE_STEP);
  wire mark_issue = (state_reg == STATE_MARK);
  wire half_done;
  wire [23:0] half_delta;

  // Issue sequence
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg    <= STATE_IDLE;
      quarter_reg  <= 1'b0;
      visit_reg    <= 4'd0;
      step_reg     <= 4'd0;
      load_reg     <= 4'd0;
      parity_reg   <= 1'b0;
      released_reg <= 1'b0;
      preload_reg  <= 4'd0;
      next_loading_reg <= 1'b0;
      next_ready_reg   <= 1'b0;
      next_load_reg    <= 4'd0;
    end else begin
      released_reg <= 1'b0;
      if (preload) begin
        preload_reg <= preload_reg + 4'd1;
      end
      if (final_load || next_final) begin
        released_reg <= 1'b1;
      end

      // Next unit load
      if (next_start) begin
        next_loading_reg <= 1'b1;
        next_load_reg    <= 4'd0;
      end
      if (next_loading_reg) begin
        next_load_reg <= next_load_reg + 4'd1;
      end
      if (next_final) begin
        next_loading_reg <= 1'b0;
        next_ready_reg   <= 1'b1;
      end

      case (state_reg)
        STATE_IDLE: begin
          if (unit_valid && !released_reg) begin
            quarter_reg <= 1'b0;
            visit_reg   <= 4'd0;
            step_reg    <= 4'd0;
            load_reg    <= 4'd0;
            state_reg   <= (unit_lanes == 4'd0) ? STATE_MARK : STATE_LOAD;
          end
        end
        STATE_LOAD: begin
          if (load_issue) begin
            load_reg <= load_reg + 4'd1;
            if (load_reg == last_load) begin
              load_reg   <= 4'd0;
              parity_reg <= !parity_reg;
              state_reg  <= STATE_SETTLE;
            end
          end
        end
        STATE_SETTLE: begin
          state_reg <= STATE_STEP;
        end
        STATE_STEP: begin
          step_reg <= step_reg + 4'd1;
          if (step_reg == last_step) begin
            step_reg <= 4'd0;
            if (visit_reg != last_visit) begin
              // The preload has ended, because a visit has more steps than loads
              visit_reg   <= visit_reg + 4'd1;
              parity_reg  <= !parity_reg;
              preload_reg <= 4'd0;
            end else if (!quarter_reg) begin
              visit_reg <= 4'd0;
              state_reg <= STATE_HALF;
            end else if (next_ready_reg) begin
              // Go on with the loaded next unit from its own buffer
              quarter_reg    <= 1'b0;
              visit_reg      <= 4'd0;
              parity_reg     <= !parity_reg;
              next_ready_reg <= 1'b0;
            end else begin
              state_reg <= STATE_IDLE;
            end
          end
        end
        STATE_HALF: begin
          if (half_done && (single || preload_ready)) begin
            quarter_reg <= 1'b1;
            state_reg   <= STATE_STEP;
            if (!single) begin
              parity_reg  <= !parity_reg;
              preload_reg <= 4'd0;
            end
          end
        end
        default: begin
          if (mark_issue) begin
            released_reg <= 1'b1;
            state_reg    <= STATE_IDLE;
          end
        end
      endcase
    end
  end

  // Take the next unit
  always @(posedge clk) begin
    if (state_reg == STATE_IDLE && unit_valid && !released_reg) begin
      kind_reg  <= unit_kind;
      lanes_reg <= unit_lanes;
      vx_reg    <= unit_vx;
      vy_reg    <= unit_vy;
      x_reg     <= unit_x;
      pu_reg    <= unit_pu;
      group_reg <= unit_group;
      half_reg  <= unit_half;
    end
    if (state_reg == STATE_STEP && step_reg == last_step && quarter_reg && visit_reg == last_visit
        && next_ready_reg) begin
      kind_reg  <= next_kind_reg;
      lanes_reg <= next_lanes_reg;
      vx_reg    <= next_vx_reg;
      vy_reg    <= next_vy_reg;
      x_reg     <= next_x_reg;
      pu_reg    <= next_pu_reg;
      group_reg <= next_group_reg;
      half_reg  <= next_half_reg;
    end
    if (next_start) begin
      next_kind_reg  <= unit_kind;
      next_lanes_reg <= unit_lanes;
      next_vx_reg    <= unit_vx;
      next_vy_reg    <= unit_vy;
      next_x_reg     <= unit_x;
      next_pu_reg    <= unit_pu;
      next_group_reg <= unit_group;
      next_half_reg  <= unit_half;
    end
    if (half_done) begin
      h_reg <= half_delta;
    end
  end

  assign unit_release = released_reg;
  assign buf_re = load_issue;
  assign buf_half = next_loading_reg ? next_half_reg : half_reg;
  assign buf_addr = next_loading_reg ? next_load_reg :
      (kind_reg == KIND_8) ? load_count : {1'b0, visit_gy, 1'b0} + load_count;
  // Read the next visit's source only once the last position that uses this buffer has passed the residual
  assign group_re = (state_reg == STATE_LOAD && source_ready && load_reg == 4'd0)
      || (preload_window && state_reg == STATE_STEP && step_reg == 4'd5)
      || (next_loading_reg && next_load_reg == 4'd0);
  assign group_addr = next_loading_reg ? next_group_reg : visit_group;

  // Fill the lane tiles from the footprint rows, one cycle after each read
  reg         fill_valid;
  reg  [ 3:0] fill_load;
  reg  [ 1:0] fill_gx;
  reg         fill_eight;
  reg         fill_source;
  reg         fill_parity;
  reg  [2559:0] tile_reg[0:7];
  reg  [2559:0] source_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      fill_valid <= 1'b0;
    end else begin
      fill_valid <= load_issue;
    end
    fill_load   <= next_loading_reg ? next_load_reg : load_count;
    fill_gx     <= next_loading_reg ? 2'd0 : visit_gx;
    fill_eight  <= next_loading_reg ? (next_kind_reg == KIND_8) : (kind_reg == KIND_8);
    fill_source <= group_re;
    fill_parity <= parity_reg;
  end

  wire unused_load = fill_load[3];
  integer bank;
  integer lane;
  always @(posedge clk) begin
    if (fill_valid) begin
      for (bank = 0; bank < 8; bank = bank + 1) begin
        if (fill_eight) begin
          tile_reg[{fill_parity, fill_load[2:1]}][160*(8*fill_load[0]+bank)+:160] <= buf_data[720*bank+:160];
        end else begin
          for (lane = 0; lane < 4; lane = lane + 1) begin
            if (lane < 2 && 8 * fill_load[1:0] + bank < 16) begin
              tile_reg[4*fill_parity+lane][160*(8*fill_load[1:0]+bank)+:160]
                  <= buf_data[720*bank+160*fill_gx+80*lane+:160];
            end
            if (lane >= 2 && 8 * fill_load[1:0] + bank >= 8) begin
              tile_reg[4*fill_parity+lane][160*(8*fill_load[1:0]+bank-8)+:160]
                  <= buf_data[720*bank+160*fill_gx+80*(lane-2)+:160];
            end
          end
        end
      end
    end
    if (fill_source) begin
      source_reg[fill_parity] <= group_data;
    end
  end

  // Lanes: interpolation, then SATD against the source of the visit
  reg [5:0] parity_pipe;
  always @(posedge clk) begin
    parity_pipe <= {parity_pipe[4:0], !parity_reg};
  end

  wire [83:0] satd;
  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_lane
      wire [  5:0] delta = lane_delta[6*g+:6];
      wire [639:0] pred;
      jv_fme_interp u_interp (
          .clk     (clk),
          .ten_bit (ten_bit),
          .tile    (tile_reg[4*(!parity_reg)+g]),
          .offset_x(!delta[2]),
          .offset_y(!delta[5]),
          .frac_x  (delta[1:0]),
          .frac_y  (delta[4:3]),
          .pred    (pred)
      );
      jv_fme_satd u_satd (
          .clk   (clk),
          .source(source_reg[parity_pipe[5]][640*g+:640]),
          .pred  (pred),
          .satd  (satd[21*g+:21])
      );
    end
  endgenerate

  // Allowed test and rate of every lane's vector
  wire [ 3:0] allowed;
  wire [51:0] rate;
  reg  [ 6:0] pu_size;
  always @(*) begin
    case (kind_reg)
      KIND_8: pu_size = 7'd8;
      KIND_16: pu_size = 7'd16;
      KIND_32: pu_size = 7'd32;
      default: pu_size = 7'd64;
    endcase
  end

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_cost
      jv_fme_cost u_cost (
          .clk    (clk),
          .mvx    (step_mv[20*g+:11]),
          .mvy    (step_mv[20*g+11+:9]),
          .pmvx   (pmvx),
          .pmvy   (pmvy),
          .lambda (lambda),
          .pu_x   (lane_x[12*g+:12]),
          .pu_size(pu_size),
          .clean  (clean),
          .clean_x(clean_x),
          .allowed(allowed[g]),
          .rate   (rate[13*g+:13])
      );
    end
  endgenerate

  // Carry each step's control to its SATD
  wire issue_any = step_issue || mark_issue;
  wire [CTL_W-1:0] control = {
    issue_any,
    mark_issue,
    quarter_reg,
    step_reg,
    visit_reg == 4'd0,
    visit_reg == last_visit,
    eight,
    lanes_reg,
    pu_reg,
    lane_delta,
    step_mv
  };
  reg [CTL_W-1:0] control_pipe[0:DELAY-1];
  reg [3:0] allowed_pipe[3:DELAY-1];
  reg [51:0] rate_pipe[3:DELAY-1];
  integer d;
  always @(posedge clk) begin
    control_pipe[0] <= control;
    for (d = 1; d < DELAY; d = d + 1) begin
      control_pipe[d] <= control_pipe[d-1];
    end
    allowed_pipe[3] <= allowed;
    rate_pipe[3]    <= rate;
    for (d = 4; d < DELAY; d = d + 1) begin
      allowed_pipe[d] <= allowed_pipe[d-1];
      rate_pipe[d]    <= rate_pipe[d-1];
    end
    if (!rst_n || clear) begin
      for (d = 0; d < DELAY; d = d + 1) begin
        control_pipe[d][CTL_W-1] <= 1'b0;
      end
    end
  end

  reg pipe_busy;
  always @(*) begin
    pipe_busy = 1'b0;
    for (d = 0; d < DELAY; d = d + 1) begin
      pipe_busy = pipe_busy | control_pipe[d][CTL_W-1];
    end
  end

  wire [CTL_W-1:0] arrived = control_pipe[DELAY-1];
  wire decide_busy;
  jv_fme_decide u_decide (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .in_valid  (arrived[CTL_W-1]),
      .in_marker (arrived[CTL_W-2]),
      .in_quarter(arrived[CTL_W-3]),
      .in_step   (arrived[CTL_W-4-:4]),
      .in_first  (arrived[CTL_W-8]),
      .in_last   (arrived[CTL_W-9]),
      .in_eight  (arrived[CTL_W-10]),
      .in_lanes  (arrived[CTL_W-11-:4]),
      .in_pu     (arrived[CTL_W-15-:7]),
      .in_delta  (arrived[CTL_W-22-:24]),
      .in_mv     (arrived[79:0]),
      .in_allowed(allowed_pipe[DELAY-1]),
      .in_rate   (rate_pipe[DELAY-1]),
      .in_satd   (satd),
      .half_done (half_done),
      .half_delta(half_delta),
      .push_valid(push_valid),
      .push_four (push_four),
      .push_pu   (push_pu),
      .push_words(push_words),
      .busy      (decide_busy)
  );

  assign busy = pipe_busy || decide_busy || (state_reg != STATE_IDLE && state_reg != STATE_MARK);

endmodule
