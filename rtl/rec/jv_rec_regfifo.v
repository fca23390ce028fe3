// Register FIFO

module jv_rec_regfifo #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter PTR_W   = $clog2(DEPTH),
    parameter COUNT_W = PTR_W + 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               flush,
    input  wire               push,
    input  wire [WIDTH-1:0]   push_data,
    input  wire               pop,
    output wire               head_valid,
    output wire [WIDTH-1:0]   head_data,
    output wire [COUNT_W-1:0] count,
    output wire               full
);

  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH;

  reg [WIDTH-1:0]   entry_reg [0:DEPTH-1];
  reg [PTR_W-1:0]   write_ptr_reg;
  reg [PTR_W-1:0]   read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;

  wire do_push = push && (count_reg != COUNT_FULL);
  wire do_pop = pop && (count_reg != {COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
    end else begin
      if (do_push) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (do_pop) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      if (do_push && !do_pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (do_pop && !do_push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (do_push) begin
      entry_reg[write_ptr_reg] <= push_data;
    end
  end

  assign head_valid = (count_reg != {COUNT_W{1'b0}});
  assign head_data  = entry_reg[read_ptr_reg];
  assign count      = count_reg;
  assign full       = (count_reg == COUNT_FULL);

endmodule
