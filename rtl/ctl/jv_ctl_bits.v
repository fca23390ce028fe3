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

    // Aborted picture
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

  // Match the count against the oldest outstanding packet
  wire count_aborted = aborted_valid && count_pic == aborted_pic;
  wire head_hit      = count_fire && !count_aborted && any &&
                       run_pic_reg[head_reg] == count_pic && run_first_reg[head_reg] == count_addr;
  wire unused_count = &{1'b0, s_bits_tdata[63:56]};

  wire count_error = count_fire && !count_aborted && !head_hit;

  // Extend the newest run or start one
  wire [AW-1:0] last_end = run_first_reg[last] + run_count_reg[last];
  wire tail_extend = sent && any && run_pic_reg[last] == sent_pic && last_end == sent_addr;
  wire push = sent && !tail_extend;

  wire head_empties = head_hit && run_count_reg[head_reg] == {{(AW-1){1'b0}}, 1'b1} &&
                      !(tail_extend && head_reg == last);

  // Drop the oldest run when a new one finds no room
  wire overflow = push && level_reg == LEVEL_FULL && !head_empties;
  wire pop = head_empties || overflow;

  // Remove the aborted picture, which is always the newest run
  wire remove_last = purge && aborted_valid && any && run_pic_reg[last] == aborted_pic && !push;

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
      matched_valid_reg <= head_hit;

      if (pop) begin
        head_reg <= head_reg + 1'b1;
      end
      if (push) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if (remove_last) begin
        tail_reg <= last;
      end

      level_reg <= level_reg + {{(LEVEL_W-1){1'b0}}, push} - {{(LEVEL_W-1){1'b0}}, pop} -
                   {{(LEVEL_W-1){1'b0}}, remove_last};
    end
  end

  // Update the run contents
  always @(posedge clk) begin
    if (head_hit) begin
      run_first_reg[head_reg] <= run_first_reg[head_reg] + 1'b1;
    end
    if (head_hit && !(tail_extend && head_reg == last)) begin
      run_count_reg[head_reg] <= run_count_reg[head_reg] - 1'b1;
    end
    if (tail_extend && !(head_hit && head_reg == last)) begin
      run_count_reg[last] <= run_count_reg[last] + 1'b1;
    end
    if (push) begin
      run_pic_reg[tail_reg]   <= sent_pic;
      run_first_reg[tail_reg] <= sent_addr;
      run_count_reg[tail_reg] <= {{(AW - 1) {1'b0}}, 1'b1};
    end
  end

  // Pass every matched count on to rate control
  always @(posedge clk) begin
    if (head_hit) begin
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
