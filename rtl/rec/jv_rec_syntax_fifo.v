// Register FIFO of the syntax side

module jv_rec_syntax_fifo #(
    parameter WIDTH  = 8,
    parameter DEPTH  = 4,
    parameter FLAG_W = 0
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     flush,
    input  wire                     keep_head,
    input  wire                     push,
    input  wire [WIDTH-1:0]         push_data,
    input  wire                     pop,
    output wire [WIDTH-1:0]         head,
    output wire                     empty,
    output wire                     full,
    output wire [$clog2(DEPTH):0]   count
);

  localparam PTR_W = $clog2(DEPTH);

  reg [WIDTH-1:FLAG_W] entry_reg [0:DEPTH-1];
  reg [PTR_W-1:0] read_reg;
  reg [PTR_W-1:0] write_reg;
  reg [PTR_W:0]   count_reg;

  wire do_push = push && (count_reg != DEPTH[PTR_W:0]);
  wire do_pop = pop && (count_reg != {(PTR_W + 1) {1'b0}});

  // Store entries
  always @(posedge clk) begin
    if (do_push && !flush) begin
      entry_reg[write_reg] <= push_data[WIDTH-1:FLAG_W];
    end
  end

  // Keep the low FLAG_W bits of every entry in reset flops, so that the flags at the head of an empty queue
  // are known from reset
  generate
    if (FLAG_W > 0) begin : g_flags
      reg [FLAG_W-1:0] flag_reg [0:DEPTH-1];
      integer e;

      always @(posedge clk) begin
        if (!rst_n) begin
          for (e = 0; e < DEPTH; e = e + 1) begin
            flag_reg[e] <= {FLAG_W{1'b0}};
          end
        end else if (do_push && !flush) begin
          flag_reg[write_reg] <= push_data[FLAG_W-1:0];
        end
      end

      assign head = {entry_reg[read_reg], flag_reg[read_reg]};
    end else begin : g_no_flags
      assign head = entry_reg[read_reg];
    end
  endgenerate

  // Move the pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      read_reg  <= {PTR_W{1'b0}};
      write_reg <= {PTR_W{1'b0}};
      count_reg <= {(PTR_W + 1) {1'b0}};
    end else if (flush) begin
      // Keep a presented head entry so that the beat on the port completes
      if (keep_head && (count_reg != {(PTR_W + 1) {1'b0}}) && !do_pop) begin
        write_reg <= read_reg + 1'b1;
        count_reg <= {{PTR_W{1'b0}}, 1'b1};
      end else begin
        read_reg  <= {PTR_W{1'b0}};
        write_reg <= {PTR_W{1'b0}};
        count_reg <= {(PTR_W + 1) {1'b0}};
      end
    end else begin
      if (do_push) begin
        write_reg <= write_reg + 1'b1;
      end
      if (do_pop) begin
        read_reg <= read_reg + 1'b1;
      end
      count_reg <= count_reg + {{PTR_W{1'b0}}, do_push} - {{PTR_W{1'b0}}, do_pop};
    end
  end

  assign empty = (count_reg == {(PTR_W + 1) {1'b0}});
  assign full  = (count_reg == DEPTH[PTR_W:0]);
  assign count = count_reg;

endmodule
