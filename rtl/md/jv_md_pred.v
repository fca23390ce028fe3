// Prediction, residual and the beat feed of engine A

`include "jv_defs.vh"

module jv_md_pred (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        flush,
    input  wire                        ten_bit,

    // Transform units with their references
    input  wire                        ref_valid,
    output wire                        ref_ready,
    input  wire [969:0]                ref_array,
    input  wire [`JV_MD_SCALARS_W-1:0] ref_scalars,
    input  wire [`JV_MD_TU_W-1:0]      ref_tu,

    // Source copy
    output wire                        store_rd_en,
    output wire [6:0]                  store_rd_addr,
    input  wire [639:0]                store_rd_data,

    // Prediction copies of the inter evaluations
    output wire                        copy_rd_en,
    output wire [6:0]                  copy_rd_addr,
    output wire                        copy_rd_lower,
    input  wire [639:0]                copy_rd_data,
    output wire                        inter_done,
    output wire [6:0]                  inter_units,

    // Residual beats to engine A
    output wire                        xfm_valid,
    input  wire                        xfm_ready,
    output wire [`JV_XFM_BEAT_W-1:0]   xfm_data,
    output wire [`JV_XFM_SIZE_W-1:0]   xfm_size,
    output wire                        xfm_dst,
    output wire                        xfm_last,
    output wire [`JV_MD_USER_W-1:0]    xfm_user,

    output wire                        idle
);

  localparam DEPTH = 6;
  localparam LATENCY = 5;

  // Beat FIFO entry
  localparam BEAT_LAST = 0;
  localparam BEAT_DATA = BEAT_LAST + 1;
  localparam BEAT_SIZE = BEAT_DATA + `JV_XFM_BEAT_W;
  localparam BEAT_DST  = BEAT_SIZE + `JV_XFM_SIZE_W;
  localparam BEAT_USER = BEAT_DST + 1;
  localparam BEAT_W    = BEAT_USER + `JV_MD_USER_W;

  // Attributes of a half-beat
  localparam META_PAIR      = 0;
  localparam META_HALF      = 1;
  localparam META_LAST      = 2;
  localparam META_DST       = 3;
  localparam META_EVAL_LAST = 4;
  localparam META_CHROMA    = 5;
  localparam META_INTER     = 6;
  localparam META_W         = 7;

  // Issue one half-beat of 16 samples a cycle; a beat needs a FIFO entry reserved by its first half
  wire [1:0] tu_plane = ref_tu[`JV_MD_TU_PLANE];
  wire [5:0] tu_x = ref_tu[`JV_MD_TU_X];
  wire [5:0] tu_y = ref_tu[`JV_MD_TU_Y];
  wire [1:0] tu_size = ref_tu[`JV_MD_TU_SIZE];
  wire [5:0] tu_mode = ref_tu[`JV_MD_TU_MODE];
  wire       tu_dst = ref_tu[`JV_MD_TU_DST];
  wire       tu_second = ref_tu[`JV_MD_TU_SECOND];
  wire       tu_eval_last = ref_tu[`JV_MD_TU_EVAL_LAST];
  wire       tu_inter = ref_tu[`JV_MD_TU_INTER];
  wire       tu_free = ref_tu[`JV_MD_TU_FREE];
  wire [1:0] cu_level = ref_tu[`JV_MD_TU_CU_LEVEL];
  wire [2:0] cu_x8 = ref_tu[`JV_MD_TU_CU_X8];
  wire [2:0] cu_y8 = ref_tu[`JV_MD_TU_CU_Y8];
  wire [6:0] cu_base = ref_tu[`JV_MD_TU_BASE];

  reg  [5:0] half_reg;
  reg  [2:0] inflight_reg;
  wire [2:0] fifo_count;
  wire       fifo_empty;

  wire [5:0] half_last = (tu_size == 2'd3) ? 6'd63 : (tu_size == 2'd2) ? 6'd15 : (tu_size == 2'd1) ? 6'd3 : 6'd0;
  wire       tu_end    = (half_reg == half_last);
  wire       beat_half = (tu_size == 2'd0) ? tu_second : half_reg[0];
  wire       beat_end  = (tu_size == 2'd0) ? tu_second : tu_end;
  wire       room      = ({1'b0, inflight_reg} + {1'b0, fifo_count}) < 4'd6;
  wire       issue     = ref_valid && !flush && (beat_half || room);
  wire       push;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      half_reg     <= 6'd0;
      inflight_reg <= 3'd0;
    end else begin
      if (issue) begin
        half_reg <= tu_end ? 6'd0 : half_reg + 6'd1;
      end
      if (issue && !beat_half && !push) begin
        inflight_reg <= inflight_reg + 3'd1;
      end else if (push && !(issue && !beat_half)) begin
        inflight_reg <= inflight_reg - 3'd1;
      end
    end
  end

  assign ref_ready = issue && tu_end;

  // Read the source samples of the half-beat: a 16-sample row segment, two rows of 8 or a 4x4 block
  wire [5:0] row_offset = (tu_size == 2'd3) ? {1'b0, half_reg[5:1]} :
                          (tu_size == 2'd2) ? half_reg :
                          (tu_size == 2'd1) ? {half_reg[4:0], 1'b0} : 6'd0;
  wire [5:0] column    = tu_x + ((tu_size == 2'd3 && half_reg[0]) ? 6'd16 : 6'd0);
  wire [5:0] row       = tu_y + row_offset;
  wire [6:0] plane_base = (tu_plane == 2'd0) ? 7'd0 : (tu_plane == 2'd1) ? 7'd64 : 7'd80;
  wire [6:0] row_base   = (tu_plane == 2'd0) ? {1'b0, row[5:2], 2'b00} : {3'b000, row[4:2], 1'b0};
  wire       unused_address = &{1'b0, column[3:0], row[1:0]};

  assign store_rd_en   = issue;
  assign store_rd_addr = plane_base + row_base + {5'd0, column[5:4]};

  // Inter TUs read the same samples from the CU's prediction: unit (row band, 16-sample column) of the plane
  // inside the CU, after the luma and Cb units of the CU
  wire       luma_tu       = (tu_plane == 2'd0);
  wire [5:0] origin_row    = luma_tu ? {cu_y8, 3'b000} : {1'b0, cu_y8, 2'b00};
  wire [5:0] origin_column = luma_tu ? {cu_x8, 3'b000} : {1'b0, cu_x8, 2'b00};
  wire [5:0] inside_row    = row - origin_row;
  wire [5:0] inside_column = column - origin_column;
  wire [1:0] width_shift   = luma_tu ? ((cu_level == 2'd3) ? 2'd2 : (cu_level == 2'd2) ? 2'd1 : 2'd0)
                                     : ((cu_level == 2'd3) ? 2'd1 : 2'd0);
  wire [5:0] luma_units    = (cu_level == 2'd3) ? 6'd32 : (cu_level == 2'd2) ? 6'd8 : (cu_level == 2'd1) ? 6'd2 : 6'd1;
  wire [5:0] chroma_units  = (cu_level == 2'd3) ? 6'd8 : (cu_level == 2'd2) ? 6'd2 : 6'd1;
  wire [5:0] plane_units   = (tu_plane == 2'd0) ? 6'd0 : (tu_plane == 2'd1) ? luma_units : luma_units + chroma_units;
  wire [5:0] unit          = plane_units + ({3'd0, inside_row[5:3]} << width_shift) + {4'd0, inside_column[5:4]};

  assign copy_rd_en    = issue && tu_inter;
  assign copy_rd_addr  = cu_base + {1'b0, unit};
  assign copy_rd_lower = row[2];
  assign inter_done    = issue && tu_end && tu_eval_last && tu_free;
  assign inter_units   = {1'b0, luma_units} + {chroma_units, 1'b0};

  // Stage 1: keep the TU's reference and values with the half
  wire [META_W-1:0] meta;

  assign meta[META_PAIR]      = (tu_size == 2'd0);
  assign meta[META_HALF]      = beat_half;
  assign meta[META_LAST]      = beat_end;
  assign meta[META_DST]       = tu_dst;
  assign meta[META_EVAL_LAST] = tu_eval_last;
  assign meta[META_CHROMA]    = (tu_plane != 2'd0);
  assign meta[META_INTER]     = tu_inter;

  reg                        s1_valid_reg;
  reg [969:0]                s1_ref_reg;
  reg [`JV_MD_SCALARS_W-1:0] s1_scalars_reg;
  reg [1:0]                  s1_size_reg;
  reg [5:0]                  s1_half_reg;
  reg [5:0]                  s1_x_reg;
  reg [META_W-1:0]           s1_meta_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue;
    end
    if (issue) begin
      s1_ref_reg     <= ref_array;
      s1_scalars_reg <= ref_scalars;
      s1_size_reg    <= tu_size;
      s1_half_reg    <= half_reg;
      s1_x_reg       <= tu_x;
      s1_meta_reg    <= meta;
    end
  end

  // Pick each lane's source sample from the four banks
  wire [159:0] lane_source;
  wire [159:0] lane_copy;

  genvar lane;
  genvar word;
  generate
    for (lane = 0; lane < 16; lane = lane + 1) begin : g_source
      localparam [3:0] L = lane;
      reg [1:0] bank;
      reg [1:0] bank_row;

      always @(*) begin
        case (s1_size_reg)
          2'd3: begin
            bank     = L[3:2];
            bank_row = s1_half_reg[2:1];
          end
          2'd2: begin
            bank     = L[3:2];
            bank_row = s1_half_reg[1:0];
          end
          2'd1: begin
            bank     = {s1_x_reg[3], L[2]};
            bank_row = {s1_half_reg[0], L[3]};
          end
          default: begin
            bank     = s1_x_reg[3:2];
            bank_row = L[3:2];
          end
        endcase
      end

      // Gather the lane's sixteen candidate samples, then pick one by bank and row
      wire [159:0] source_column;
      wire [159:0] copy_column;

      for (word = 0; word < 16; word = word + 1) begin : g_word
        assign source_column[10*word+:10] = store_rd_data[10*(4*word+lane%4)+:10];
        assign copy_column[10*word+:10]   = copy_rd_data[10*(4*word+lane%4)+:10];
      end

      wire [3:0] slot = {bank, bank_row};

      assign lane_source[10*lane+:10] = source_column[10*slot+:10];
      assign lane_copy[10*lane+:10]   = copy_column[10*slot+:10];
    end
  endgenerate

  // Finish the DC value, (sum of N top and N left samples + N) >> (log2(N) + 1)
  localparam PART_W = `JV_MD_DC_PART_W;

  wire [4*PART_W-1:0] dc_parts = s1_scalars_reg[`JV_MD_SCALARS_DC];
  wire [15:0] dc_sum = {2'd0, dc_parts[0+:PART_W]} + {2'd0, dc_parts[PART_W+:PART_W]}
                       + {2'd0, dc_parts[2*PART_W+:PART_W]} + {2'd0, dc_parts[3*PART_W+:PART_W]}
                       + {9'd0, 7'd4 << s1_size_reg};
  wire [15:0] dc_value = dc_sum >> ({1'b0, s1_size_reg} + 3'd3);
  wire        unused_dc = &{1'b0, dc_value[15:10]};

  reg         s2_valid_reg;
  reg [9:0]   s2_dc_reg;
  reg [9:0]   s2_top_n_reg;
  reg [9:0]   s2_left_n_reg;
  reg [9:0]   s2_corner_reg;
  reg [META_W-1:0] s2_meta_reg;
  reg [159:0] s2_source_reg;
  reg [159:0] s2_copy_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
    s2_dc_reg      <= dc_value[9:0];
    s2_top_n_reg   <= s1_scalars_reg[`JV_MD_SCALARS_TOP_N];
    s2_left_n_reg  <= s1_scalars_reg[`JV_MD_SCALARS_LEFT_N];
    s2_corner_reg  <= s1_ref_reg[329:320];
    s2_meta_reg    <= s1_meta_reg;
    s2_source_reg  <= lane_source;
    s2_copy_reg    <= lane_copy;
  end

  // Lanes
  wire [255:0] lane_residual;

  generate
    for (lane = 0; lane < 16; lane = lane + 1) begin : g_lane
      jv_md_lane #(
          .LANE(lane)
      ) u_lane (
          .clk       (clk),
          .issue_mode(tu_mode),
          .issue_size(tu_size),
          .issue_luma(tu_plane == 2'd0),
          .issue_half(half_reg),
          .ref_array (s1_ref_reg),
          .dc_value  (s2_dc_reg),
          .top_n     (s2_top_n_reg),
          .left_n    (s2_left_n_reg),
          .corner    (s2_corner_reg),
          .source    (s2_source_reg[10*lane+:10]),
          .inter     (s2_meta_reg[META_INTER]),
          .prediction(s2_copy_reg[10*lane+:10]),
          .ten_bit   (ten_bit),
          .residual  (lane_residual[16*lane+:16])
      );
    end
  endgenerate

  // Carry the half's attributes to the lane outputs
  reg [LATENCY-3:0] valid_pipe_reg;
  reg [META_W-1:0]  meta_pipe_reg[0:LATENCY-3];
  reg [1:0]         size_pipe_reg[0:LATENCY-2];
  integer           stage;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_pipe_reg <= {(LATENCY - 2){1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-4:0], s2_valid_reg};
    end
    meta_pipe_reg[0] <= s2_meta_reg;
    size_pipe_reg[0] <= s1_size_reg;
    size_pipe_reg[1] <= size_pipe_reg[0];
    for (stage = 1; stage < LATENCY - 2; stage = stage + 1) begin
      meta_pipe_reg[stage] <= meta_pipe_reg[stage-1];
      size_pipe_reg[stage+1] <= size_pipe_reg[stage];
    end
  end

  wire       out_valid = valid_pipe_reg[LATENCY-3];
  wire [META_W-1:0] out_meta = meta_pipe_reg[LATENCY-3];
  wire [1:0] out_size  = size_pipe_reg[LATENCY-2];
  wire       out_half  = out_meta[META_HALF];
  wire       out_last  = out_meta[META_LAST];
  wire       out_dst   = out_meta[META_DST];

  wire [`JV_MD_USER_W-1:0] out_user;

  assign out_user[`JV_MD_USER_PAIR]   = out_meta[META_PAIR];
  assign out_user[`JV_MD_USER_LAST]   = out_meta[META_EVAL_LAST];
  assign out_user[`JV_MD_USER_CHROMA] = out_meta[META_CHROMA];
  assign out_user[`JV_MD_USER_INTER]  = out_meta[META_INTER];

  // Pair the halves into beats
  reg [255:0] first_half_reg;

  always @(posedge clk) begin
    if (out_valid && !out_half) begin
      first_half_reg <= lane_residual;
    end
  end

  assign push = out_valid && out_half;

  wire [BEAT_W-1:0] beat;

  assign beat[BEAT_DATA+:`JV_XFM_BEAT_W] = {lane_residual, first_half_reg};
  assign beat[BEAT_SIZE+:`JV_XFM_SIZE_W] = out_size;
  assign beat[BEAT_DST]                  = out_dst;
  assign beat[BEAT_LAST]                 = out_last;
  assign beat[BEAT_USER+:`JV_MD_USER_W]  = out_user;

  wire [BEAT_W-1:0] fifo_head;
  wire [BEAT_W-1:0] fifo_head_next;
  wire              fifo_full;
  wire              fifo_pop;

  jv_md_fifo #(
      .WIDTH (BEAT_W),
      .DEPTH (DEPTH),
      .FLAG_W(1)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (push),
      .push_data(beat),
      .pop      (fifo_pop),
      .head     (fifo_head),
      .head_next(fifo_head_next),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count)
  );

  // Track the block at the engine input; on abort, finish an open block with zero beats
  reg                     open_reg;
  reg [4:0]               beat_reg;
  reg [1:0]               open_size_reg;
  reg                     open_dst_reg;
  reg [`JV_MD_USER_W-1:0] open_user_reg;

  wire [4:0] open_last_beat = (open_size_reg == 2'd3) ? 5'd31 : (open_size_reg == 2'd2) ? 5'd7 :
                              (open_size_reg == 2'd1) ? 5'd1 : 5'd0;
  wire       filler = flush && open_reg;

  assign xfm_valid = filler || (!flush && !fifo_empty);
  assign xfm_data  = filler ? {`JV_XFM_BEAT_W{1'b0}} : fifo_head[BEAT_DATA+:`JV_XFM_BEAT_W];
  assign xfm_size  = filler ? open_size_reg : fifo_head[BEAT_SIZE+:`JV_XFM_SIZE_W];
  assign xfm_dst   = filler ? open_dst_reg : fifo_head[BEAT_DST];
  assign xfm_last  = filler ? (beat_reg == open_last_beat) : fifo_head[BEAT_LAST];
  assign xfm_user  = filler ? open_user_reg : fifo_head[BEAT_USER+:`JV_MD_USER_W];
  assign fifo_pop  = !flush && xfm_valid && xfm_ready;

  wire accepted = xfm_valid && xfm_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
      beat_reg <= 5'd0;
    end else if (accepted) begin
      open_reg <= !xfm_last;
      beat_reg <= xfm_last ? 5'd0 : beat_reg + 5'd1;
    end
  end

  always @(posedge clk) begin
    if (accepted && !open_reg) begin
      open_size_reg <= xfm_size;
      open_dst_reg  <= xfm_dst;
      open_user_reg <= xfm_user;
    end
  end

  assign idle = !open_reg && fifo_empty && (inflight_reg == 3'd0) && !s1_valid_reg && !s2_valid_reg
                && (valid_pipe_reg == {(LATENCY - 2){1'b0}}) && (half_reg == 6'd0);

  wire unused_inside = &{1'b0, inside_row[2:0], inside_column[3:0]};
  wire unused_ok = &{1'b0, fifo_head_next, fifo_full, s1_half_reg[5:3], s1_x_reg[5:4], s1_x_reg[1:0]};

endmodule
