// Row pairing and phased window writes

`include "jv_defs.vh"

module jv_refc_fill (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Phase and frame of the next cycle
    input wire [`JV_WIN_PHASE_W:0] turn_next,

    // Padded rows in arrival order
    input wire         row_en,
    input wire [  3:0] row_slot,
    input wire         row_chroma,
    input wire [  7:0] row_k,
    input wire [639:0] row_data,
    input wire         row_last,

    // Word writes on reader 0
    output wire                      wr_en,
    output wire [               3:0] wr_slot,
    output wire                      wr_chroma,
    output wire [`JV_WIN_WORD_W-1:0] wr_word,
    output wire [`JV_WIN_PAIR_W-1:0] wr_data,

    output wire column_written,
    output wire full,
    output wire idle
);

  localparam DEPTH = 32;
  localparam META_W = 1 + 4 + 1 + `JV_WIN_WORD_W;
  localparam PW = `JV_WIN_PAIR_W;

  reg          held_reg;
  reg          held_alone_reg;
  reg  [  3:0] held_slot_reg;
  reg          held_chroma_reg;
  reg  [  7:0] held_k_reg;
  reg  [639:0] held_data_reg;
  reg          held_last_reg;

  // Pair an even row with the odd row after it
  wire partner = held_reg && !held_alone_reg && row_en && (row_slot == held_slot_reg) &&
      (row_chroma == held_chroma_reg) && (row_k == held_k_reg + 8'd1);
  wire row_waits = row_en && !row_k[0] && !row_last;

  // Push a pair, or a held row alone in both halves when no partner comes
  reg            push;
  reg [     3:0] push_slot;
  reg            push_chroma;
  reg [     7:0] push_k;
  reg [PW-1:0]   push_data;
  reg            push_last;
  always @(*) begin
    push = 1'b0;
    push_slot = held_slot_reg;
    push_chroma = held_chroma_reg;
    push_k = held_k_reg;
    push_data = {held_data_reg, held_data_reg};
    push_last = held_last_reg;
    if (partner) begin
      push = 1'b1;
      push_data = {row_data, held_data_reg};
      push_last = row_last;
    end else if (held_reg && (row_en || held_alone_reg)) begin
      push = 1'b1;
    end else if (row_en && !row_waits) begin
      push = 1'b1;
      push_slot = row_slot;
      push_chroma = row_chroma;
      push_k = row_k;
      push_data = {row_data, row_data};
      push_last = row_last;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      held_reg <= 1'b0;
    end else if (partner) begin
      held_reg <= 1'b0;
    end else if (held_reg && (row_en || held_alone_reg)) begin
      held_reg <= row_en;
    end else if (row_en) begin
      held_reg <= row_waits;
    end
  end

  // A row that meets a held row waits one cycle, alone if it cannot pair
  always @(posedge clk) begin
    if (row_en && !partner) begin
      held_alone_reg  <= !row_waits;
      held_slot_reg   <= row_slot;
      held_chroma_reg <= row_chroma;
      held_k_reg      <= row_k;
      held_data_reg   <= row_data;
      held_last_reg   <= row_last;
    end
  end

  // Queue the words
  reg  [          4:0] put_reg;
  reg  [          4:0] take_reg;
  reg  [          5:0] count_reg;
  reg  [DEPTH*META_W-1:0] meta_reg;

  wire [   META_W-1:0] head = meta_reg[take_reg*META_W+:META_W];
  wire [`JV_WIN_WORD_W-1:0] head_word = head[0+:`JV_WIN_WORD_W];

  // Take the head a cycle early when its bank comes to reader 0 in a fill frame
  wire take = (count_reg != 6'd0) && !turn_next[`JV_WIN_PHASE_W] &&
      (head_word[2:0] == turn_next[`JV_WIN_PHASE_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      put_reg   <= 5'd0;
      take_reg  <= 5'd0;
      count_reg <= 6'd0;
    end else begin
      put_reg   <= put_reg + {4'd0, push};
      take_reg  <= take_reg + {4'd0, take};
      count_reg <= count_reg + {5'd0, push} - {5'd0, take};
    end
  end

  always @(posedge clk) begin
    if (push) begin
      meta_reg[put_reg*META_W+:META_W] <= {push_last, push_slot, push_chroma, push_k[7:1]};
    end
  end

  jv_ram_1r1w #(
      .WIDTH(PW),
      .DEPTH(DEPTH)
  ) u_words (
      .clk  (clk),
      .we   (push),
      .waddr(put_reg),
      .wdata(push_data),
      .re   (take),
      .raddr(take_reg),
      .rdata(wr_data)
  );

  reg                      write_reg;
  reg [META_W-1:0]         write_meta_reg;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_reg <= 1'b0;
    end else begin
      write_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      write_meta_reg <= head;
    end
  end

  wire unused_k = &{1'b0, push_k[0], head_word[6:3]};

  assign wr_en          = write_reg;
  assign wr_word        = write_meta_reg[0+:`JV_WIN_WORD_W];
  assign wr_chroma      = write_meta_reg[`JV_WIN_WORD_W];
  assign wr_slot        = write_meta_reg[`JV_WIN_WORD_W+1+:4];
  assign column_written = write_reg && write_meta_reg[META_W-1];
  assign full           = count_reg == DEPTH;
  assign idle           = !held_reg && (count_reg == 6'd0) && !write_reg;

endmodule
