// Bit count check

`include "jv_defs.vh"

module jv_ctl_bits #(
    parameter RUNS      = 4,
    parameter POINTER_W = 2,
    parameter LEVEL_W   = 3
) (
    input wire clk,
    input wire rst_n,

    // CTU packets sent
    input wire                       sent,
    input wire [`JV_PIC_INDEX_W-1:0] sent_pic,
    input wire [ `JV_CTU_ADDR_W-1:0] sent_addr,

    // Bit counts from the CABAC engine
    input  wire                       s_bits_tvalid,
    output wire                       s_bits_tready,
    input  wire [`JV_BITS_DATA_W-1:0] s_bits_tdata,

    // Picture caught by the abort, sampled at purge
    input wire                       aborted_valid,
    input wire [`JV_PIC_INDEX_W-1:0] aborted_pic,
    input wire                       purge,

    // Matched counts for rate control
    output wire                       matched_valid,
    output wire [               31:0] matched_bits,
    output wire [ `JV_CTU_ADDR_W-1:0] matched_addr,
    output wire [`JV_PIC_INDEX_W-1:0] matched_pic,

    output wire error
);

  localparam AW = `JV_CTU_ADDR_W;
  localparam PW = `JV_PIC_INDEX_W;
  localparam [LEVEL_W-1:0] LEVEL_FULL = RUNS;

  // Each run is a range of consecutive CTU packets of one picture, sent and not yet counted
  reg [PW-1:0] run_pic_reg[0:RUNS-1];
  reg [AW-1:0] run_first_reg[0:RUNS-1];
  reg [AW-1:0] run_count_reg[0:RUNS-1];
  reg [RUNS-1:0] run_aborted_reg;
  reg [POINTER_W-1:0] head_reg;
  reg [POINTER_W-1:0] tail_reg;
  reg [LEVEL_W-1:0] level_reg;
  reg ready_reg;
  reg error_reg;
  reg matched_valid_reg;
  reg [31:0] matched_bits_reg;
  reg [AW-1:0] matched_addr_reg;
  reg [PW-1:0] matched_pic_reg;

  wire [POINTER_W-1:0] last = tail_reg - 1'b1;
  wire any = level_reg != {LEVEL_W{1'b0}};

  wire count_fire = s_bits_tvalid && ready_reg && rst_n;
  wire [PW-1:0] count_pic = s_bits_tdata[`JV_BITS_PIC];
  wire [AW-1:0] count_addr = s_bits_tdata[`JV_BITS_ADDR];
  wire unused_count = &{1'b0, s_bits_tdata[63:56]};

  // Compare the count and the packet with every held run, by age from the oldest
  wire [RUNS-1:0] held;
  wire [RUNS-1:0] aborted;
  wire [RUNS-1:0] passed;
  wire [RUNS-1:0] count_same;
  wire [RUNS-1:0] count_next;
  wire [RUNS-1:0] packets_held;
  wire [RUNS-1:0] last_packet;
  wire [RUNS-1:0] sent_same;

  genvar age;
  generate
    for (age = 0; age < RUNS; age = age + 1) begin : g_age
      localparam [POINTER_W-1:0] OFFSET = age;
      localparam [LEVEL_W-1:0] DEPTH = age;
      wire [POINTER_W-1:0] slot = head_reg + OFFSET;

      assign held[age]         = level_reg > DEPTH;
      assign aborted[age]      = held[age] && run_aborted_reg[slot];
      assign count_same[age]   = run_pic_reg[slot] == count_pic;
      assign count_next[age]   = run_first_reg[slot] == count_addr;
      assign packets_held[age] = run_count_reg[slot] != {AW{1'b0}};
      assign last_packet[age]  = run_count_reg[slot] == {{(AW - 1) {1'b0}}, 1'b1};
      assign sent_same[age]    = held[age] && run_pic_reg[slot] == sent_pic;

      // Every older run is aborted
      if (age == 0) begin : g_oldest
        assign passed[age] = 1'b1;
      end else begin : g_younger
        assign passed[age] = &aborted[age-1:0];
      end
    end
  endgenerate

  // Match the oldest run that is not aborted, passing the aborted runs in front of it
  wire [RUNS-1:0] live = held & ~aborted & passed;
  wire [RUNS-1:0] live_match = live & count_same & count_next;
  wire live_hit = count_fire && live_match != {RUNS{1'b0}};

  reg [POINTER_W-1:0] live_offset;
  integer index;

  always @(*) begin
    live_offset = {POINTER_W{1'b0}};
    for (index = 0; index < RUNS; index = index + 1) begin
      if (live[index]) begin
        live_offset = index[POINTER_W-1:0];
      end
    end
  end

  wire [POINTER_W-1:0] live_slot = head_reg + live_offset;

  // Drop a count of an aborted picture whose packets are still held
  wire aborted_hit = (aborted & count_same & packets_held) != {RUNS{1'b0}};
  wire count_error = count_fire && !live_hit && !aborted_hit;

  // Extend the newest run or start one
  wire [AW-1:0] last_end = run_first_reg[last] + run_count_reg[last];
  wire tail_extend = sent && any && run_pic_reg[last] == sent_pic && last_end == sent_addr;
  wire push = sent && !tail_extend;

  // Forget a held run with the index of a new run. It is from a picture at least 256 pictures older, so clear its
  // count and mark it aborted, to be passed without dropping the new picture's counts.
  wire [RUNS-1:0] forget = push ? sent_same : {RUNS{1'b0}};

  // Count the runs that leave, the passed ones and the live one on its last packet
  wire live_empties = live_hit && (live_match & last_packet) != {RUNS{1'b0}} &&
                      !(tail_extend && live_slot == last);
  wire [LEVEL_W-1:0] leave = live_hit ? {1'b0, live_offset} + {{(LEVEL_W-1){1'b0}}, live_empties} :
                                        {LEVEL_W{1'b0}};

  // Drop the oldest run when a new one finds no room
  wire overflow = push && level_reg == LEVEL_FULL && leave == {LEVEL_W{1'b0}};
  wire [LEVEL_W-1:0] pop = leave + {{(LEVEL_W - 1) {1'b0}}, overflow};

  // Mark the run of the aborted picture, always the newest
  wire mark = purge && aborted_valid && any && run_pic_reg[last] == aborted_pic;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {POINTER_W{1'b0}};
      tail_reg <= {POINTER_W{1'b0}};
      level_reg <= {LEVEL_W{1'b0}};
      ready_reg <= 1'b0;
      error_reg <= 1'b0;
      matched_valid_reg <= 1'b0;
    end else begin
      ready_reg <= 1'b1;
      error_reg <= count_error;
      matched_valid_reg <= live_hit;
      head_reg <= head_reg + pop[POINTER_W-1:0];
      if (push) begin
        tail_reg <= tail_reg + 1'b1;
      end
      level_reg <= level_reg + {{(LEVEL_W - 1) {1'b0}}, push} - pop;
    end
  end

  // Update the run contents
  integer run;
  integer flag;

  always @(posedge clk) begin
    if (live_hit) begin
      run_first_reg[live_slot] <= run_first_reg[live_slot] + 1'b1;
    end
    if (live_hit && !(tail_extend && live_slot == last)) begin
      run_count_reg[live_slot] <= run_count_reg[live_slot] - 1'b1;
    end
    if (tail_extend && !(live_hit && live_slot == last)) begin
      run_count_reg[last] <= run_count_reg[last] + 1'b1;
    end
    for (run = 0; run < RUNS; run = run + 1) begin
      if (forget[run]) begin
        run_count_reg[head_reg+run[POINTER_W-1:0]] <= {AW{1'b0}};
      end
    end
    if (push) begin
      run_pic_reg[tail_reg]   <= sent_pic;
      run_first_reg[tail_reg] <= sent_addr;
      run_count_reg[tail_reg] <= {{(AW - 1) {1'b0}}, 1'b1};
    end
  end

  // Flag the aborted runs
  always @(posedge clk) begin
    if (!rst_n) begin
      run_aborted_reg <= {RUNS{1'b0}};
    end else begin
      if (mark) begin
        run_aborted_reg[last] <= 1'b1;
      end
      for (flag = 0; flag < RUNS; flag = flag + 1) begin
        if (forget[flag]) begin
          run_aborted_reg[head_reg+flag[POINTER_W-1:0]] <= 1'b1;
        end
      end
      if (push) begin
        run_aborted_reg[tail_reg] <= 1'b0;
      end
    end
  end

  // Pass every matched count on to rate control
  always @(posedge clk) begin
    if (live_hit) begin
      matched_bits_reg <= s_bits_tdata[`JV_BITS_COUNT];
      matched_addr_reg <= count_addr;
      matched_pic_reg  <= count_pic;
    end
  end

  assign matched_valid = matched_valid_reg;
  assign matched_bits  = matched_bits_reg;
  assign matched_addr  = matched_addr_reg;
  assign matched_pic   = matched_pic_reg;
  assign s_bits_tready = ready_reg && rst_n;
  assign error         = error_reg;

endmodule
