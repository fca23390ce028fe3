// RECON job issue and intra prediction

`include "jv_defs.vh"

module jv_rec_pred (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              flush,
    input  wire              enable,
    input  wire              ten_bit,

    // Next job of each component
    input  wire [2:0]        job_valid,
    input  wire [3*`JV_REC_JOB_W-1:0] job_data,
    output wire [2:0]        job_pop,
    input  wire [2:0]        chain_free,
    input  wire [3*6-1:0]    src_count,
    input  wire [3*6-1:0]    mc_count,
    input  wire              x4_room,

    // Substituted reference samples of each component's next job
    input  wire [64*10-1:0]  luma_left,
    input  wire [64*10-1:0]  luma_top,
    input  wire [9:0]        luma_corner,
    input  wire [32*10-1:0]  cb_left,
    input  wire [32*10-1:0]  cb_top,
    input  wire [9:0]        cb_corner,
    input  wire [32*10-1:0]  cr_left,
    input  wire [32*10-1:0]  cr_top,
    input  wire [9:0]        cr_corner,

    // Source beats
    output wire              beat_read,
    output wire [1:0]        beat_comp,
    input  wire [319:0]      beat_data,

    // Motion-compensated beats of inter TUs
    output wire              mc_read,
    input  wire [319:0]      mc_data,

    // Issued job
    output wire              issue_valid,
    output wire [1:0]        issue_comp,
    output wire [5:0]        issue_x,
    output wire [5:0]        issue_y,
    output wire [2:0]        issue_log2,
    output wire              issue_intra,

    // 4x4 path
    output wire              x4_valid,
    output wire [159:0]      x4_source,
    output wire [159:0]      x4_pred,
    output wire              x4_dst,
    output wire [1:0]        x4_comp,
    output wire              x4_intra,

    // Engine B forward beats
    output wire              fwd_valid,
    input  wire              fwd_ready,
    output wire [319:0]      fwd_pred,
    output wire [319:0]      fwd_source,
    output wire [2:0]        fwd_log2,
    output wire              fwd_last,
    output wire [1:0]        fwd_comp,
    output wire              fwd_intra,

    output wire              busy
);

  localparam [5:0] DC = 6'd1;

  function [5:0] job_beats;
    input [2:0] log2;
    begin
      case (log2)
        3'd2: job_beats = 6'd1;
        3'd3: job_beats = 6'd2;
        3'd4: job_beats = 6'd8;
        default: job_beats = 6'd32;
      endcase
    end
  endfunction

  // Mode-dependent smoothing of the references, strong smoothing off
  function smooth;
    input [5:0] mode;
    input [2:0] log2;
    input luma;
    reg [5:0] distance;
    reg [5:0] from_vertical;
    reg [5:0] from_horizontal;
    begin
      from_vertical = (mode > 6'd26) ? mode - 6'd26 : 6'd26 - mode;
      from_horizontal = (mode > 6'd10) ? mode - 6'd10 : 6'd10 - mode;
      distance = (from_vertical < from_horizontal) ? from_vertical : from_horizontal;
      if (!luma || log2 == 3'd2 || mode == DC) begin
        smooth = 1'b0;
      end else if (log2 == 3'd3) begin
        smooth = (distance > 6'd7);
      end else if (log2 == 3'd4) begin
        smooth = (distance > 6'd1);
      end else begin
        smooth = (distance > 6'd0);
      end
    end
  endfunction

  // Hold the job of stages B and C
  reg        b_valid_reg;
  reg        c_active_reg;
  reg [4:0]  c_beat_reg;
  reg        out_valid_reg;

  reg [1:0]  job_comp_reg;
  reg [5:0]  job_mode_reg;
  reg [2:0]  job_log2_reg;
  reg        job_intra_reg;
  reg        job_skip_reg;
  reg        job_smooth_reg;

  // Pick the next job, luma first
  wire [3*3-1:0] job_log2;
  wire [2:0]     job_intra;

  genvar comp;
  generate
    for (comp = 0; comp < 3; comp = comp + 1) begin : g_job
      wire [`JV_REC_JOB_W-1:0] job = job_data[`JV_REC_JOB_W*comp+:`JV_REC_JOB_W];
      assign job_log2[3*comp+:3] = job[`JV_REC_JOB_LOG2];
      assign job_intra[comp] = job[`JV_REC_JOB_INTRA];
      wire unused_job = &{1'b0, job};
    end
  endgenerate

  reg [2:0] eligible;
  integer c;

  always @(*) begin
    for (c = 0; c < 3; c = c + 1) begin
      eligible[c] = enable && job_valid[c] && chain_free[c]
          && (src_count[6*c+:6] >= job_beats(job_log2[3*c+:3]))
          && (job_intra[c] || (mc_count[6*c+:6] >= job_beats(job_log2[3*c+:3])))
          && ((job_log2[3*c+:3] != 3'd2) || x4_room);
    end
  end

  wire [5:0] c_last_beat = job_beats(job_log2_reg) - 6'd1;
  wire c_last = ({1'b0, c_beat_reg} == c_last_beat);
  // Beats of engine B leave stage C straight into the engine, which saves one cycle of the 8x8 chain and,
  // with the engine's two-cycle input phase, two cycles of its period. 4x4 beats go through the register.
  wire c_x4 = (job_log2_reg == 3'd2);
  wire c_advance = c_active_reg && (c_x4 || fwd_ready);
  wire stage_free = !b_valid_reg && (!c_active_reg || (c_last && c_advance));

  wire [1:0] pick = eligible[0] ? 2'd0 : eligible[1] ? 2'd1 : 2'd2;
  wire issue = stage_free && (|eligible);
  wire [`JV_REC_JOB_W-1:0] picked = job_data[`JV_REC_JOB_W*pick+:`JV_REC_JOB_W];
  wire [2:0] picked_log2 = picked[`JV_REC_JOB_LOG2];
  wire [5:0] picked_mode = picked[`JV_REC_JOB_MODE];
  wire picked_smooth = smooth(picked_mode, picked_log2, pick == 2'd0);
  wire picked_intra = picked[`JV_REC_JOB_INTRA];
  wire picked_stage_b = picked_intra && picked_log2[2] && (picked_mode == DC);

  // Stage A: capture the substituted references and their smoothed copy
  reg [64*10-1:0] pick_left;
  reg [64*10-1:0] pick_top;
  reg [9:0]       pick_corner;

  always @(*) begin
    case (pick)
      2'd0: begin
        pick_left   = luma_left;
        pick_top    = luma_top;
        pick_corner = luma_corner;
      end
      2'd1: begin
        pick_left   = {320'd0, cb_left};
        pick_top    = {320'd0, cb_top};
        pick_corner = cb_corner;
      end
      default: begin
        pick_left   = {320'd0, cr_left};
        pick_top    = {320'd0, cr_top};
        pick_corner = cr_corner;
      end
    endcase
  end

  // Smooth with [1 2 1], keeping the last sample of each line; only luma of 8x8 and up uses it
  reg [64*10-1:0] smooth_left;
  reg [64*10-1:0] smooth_top;
  reg [11:0]      filtered;
  reg [6:0]       last_index;
  integer i;

  always @(*) begin
    filtered = 12'd0;
    last_index = (7'd2 << picked_log2) - 7'd1;
    for (i = 0; i < 64; i = i + 1) begin
      if (i[6:0] == last_index || i == 63) begin
        smooth_left[10*i+:10] = pick_left[10*i+:10];
        smooth_top[10*i+:10]  = pick_top[10*i+:10];
      end else begin
        filtered = {2'b00, (i == 0) ? pick_corner : pick_left[10*(i-1)+:10]}
                   + {1'b0, pick_left[10*i+:10], 1'b0} + {2'b00, pick_left[10*(i+1)+:10]} + 12'd2;
        smooth_left[10*i+:10] = filtered[11:2];
        filtered = {2'b00, (i == 0) ? pick_corner : pick_top[10*(i-1)+:10]}
                   + {1'b0, pick_top[10*i+:10], 1'b0} + {2'b00, pick_top[10*(i+1)+:10]} + 12'd2;
        smooth_top[10*i+:10] = filtered[11:2];
      end
    end
  end

  wire [11:0] corner_filtered = {2'b00, pick_left[9:0]} + {1'b0, pick_corner, 1'b0} + {2'b00, pick_top[9:0]} + 12'd2;

  reg [64*10-1:0] raw_left_reg;
  reg [64*10-1:0] raw_top_reg;
  reg [9:0]       raw_corner_reg;
  reg [64*10-1:0] smooth_left_reg;
  reg [64*10-1:0] smooth_top_reg;
  reg [9:0]       smooth_corner_reg;

  always @(posedge clk) begin
    if (issue) begin
      raw_left_reg   <= pick_left;
      raw_top_reg    <= pick_top;
      raw_corner_reg <= pick_corner;
      if (picked_smooth) begin
        smooth_left_reg   <= smooth_left;
        smooth_top_reg    <= smooth_top;
        smooth_corner_reg <= corner_filtered[11:2];
      end
      job_comp_reg   <= pick;
      job_mode_reg   <= picked_mode;
      job_intra_reg  <= picked_intra;
      job_skip_reg   <= picked[`JV_REC_JOB_SKIP];
      job_smooth_reg <= picked_smooth;
    end
  end

  // Reset the block size, which sets the beat count behind fwd_last
  always @(posedge clk) begin
    if (!rst_n) begin
      job_log2_reg <= 3'd0;
    end else if (issue) begin
      job_log2_reg <= picked_log2;
    end
  end

  // Stage B: the DC value of blocks of 8x8 and up
  reg [9:0]  dc_reg;
  reg [16:0] dc_sum;

  always @(*) begin
    dc_sum = 17'd0;
    for (i = 0; i < 32; i = i + 1) begin
      if (i < (1 << job_log2_reg)) begin
        dc_sum = dc_sum + {7'd0, raw_left_reg[10*i+:10]} + {7'd0, raw_top_reg[10*i+:10]};
      end
    end
    dc_sum = (dc_sum + (17'd1 << job_log2_reg)) >> (job_log2_reg + 3'd1);
  end

  always @(posedge clk) begin
    if (b_valid_reg) begin
      dc_reg <= dc_sum[9:0];
    end
  end

  // Stage C: one beat of up to 32 samples a cycle
  wire [129*10-1:0] refs = job_smooth_reg ? {smooth_top_reg, smooth_corner_reg, smooth_left_reg}
                                          : {raw_top_reg, raw_corner_reg, raw_left_reg};
  wire [9:0] ref_top_n = refs[10*(65+(1<<job_log2_reg))+:10];
  wire [9:0] ref_left_n = refs[10*(1<<job_log2_reg)+:10];
  // DC of 4x4 and 8x8 blocks here, so their chains skip stage B
  reg [13:0] small_sum;
  integer k;

  always @(*) begin
    small_sum = 14'd0;
    for (k = 0; k < 8; k = k + 1) begin
      if (k < 4 || job_log2_reg == 3'd3) begin
        small_sum = small_sum + {4'd0, raw_left_reg[10*k+:10]} + {4'd0, raw_top_reg[10*k+:10]};
      end
    end
  end

  wire [13:0] small_total = small_sum + ((job_log2_reg == 3'd3) ? 14'd8 : 14'd4);
  wire [9:0] dc_value = (job_log2_reg == 3'd2) ? small_total[12:3] : (job_log2_reg == 3'd3) ? small_total[13:4] : dc_reg;

  reg [9:0] value_c;
  always @(*) begin
    case (job_mode_reg)
      6'd0: value_c = ref_top_n;
      6'd1: value_c = dc_value;
      6'd10: value_c = refs[9:0];
      6'd26: value_c = refs[10*65+:10];
      default: value_c = 10'd0;
    endcase
  end

  wire [9:0] maximum = ten_bit ? 10'd1023 : 10'd255;

  wire unused_bits = &{1'b0, picked[`JV_REC_JOB_LEFT], picked[`JV_REC_JOB_CORNER], picked[`JV_REC_JOB_TOP], filtered[1:0], corner_filtered[1:0], small_total[2:0], dc_sum[16:10]};

  // Derive the lane control of the next beat: the issued job's first beat, or the following beat
  wire next_from_issue = issue && !picked_stage_b;
  wire load_control = next_from_issue || b_valid_reg || (c_advance && !c_last);
  wire [5:0] control_mode = next_from_issue ? picked_mode : job_mode_reg;
  wire [2:0] control_log2 = next_from_issue ? picked_log2 : job_log2_reg;
  wire control_luma = next_from_issue ? (pick == 2'd0) : (job_comp_reg == 2'd0);
  wire [4:0] control_beat = (next_from_issue || b_valid_reg) ? 5'd0 : c_beat_reg + 5'd1;

  wire [32*51-1:0] control_next;
  reg  [32*51-1:0] control_reg;
  wire [319:0]     pred_beat;

  genvar lane;
  generate
    for (lane = 0; lane < 32; lane = lane + 1) begin : g_lane
      jv_rec_lane_ctl #(
          .LANE(lane)
      ) u_control (
          .mode    (control_mode),
          .log2    (control_log2),
          .luma    (control_luma),
          .beat    (control_beat),
          .tap_a   (control_next[51*lane+0+:8]),
          .tap_b   (control_next[51*lane+8+:8]),
          .weight_a(control_next[51*lane+16+:7]),
          .weight_b(control_next[51*lane+23+:7]),
          .weight_c(control_next[51*lane+30+:6]),
          .weight_d(control_next[51*lane+36+:6]),
          .round   (control_next[51*lane+42+:6]),
          .shift   (control_next[51*lane+48+:3])
      );

      jv_rec_lane u_lane (
          .refs    (refs),
          .tap_a   (control_reg[51*lane+0+:8]),
          .tap_b   (control_reg[51*lane+8+:8]),
          .weight_a(control_reg[51*lane+16+:7]),
          .weight_b(control_reg[51*lane+23+:7]),
          .weight_c(control_reg[51*lane+30+:6]),
          .weight_d(control_reg[51*lane+36+:6]),
          .round   (control_reg[51*lane+42+:6]),
          .shift   (control_reg[51*lane+48+:3]),
          .value_c (value_c),
          .value_d (ref_left_n),
          .maximum (maximum),
          .sample  (pred_beat[10*lane+:10])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (load_control) begin
      control_reg <= control_next;
    end
  end

  // Advance the stages
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      b_valid_reg   <= 1'b0;
      c_active_reg  <= 1'b0;
      c_beat_reg    <= 5'd0;
      out_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= issue && picked_stage_b;
      if (next_from_issue || b_valid_reg) begin
        c_active_reg <= 1'b1;
        c_beat_reg   <= 5'd0;
      end else if (c_advance) begin
        c_active_reg <= !c_last;
        c_beat_reg   <= c_beat_reg + 1'b1;
      end
      out_valid_reg <= c_advance && c_x4;
    end
  end

  // Inter TUs take the motion-compensated beat, and a skip CU codes it against itself, so its residual is zero
  wire [319:0] beat_pred = job_intra_reg ? pred_beat : mc_data;
  wire [319:0] beat_source = job_skip_reg ? mc_data : beat_data;

  // Register the 4x4 block with its source
  reg [159:0] out_pred_reg;
  reg [159:0] out_source_reg;
  reg [1:0]   out_comp_reg;
  reg         out_intra_reg;

  always @(posedge clk) begin
    if (c_advance && c_x4) begin
      out_pred_reg   <= beat_pred[159:0];
      out_source_reg <= beat_source[159:0];
      out_comp_reg   <= job_comp_reg;
      out_intra_reg  <= job_intra_reg;
    end
  end

  // Outputs
  assign job_pop     = {3{issue}} & {pick == 2'd2, pick == 2'd1, pick == 2'd0};
  assign beat_read   = next_from_issue || b_valid_reg || (c_advance && !c_last);
  assign beat_comp   = next_from_issue ? pick : job_comp_reg;
  assign mc_read     = beat_read && !(next_from_issue ? picked_intra : job_intra_reg);
  assign issue_valid = issue;
  assign issue_comp  = pick;
  assign issue_x     = picked[`JV_REC_JOB_X];
  assign issue_y     = picked[`JV_REC_JOB_Y];
  assign issue_log2  = picked_log2;
  assign issue_intra = picked[`JV_REC_JOB_INTRA];
  assign x4_valid    = out_valid_reg;
  assign x4_source   = out_source_reg;
  assign x4_pred     = out_pred_reg;
  assign x4_dst      = (out_comp_reg == 2'd0) && out_intra_reg;
  assign x4_comp     = out_comp_reg;
  assign x4_intra    = out_intra_reg;
  assign fwd_valid   = c_active_reg && !c_x4;
  assign fwd_pred    = beat_pred;
  assign fwd_source  = beat_source;
  assign fwd_log2    = job_log2_reg;
  assign fwd_last    = c_last;
  assign fwd_comp    = job_comp_reg;
  assign fwd_intra   = job_intra_reg;
  assign busy        = b_valid_reg || c_active_reg || out_valid_reg;

endmodule
