// Unified forward and inverse 2D transform engine
`include "jv_defs.vh"

module jv_xfm #(
    parameter USER_W = 8,
    parameter DIRECT_8X8 = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_valid,
    output wire                      s_ready,
    input  wire [`JV_XFM_BEAT_W-1:0] s_data,
    input  wire [`JV_XFM_SIZE_W-1:0] s_size,
    input  wire                      s_inverse,
    input  wire                      s_dst,
    input  wire                      s_ten_bit,
    input  wire                      s_last,
    input  wire [        USER_W-1:0] s_user,
    output wire                      m_valid,
    output wire [`JV_XFM_BEAT_W-1:0] m_data,
    output wire [`JV_XFM_SIZE_W-1:0] m_size,
    output wire                      m_inverse,
    output wire                      m_dst,
    output wire                      m_ten_bit,
    output wire                      m_last,
    output wire [        USER_W-1:0] m_user
);

  localparam SIZE_W = `JV_XFM_SIZE_W;
  localparam BEAT_W = 5;
  localparam ROW_W = 6;
  localparam QUEUE_DEPTH = 32;
  localparam QUEUE_W = 5;
  localparam KIND_W = 2;
  localparam TAG_W = 2 + KIND_W + USER_W + BEAT_W + ROW_W;
  localparam BLOCKS_W = 7;
  localparam LANE_W = `JV_COEF_W;

  // Queue entry of a block whose rows are written
  localparam ENTRY_USER = 0;
  localparam ENTRY_TEN_BIT = ENTRY_USER + USER_W;
  localparam ENTRY_DST = ENTRY_TEN_BIT + 1;
  localparam ENTRY_INVERSE = ENTRY_DST + 1;
  localparam ENTRY_SIZE = ENTRY_INVERSE + 1;
  localparam ENTRY_BASE = ENTRY_SIZE + SIZE_W;
  localparam ENTRY_W = ENTRY_BASE + ROW_W;

  // Tag fields that travel with a beat
  localparam TAG_LAST = 0;
  localparam TAG_ROW = TAG_LAST + 1;
  localparam TAG_BEAT = TAG_ROW + ROW_W;
  localparam TAG_USER = TAG_BEAT + BEAT_W;
  localparam TAG_TEN_BIT = TAG_USER + USER_W;
  localparam TAG_KIND = TAG_TEN_BIT + 1;

  // Kinds of datapath beat
  localparam [KIND_W-1:0] KIND_RING_ROW = 2'd0;
  localparam [KIND_W-1:0] KIND_DIRECT_ROW = 2'd1;
  localparam [KIND_W-1:0] KIND_COLUMN = 2'd2;

  function [BEAT_W-1:0] last_beat(input [SIZE_W-1:0] size);
    begin
      case (size)
        `JV_XFM_SIZE_32: last_beat = 5'd31;
        `JV_XFM_SIZE_16: last_beat = 5'd7;
        `JV_XFM_SIZE_8: last_beat = 5'd1;
        default: last_beat = 5'd0;
      endcase
    end
  endfunction

  // Shift the first pass by log2(N) + B - 9 forward and 7 inverse
  function [3:0] row_shift(input [SIZE_W-1:0] size, input inverse, input ten_bit);
    begin
      if (inverse) row_shift = 4'd7;
      else row_shift = {2'b00, size} + (ten_bit ? 4'd3 : 4'd1);
    end
  endfunction

  // Shift the second pass by log2(N) + 6 forward and 20 - B inverse
  function [3:0] column_shift(input [SIZE_W-1:0] size, input inverse, input ten_bit);
    begin
      if (inverse) column_shift = ten_bit ? 4'd10 : 4'd12;
      else column_shift = {2'b00, size} + 4'd8;
    end
  endfunction

  // Alternate input cycles, which also read the memory, with memory write cycles
  reg phase_reg;
  reg [BEAT_W-1:0] in_beat_reg;
  wire in_first = (in_beat_reg == {BEAT_W{1'b0}});
  wire accept;

  // Restart the phase at every first beat, which on the direct path may come in either cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 1'b0;
    end else if (accept && in_first) begin
      phase_reg <= 1'b0;
    end else begin
      phase_reg <= !phase_reg;
    end
  end

  // Give every accepted beat of the ring path the next ring row
  reg [ROW_W-1:0] in_row_reg;
  reg [SIZE_W-1:0] in_size_reg;
  reg in_inverse_reg;
  reg in_dst_reg;
  reg in_ten_bit_reg;
  reg [USER_W-1:0] in_user_reg;
  reg in_direct_reg;

  wire [SIZE_W-1:0] in_size = in_first ? s_size : in_size_reg;
  wire in_inverse = in_first ? s_inverse : in_inverse_reg;
  wire in_dst = in_first ? s_dst : in_dst_reg;
  wire in_ten_bit = in_first ? s_ten_bit : in_ten_bit_reg;
  wire [USER_W-1:0] in_user = in_first ? s_user : in_user_reg;
  wire in_last = (in_beat_reg == last_beat(in_size));

  // Take block ends from the beat count of the size, so a wrong s_last cannot shift the ring
  wire unused_ok = &{1'b0, s_last};

  // A ring-path block is in flight until its last column beat enters the datapath
  reg [BLOCKS_W-1:0] ring_blocks_reg;
  reg [1:0] hold_reg;
  reg read_valid_reg;
  reg read_last_reg;
  wire direct_first;
  wire direct_second;

  wire ring_empty = (ring_blocks_reg == {BLOCKS_W{1'b0}});
  wire direct_column = direct_first || direct_second;

  // An 8x8 block that starts while no ring-path block is in flight takes the direct path
  wire direct_start = (DIRECT_8X8 != 0) && in_first && ring_empty && (s_size == `JV_XFM_SIZE_8);
  wire in_direct = in_first ? direct_start : in_direct_reg;

  // Keep the input closed in reset, where the ring path counts as empty
  reg out_of_reset_reg;

  always @(posedge clk) begin
    out_of_reset_reg <= rst_n;
  end

  // Take a beat in a row cycle, and with the direct path also in any cycle that starts a block on an empty
  // ring or continues a direct block, unless a direct column beat needs the datapath
  generate
    if (DIRECT_8X8 != 0) begin : g_direct_ready
      assign s_ready = !direct_column && !(|hold_reg) && (phase_reg || (out_of_reset_reg
                       && ((in_first && ring_empty) || (!in_first && in_direct_reg))));
    end else begin : g_ring_ready
      assign s_ready = phase_reg;
      wire unused_hold = &{1'b0, hold_reg, out_of_reset_reg};
    end
  endgenerate

  assign accept = s_valid && s_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_beat_reg <= {BEAT_W{1'b0}};
      in_row_reg  <= {ROW_W{1'b0}};
    end else if (accept) begin
      in_beat_reg <= in_last ? {BEAT_W{1'b0}} : in_beat_reg + 1'b1;
      if (!in_direct) begin
        in_row_reg <= in_row_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (accept && in_first) begin
      in_size_reg <= s_size;
      in_inverse_reg <= s_inverse;
      in_dst_reg <= s_dst;
      in_ten_bit_reg <= s_ten_bit;
      in_user_reg <= s_user;
      in_direct_reg <= direct_start;
    end
  end

  // Track ring-path blocks in flight
  wire ring_start = accept && in_first && !direct_start;
  wire ring_end = read_valid_reg && read_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_blocks_reg <= {BLOCKS_W{1'b0}};
    end else begin
      ring_blocks_reg <= ring_blocks_reg + {{(BLOCKS_W - 1) {1'b0}}, ring_start}
                         - {{(BLOCKS_W - 1) {1'b0}}, ring_end};
    end
  end

  // Close the input for two cycles after a forward direct block. The next block then ends at least four
  // cycles later, so its first column beat cannot meet the direct block's second one, and no forward result
  // follows the direct block's last one in the next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg <= 2'b00;
    end else begin
      hold_reg <= {hold_reg[0], accept && in_last && in_direct && !in_inverse};
    end
  end

  // Queue the blocks whose rows are all written
  reg [ENTRY_W-1:0] queue_mem[0:QUEUE_DEPTH-1];
  reg [QUEUE_W-1:0] queue_write_reg;
  reg [QUEUE_W-1:0] queue_read_reg;
  reg [QUEUE_W:0] queue_count_reg;

  wire queue_empty = (queue_count_reg == {(QUEUE_W + 1) {1'b0}});
  wire [ENTRY_W-1:0] head = queue_mem[queue_read_reg];
  wire [ROW_W-1:0] head_base = head[ENTRY_BASE+:ROW_W];
  wire [SIZE_W-1:0] head_size = head[ENTRY_SIZE+:SIZE_W];
  wire head_inverse = head[ENTRY_INVERSE];
  wire head_dst = head[ENTRY_DST];
  wire head_ten_bit = head[ENTRY_TEN_BIT];
  wire [USER_W-1:0] head_user = head[ENTRY_USER+:USER_W];

  // Read one transposed beat in every input cycle, blocks in order
  reg column_busy_reg;
  reg [BEAT_W-1:0] column_beat_reg;
  reg [ROW_W-1:0] column_base_reg;
  reg [SIZE_W-1:0] column_size_reg;
  reg column_inverse_reg;
  reg column_dst_reg;
  reg column_ten_bit_reg;
  reg [USER_W-1:0] column_user_reg;

  wire column_issue = phase_reg && (column_busy_reg || !queue_empty);
  wire column_pop = phase_reg && !column_busy_reg && !queue_empty;
  wire [BEAT_W-1:0] column_beat = column_busy_reg ? column_beat_reg : {BEAT_W{1'b0}};
  wire [ROW_W-1:0] column_base = column_busy_reg ? column_base_reg : head_base;
  wire [SIZE_W-1:0] column_size = column_busy_reg ? column_size_reg : head_size;
  wire column_inverse = column_busy_reg ? column_inverse_reg : head_inverse;
  wire column_dst = column_busy_reg ? column_dst_reg : head_dst;
  wire column_ten_bit = column_busy_reg ? column_ten_bit_reg : head_ten_bit;
  wire [USER_W-1:0] column_user = column_busy_reg ? column_user_reg : head_user;
  wire column_last = (column_beat == last_beat(column_size));

  always @(posedge clk) begin
    if (!rst_n) begin
      column_busy_reg <= 1'b0;
      column_beat_reg <= {BEAT_W{1'b0}};
    end else if (column_issue) begin
      column_busy_reg <= !column_last;
      column_beat_reg <= column_beat + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (column_pop) begin
      column_base_reg <= head_base;
      column_size_reg <= head_size;
      column_inverse_reg <= head_inverse;
      column_dst_reg <= head_dst;
      column_ten_bit_reg <= head_ten_bit;
      column_user_reg <= head_user;
    end
  end

  // Delay the column attributes to meet the memory data
  reg [SIZE_W-1:0] read_size_reg;
  reg read_inverse_reg;
  reg read_dst_reg;
  reg read_ten_bit_reg;
  reg [USER_W-1:0] read_user_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= column_issue;
    end
  end

  always @(posedge clk) begin
    read_last_reg <= column_last;
    read_size_reg <= column_size;
    read_inverse_reg <= column_inverse;
    read_dst_reg <= column_dst;
    read_ten_bit_reg <= column_ten_bit;
    read_user_reg <= column_user;
  end

  // Feed row beats in input cycles and column beats in the others
  wire [`JV_XFM_BEAT_W-1:0] read_data;
  wire core_valid;
  wire [`JV_XFM_BEAT_W-1:0] core_data;
  wire [SIZE_W-1:0] core_size;
  wire core_inverse;
  wire core_dst;
  wire [TAG_W-1:0] core_tag;

  wire [TAG_W-1:0] row_tag;
  wire [TAG_W-1:0] column_tag;
  wire [TAG_W-1:0] direct_tag;

  assign row_tag[TAG_ROW+:ROW_W] = in_row_reg;
  assign row_tag[TAG_BEAT+:BEAT_W] = in_beat_reg;
  assign row_tag[TAG_USER+:USER_W] = in_user;
  assign row_tag[TAG_TEN_BIT] = in_ten_bit;
  assign row_tag[TAG_LAST] = in_last;
  assign row_tag[TAG_KIND+:KIND_W] = in_direct ? KIND_DIRECT_ROW : KIND_RING_ROW;

  assign column_tag[TAG_ROW+:ROW_W] = {ROW_W{1'b0}};
  assign column_tag[TAG_BEAT+:BEAT_W] = {BEAT_W{1'b0}};
  assign column_tag[TAG_USER+:USER_W] = read_user_reg;
  assign column_tag[TAG_TEN_BIT] = read_ten_bit_reg;
  assign column_tag[TAG_LAST] = read_last_reg;
  assign column_tag[TAG_KIND+:KIND_W] = KIND_COLUMN;
  wire [3:0] in_shift = row_shift(in_size, in_inverse, in_ten_bit);
  wire [3:0] read_shift = column_shift(read_size_reg, read_inverse_reg, read_ten_bit_reg);

  // Transpose a direct block in registers: its first row beat waits, and the second completes both columns
  reg [`JV_XFM_BEAT_W-1:0] direct_row_reg;
  reg [`JV_XFM_BEAT_W-1:0] direct_column_reg;
  reg direct_inverse_reg;
  reg direct_ten_bit_reg;
  reg [USER_W-1:0] direct_user_reg;
  reg [1:0] direct_due_reg;
  reg [`JV_XFM_BEAT_W-1:0] direct_first_data;
  reg [`JV_XFM_BEAT_W-1:0] direct_second_data;
  integer vector;
  integer point;

  always @(*) begin
    for (vector = 0; vector < 8; vector = vector + 1) begin
      for (point = 0; point < 4; point = point + 1) begin
        if (vector < 4) begin
          direct_first_data[LANE_W*(8*point+vector)+:LANE_W] =
              direct_row_reg[LANE_W*(8*vector+point)+:LANE_W];
          direct_second_data[LANE_W*(8*point+vector)+:LANE_W] =
              direct_row_reg[LANE_W*(8*vector+point+4)+:LANE_W];
        end else begin
          direct_first_data[LANE_W*(8*point+vector)+:LANE_W] =
              core_data[LANE_W*(8*(vector-4)+point)+:LANE_W];
          direct_second_data[LANE_W*(8*point+vector)+:LANE_W] =
              core_data[LANE_W*(8*(vector-4)+point+4)+:LANE_W];
        end
      end
    end
  end

  // Send the first column beat as the last row beat leaves, and the second one or two cycles later
  wire direct_row = (DIRECT_8X8 != 0) && core_valid && (core_tag[TAG_KIND+:KIND_W] == KIND_DIRECT_ROW);

  assign direct_first = direct_row && core_tag[TAG_LAST];
  assign direct_second = direct_due_reg[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      direct_due_reg <= 2'b00;
    end else if (direct_first) begin
      direct_due_reg <= core_inverse ? 2'b01 : 2'b10;
    end else begin
      direct_due_reg <= {1'b0, direct_due_reg[1]};
    end
  end

  always @(posedge clk) begin
    if (direct_row && !core_tag[TAG_LAST]) begin
      direct_row_reg <= core_data;
    end
    if (direct_first) begin
      direct_column_reg <= direct_second_data;
      direct_inverse_reg <= core_inverse;
      direct_ten_bit_reg <= core_tag[TAG_TEN_BIT];
      direct_user_reg <= core_tag[TAG_USER+:USER_W];
    end
  end

  wire direct_inverse = direct_first ? core_inverse : direct_inverse_reg;
  wire direct_ten_bit = direct_first ? core_tag[TAG_TEN_BIT] : direct_ten_bit_reg;

  assign direct_tag[TAG_ROW+:ROW_W] = {ROW_W{1'b0}};
  assign direct_tag[TAG_BEAT+:BEAT_W] = {BEAT_W{1'b0}};
  assign direct_tag[TAG_USER+:USER_W] = direct_first ? core_tag[TAG_USER+:USER_W] : direct_user_reg;
  assign direct_tag[TAG_TEN_BIT] = direct_ten_bit;
  assign direct_tag[TAG_LAST] = direct_second;
  assign direct_tag[TAG_KIND+:KIND_W] = KIND_COLUMN;

  // Select the datapath input: a direct column beat, a column beat from the memory, or the input beat
  wire take_direct = (DIRECT_8X8 != 0) && direct_column;
  wire take_read = (DIRECT_8X8 != 0) ? read_valid_reg : !phase_reg;

  wire core_in_valid = take_direct || (take_read ? read_valid_reg : accept);
  wire [`JV_XFM_BEAT_W-1:0] core_in_data = take_direct ? (direct_first ? direct_first_data : direct_column_reg)
                                         : take_read ? read_data : s_data;
  wire [SIZE_W-1:0] core_in_size = take_direct ? `JV_XFM_SIZE_8 : take_read ? read_size_reg : in_size;
  wire core_in_inverse = take_direct ? direct_inverse : take_read ? read_inverse_reg : in_inverse;
  wire core_in_dst = !take_direct && (take_read ? read_dst_reg : in_dst);
  wire [3:0] core_in_shift = take_direct ? column_shift(`JV_XFM_SIZE_8, direct_inverse, direct_ten_bit)
                           : take_read ? read_shift : in_shift;
  wire [TAG_W-1:0] core_in_tag = take_direct ? direct_tag : take_read ? column_tag : row_tag;

  jv_xfm_core #(
      .TAG_W (TAG_W),
      .FLAG_W(1)
  ) u_core (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (core_in_valid),
      .s_data   (core_in_data),
      .s_size   (core_in_size),
      .s_inverse(core_in_inverse),
      .s_dst    (core_in_dst),
      .s_shift  (core_in_shift),
      .s_tag    (core_in_tag),
      .m_valid  (core_valid),
      .m_data   (core_data),
      .m_size   (core_size),
      .m_inverse(core_inverse),
      .m_dst    (core_dst),
      .m_tag    (core_tag)
  );

  // Write first-pass results, and queue a block with its last row
  wire core_column = (core_tag[TAG_KIND+:KIND_W] == KIND_COLUMN);
  wire write_row = core_valid && (core_tag[TAG_KIND+:KIND_W] == KIND_RING_ROW);
  wire [BEAT_W-1:0] write_beat = core_tag[TAG_BEAT+:BEAT_W];
  wire [ROW_W-1:0] write_ring_row = core_tag[TAG_ROW+:ROW_W];
  wire push = write_row && core_tag[TAG_LAST];
  wire [ROW_W-1:0] push_base = write_ring_row - {{(ROW_W - BEAT_W) {1'b0}}, write_beat};
  wire [ENTRY_W-1:0] push_entry;

  assign push_entry[ENTRY_USER+:USER_W] = core_tag[TAG_USER+:USER_W];
  assign push_entry[ENTRY_TEN_BIT] = core_tag[TAG_TEN_BIT];
  assign push_entry[ENTRY_DST] = core_dst;
  assign push_entry[ENTRY_INVERSE] = core_inverse;
  assign push_entry[ENTRY_SIZE+:SIZE_W] = core_size;
  assign push_entry[ENTRY_BASE+:ROW_W] = push_base;

  always @(posedge clk) begin
    if (push) begin
      queue_mem[queue_write_reg] <= push_entry;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_write_reg <= {QUEUE_W{1'b0}};
      queue_read_reg  <= {QUEUE_W{1'b0}};
      queue_count_reg <= {(QUEUE_W + 1) {1'b0}};
    end else begin
      if (push) begin
        queue_write_reg <= queue_write_reg + 1'b1;
      end
      if (column_pop) begin
        queue_read_reg <= queue_read_reg + 1'b1;
      end
      // Pushes come in write cycles and pops in read cycles, never together
      if (push) begin
        queue_count_reg <= queue_count_reg + 1'b1;
      end else if (column_pop) begin
        queue_count_reg <= queue_count_reg - 1'b1;
      end
    end
  end

  jv_tpm #(
      .LANE_W(`JV_COEF_W),
      .ROW_W (ROW_W)
  ) u_tpm (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (write_row),
      .wr_size(core_size),
      .wr_beat(write_beat),
      .wr_row (write_ring_row),
      .wr_data(core_data),
      .rd_en  (column_issue),
      .rd_size(column_size),
      .rd_beat(column_beat),
      .rd_base(column_base),
      .rd_data(read_data)
  );

  // Send second-pass results
  assign m_valid = core_valid && core_column;
  assign m_data = core_data;
  assign m_size = core_size;
  assign m_inverse = core_inverse;
  assign m_dst = core_dst;
  assign m_ten_bit = core_tag[TAG_TEN_BIT];
  assign m_last = core_tag[TAG_LAST];
  assign m_user = core_tag[TAG_USER+:USER_W];

endmodule
