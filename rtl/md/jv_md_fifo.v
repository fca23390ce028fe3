// Register FIFO

module jv_md_fifo #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter FLAG_W  = 0,
    parameter ADDR_W  = (DEPTH > 2) ? $clog2(DEPTH) : 1,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               flush,
    input  wire               push,
    input  wire [WIDTH-1:0]   push_data,
    input  wire               pop,
    output wire [WIDTH-1:0]   head,
    output wire [WIDTH-1:0]   head_next,
    output wire               empty,
    output wire               full,
    output wire [COUNT_W-1:0] count
);

  localparam integer       LAST_INDEX = DEPTH - 1;
  localparam [ADDR_W-1:0]  SLOT_LAST  = LAST_INDEX[ADDR_W-1:0];
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];
  localparam integer       DATA_W     = WIDTH - FLAG_W;

  reg [DEPTH*DATA_W-1:0] memory;
  reg [ADDR_W-1:0]  write_reg;
  reg [ADDR_W-1:0]  read_reg;
  reg [COUNT_W-1:0] count_reg;

  wire do_push = push && (count_reg != COUNT_FULL);
  wire do_pop  = pop && (count_reg != {COUNT_W{1'b0}});

  // Store the entry
  always @(posedge clk) begin
    if (do_push) begin
      memory[write_reg*DATA_W+:DATA_W] <= push_data[WIDTH-1:FLAG_W];
    end
  end

  // Move the pointers
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_reg <= {ADDR_W{1'b0}};
      read_reg  <= {ADDR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (do_push) begin
        write_reg <= (write_reg == SLOT_LAST) ? {ADDR_W{1'b0}} : write_reg + 1'b1;
      end
      if (do_pop) begin
        read_reg <= (read_reg == SLOT_LAST) ? {ADDR_W{1'b0}} : read_reg + 1'b1;
      end
      if (do_push && !do_pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (do_pop && !do_push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Give the head of the next cycle, for a RAM read a cycle ahead of the head
  wire [ADDR_W-1:0] read_next = (!rst_n || flush) ? {ADDR_W{1'b0}} :
                                !do_pop ? read_reg :
                                (read_reg == SLOT_LAST) ? {ADDR_W{1'b0}} : read_reg + 1'b1;

  // Keep the low FLAG_W bits of every entry in reset flops, so that the flags at the head of an empty FIFO
  // are known from reset
  wire [WIDTH-1:0] stored_head;
  wire [WIDTH-1:0] stored_next;

  generate
    if (FLAG_W > 0) begin : g_flags
      reg [DEPTH*FLAG_W-1:0] flags_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          flags_reg <= {(DEPTH * FLAG_W) {1'b0}};
        end else if (do_push) begin
          flags_reg[write_reg*FLAG_W+:FLAG_W] <= push_data[FLAG_W-1:0];
        end
      end

      assign stored_head = {memory[read_reg*DATA_W+:DATA_W], flags_reg[read_reg*FLAG_W+:FLAG_W]};
      assign stored_next = {memory[read_next*DATA_W+:DATA_W], flags_reg[read_next*FLAG_W+:FLAG_W]};
    end else begin : g_no_flags
      assign stored_head = memory[read_reg*DATA_W+:DATA_W];
      assign stored_next = memory[read_next*DATA_W+:DATA_W];
    end
  endgenerate

  assign head_next = (do_push && write_reg == read_next) ? push_data : stored_next;

  assign head  = stored_head;
  assign empty = (count_reg == {COUNT_W{1'b0}});
  assign full  = (count_reg == COUNT_FULL);
  assign count = count_reg;

endmodule
