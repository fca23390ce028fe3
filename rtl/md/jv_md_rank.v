// Candidate lists and ranking

`include "jv_defs.vh"

module jv_md_rank (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire                       start,
    input  wire [1:0]                 cand_slot,
    input  wire [3:0]                 ctu_width8,
    input  wire [3:0]                 ctu_height8,
    input  wire                       ctu_left_edge,
    input  wire                       inter_picture,
    input  wire                       motion,
    input  wire [22:0]                lambda_satd,

    // Final decisions of the left CTU per 4-row unit
    input  wire [16*`JV_MD_MPM_W-1:0] left_units,

    // Candidate read port
    output wire                       cand_rd_en,
    output wire [1:0]                 cand_rd_slot,
    output wire [`JV_PU_W-1:0]        cand_rd_pu,
    input  wire [`JV_CAND_W-1:0]      cand_rd_data,

    // CUs in the picture as they are ranked: in post-order, and by size in z-order (8x8 from entry 0, 16x16
    // from 64, 32x32 from 80, 64x64 at 84)
    output wire                       rank_done,
    output wire [6:0]                 post_count,
    output wire [`JV_MD_SIZES_W-1:0]  size_counts,
    input  wire [6:0]                 post_index,
    output wire [`JV_PU_W-1:0]        post_pu,
    input  wire [6:0]                 size_index,
    output wire [`JV_PU_W-1:0]        size_pu,

    // J_satd of the merge and AMVP candidates of each CU in post-order, in CTUs with motion
    input  wire                       score_valid,
    input  wire [`JV_PU_W-1:0]        score_pu,
    input  wire [2:0]                 score_merge_exists,
    input  wire [3*29-1:0]            score_merge_cost,
    input  wire                       score_amvp_valid,
    input  wire [28:0]                score_amvp_cost,
    input  wire [5:0]                 score_amvp_header,

    // Ranking of one CU for the pass sequencer
    input  wire [`JV_PU_W-1:0]        walk_pu,
    output wire [`JV_MD_RANK_W-1:0]   walk_info,
    output wire [17:0]                walk_modes,
    output wire [23:0]                walk_nxn,

    // Modes of four CUs for the decision words
    input  wire [4*`JV_PU_W-1:0]      word_pu,
    output wire [4*`JV_MD_WORD_W-1:0] word_modes
);

  localparam [1:0] KIND_INTRA = 2'd1;
  localparam [5:0] MODE_PLANAR = 6'd0;
  localparam [5:0] MODE_DC = 6'd1;
  localparam [5:0] MODE_VERTICAL = 6'd26;

  // PU index of a CU from its level and position in 8x8 units
  function [6:0] pu_index(input [1:0] level, input [2:0] x8, input [2:0] y8);
    begin
      case (level)
        2'd0: pu_index = 7'd21 + {1'b0, y8[2], x8[2], y8[1], x8[1], y8[0], x8[0]};
        2'd1: pu_index = 7'd5 + {3'b000, y8[2], x8[2], y8[1], x8[1]};
        2'd2: pu_index = 7'd1 + {5'b00000, y8[2], x8[2]};
        default: pu_index = 7'd0;
      endcase
    end
  endfunction

  // Most probable modes of H.265 clause 8.4.2 from the left and above modes
  function [17:0] mpm_list(input [5:0] left, input [5:0] above);
    reg [5:0] first;
    reg [5:0] second;
    reg [5:0] third;
    begin
      if (left == above) begin
        if (left < 6'd2) begin
          first  = MODE_PLANAR;
          second = MODE_DC;
          third  = MODE_VERTICAL;
        end else begin
          first  = left;
          second = 6'd2 + {1'b0, left[4:0] + 5'd29};
          third  = 6'd2 + {1'b0, left[4:0] - 5'd1};
        end
      end else begin
        first  = left;
        second = above;
        if (left != MODE_PLANAR && above != MODE_PLANAR) begin
          third = MODE_PLANAR;
        end else if (left != MODE_DC && above != MODE_DC) begin
          third = MODE_DC;
        end else begin
          third = MODE_VERTICAL;
        end
      end
      mpm_list = {third, second, first};
    end
  endfunction

  function [2:0] mode_bits(input [5:0] mode, input [17:0] list);
    begin
      if (mode == list[5:0]) begin
        mode_bits = 3'd2;
      end else if (mode == list[11:6] || mode == list[17:12]) begin
        mode_bits = 3'd3;
      end else begin
        mode_bits = 3'd6;
      end
    end
  endfunction

  // Walk the CUs in post-order: q == 4 is the 64x64 CU, g == 4 a 32x32 CU, k == 4 a 16x16 CU. CUs that are
  // not wholly in the picture are not read, and a quadrant or group whose first 8x8 block is outside is
  // passed over in one cycle
  reg       walk_active_reg;
  reg [2:0] q_reg;
  reg [2:0] g_reg;
  reg [2:0] k_reg;

  reg [1:0] walk_level;
  reg [2:0] walk_x8;
  reg [2:0] walk_y8;

  always @(*) begin
    if (q_reg[2]) begin
      walk_level = 2'd3;
      walk_x8    = 3'd0;
      walk_y8    = 3'd0;
    end else if (g_reg[2]) begin
      walk_level = 2'd2;
      walk_x8    = {q_reg[0], 2'b00};
      walk_y8    = {q_reg[1], 2'b00};
    end else if (k_reg[2]) begin
      walk_level = 2'd1;
      walk_x8    = {q_reg[0], g_reg[0], 1'b0};
      walk_y8    = {q_reg[1], g_reg[1], 1'b0};
    end else begin
      walk_level = 2'd0;
      walk_x8    = {q_reg[0], g_reg[0], k_reg[0]};
      walk_y8    = {q_reg[1], g_reg[1], k_reg[1]};
    end
  end

  wire [4:0] walk_span  = 5'd1 << walk_level;
  wire       walk_whole = ({2'b00, walk_x8} + walk_span <= {1'b0, ctu_width8})
                          && ({2'b00, walk_y8} + walk_span <= {1'b0, ctu_height8});
  wire       quad_out   = ({1'b0, q_reg[0], 2'b00} >= ctu_width8) || ({1'b0, q_reg[1], 2'b00} >= ctu_height8);
  wire       group_out  = ({1'b0, q_reg[0], g_reg[0], 1'b0} >= ctu_width8)
                          || ({1'b0, q_reg[1], g_reg[1], 1'b0} >= ctu_height8);
  wire       skip_quad  = !q_reg[2] && g_reg == 3'd0 && k_reg == 3'd0 && quad_out;
  wire       skip_group = !q_reg[2] && !g_reg[2] && k_reg == 3'd0 && group_out;
  wire       walk_read  = walk_active_reg && !skip_quad && !skip_group && walk_whole;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      walk_active_reg <= 1'b0;
      q_reg     <= 3'd0;
      g_reg     <= 3'd0;
      k_reg     <= 3'd0;
    end else if (start) begin
      walk_active_reg <= 1'b1;
      q_reg     <= 3'd0;
      g_reg     <= 3'd0;
      k_reg     <= 3'd0;
    end else if (walk_active_reg) begin
      if (q_reg[2]) begin
        walk_active_reg <= 1'b0;
      end else if (skip_quad || g_reg[2]) begin
        q_reg     <= q_reg + 3'd1;
        g_reg     <= 3'd0;
        k_reg     <= 3'd0;
      end else if (skip_group || k_reg[2]) begin
        g_reg     <= g_reg + 3'd1;
        k_reg     <= 3'd0;
      end else begin
        k_reg     <= k_reg + 3'd1;
      end
    end
  end

  assign cand_rd_en   = walk_read;
  assign cand_rd_slot = cand_slot;
  assign cand_rd_pu   = pu_index(walk_level, walk_x8, walk_y8);

  // Carry the CU until its word returns
  reg        info1_valid_reg;
  reg        info2_valid_reg;
  reg [14:0] info1_reg;
  reg [14:0] info2_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      info1_valid_reg <= 1'b0;
      info2_valid_reg <= 1'b0;
    end else begin
      info1_valid_reg <= walk_read;
      info2_valid_reg <= info1_valid_reg;
    end
    info1_reg <= {cand_rd_pu, walk_level, walk_x8, walk_y8};
    info2_reg <= info1_reg;
  end

  wire [6:0] cu_pu    = info2_reg[14:8];
  wire [1:0] cu_level = info2_reg[7:6];
  wire [2:0] cu_x8    = info2_reg[5:3];
  wire [2:0] cu_y8    = info2_reg[2:0];
  wire [2:0] cu_span  = 3'd1 << cu_level;

  // Unpack the candidate word
  wire [5:0]  word_mode1 = cand_rd_data[`JV_CAND_MODE1];
  wire [5:0]  word_mode2 = cand_rd_data[`JV_CAND_MODE2];
  wire [5:0]  word_mode3 = cand_rd_data[`JV_CAND_MODE3];
  wire [23:0] word_nxn = {cand_rd_data[`JV_CAND_NXN_MODE3], cand_rd_data[`JV_CAND_NXN_MODE2],
                          cand_rd_data[`JV_CAND_NXN_MODE1], cand_rd_data[`JV_CAND_NXN_MODE0]};
  wire [4*`JV_SATD_W-1:0] word_costs = {cand_rd_data[`JV_CAND_NXN_SATD], cand_rd_data[`JV_CAND_COST3],
                                        cand_rd_data[`JV_CAND_COST2], cand_rd_data[`JV_CAND_COST1]};

  // Keep jv_ipre's rank 1 mode of every PU for the neighbor estimates
  reg [5:0] rank1_mode_reg[0:84];

  always @(posedge clk) begin
    if (info2_valid_reg) begin
      rank1_mode_reg[cu_pu] <= word_mode1;
    end
  end

  // Estimate the neighbor modes: the left CTU's decision, the same-size CU inside the CTU, or DC
  wire [4:0] left_unit   = {1'b0, cu_y8, 1'b0};
  wire [7:0] left_entry0 = left_units[`JV_MD_MPM_W*left_unit+:`JV_MD_MPM_W];
  wire [7:0] left_entry2 = left_units[`JV_MD_MPM_W*(left_unit+5'd1)+:`JV_MD_MPM_W];
  wire [5:0] left_ctu0   = (!ctu_left_edge && left_entry0[`JV_MD_MPM_KIND] == KIND_INTRA) ?
                           left_entry0[`JV_MD_MPM_MODE] : MODE_DC;
  wire [5:0] left_ctu2   = (!ctu_left_edge && left_entry2[`JV_MD_MPM_KIND] == KIND_INTRA) ?
                           left_entry2[`JV_MD_MPM_MODE] : MODE_DC;
  wire [5:0] left_inside = rank1_mode_reg[pu_index(cu_level, cu_x8 - cu_span, cu_y8)];
  wire [5:0] above_inside = rank1_mode_reg[pu_index(cu_level, cu_x8, cu_y8 - cu_span)];
  wire [5:0] left_mode   = (cu_x8 == 3'd0) ? left_ctu0 : left_inside;
  wire [5:0] left2_mode  = (cu_x8 == 3'd0) ? left_ctu2 : left_inside;
  wire [5:0] above_mode  = (cu_y8 == 3'd0) ? MODE_DC : above_inside;

  // Stage 1: neighbor modes and the word
  reg                     r1_valid_reg;
  reg [6:0]               r1_pu_reg;
  reg [1:0]               r1_level_reg;
  reg [17:0]              r1_modes_reg;
  reg [23:0]              r1_nxn_reg;
  reg [4*`JV_SATD_W-1:0]  r1_costs_reg;
  reg [5:0]               r1_left_reg;
  reg [5:0]               r1_left2_reg;
  reg [5:0]               r1_above_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= info2_valid_reg;
    end
    r1_pu_reg    <= cu_pu;
    r1_level_reg <= cu_level;
    r1_modes_reg <= {word_mode3, word_mode2, word_mode1};
    r1_nxn_reg   <= word_nxn;
    r1_costs_reg <= word_costs;
    r1_left_reg  <= left_mode;
    r1_left2_reg <= left2_mode;
    r1_above_reg <= above_mode;
  end

  // Stage 2: MPM lists and header bits
  wire [5:0]  nxn0 = r1_nxn_reg[5:0];
  wire [5:0]  nxn1 = r1_nxn_reg[11:6];
  wire [5:0]  nxn2 = r1_nxn_reg[17:12];
  wire [5:0]  nxn3 = r1_nxn_reg[23:18];
  wire [17:0] cu_list = mpm_list(r1_left_reg, r1_above_reg);
  wire [17:0] pu1_list = mpm_list(nxn0, r1_above_reg);
  wire [17:0] pu2_list = mpm_list(r1_left2_reg, nxn0);
  wire [17:0] pu3_list = mpm_list(nxn2, nxn1);

  wire [4:0] base_2nx2n = (inter_picture ? 5'd3 : 5'd1) + ((r1_level_reg == 2'd0) ? 5'd1 : 5'd0);
  wire [4:0] base_nxn   = inter_picture ? 5'd4 : 5'd2;
  wire [4:0] header1 = base_2nx2n + {2'b00, mode_bits(r1_modes_reg[5:0], cu_list)};
  wire [4:0] header2 = base_2nx2n + {2'b00, mode_bits(r1_modes_reg[11:6], cu_list)};
  wire [4:0] header3 = base_2nx2n + {2'b00, mode_bits(r1_modes_reg[17:12], cu_list)};
  wire [4:0] header4 = base_nxn + {2'b00, mode_bits(nxn0, cu_list)} + {2'b00, mode_bits(nxn1, pu1_list)}
                       + {2'b00, mode_bits(nxn2, pu2_list)} + {2'b00, mode_bits(nxn3, pu3_list)};

  reg                    r2_valid_reg;
  reg [6:0]              r2_pu_reg;
  reg [1:0]              r2_level_reg;
  reg [17:0]             r2_modes_reg;
  reg [23:0]             r2_nxn_reg;
  reg [4*`JV_SATD_W-1:0] r2_costs_reg;
  reg [19:0]             r2_headers_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      r2_valid_reg <= 1'b0;
    end else begin
      r2_valid_reg <= r1_valid_reg;
    end
    r2_pu_reg      <= r1_pu_reg;
    r2_level_reg   <= r1_level_reg;
    r2_modes_reg   <= r1_modes_reg;
    r2_nxn_reg     <= r1_nxn_reg;
    r2_costs_reg   <= r1_costs_reg;
    r2_headers_reg <= {header4, header3, header2, header1};
  end

  // Stage 3: lambda times the header bits
  reg                    r3_valid_reg;
  reg [6:0]              r3_pu_reg;
  reg [1:0]              r3_level_reg;
  reg [17:0]             r3_modes_reg;
  reg [23:0]             r3_nxn_reg;
  reg [4*`JV_SATD_W-1:0] r3_costs_reg;
  reg [19:0]             r3_headers_reg;
  reg [4*28-1:0]         r3_products_reg;

  integer c;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      r3_valid_reg <= 1'b0;
    end else begin
      r3_valid_reg <= r2_valid_reg;
    end
    r3_pu_reg      <= r2_pu_reg;
    r3_level_reg   <= r2_level_reg;
    r3_modes_reg   <= r2_modes_reg;
    r3_nxn_reg     <= r2_nxn_reg;
    r3_costs_reg   <= r2_costs_reg;
    r3_headers_reg <= r2_headers_reg;
    for (c = 0; c < 4; c = c + 1) begin
      r3_products_reg[28*c+:28] <= {5'd0, lambda_satd} * {23'd0, r2_headers_reg[5*c+:5]};
    end
  end

  // Stage 4: J_satd = SATD + rnd(lambda_satd, R_hdr)
  reg                    r4_valid_reg;
  reg [6:0]              r4_pu_reg;
  reg [1:0]              r4_level_reg;
  reg [17:0]             r4_modes_reg;
  reg [23:0]             r4_nxn_reg;
  reg [19:0]             r4_headers_reg;
  reg [4*29-1:0]         r4_costs_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      r4_valid_reg <= 1'b0;
    end else begin
      r4_valid_reg <= r3_valid_reg;
    end
    r4_pu_reg      <= r3_pu_reg;
    r4_level_reg   <= r3_level_reg;
    r4_modes_reg   <= r3_modes_reg;
    r4_nxn_reg     <= r3_nxn_reg;
    r4_headers_reg <= r3_headers_reg;
    for (c = 0; c < 4; c = c + 1) begin
      r4_costs_reg[29*c+:29] <= {1'b0, r3_costs_reg[28*c+:28]}
                                + {16'd0, r3_products_reg[28*c+16+:12] + {11'd0, r3_products_reg[28*c+15]}};
    end
  end

  // Stage 5: keep the intra costs and header bits of every PU for the final ranking
  reg [84:0]     intra_done_reg;
  reg [17:0]     modes_reg[0:84];
  reg [23:0]     nxn_reg[0:63];

  wire [6:0] nxn_index = r4_pu_reg - 7'd21;
  wire       r4_nxn    = (r4_level_reg == 2'd0);

  always @(posedge clk) begin
    if (r4_valid_reg) begin
      modes_reg[r4_pu_reg] <= r4_modes_reg;
      if (r4_nxn) begin
        nxn_reg[nxn_index[5:0]] <= r4_nxn_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      intra_done_reg <= 85'd0;
    end else if (r4_valid_reg) begin
      intra_done_reg[r4_pu_reg] <= 1'b1;
    end
  end

  // Queue the inter costs of each CU until its intra candidates are ranked
  localparam SCORE_PU     = 0;
  localparam SCORE_EXISTS = SCORE_PU + `JV_PU_W;
  localparam SCORE_MERGE  = SCORE_EXISTS + 3;
  localparam SCORE_AMVP   = SCORE_MERGE + 3 * 29;
  localparam SCORE_COST   = SCORE_AMVP + 1;
  localparam SCORE_HEADER = SCORE_COST + 29;
  localparam SCORE_W      = SCORE_HEADER + 6;

  wire [SCORE_W-1:0] score_entry;
  wire [SCORE_W-1:0] score_head;
  wire [SCORE_W-1:0] score_head_next;
  wire               score_empty;
  wire               score_full;
  wire [3:0]         score_count;

  assign score_entry[SCORE_PU+:`JV_PU_W]  = score_pu;
  assign score_entry[SCORE_EXISTS+:3]     = score_merge_exists;
  assign score_entry[SCORE_MERGE+:3*29]   = score_merge_cost;
  assign score_entry[SCORE_AMVP]          = score_amvp_valid;
  assign score_entry[SCORE_COST+:29]      = score_amvp_cost;
  assign score_entry[SCORE_HEADER+:6]     = score_amvp_header;

  wire [6:0] head_pu    = score_head[SCORE_PU+:`JV_PU_W];
  wire       head_ready = motion && !score_empty && intra_done_reg[head_pu];

  jv_md_fifo #(
      .WIDTH(SCORE_W),
      .DEPTH(8)
  ) u_scores (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush || start),
      .push     (score_valid),
      .push_data(score_entry),
      .pop      (head_ready),
      .head     (score_head),
      .head_next(score_head_next),
      .empty    (score_empty),
      .full     (score_full),
      .count    (score_count)
  );

  // Read the intra table at the PU that heads the queue in the next cycle. A PU written in this cycle is
  // taken from the write data instead, because the RAM returns the old word on a read of the address it writes
  wire [6:0]   intra_rd_pu = score_head_next[SCORE_PU+:`JV_PU_W];
  wire [135:0] intra_rd_data;
  reg          intra_bypass_reg;
  reg  [135:0] intra_bypass_data_reg;

  jv_ram_1r1w #(
      .WIDTH       (136),
      .DEPTH       (85),
      .ALWAYS_MACRO(1)
  ) u_intra (
      .clk  (clk),
      .we   (r4_valid_reg),
      .waddr(r4_pu_reg),
      .wdata({r4_headers_reg, r4_costs_reg}),
      .re   (1'b1),
      .raddr(intra_rd_pu),
      .rdata(intra_rd_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      intra_bypass_reg <= 1'b0;
    end else begin
      intra_bypass_reg <= r4_valid_reg && (r4_pu_reg == intra_rd_pu);
    end
    if (r4_valid_reg) begin
      intra_bypass_data_reg <= {r4_headers_reg, r4_costs_reg};
    end
  end

  wire [135:0] head_intra = intra_bypass_reg ? intra_bypass_data_reg : intra_rd_data;

  // Stage 6: all eight candidates of one CU, from the intra pipeline or from the inter queue
  function [1:0] pu_level(input [6:0] pu);
    begin
      pu_level = (pu < 7'd1) ? 2'd3 : (pu < 7'd5) ? 2'd2 : (pu < 7'd21) ? 2'd1 : 2'd0;
    end
  endfunction

  wire       take_intra = r4_valid_reg && !motion;
  wire       take_inter = head_ready;
  wire [6:0] final_pu   = take_inter ? head_pu : r4_pu_reg;
  wire [1:0] final_level = pu_level(final_pu);
  wire [4*29-1:0] final_intra_cost = take_inter ? head_intra[0+:4*29] : r4_costs_reg;
  wire [19:0]     final_intra_header = take_inter ? head_intra[4*29+:20] : r4_headers_reg;

  reg            f1_valid_reg;
  reg [6:0]      f1_pu_reg;
  reg [1:0]      f1_level_reg;
  reg [7:0]      f1_exists_reg;
  reg [8*29-1:0] f1_cost_reg;
  reg [8*6-1:0]  f1_header_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      f1_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg <= take_intra || take_inter;
    end
    f1_pu_reg     <= final_pu;
    f1_level_reg  <= final_level;
    f1_exists_reg <= {final_level == 2'd0, 3'b111, take_inter && score_head[SCORE_AMVP],
                      take_inter ? score_head[SCORE_EXISTS+:3] : 3'b000};
    f1_cost_reg   <= {final_intra_cost, score_head[SCORE_COST+:29], score_head[SCORE_MERGE+:3*29]};
    for (c = 0; c < 4; c = c + 1) begin
      f1_header_reg[6*(4+c)+:6] <= {1'b0, final_intra_header[5*c+:5]};
    end
    f1_header_reg[0+:6]  <= 6'd5;
    f1_header_reg[6+:6]  <= 6'd6;
    f1_header_reg[12+:6] <= 6'd6;
    f1_header_reg[18+:6] <= score_head[SCORE_HEADER+:6];
  end

  // Stage 7: pairwise order by (J_satd, index); a missing candidate comes after every other one
  reg        f2_valid_reg;
  reg [6:0]  f2_pu_reg;
  reg [1:0]  f2_level_reg;
  reg [7:0]  f2_exists_reg;
  reg [47:0] f2_header_reg;
  reg [63:0] f2_before_reg;

  integer i;
  integer j;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      f2_valid_reg <= 1'b0;
    end else begin
      f2_valid_reg <= f1_valid_reg;
    end
    f2_pu_reg     <= f1_pu_reg;
    f2_level_reg  <= f1_level_reg;
    f2_exists_reg <= f1_exists_reg;
    f2_header_reg <= f1_header_reg;
    for (i = 0; i < 8; i = i + 1) begin
      for (j = 0; j < 8; j = j + 1) begin
        if (i == j) begin
          f2_before_reg[8*i+j] <= 1'b0;
        end else if (j < i) begin
          f2_before_reg[8*i+j] <= f1_exists_reg[j] && (f1_cost_reg[29*j+:29] <= f1_cost_reg[29*i+:29]);
        end else begin
          f2_before_reg[8*i+j] <= f1_exists_reg[j] && (f1_cost_reg[29*j+:29] < f1_cost_reg[29*i+:29]);
        end
      end
    end
  end

  // Stage 8: the candidates with no and with one candidate before them
  reg [2:0] first;
  reg [2:0] second;
  reg [2:0] place;

  integer p;
  integer q;

  always @(*) begin
    first  = 3'd4;
    second = 3'd5;
    for (p = 0; p < 8; p = p + 1) begin
      place = 3'd0;
      for (q = 0; q < 8; q = q + 1) begin
        place = place + {2'b00, f2_before_reg[8*p+q]};
      end
      if (f2_exists_reg[p] && place == 3'd0) first = p[2:0];
      if (f2_exists_reg[p] && place == 3'd1) second = p[2:0];
    end
  end

  // Rank table, indexed by PU
  reg [`JV_MD_RANK_W-1:0] info_reg[0:84];

  wire [`JV_MD_RANK_W-1:0] ranking;

  assign ranking[`JV_MD_RANK_FIRST]      = first;
  assign ranking[`JV_MD_RANK_SECOND]     = second;
  assign ranking[`JV_MD_RANK_HDR_FIRST]  = f2_header_reg[6*first+:6];
  assign ranking[`JV_MD_RANK_HDR_SECOND] = f2_header_reg[6*second+:6];

  always @(posedge clk) begin
    if (f2_valid_reg) begin
      info_reg[f2_pu_reg] <= ranking;
    end
  end

  // Append each ranked CU to the pass lists
  wire pipe_busy = info1_valid_reg || info2_valid_reg || r1_valid_reg || r2_valid_reg || r3_valid_reg || r4_valid_reg
                   || f1_valid_reg || f2_valid_reg;

  reg [6:0] post_list_reg[0:84];
  reg [6:0] size_list_reg[0:84];
  reg [6:0] post_count_reg;
  reg [6:0] intra_count_reg;
  reg [6:0] count8_reg;
  reg [4:0] count16_reg;
  reg [2:0] count32_reg;
  reg       count64_reg;
  reg       done_reg;

  wire [6:0] size_slot = (f2_level_reg == 2'd0) ? count8_reg :
                         (f2_level_reg == 2'd1) ? 7'd64 + {2'd0, count16_reg} :
                         (f2_level_reg == 2'd2) ? 7'd80 + {4'd0, count32_reg} : 7'd84;

  always @(posedge clk) begin
    if (f2_valid_reg) begin
      post_list_reg[post_count_reg] <= f2_pu_reg;
      size_list_reg[size_slot] <= f2_pu_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      post_count_reg  <= 7'd0;
      intra_count_reg <= 7'd0;
      count8_reg      <= 7'd0;
      count16_reg     <= 5'd0;
      count32_reg     <= 3'd0;
      count64_reg     <= 1'b0;
      done_reg        <= 1'b0;
    end else begin
      if (r4_valid_reg) begin
        intra_count_reg <= intra_count_reg + 7'd1;
      end
      if (f2_valid_reg) begin
        post_count_reg <= post_count_reg + 7'd1;
        case (f2_level_reg)
          2'd0: count8_reg <= count8_reg + 7'd1;
          2'd1: count16_reg <= count16_reg + 5'd1;
          2'd2: count32_reg <= count32_reg + 3'd1;
          default: count64_reg <= 1'b1;
        endcase
      end
      if (!walk_active_reg && !pipe_busy && post_count_reg == intra_count_reg) begin
        done_reg <= 1'b1;
      end
    end
  end

  assign rank_done   = done_reg;
  assign post_count  = post_count_reg;

  assign size_counts[`JV_MD_SIZES_8]  = count8_reg;
  assign size_counts[`JV_MD_SIZES_16] = count16_reg;
  assign size_counts[`JV_MD_SIZES_32] = count32_reg;
  assign size_counts[`JV_MD_SIZES_64] = count64_reg;
  assign post_pu     = post_list_reg[post_index];
  assign size_pu     = size_list_reg[size_index];

  // Read ports
  wire [6:0] walk_nxn_index = walk_pu - 7'd21;

  assign walk_info  = info_reg[walk_pu];
  assign walk_modes = modes_reg[walk_pu];
  assign walk_nxn   = nxn_reg[walk_nxn_index[5:0]];

  genvar port;
  generate
    for (port = 0; port < 4; port = port + 1) begin : g_word
      wire [6:0]               pu = word_pu[`JV_PU_W*port+:`JV_PU_W];
      wire [6:0]               index = pu - 7'd21;
      wire [`JV_MD_WORD_W-1:0] word;

      assign word[`JV_MD_WORD_RANKS] = modes_reg[pu];
      assign word[`JV_MD_WORD_NXN]   = nxn_reg[index[5:0]];
      assign word_modes[`JV_MD_WORD_W*port+:`JV_MD_WORD_W] = word;
      wire   unused_index = &{1'b0, index[6]};
    end
  endgenerate

  wire unused_ok = &{1'b0, nxn_index[6], walk_nxn_index[6], cand_rd_data[`JV_CAND_VALID], score_full, score_count,
                     score_head_next[SCORE_W-1:`JV_PU_W]};

endmodule
