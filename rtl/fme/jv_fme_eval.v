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
    input  wire [ 4:0] unit_base,

    // Footprint buffer and source copy
    output wire          buf_re,
    output wire [   4:0] buf_addr,
    input  wire [5759:0] buf_data,
    input  wire          copied,
    input  wire [   4:0] groups_ready,
    input  wire          source_write,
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
  localparam integer CTL_W = 1 + 1 + 1 + 1 + 4 + 1 + 1 + 1 + 4 + 7 + 24 + 80;
  localparam integer RECORD_W = 110;
  localparam [2:0] COOL = 3'd4;

  reg [2:0] state_reg;
  reg multi_reg;
  reg [1:0] kind_reg;
  reg [3:0] lanes_reg;
  reg [35:0] vx_reg;
  reg [27:0] vy_reg;
  reg [23:0] x_reg;
  reg [6:0] pu_reg;
  reg [3:0] group_reg;
  reg [4:0] base_reg;
  reg quarter_reg;
  reg [3:0] visit_reg;
  reg [3:0] step_reg;
  reg [3:0] load_reg;
  reg parity_reg;
  reg released_reg;
  reg state_toggle_reg;
  reg decision_reg;
  reg [1:0] run_set_reg;
  reg [2*24-1:0] h_reg;
  reg [1:0] half_ready_reg;

  // Tile sets: held from the load of a single-visit unit to its last quarter position, then cooled so that
  // the positions in flight read their source before it is replaced
  reg [2:0] set_held_reg;
  reg [3*3-1:0] set_cool_reg;
  reg [3*RECORD_W-1:0] record_reg;

  function [RECORD_W-1:0] set_record;
    input [3*RECORD_W-1:0] records;
    input [1:0] set;
    begin
      case (set)
        2'd0: set_record = records[0+:RECORD_W];
        2'd1: set_record = records[RECORD_W+:RECORD_W];
        default: set_record = records[2*RECORD_W+:RECORD_W];
      endcase
    end
  endfunction

  // Loaded units waiting for their half pass, oldest first
  reg [1:0] loaded_count_reg;
  reg [3*2-1:0] loaded_set_reg;

  // Units waiting for their quarter pass, oldest first: markers with their PU count, and units with their
  // set and decision state, at most two of them
  reg [1:0] pending_count_reg;
  reg [1:0] pending_units_reg;
  reg [2:0] pending_marker_reg;
  reg [3*7-1:0] pending_pus_reg;
  reg [3*2-1:0] pending_set_reg;
  reg [2:0] pending_state_reg;

  // Loader of single-visit units into a free set
  reg loader_active_reg;
  reg [1:0] loader_set_reg;
  reg [3:0] loader_count_reg;
  reg loader_first_reg;

  // Visits per pass of the multi-visit units and the group of the current visit
  wire [3:0] last_visit = (kind_reg == KIND_32) ? 4'd3 : (kind_reg == 2'd3) ? 4'd15 : 4'd0;
  wire [3:0] last_step = quarter_reg ? 4'd7 : 4'd8;
  wire eight = (kind_reg == KIND_8);

  // Load the next visit's tiles into the other set while the current visit runs
  reg [3:0] preload_reg;
  wire more_visits = (visit_reg != last_visit) || !quarter_reg;
  wire preload_window = multi_reg && more_visits && (state_reg == STATE_STEP || state_reg == STATE_HALF);
  wire preload = preload_window && preload_reg <= 4'd2;
  wire preload_ready = preload_reg == 4'd3;
  wire [3:0] load_visit = (state_reg == STATE_LOAD) ? visit_reg : (visit_reg == last_visit) ? 4'd0 : visit_reg + 4'd1;
  wire load_quarter = (state_reg == STATE_LOAD) ? quarter_reg : quarter_reg || visit_reg == last_visit;
  wire [3:0] load_count = (state_reg == STATE_LOAD) ? load_reg : preload_reg;

  wire [3:0] visit_group = (kind_reg == KIND_32) ? {group_reg[1:0], load_visit[1:0]} : load_visit;
  wire [1:0] visit_gx = (kind_reg == 2'd3) ? {load_visit[2], load_visit[0]} : {1'b0, load_visit[0]};
  wire [1:0] visit_gy = (kind_reg == 2'd3) ? {load_visit[3], load_visit[1]} : {1'b0, load_visit[1]};
  wire multi_load = (multi_reg && state_reg == STATE_LOAD && copied) || preload;
  wire final_load = multi_load && load_count == 4'd2 && load_quarter && load_visit == last_visit;
  wire multi_group_re = (multi_reg && state_reg == STATE_LOAD && copied && load_reg == 4'd0)
      || (preload_window && state_reg == STATE_STEP && step_reg == 4'd5);

  // Free sets, lowest first
  wire [2:0] set_free;
  genvar s;
  generate
    for (s = 0; s < 3; s = s + 1) begin : g_set_free
      assign set_free[s] = !set_held_reg[s] && set_cool_reg[3*s+:3] == 3'd0;
    end
  endgenerate
  wire [1:0] free_set = set_free[0] ? 2'd0 : set_free[1] ? 2'd1 : 2'd2;

  // Head of the queue
  wire head_open = unit_valid && !released_reg;
  wire head_single = (unit_kind == KIND_8) || (unit_kind == KIND_16);
  wire head_marker = head_open && unit_lanes == 4'd0;
  wire head_load = head_open && head_single && unit_lanes != 4'd0;
  wire head_multi = head_open && !head_single && unit_lanes != 4'd0;

  // Take a single-visit unit into a free set once its source group is copied
  wire loader_take = !loader_active_reg && head_load && set_free != 3'd0 && groups_ready > {1'b0, unit_group};
  wire [RECORD_W-1:0] loader_record = set_record(record_reg, loader_set_reg);
  wire loader_eight = loader_record[1:0] == KIND_8;
  wire unused_record = &{1'b0, loader_record[100:2], group_reg[3:2]};
  wire loader_stall = loader_first_reg && (source_write || multi_group_re);
  wire loader_read = loader_active_reg && !loader_stall;

  // Read the two blocks of each 8x8 lane with a vector, and the three blocks of a 16x16 unit
  function [2:0] lane_after;
    input [3:0] vectors;
    input [1:0] lane;
    integer m;
    begin
      lane_after = 3'd4;
      for (m = 3; m >= 0; m = m - 1) begin
        if (vectors[m] && m > lane) begin
          lane_after = m[2:0];
        end
      end
    end
  endfunction

  wire [2:0] loader_next_lane = lane_after(loader_record[5:2], loader_count_reg[2:1]);
  wire [1:0] head_first_lane = unit_lanes[0] ? 2'd0 : unit_lanes[1] ? 2'd1 : unit_lanes[2] ? 2'd2 : 2'd3;
  wire loader_final = loader_read
      && (loader_eight ? loader_count_reg[0] && loader_next_lane[2] : loader_count_reg == 4'd2);

  // Pass choice, made when nothing issues or in the last position of a single-visit pass
  wire decision = !multi_reg && (state_reg == STATE_IDLE || state_reg == STATE_MARK
      || (state_reg == STATE_STEP && step_reg == last_step));
  wire oldest_ready = pending_count_reg != 2'd0
      && (pending_marker_reg[0] || half_ready_reg[pending_state_reg[0]]);
  wire start_quarter = decision && oldest_ready
      && (pending_marker_reg[0] || pending_units_reg == 2'd2 || loaded_count_reg == 2'd0);
  wire start_half = decision && !start_quarter && pending_units_reg != 2'd2 && pending_count_reg != 2'd3
      && loaded_count_reg != 2'd0;
  wire drained = pending_count_reg == 2'd0 && loaded_count_reg == 2'd0 && !loader_active_reg;
  // Take a marker at the head into the pending list in any cycle, or issue it at once when nothing waits
  wire marker_open = loaded_count_reg == 2'd0 && !loader_active_reg && head_marker;
  wire direct_marker = marker_open && decision && !start_quarter && !start_half && pending_count_reg == 2'd0;
  wire take_marker = marker_open && !direct_marker && pending_count_reg != 2'd3;
  wire take_multi = decision && !start_quarter && !start_half && drained && head_multi && set_free == 3'b111;
  wire [1:0] pending_push = pending_count_reg - (start_quarter ? 2'd1 : 2'd0);
  wire finish_quarter = !multi_reg && state_reg == STATE_STEP && quarter_reg && step_reg == last_step;
  wire [RECORD_W-1:0] half_record = set_record(record_reg, loaded_set_reg[0+:2]);
  wire [RECORD_W-1:0] quarter_record = set_record(record_reg, pending_set_reg[0+:2]);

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
  wire [23:0] h_delta = h_reg[24*decision_reg+:24];
  reg  [23:0] step_delta;
  integer k;
  always @(*) begin
    for (k = 0; k < 4; k = k + 1) begin
      if (quarter_reg) begin
        step_delta[6*k+:3]   = h_delta[6*k+:3] + quarter_offset[2:0];
        step_delta[6*k+3+:3] = h_delta[6*k+3+:3] + quarter_offset[5:3];
      end else if (step_reg == 4'd0) begin
        step_delta[6*k+:6] = 6'd0;
      end else begin
        step_delta[6*k+:3]   = {half_offset[1:0], 1'b0};
        step_delta[6*k+3+:3] = {half_offset[4:3], 1'b0};
      end
    end
  end

  // The larger PUs use lane 0 in every lane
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
  wire half_state;
  wire [23:0] half_delta;
  wire [1:0] issue_set = multi_reg ? {1'b0, !parity_reg} : run_set_reg;

  // Issue sequence
  integer n;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg         <= STATE_IDLE;
      multi_reg         <= 1'b0;
      quarter_reg       <= 1'b0;
      visit_reg         <= 4'd0;
      step_reg          <= 4'd0;
      load_reg          <= 4'd0;
      parity_reg        <= 1'b0;
      released_reg      <= 1'b0;
      preload_reg       <= 4'd0;
      state_toggle_reg  <= 1'b0;
      decision_reg      <= 1'b0;
      half_ready_reg    <= 2'b00;
      set_held_reg      <= 3'b000;
      loaded_count_reg  <= 2'd0;
      pending_count_reg <= 2'd0;
      pending_units_reg <= 2'd0;
      loader_active_reg <= 1'b0;
      loader_count_reg  <= 4'd0;
      loader_first_reg  <= 1'b0;
      for (n = 0; n < 3; n = n + 1) begin
        set_cool_reg[3*n+:3] <= 3'd0;
      end
    end else begin
      released_reg <= 1'b0;
      if (preload) begin
        preload_reg <= preload_reg + 4'd1;
      end
      if (final_load || loader_final || take_marker || direct_marker) begin
        released_reg <= 1'b1;
      end
      for (n = 0; n < 3; n = n + 1) begin
        if (set_cool_reg[3*n+:3] != 3'd0) begin
          set_cool_reg[3*n+:3] <= set_cool_reg[3*n+:3] - 3'd1;
        end
      end

      // Half decisions
      if (half_done) begin
        half_ready_reg[half_state] <= 1'b1;
      end

      // Loader
      if (loader_take) begin
        loader_active_reg        <= 1'b1;
        loader_set_reg           <= free_set;
        loader_count_reg         <= (unit_kind == KIND_8) ? {1'b0, head_first_lane, 1'b0} : 4'd0;
        loader_first_reg         <= 1'b1;
        set_held_reg[free_set]   <= 1'b1;
      end
      if (loader_read) begin
        loader_first_reg <= 1'b0;
        loader_count_reg <= loader_count_reg + 4'd1;
        if (loader_eight && loader_count_reg[0]) begin
          loader_count_reg <= {1'b0, loader_next_lane[1:0], 1'b0};
        end
      end
      if (loader_final) begin
        loader_active_reg <= 1'b0;
      end

      // Loaded units: push at the last read, pop at the half start
      if (loader_final && !start_half) begin
        loaded_set_reg[2*loaded_count_reg+:2] <= loader_set_reg;
        loaded_count_reg <= loaded_count_reg + 2'd1;
      end else if (start_half) begin
        loaded_set_reg[0+:2] <= loaded_set_reg[2+:2];
        loaded_set_reg[2+:2] <= loaded_set_reg[4+:2];
        if (loader_final) begin
          loaded_set_reg[2*(loaded_count_reg-2'd1)+:2] <= loader_set_reg;
        end else begin
          loaded_count_reg <= loaded_count_reg - 2'd1;
        end
      end

      // Pending units: push at the half start or the marker, pop at the quarter start
      if (start_quarter) begin
        for (n = 0; n < 2; n = n + 1) begin
          pending_marker_reg[n] <= pending_marker_reg[n+1];
          pending_pus_reg[7*n+:7]    <= pending_pus_reg[7*(n+1)+:7];
          pending_set_reg[2*n+:2]    <= pending_set_reg[2*(n+1)+:2];
          pending_state_reg[n]  <= pending_state_reg[n+1];
        end
        if (!pending_marker_reg[0]) begin
          half_ready_reg[pending_state_reg[0]] <= 1'b0;
        end
      end
      if (start_half || take_marker) begin
        pending_marker_reg[pending_push] <= take_marker;
        pending_pus_reg[7*pending_push+:7]    <= unit_pu;
        pending_set_reg[2*pending_push+:2]    <= loaded_set_reg[0+:2];
        pending_state_reg[pending_push]  <= state_toggle_reg;
      end
      pending_count_reg <= pending_count_reg + (start_half || take_marker ? 2'd1 : 2'd0)
          - (start_quarter ? 2'd1 : 2'd0);
      pending_units_reg <= pending_units_reg + (start_half ? 2'd1 : 2'd0)
          - (start_quarter && !pending_marker_reg[0] ? 2'd1 : 2'd0);

      // Release the set after the last quarter position
      if (finish_quarter) begin
        set_held_reg[run_set_reg] <= 1'b0;
        set_cool_reg[3*run_set_reg+:3] <= COOL;
      end

      // Single-visit passes and markers
      if (start_half) begin
        state_toggle_reg <= !state_toggle_reg;
        decision_reg     <= state_toggle_reg;
        run_set_reg      <= loaded_set_reg[0+:2];
        quarter_reg      <= 1'b0;
        step_reg         <= 4'd0;
        visit_reg        <= 4'd0;
        state_reg        <= STATE_STEP;
      end else if (start_quarter) begin
        decision_reg <= pending_state_reg[0];
        run_set_reg  <= pending_set_reg[0+:2];
        quarter_reg  <= 1'b1;
        step_reg     <= 4'd0;
        visit_reg    <= 4'd0;
        state_reg    <= pending_marker_reg[0] ? STATE_MARK : STATE_STEP;
      end else if (direct_marker) begin
        state_reg <= STATE_MARK;
      end else if (take_multi) begin
        multi_reg        <= 1'b1;
        set_held_reg[0]  <= 1'b1;
        set_held_reg[1]  <= 1'b1;
        state_toggle_reg <= !state_toggle_reg;
        decision_reg     <= state_toggle_reg;
        quarter_reg      <= 1'b0;
        visit_reg        <= 4'd0;
        step_reg         <= 4'd0;
        load_reg         <= 4'd0;
        preload_reg      <= 4'd0;
        state_reg        <= STATE_LOAD;
      end else if (decision) begin
        state_reg <= STATE_IDLE;
      end else if (state_reg == STATE_STEP && !multi_reg) begin
        step_reg <= step_reg + 4'd1;
      end

      // Multi-visit passes
      if (multi_reg) begin
        case (state_reg)
          STATE_LOAD: begin
            if (multi_load) begin
              load_reg <= load_reg + 4'd1;
              if (load_reg == 4'd2) begin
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
              end else begin
                multi_reg       <= 1'b0;
                set_held_reg[0] <= 1'b0;
                set_held_reg[1] <= 1'b0;
                set_cool_reg[0+:3] <= COOL;
                set_cool_reg[3+:3] <= COOL;
                state_reg       <= STATE_IDLE;
              end
            end
          end
          default: begin
            if (half_ready_reg[decision_reg] && preload_ready) begin
              half_ready_reg[decision_reg] <= 1'b0;
              quarter_reg <= 1'b1;
              parity_reg  <= !parity_reg;
              preload_reg <= 4'd0;
              state_reg   <= STATE_STEP;
            end
          end
        endcase
      end
    end
  end

  // Unit of the pass
  integer set_index;
  always @(posedge clk) begin
    for (set_index = 0; set_index < 3; set_index = set_index + 1) begin
      if (loader_take && free_set == set_index[1:0]) begin
        record_reg[RECORD_W*set_index+:RECORD_W] <= {unit_base, unit_group, unit_pu, unit_x, unit_vy, unit_vx, unit_lanes, unit_kind};
      end
    end
    if (start_half || (start_quarter && !pending_marker_reg[0])) begin
      {base_reg, group_reg, pu_reg, x_reg, vy_reg, vx_reg, lanes_reg, kind_reg} <=
          start_half ? half_record : quarter_record;
    end else if (start_quarter || direct_marker) begin
      pu_reg    <= start_quarter ? pending_pus_reg[0+:7] : unit_pu;
      lanes_reg <= 4'd0;
    end else if (take_multi) begin
      kind_reg  <= unit_kind;
      lanes_reg <= unit_lanes;
      vx_reg    <= unit_vx;
      vy_reg    <= unit_vy;
      x_reg     <= unit_x;
      pu_reg    <= unit_pu;
      group_reg <= unit_group;
      base_reg  <= unit_base;
    end
    if (half_done) begin
      h_reg[24*half_state+:24] <= half_delta;
    end
  end

  // Footprint and source reads of the loader and of the multi-visit preloads, which never overlap
  assign unit_release = released_reg;
  assign buf_re = loader_read || multi_load;
  reg [1:0] loader_slot;
  always @(*) begin
    loader_slot = 2'd0;
    for (k = 0; k < 3; k = k + 1) begin
      if (k < loader_count_reg[2:1] && loader_record[2+k]) begin
        loader_slot = loader_slot + 2'd1;
      end
    end
  end
  wire [3:0] loader_block = loader_eight ? {1'b0, loader_slot, loader_count_reg[0]} : loader_count_reg;
  wire [3:0] buf_offset = loader_active_reg ? loader_block : {1'b0, visit_gy, 1'b0} + load_count;
  wire [4:0] buf_base = loader_active_reg ? loader_record[109:105] : base_reg;
  wire [5:0] buf_sum = {1'b0, buf_base} + {2'd0, buf_offset};
  assign buf_addr = (buf_sum >= 6'd27) ? buf_sum[4:0] - 5'd27 : buf_sum[4:0];
  assign group_re = multi_group_re || (loader_read && loader_first_reg);
  assign group_addr = multi_group_re ? visit_group : loader_record[104:101];

  // Fill the lane tiles from the footprint rows, one cycle after each read
  reg         fill_valid;
  reg  [ 3:0] fill_load;
  reg  [ 1:0] fill_gx;
  reg         fill_eight;
  reg         fill_source;
  reg  [ 1:0] fill_set;
  reg  [ 1:0] fill_source_set;
  reg  [3*2560-1:0] source_reg;
  wire [12*2560-1:0] tiles;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      fill_valid <= 1'b0;
    end else begin
      fill_valid <= buf_re;
    end
    fill_load       <= loader_active_reg ? loader_count_reg : load_count;
    fill_gx         <= loader_active_reg ? 2'd0 : visit_gx;
    fill_eight      <= loader_active_reg ? loader_eight : 1'b0;
    fill_set        <= loader_active_reg ? loader_set_reg : {1'b0, parity_reg};
    fill_source     <= group_re;
    fill_source_set <= multi_group_re ? {1'b0, parity_reg} : loader_set_reg;
  end

  wire unused_load = fill_load[3];

  // Pick the 16 samples of the visit's group from every footprint row, for the left and the right lanes
  reg [8*240-1:0] visit_rows;
  integer row;
  always @(*) begin
    for (row = 0; row < 8; row = row + 1) begin
      case (fill_gx)
        2'd0: visit_rows[240*row+:240] = buf_data[720*row+:240];
        2'd1: visit_rows[240*row+:240] = buf_data[720*row+160+:240];
        2'd2: visit_rows[240*row+:240] = buf_data[720*row+320+:240];
        default: visit_rows[240*row+:240] = buf_data[720*row+480+:240];
      endcase
    end
  end

  // Write each tile row from its own bank, so that every select below is constant
  genvar t;
  genvar r;
  generate
    for (t = 0; t < 12; t = t + 1) begin : g_tile
      localparam integer TILE_SET = t / 4;
      localparam integer TILE_LANE = t % 4;
      wire tile_fill = fill_valid && fill_set == TILE_SET[1:0];

      for (r = 0; r < 16; r = r + 1) begin : g_row
        localparam integer BANK = r % 8;
        localparam integer EIGHT_LOAD = 2 * TILE_LANE + r / 8;
        localparam integer VISIT_LOAD = (TILE_LANE < 2) ? r / 8 : r / 8 + 1;
        reg [159:0] row_reg;
        wire eight_write = fill_eight && fill_load[2:0] == EIGHT_LOAD[2:0];
        wire visit_write = !fill_eight && fill_load[1:0] == VISIT_LOAD[1:0];

        always @(posedge clk) begin
          if (tile_fill && eight_write) begin
            row_reg <= buf_data[720*BANK+:160];
          end else if (tile_fill && visit_write) begin
            row_reg <= visit_rows[240*BANK+80*(TILE_LANE%2)+:160];
          end
        end

        assign tiles[2560*t+160*r+:160] = row_reg;
      end
    end
  endgenerate

  // Keep the source of each set
  genvar source_set;
  generate
    for (source_set = 0; source_set < 3; source_set = source_set + 1) begin : g_source
      always @(posedge clk) begin
        if (fill_source && fill_source_set == source_set) begin
          source_reg[2560*source_set+:2560] <= group_data;
        end
      end
    end
  endgenerate

  // Lanes: interpolation, then SATD against the source of the visit
  reg [11:0] set_pipe;
  always @(posedge clk) begin
    set_pipe <= {set_pipe[9:0], issue_set};
  end

  wire [83:0] satd;
  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_lane
      wire [  5:0] delta = lane_delta[6*g+:6];
      wire [639:0] pred;
      reg  [2559:0] tile;
      reg  [ 639:0] source;

      // Select the set of the issue and, twelve cycles later, its source
      always @(*) begin
        case (issue_set)
          2'd0: tile = tiles[2560*g+:2560];
          2'd1: tile = tiles[2560*(4+g)+:2560];
          default: tile = tiles[2560*(8+g)+:2560];
        endcase
        case (set_pipe[11:10])
          2'd0: source = source_reg[640*g+:640];
          2'd1: source = source_reg[2560+640*g+:640];
          default: source = source_reg[5120+640*g+:640];
        endcase
      end

      jv_fme_interp u_interp (
          .clk     (clk),
          .ten_bit (ten_bit),
          .tile    (tile),
          .offset_x(!delta[2]),
          .offset_y(!delta[5]),
          .frac_x  (delta[1:0]),
          .frac_y  (delta[4:3]),
          .pred    (pred)
      );
      jv_fme_satd u_satd (
          .clk   (clk),
          .source(source),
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
    decision_reg,
    step_reg,
    visit_reg == 4'd0,
    visit_reg == last_visit,
    eight,
    lanes_reg,
    pu_reg,
    lane_delta,
    step_mv
  };
  reg [DELAY*CTL_W-1:0] control_pipe;
  reg [(DELAY-3)*4-1:0] allowed_pipe;
  reg [(DELAY-3)*52-1:0] rate_pipe;
  integer d;
  always @(posedge clk) begin
    control_pipe <= {control_pipe[(DELAY-1)*CTL_W-1:0], control};
    allowed_pipe <= {allowed_pipe[(DELAY-4)*4-1:0], allowed};
    rate_pipe    <= {rate_pipe[(DELAY-4)*52-1:0], rate};
    if (!rst_n || clear) begin
      for (d = 0; d < DELAY; d = d + 1) begin
        control_pipe[CTL_W*d+CTL_W-1] <= 1'b0;
      end
    end
  end

  reg pipe_busy;
  always @(*) begin
    pipe_busy = 1'b0;
    for (d = 0; d < DELAY; d = d + 1) begin
      pipe_busy = pipe_busy | control_pipe[CTL_W*d+CTL_W-1];
    end
  end

  wire [CTL_W-1:0] arrived = control_pipe[CTL_W*(DELAY-1)+:CTL_W];
  wire decide_busy;
  jv_fme_decide u_decide (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .in_valid  (arrived[CTL_W-1]),
      .in_marker (arrived[CTL_W-2]),
      .in_quarter(arrived[CTL_W-3]),
      .in_state  (arrived[CTL_W-4]),
      .in_step   (arrived[CTL_W-5-:4]),
      .in_first  (arrived[CTL_W-9]),
      .in_last   (arrived[CTL_W-10]),
      .in_eight  (arrived[CTL_W-11]),
      .in_lanes  (arrived[CTL_W-12-:4]),
      .in_pu     (arrived[CTL_W-16-:7]),
      .in_delta  (arrived[CTL_W-23-:24]),
      .in_mv     (arrived[79:0]),
      .in_allowed(allowed_pipe[4*(DELAY-4)+:4]),
      .in_rate   (rate_pipe[52*(DELAY-4)+:52]),
      .in_satd   (satd),
      .half_done (half_done),
      .half_state(half_state),
      .half_delta(half_delta),
      .push_valid(push_valid),
      .push_four (push_four),
      .push_pu   (push_pu),
      .push_words(push_words),
      .busy      (decide_busy)
  );

  assign busy = pipe_busy || decide_busy || state_reg != STATE_IDLE || loader_active_reg
      || loaded_count_reg != 2'd0 || pending_count_reg != 2'd0;

endmodule
