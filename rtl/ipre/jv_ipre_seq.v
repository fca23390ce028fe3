// Intra preselection sweep sequencer

module jv_ipre_seq (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire start,

    // Geometry of the CTU, fixed while it runs
    input wire [15:0] group_valid,
    input wire [15:0] pu16_valid,
    input wire [ 3:0] pu32_valid,
    input wire [63:0] block_valid,

    // Progress of the copy and of the 8x8 rankings
    input wire [      6:0] blocks_done,
    input wire [      4:0] lines_done,
    input wire [     15:0] p8_final,
    input wire [64*18-1:0] rank_modes,

    // Job of this cycle
    output wire        job_valid,
    output wire [ 1:0] job_kind,
    output wire [ 3:0] job_group,
    output wire [ 5:0] job_mode,
    output wire [ 1:0] job_rank,
    output wire [23:0] job_modes4,
    output wire [ 3:0] job_qvalid,
    output wire        job_last
);

  localparam [1:0] KIND_P8 = 2'd0;
  localparam [1:0] KIND_P16 = 2'd1;
  localparam [1:0] KIND_P32 = 2'd2;
  localparam [1:0] KIND_P4 = 2'd3;

  localparam [2:0] PHASE_IDLE = 3'd0;
  localparam [2:0] PHASE_P8 = 3'd1;
  localparam [2:0] PHASE_P16 = 3'd2;
  localparam [2:0] PHASE_P32 = 3'd3;
  localparam [2:0] PHASE_P4 = 3'd4;

  localparam [5:0] MODE_LAST = 6'd34;
  localparam [4:0] LINES_FIRST = 5'd7;
  localparam [4:0] LINES_ALL = 5'd25;

  reg [2:0] phase_reg;
  reg [3:0] index_reg;
  reg [5:0] mode_reg;
  reg [1:0] sub_reg;
  reg [1:0] rank_reg;

  reg job_valid_reg;
  reg [1:0] job_kind_reg;
  reg [3:0] job_group_reg;
  reg [5:0] job_mode_reg;
  reg [1:0] job_rank_reg;
  reg [23:0] job_modes4_reg;
  reg [3:0] job_qvalid_reg;
  reg job_last_reg;

  // Lowest set bit at or above a position, with a found flag
  function automatic [4:0] next_set(input [15:0] mask, input [4:0] from);
    integer bit_index;
    reg found;
    begin
      next_set = 5'd16;
      found = 1'b0;
      for (bit_index = 0; bit_index < 16; bit_index = bit_index + 1) begin
        if (!found && mask[bit_index] && bit_index >= from) begin
          next_set = bit_index[4:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  wire [4:0] first_group = next_set(group_valid, 5'd0);
  wire [4:0] first_pu16 = next_set(pu16_valid, 5'd0);
  wire [4:0] first_pu32 = next_set({12'd0, pu32_valid}, 5'd0);
  wire [4:0] following_group = next_set(group_valid, {1'b0, index_reg} + 5'd1);
  wire [4:0] following_pu16 = next_set(pu16_valid, {1'b0, index_reg} + 5'd1);
  wire [4:0] following_pu32 = next_set({12'd0, pu32_valid}, {1'b0, index_reg} + 5'd1);

  wire [1:0] kind = (phase_reg == PHASE_P16) ? KIND_P16 :
                    (phase_reg == PHASE_P32) ? KIND_P32 :
                    (phase_reg == PHASE_P4) ? KIND_P4 : KIND_P8;
  wire [3:0] group = (phase_reg == PHASE_P32) ? {index_reg[1:0], sub_reg} : index_reg;

  // Hold each job until the blocks and lines it reads have landed
  wire [6:0] blocks_needed = (phase_reg == PHASE_P32) ? {index_reg[1:0], 4'b1111} + 7'd1 :
                             {1'b0, group, 2'b11} + 7'd1;
  wire near_corner = group == 4'd0 && (phase_reg == PHASE_P8 || phase_reg == PHASE_P4);
  wire [4:0] lines_needed = near_corner ? LINES_FIRST : LINES_ALL;
  wire ranks_ready = phase_reg != PHASE_P4 || p8_final[index_reg];
  wire running = phase_reg != PHASE_IDLE;
  wire       issue = running && !flush && blocks_done >= blocks_needed && lines_done >= lines_needed
                     && ranks_ready;

  wire last_mode = mode_reg == MODE_LAST;

  // Group 0 always holds a valid block
  wire unused_ok = &{1'b0, first_group[4]};
  wire p4_last = rank_reg == 2'd2 && following_group[4];

  // Modes of rank rank_reg for the four 8x8 PUs of the group, picked from a word array so that the
  // select is a mux tree of the group rather than a shifter over all 64 words
  wire [17:0] rank_word[0:63];
  reg [23:0] rank_mode_set;
  reg [17:0] group_word;
  genvar word;
  generate
    for (word = 0; word < 64; word = word + 1) begin : g_rank_word
      assign rank_word[word] = rank_modes[18*word+:18];
    end
  endgenerate

  integer quadrant;
  always @(*) begin
    for (quadrant = 0; quadrant < 4; quadrant = quadrant + 1) begin
      group_word = rank_word[{index_reg, quadrant[1:0]}];
      rank_mode_set[6*quadrant+:6] = group_word[6*rank_reg+:6];
    end
  end

  // Advance through the phases
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      phase_reg <= PHASE_IDLE;
      index_reg <= 4'd0;
      mode_reg  <= 6'd0;
      sub_reg   <= 2'd0;
      rank_reg  <= 2'd0;
    end else if (start) begin
      phase_reg <= PHASE_P8;
      index_reg <= 4'd0;
      mode_reg  <= 6'd0;
      sub_reg   <= 2'd0;
      rank_reg  <= 2'd0;
    end else if (issue) begin
      case (phase_reg)
        PHASE_P8: begin
          mode_reg <= last_mode ? 6'd0 : mode_reg + 6'd1;
          if (last_mode) begin
            if (!following_group[4]) begin
              index_reg <= following_group[3:0];
            end else if (!first_pu16[4]) begin
              phase_reg <= PHASE_P16;
              index_reg <= first_pu16[3:0];
            end else if (!first_pu32[4]) begin
              phase_reg <= PHASE_P32;
              index_reg <= first_pu32[3:0];
            end else begin
              phase_reg <= PHASE_P4;
              index_reg <= first_group[3:0];
            end
          end
        end
        PHASE_P16: begin
          mode_reg <= last_mode ? 6'd0 : mode_reg + 6'd1;
          if (last_mode) begin
            if (!following_pu16[4]) begin
              index_reg <= following_pu16[3:0];
            end else if (!first_pu32[4]) begin
              phase_reg <= PHASE_P32;
              index_reg <= first_pu32[3:0];
            end else begin
              phase_reg <= PHASE_P4;
              index_reg <= first_group[3:0];
            end
          end
        end
        PHASE_P32: begin
          sub_reg <= sub_reg + 2'd1;
          if (sub_reg == 2'd3) begin
            mode_reg <= last_mode ? 6'd0 : mode_reg + 6'd1;
            if (last_mode) begin
              if (!following_pu32[4]) begin
                index_reg <= following_pu32[3:0];
              end else begin
                phase_reg <= PHASE_P4;
                index_reg <= first_group[3:0];
              end
            end
          end
        end
        default: begin
          rank_reg <= (rank_reg == 2'd2) ? 2'd0 : rank_reg + 2'd1;
          if (rank_reg == 2'd2) begin
            if (following_group[4]) begin
              phase_reg <= PHASE_IDLE;
            end else begin
              index_reg <= following_group[3:0];
            end
          end
        end
      endcase
    end
  end

  // Register the job
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      job_valid_reg <= 1'b0;
      job_last_reg  <= 1'b0;
    end else begin
      job_valid_reg <= issue;
      job_last_reg  <= issue && phase_reg == PHASE_P4 && p4_last;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      job_kind_reg   <= kind;
      job_group_reg  <= group;
      job_mode_reg   <= mode_reg;
      job_rank_reg   <= rank_reg;
      job_modes4_reg <= rank_mode_set;
      job_qvalid_reg <= block_valid[4*group+:4];
    end
  end

  assign job_valid  = job_valid_reg;
  assign job_kind   = job_kind_reg;
  assign job_group  = job_group_reg;
  assign job_mode   = job_mode_reg;
  assign job_rank   = job_rank_reg;
  assign job_modes4 = job_modes4_reg;
  assign job_qvalid = job_qvalid_reg;
  assign job_last   = job_last_reg;

endmodule
