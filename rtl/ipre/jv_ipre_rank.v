// Cost accumulation and best-three ranking

`include "jv_defs.vh"

module jv_ipre_rank (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire start,
    input wire ctu64_valid,

    // Job and SATDs, eighteen cycles after issue
    input wire             job_valid,
    input wire [      1:0] job_kind,
    input wire [      3:0] job_group,
    input wire [      5:0] job_mode,
    input wire [      1:0] job_rank,
    input wire [      3:0] job_qvalid,
    input wire             job_last,
    input wire [ 4*21-1:0] satd8,
    input wire [16*17-1:0] satd4,

    // Ranks of the 8x8 PUs for the NxN phase
    output wire [     15:0] p8_final,
    output wire [64*18-1:0] rank_modes,

    // Best-three parts of the candidate words, one per bank (PU index modulo 4)
    output wire [                  3:0] best_we,
    output wire [              4*7-1:0] best_pu,
    output wire [4*`JV_IPRE_BEST_W-1:0] best_data,

    // NxN parts of the words of the 8x8 PUs of one group, one per quadrant
    output wire [                 3:0] nxn_we,
    output wire [                 3:0] nxn_group,
    output wire [4*`JV_IPRE_NXN_W-1:0] nxn_data,

    // The words of the last job are written
    output wire done
);

  localparam [1:0] KIND_P8 = 2'd0;
  localparam [1:0] KIND_P16 = 2'd1;
  localparam [1:0] KIND_P32 = 2'd2;
  localparam [1:0] KIND_P4 = 2'd3;
  localparam [5:0] MODE_LAST = 6'd34;
  localparam integer ENTRY_W = `JV_IPRE_ENTRY_W;
  localparam integer BEST_W = `JV_IPRE_BEST_W;
  localparam integer NXN_W = `JV_IPRE_NXN_W;

  // Insert a mode into a best-three list. Modes arrive in increasing order, so an equal cost keeps the
  // earlier mode ahead
  function automatic [BEST_W-1:0] insert3(input [BEST_W-1:0] list, input [5:0] mode, input [27:0] cost);
    reg [ENTRY_W-1:0] entry;
    reg [ENTRY_W-1:0] first;
    reg [ENTRY_W-1:0] second;
    reg [ENTRY_W-1:0] third;
    begin
      entry[`JV_IPRE_ENTRY_MODE] = mode;
      entry[`JV_IPRE_ENTRY_COST] = cost;
      first  = list[0+:ENTRY_W];
      second = list[ENTRY_W+:ENTRY_W];
      third  = list[2*ENTRY_W+:ENTRY_W];
      if (cost < first[`JV_IPRE_ENTRY_COST]) begin
        insert3 = {second, first, entry};
      end else if (cost < second[`JV_IPRE_ENTRY_COST]) begin
        insert3 = {second, entry, first};
      end else if (cost < third[`JV_IPRE_ENTRY_COST]) begin
        insert3 = {entry, second, first};
      end else begin
        insert3 = {third, second, first};
      end
    end
  endfunction

  // Start every list with three entries of the largest cost
  wire [ENTRY_W-1:0] empty_entry;
  wire [ BEST_W-1:0] empty_list = {3{empty_entry}};

  assign empty_entry[`JV_IPRE_ENTRY_MODE] = 6'd0;
  assign empty_entry[`JV_IPRE_ENTRY_COST] = {28{1'b1}};

  wire p8_job = job_valid && job_kind == KIND_P8;
  wire p16_job = job_valid && job_kind == KIND_P16;
  wire p32_job = job_valid && job_kind == KIND_P32;
  wire p4_job = job_valid && job_kind == KIND_P4;
  wire first_mode = job_mode == 6'd0;
  wire last_mode = job_mode == MODE_LAST;

  // ---------------------------------------------------------------------------------------------
  // 8x8 PUs: four lists per group
  // ---------------------------------------------------------------------------------------------

  reg [101:0] p8_list[0:3];
  reg [101:0] p8_next[0:3];
  reg [17:0] rank_modes_reg[0:63];
  reg [15:0] p8_final_reg;
  integer q;

  always @(*) begin
    for (q = 0; q < 4; q = q + 1) begin
      p8_next[q] = insert3(first_mode ? empty_list : p8_list[q], job_mode, {7'd0, satd8[21*q+:21]});
    end
  end

  genvar quadrant;
  generate
    for (quadrant = 0; quadrant < 4; quadrant = quadrant + 1) begin : g_p8
      wire [ BEST_W-1:0] next_list = p8_next[quadrant];
      wire [ENTRY_W-1:0] next_first = next_list[0+:ENTRY_W];
      wire [ENTRY_W-1:0] next_second = next_list[ENTRY_W+:ENTRY_W];
      wire [ENTRY_W-1:0] next_third = next_list[2*ENTRY_W+:ENTRY_W];
      wire unused_costs = &{
        1'b0, next_first[`JV_IPRE_ENTRY_COST], next_second[`JV_IPRE_ENTRY_COST], next_third[`JV_IPRE_ENTRY_COST]
      };

      always @(posedge clk) begin
        if (p8_job) begin
          p8_list[quadrant] <= p8_next[quadrant];
          if (last_mode) begin
            rank_modes_reg[4*job_group+quadrant] <= {
              next_third[`JV_IPRE_ENTRY_MODE], next_second[`JV_IPRE_ENTRY_MODE], next_first[`JV_IPRE_ENTRY_MODE]
            };
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      p8_final_reg <= 16'd0;
    end else if (p8_job && last_mode) begin
      p8_final_reg[job_group] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // 16x16 and 32x32 PUs: group sums, then the 32x32 sum over four groups and the 64x64 sum
  // ---------------------------------------------------------------------------------------------

  reg group_valid_19;
  reg [1:0] kind_19;
  reg [3:0] group_19;
  reg [5:0] mode_19;
  reg [22:0] group_sum_19;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      group_valid_19 <= 1'b0;
    end else begin
      group_valid_19 <= p16_job || p32_job;
    end
  end

  always @(posedge clk) begin
    kind_19 <= job_kind;
    group_19 <= job_group;
    mode_19 <= job_mode;
    group_sum_19 <= {2'b00, satd8[20:0]} + {2'b00, satd8[41:21]} + {2'b00, satd8[62:42]}
                  + {2'b00, satd8[83:63]};
  end

  wire p16_19 = group_valid_19 && kind_19 == KIND_P16;
  wire p32_19 = group_valid_19 && kind_19 == KIND_P32;
  wire first_19 = mode_19 == 6'd0;
  wire last_19 = mode_19 == MODE_LAST;

  reg [BEST_W-1:0] p16_list;
  wire [BEST_W-1:0] p16_next = insert3(first_19 ? empty_list : p16_list, mode_19, {5'd0, group_sum_19});
  always @(posedge clk) begin
    if (p16_19) begin
      p16_list <= p16_next;
    end
  end

  reg [24:0] quarter_sum;
  reg cost32_valid_20;
  reg [1:0] quadrant_20;
  reg [5:0] mode_20;
  reg [24:0] cost32_20;
  wire [24:0] quarter_total = (group_19[1:0] == 2'd0) ? {2'b00, group_sum_19} :
                              quarter_sum + {2'b00, group_sum_19};
  always @(posedge clk) begin
    if (p32_19) begin
      quarter_sum <= quarter_total;
    end
    quadrant_20 <= group_19[3:2];
    mode_20     <= mode_19;
    cost32_20   <= quarter_total;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cost32_valid_20 <= 1'b0;
    end else begin
      cost32_valid_20 <= p32_19 && group_19[1:0] == 2'd3;
    end
  end

  reg [BEST_W-1:0] p32_list;
  wire first_20 = mode_20 == 6'd0;
  wire last_20 = mode_20 == MODE_LAST;
  wire [BEST_W-1:0] p32_next = insert3(first_20 ? empty_list : p32_list, mode_20, {3'd0, cost32_20});
  always @(posedge clk) begin
    if (cost32_valid_20) begin
      p32_list <= p32_next;
    end
  end

  // The 64x64 CU exists only with all four 32x32 PUs, which come in z-order
  reg [26:0] ctu_sum[0:34];
  reg cost64_valid_21;
  reg [5:0] mode_21;
  reg [26:0] cost64_21;
  wire [26:0] ctu_total = (quadrant_20 == 2'd0) ? {2'b00, cost32_20} : ctu_sum[mode_20] + {2'b00, cost32_20};
  always @(posedge clk) begin
    if (cost32_valid_20) begin
      ctu_sum[mode_20] <= ctu_total;
    end
    mode_21   <= mode_20;
    cost64_21 <= ctu_total;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cost64_valid_21 <= 1'b0;
    end else begin
      cost64_valid_21 <= cost32_valid_20 && quadrant_20 == 2'd3 && ctu64_valid;
    end
  end

  reg [BEST_W-1:0] p64_list;
  wire first_21 = mode_21 == 6'd0;
  wire last_21 = mode_21 == MODE_LAST;
  wire [BEST_W-1:0] p64_next = insert3(first_21 ? empty_list : p64_list, mode_21, {1'b0, cost64_21});
  always @(posedge clk) begin
    if (cost64_valid_21) begin
      p64_list <= p64_next;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Best-three writes: the four 8x8 PUs of a group, or one larger PU
  // ---------------------------------------------------------------------------------------------

  reg [3:0] best_we_reg;
  reg [4*7-1:0] best_pu_reg;
  reg [4*102-1:0] best_data_reg;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      best_we_reg <= 4'd0;
    end else if (p8_job && last_mode) begin
      best_we_reg <= {job_qvalid[2:0], job_qvalid[3]};
    end else if (p16_19 && last_19) begin
      best_we_reg <= 4'd1 << group_19[1:0] + 2'd1;
    end else if (cost32_valid_20 && last_20) begin
      best_we_reg <= 4'd1 << quadrant_20 + 2'd1;
    end else if (cost64_valid_21 && last_21) begin
      best_we_reg <= 4'd1;
    end else begin
      best_we_reg <= 4'd0;
    end
  end

  // PU index and list of each bank. Bank b holds PU indices b modulo 4, so the 8x8 PU of quadrant
  // q goes to bank q + 1
  reg [4*7-1:0] best_pu_next;
  reg [4*BEST_W-1:0] best_data_next;
  integer bank;
  always @(*) begin
    for (bank = 0; bank < 4; bank = bank + 1) begin
      best_pu_next[7*bank+:7] = best_pu_reg[7*bank+:7];
      best_data_next[BEST_W*bank+:BEST_W] = best_data_reg[BEST_W*bank+:BEST_W];
      if (p8_job && last_mode) begin
        best_pu_next[7*bank+:7] = 7'd21 + {1'b0, job_group, bank[1:0] - 2'd1};
        best_data_next[BEST_W*bank+:BEST_W] = p8_next[bank[1:0]-2'd1];
      end else if (p16_19 && last_19) begin
        best_pu_next[7*bank+:7] = 7'd5 + {3'd0, group_19};
        best_data_next[BEST_W*bank+:BEST_W] = p16_next;
      end else if (cost32_valid_20 && last_20) begin
        best_pu_next[7*bank+:7] = 7'd1 + {5'd0, quadrant_20};
        best_data_next[BEST_W*bank+:BEST_W] = p32_next;
      end else if (cost64_valid_21 && last_21) begin
        best_pu_next[7*bank+:7] = 7'd0;
        best_data_next[BEST_W*bank+:BEST_W] = p64_next;
      end
    end
  end

  always @(posedge clk) begin
    best_pu_reg   <= best_pu_next;
    best_data_reg <= best_data_next;
  end

  // ---------------------------------------------------------------------------------------------
  // NxN: each 4x4 block keeps the first rank with the lowest SATD4
  // ---------------------------------------------------------------------------------------------

  reg [16:0] block_cost[0:15];
  reg [1:0] block_rank[0:15];
  reg nxn_final_19;
  reg nxn_last_19;
  reg [3:0] nxn_group_19;
  reg [3:0] nxn_qvalid_19;

  genvar unit;
  generate
    for (unit = 0; unit < 16; unit = unit + 1) begin : g_nxn
      always @(posedge clk) begin
        if (p4_job && (job_rank == 2'd0 || satd4[17*unit+:17] < block_cost[unit])) begin
          block_cost[unit] <= satd4[17*unit+:17];
          block_rank[unit] <= job_rank;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    nxn_group_19  <= job_group;
    nxn_qvalid_19 <= job_qvalid;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      nxn_final_19 <= 1'b0;
      nxn_last_19  <= 1'b0;
    end else begin
      nxn_final_19 <= p4_job && job_rank == 2'd2;
      nxn_last_19  <= p4_job && job_rank == 2'd2 && job_last;
    end
  end

  reg [3:0] nxn_we_reg;
  reg [3:0] nxn_group_reg;
  reg [4*52-1:0] nxn_data_reg;
  reg done_reg;
  reg [18:0] nxn_sum;
  reg [23:0] nxn_modes;
  reg [17:0] ranked;
  reg [NXN_W-1:0] nxn_word;
  integer k;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      nxn_we_reg <= 4'd0;
      done_reg   <= 1'b0;
    end else begin
      nxn_we_reg <= nxn_final_19 ? nxn_qvalid_19 : 4'd0;
      done_reg   <= nxn_last_19;
    end
  end

  // Modes and SATD_NxN of the four 8x8 PUs of the group
  reg [4*52-1:0] nxn_data_next;
  integer nq;
  always @(*) begin
    for (nq = 0; nq < 4; nq = nq + 1) begin
      ranked  = rank_modes_reg[{nxn_group_19, nq[1:0]}];
      nxn_sum = 19'd0;
      for (k = 0; k < 4; k = k + 1) begin
        nxn_sum = nxn_sum + {2'b00, block_cost[4*nq+k]};
        nxn_modes[6*k+:6] = ranked[6*block_rank[4*nq+k]+:6];
      end
      nxn_word = {NXN_W{1'b0}};
      nxn_word[`JV_IPRE_NXN_MODES] = nxn_modes;
      nxn_word[`JV_IPRE_NXN_SATD] = {9'd0, nxn_sum};
      nxn_data_next[NXN_W*nq+:NXN_W] = nxn_word;
    end
  end

  always @(posedge clk) begin
    nxn_group_reg <= nxn_group_19;
    nxn_data_reg  <= nxn_data_next;
  end

  genvar m;
  generate
    for (m = 0; m < 64; m = m + 1) begin : g_modes
      assign rank_modes[18*m+:18] = rank_modes_reg[m];
    end
  endgenerate

  assign p8_final  = p8_final_reg;
  assign best_we   = best_we_reg;
  assign best_pu   = best_pu_reg;
  assign best_data = best_data_reg;
  assign nxn_we    = nxn_we_reg;
  assign nxn_group = nxn_group_reg;
  assign nxn_data  = nxn_data_reg;
  assign done      = done_reg;

endmodule
