// Stream padding fill engine

`include "jv_defs.vh"

module jv_stream_src_fill #(
    parameter MAX_WIDTH   = `JV_MAX_WIDTH,
    parameter COLUMNS     = MAX_WIDTH / 64,
    parameter ENTRIES     = MAX_WIDTH / 32,
    parameter ROW_ADDR_W  = $clog2(192 * COLUMNS),
    parameter RING_ADDR_W = $clog2(6 * ENTRIES)
) (
    input wire clk,
    input wire rst_n,
    input wire aborting,
    input wire write_phase,

    // Rest of a cut picture
    input wire       cut,
    input wire [1:0] cut_member,
    input wire [4:0] cut_pair,
    input wire [5:0] cut_row,
    input wire       cut_row_open,
    input wire       cut_half,
    input wire [1:0] cut_ring_pair,
    input wire [5:0] cut_row_last,
    input wire [4:0] cut_pair_last,
    input wire [6:0] cut_entry_last,
    input wire       cut_ten_bit,
    input wire       cut_chroma_seen,
    input wire [1:0] cut_luma_source,
    input wire [1:0] cut_chroma_source,
    input wire [2:0] cut_words,
    input wire [1:0] word_pops,

    // Row halves and pairs of the cut picture
    output wire       claim,
    input  wire       claim_grant,
    input  wire       claim_half,
    output wire       claim_last,
    input  wire       pair_ready,
    input  wire [1:0] pair_slot,
    output wire       pair_commit,
    output wire       blocks,
    output wire       row_done,
    output wire       row_done_half,
    output wire       issue,
    output wire       issue_half,
    output wire       finish,
    output wire       finish_half,

    // Row store writes beside the intake's
    input  wire [           7:0] rs_we,
    output wire [           7:0] fill_we,
    output wire [ROW_ADDR_W-1:0] fill_addr,
    output wire [         639:0] fill_data,

    // Above-line ring: writes when the intake leaves the port free, reads in write-phase cycles
    input  wire                   intake_ring_we,
    output wire                   ring_we,
    output wire [RING_ADDR_W-1:0] ring_waddr,
    output wire [          319:0] ring_wdata,
    output wire                   ring_re,
    output wire [RING_ADDR_W-1:0] ring_raddr,
    input  wire [          319:0] ring_rdata,

    // Last entry and samples of the line in each pair, and a replayed line written whole
    input  wire [161:0] pair_lines,
    output wire         line_done,
    output wire [  1:0] line_pair,
    output wire         line_chroma,

    output wire walking,
    output wire busy
);

  localparam integer SW = `JV_SAMPLE_W;
  localparam integer COLUMN_COUNT = COLUMNS;
  localparam integer ENTRY_COUNT = ENTRIES;
  localparam [19:0] COLUMNS_WIDE = COLUMN_COUNT[19:0];
  localparam [19:0] ENTRIES_WIDE = ENTRY_COUNT[19:0];

  function [ROW_ADDR_W-1:0] row_address(input [7:0] line, input [5:0] column);
    reg [19:0] wide;
    begin
      wide        = {12'd0, line} * COLUMNS_WIDE + {14'd0, column};
      row_address = wide[ROW_ADDR_W-1:0];
    end
  endfunction

  function [RING_ADDR_W-1:0] ring_address(input [3:0] line, input [6:0] entry);
    reg [19:0] wide;
    begin
      wide         = {16'd0, line} * ENTRIES_WIDE + {13'd0, entry};
      ring_address = wide[RING_ADDR_W-1:0];
    end
  endfunction

  wire exec_free;

  // Walker over the rest of a cut picture
  reg walk_reg;
  reg [2:0] drain_reg;
  reg [1:0] member_reg;
  reg [4:0] pair_reg;
  reg [5:0] row_reg;
  reg [5:0] row_last_reg;
  reg [4:0] pair_final_reg;
  reg [6:0] entry_last_reg;
  reg ten_bit_reg;
  reg chroma_seen_reg;
  reg [1:0] luma_source_reg;
  reg [1:0] chroma_source_reg;
  reg current_open_reg;
  reg current_half_reg;
  reg [1:0] current_pair_reg;
  reg current_taken_reg;
  reg next_open_reg;
  reg next_half_reg;
  reg [1:0] next_pair_reg;
  reg next_taken_reg;

  wire walk_chroma = member_reg == 2'd2;
  wire walk_last_row = row_reg == row_last_reg;
  wire [4:0] walk_pair_last = walk_last_row ? pair_final_reg : 5'd31;
  wire walk_row_end = walk_chroma && pair_reg == walk_pair_last;
  wire [SW-1:0] chroma_middle = ten_bit_reg ? 10'd512 : 10'd128;

  // Reserve the halves of the cut picture's rows as soon as they come free, from the cycle of the cut on, and
  // their pairs in row order
  wire active = walk_reg || cut;
  wire active_open = cut ? cut_row_open : current_open_reg;
  wire active_taken = cut ? cut_row_open : current_taken_reg;
  wire active_next_open = !cut && next_open_reg;
  wire active_next_taken = !cut && next_taken_reg;
  wire [5:0] active_row = cut ? cut_row : row_reg;
  wire [5:0] active_row_last = cut ? cut_row_last : row_last_reg;
  wire active_last_row = active_row == active_row_last;
  wire want_current = !active_open;
  wire want_next = active_open && !active_next_open && !active_last_row;
  assign claim = active && (want_current || want_next);
  assign claim_last = want_current ? active_last_row : active_row + 6'd1 == active_row_last;

  wire grant_current = claim_grant && want_current;
  wire grant_next = claim_grant && !want_current;
  wire current_open_next = active_open || grant_current;
  wire current_half_next = grant_current ? claim_half : cut ? cut_half : current_half_reg;
  wire next_open_next = active_next_open || grant_next;
  wire next_half_next = grant_next ? claim_half : next_half_reg;
  wire take_current = current_open_next && !active_taken && pair_ready;
  wire take_next = next_open_next && !active_next_taken && active_taken && pair_ready;
  assign pair_commit = active && (take_current || take_next);

  wire reserved_all = current_open_reg && (walk_last_row || (next_open_reg && row_reg + 6'd1 == row_last_reg));
  wire pairs_taken = current_taken_reg && (!next_open_reg || next_taken_reg);
  assign blocks = walk_reg && !(reserved_all && pairs_taken);

  wire walk_issue = walk_reg && drain_reg == 3'd0 && current_open_reg && current_taken_reg && exec_free;
  wire walk_source_ring = !walk_chroma || chroma_seen_reg;

  // Executor: one entry of 32 samples at a time, four row store words and one ring entry
  reg exec_valid_reg;
  reg exec_chroma_reg;
  reg exec_half_reg;
  reg [5:0] exec_line_reg;
  reg [1:0] exec_pair_reg;
  reg [6:0] exec_entry_reg;
  reg [6:0] exec_last_reg;
  reg [3:0] exec_lanes_reg;
  reg exec_ring_reg;
  reg exec_source_ring_reg;
  reg [1:0] exec_source_reg;
  reg exec_have_reg;
  reg exec_reading_reg;
  reg exec_current_reg;
  reg [32*SW-1:0] exec_data_reg;

  assign exec_free = !exec_valid_reg;

  // Map the entry's words to their slots and banks: luma words 4e to 4e + 3, or Cb words 2e, 2e + 1 and Cr
  reg [2:0] lane_bank[0:3];
  reg [3:0] lane_write;
  reg [7:0] write_enable;
  reg [639:0] write_data;
  integer l;
  integer b;
  always @(*) begin
    write_enable = 8'd0;
    write_data   = 640'd0;
    for (l = 0; l < 4; l = l + 1) begin
      lane_bank[l] = (exec_chroma_reg ? {l[1], exec_entry_reg[0], l[0]} : {exec_entry_reg[0], l[1:0]})
          + exec_line_reg[2:0];
      lane_write[l] = write_phase && exec_valid_reg && exec_have_reg && exec_lanes_reg[l] && !rs_we[lane_bank[l]];
      if (lane_write[l]) begin
        write_enable[lane_bank[l]] = 1'b1;
      end
      for (b = 0; b < 8; b = b + 1) begin
        if (lane_bank[l] == b[2:0]) begin
          write_data[80*b+:80] = exec_data_reg[80*l+:80];
        end
      end
    end
  end

  wire [6:0] exec_store_line = exec_chroma_reg ? {1'b1, exec_line_reg} : {1'b0, exec_line_reg};
  wire [7:0] exec_half_line = {1'b0, exec_store_line} + (exec_half_reg ? 8'd96 : 8'd0);

  assign fill_we   = write_enable;
  assign fill_addr = row_address(exec_half_line, exec_entry_reg[6:1]);
  assign fill_data = write_data;

  wire ring_write = exec_valid_reg && exec_have_reg && exec_ring_reg && !intake_ring_we;
  wire [3:0] lanes_after = exec_lanes_reg & ~lane_write;
  wire entry_done = exec_valid_reg && exec_have_reg && lanes_after == 4'd0 && (!exec_ring_reg || ring_write);
  wire job_done = entry_done && exec_entry_reg == exec_last_reg;

  assign ring_we = ring_write;
  assign ring_waddr = ring_address({1'b0, exec_pair_reg, exec_chroma_reg}, exec_entry_reg);
  assign ring_wdata = exec_data_reg;

  // Read the source line in write-phase cycles, where LOAD never reads the ring
  assign ring_re = write_phase && exec_valid_reg && exec_source_ring_reg && !exec_have_reg && !exec_reading_reg
                   && !aborting;
  assign ring_raddr = ring_address({1'b0, exec_source_reg, exec_chroma_reg}, exec_entry_reg);

  // Repeat the last samples of a short source line in the entries it did not send
  wire [26:0] source_line = pair_lines[27*{exec_source_reg, exec_chroma_reg}+:27];
  wire [SW-1:0] source_value_a = source_line[0+:SW];
  wire [SW-1:0] source_value_b = source_line[SW+:SW];
  wire source_beyond = exec_entry_reg > source_line[2*SW+:7];
  wire [32*SW-1:0] source_padding = exec_chroma_reg ? {{16{source_value_b}}, {16{source_value_a}}} :
      {32{source_value_a}};

  always @(posedge clk) begin
    if (!rst_n || aborting || cut) begin
      exec_current_reg <= 1'b0;
    end else if (walk_issue) begin
      exec_current_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      exec_valid_reg   <= 1'b0;
      exec_have_reg    <= 1'b0;
      exec_reading_reg <= 1'b0;
    end else if (walk_issue) begin
      exec_valid_reg       <= 1'b1;
      exec_chroma_reg      <= walk_chroma;
      exec_half_reg        <= current_half_reg;
      exec_line_reg        <= walk_chroma ? {1'b0, pair_reg} : {pair_reg, member_reg[0]};
      exec_pair_reg        <= current_pair_reg;
      exec_entry_reg       <= 7'd0;
      exec_last_reg        <= entry_last_reg;
      exec_lanes_reg       <= 4'b1111;
      exec_ring_reg        <= 1'b1;
      exec_source_ring_reg <= walk_source_ring;
      exec_source_reg      <= walk_chroma ? chroma_source_reg : luma_source_reg;
      exec_have_reg        <= !walk_source_ring;
      exec_reading_reg     <= 1'b0;
      exec_data_reg        <= {32{chroma_middle}};
    end else if (exec_valid_reg) begin
      exec_reading_reg <= ring_re;
      if (exec_reading_reg) begin
        exec_have_reg <= 1'b1;
        exec_data_reg <= source_beyond ? source_padding : ring_rdata;
      end
      if (job_done) begin
        exec_valid_reg <= 1'b0;
        exec_have_reg  <= 1'b0;
      end else if (entry_done) begin
        exec_entry_reg <= exec_entry_reg + 7'd1;
        exec_lanes_reg <= 4'b1111;
        exec_ring_reg  <= 1'b1;
        exec_have_reg  <= !exec_source_ring_reg;
      end else begin
        exec_lanes_reg <= lanes_after;
        exec_ring_reg  <= exec_ring_reg && !ring_write;
      end
    end
  end

  // Walk the lines of the cut picture in stream order
  wire [2:0] drain_next = drain_reg > {1'b0, word_pops} ? drain_reg - {1'b0, word_pops} : 3'd0;

  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      walk_reg          <= 1'b0;
      drain_reg         <= 3'd0;
      current_open_reg  <= 1'b0;
      current_taken_reg <= 1'b0;
      next_open_reg     <= 1'b0;
      next_taken_reg    <= 1'b0;
    end else begin
      drain_reg <= drain_next;

      // Repeat each line from the pair that holds the last line of its kind. A line still in flight from the
      // previous cut is not a source of this one.
      if (job_done && exec_current_reg) begin
        if (exec_chroma_reg) begin
          chroma_source_reg <= exec_pair_reg;
          chroma_seen_reg   <= 1'b1;
        end else begin
          luma_source_reg <= exec_pair_reg;
        end
      end

      if (cut) begin
        walk_reg          <= 1'b1;
        drain_reg         <= cut_words;
        member_reg        <= cut_member;
        pair_reg          <= cut_pair;
        row_reg           <= cut_row;
        row_last_reg      <= cut_row_last;
        pair_final_reg    <= cut_pair_last;
        entry_last_reg    <= cut_entry_last;
        ten_bit_reg       <= cut_ten_bit;
        chroma_seen_reg   <= cut_chroma_seen;
        luma_source_reg   <= cut_luma_source;
        chroma_source_reg <= cut_chroma_source;
      end

      // Apply this cycle's reservations, the cut's own row coming from the intake
      if (active) begin
        current_open_reg  <= current_open_next;
        current_half_reg  <= current_half_next;
        current_pair_reg  <= pair_commit && take_current ? pair_slot : cut ? cut_ring_pair : current_pair_reg;
        current_taken_reg <= active_taken || (pair_commit && take_current);
        next_open_reg     <= next_open_next;
        next_half_reg     <= next_half_next;
        next_pair_reg     <= pair_commit && take_next ? pair_slot : next_pair_reg;
        next_taken_reg    <= active_next_taken || (pair_commit && take_next);
      end

      // Move on a line, and to the row after it once the row's last line is issued
      if (walk_issue) begin
        if (walk_chroma) begin
          member_reg <= 2'd0;
          pair_reg   <= walk_row_end ? 5'd0 : pair_reg + 5'd1;
        end else begin
          member_reg <= member_reg + 2'd1;
        end
        if (walk_row_end) begin
          row_reg           <= row_reg + 6'd1;
          walk_reg          <= !walk_last_row;
          current_open_reg  <= next_open_next;
          current_half_reg  <= next_half_next;
          current_pair_reg  <= pair_commit && take_next ? pair_slot : next_pair_reg;
          current_taken_reg <= active_next_taken || (pair_commit && take_next);
          next_open_reg     <= 1'b0;
          next_taken_reg    <= 1'b0;
        end
      end
    end
  end

  assign row_done      = walk_issue && walk_row_end;
  assign row_done_half = current_half_reg;
  assign issue         = walk_issue;
  assign issue_half    = current_half_reg;
  assign finish        = job_done;
  assign finish_half   = exec_half_reg;
  assign line_done     = job_done;
  assign line_pair     = exec_pair_reg;
  assign line_chroma   = exec_chroma_reg;
  assign walking       = walk_reg;
  assign busy          = walk_reg || exec_valid_reg;

endmodule
