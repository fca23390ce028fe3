// Frame command queue

module jv_ctl_queue #(
    parameter WIDTH     = 32,
    parameter DEPTH     = 4,
    parameter POINTER_W = 2,
    parameter LEVEL_W   = 3
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               push,
    input  wire [  WIDTH-1:0] push_data,
    input  wire               pop,
    input  wire               clear,
    output wire [  WIDTH-1:0] head_data,
    output wire [  WIDTH-1:0] next_data,
    output wire [  WIDTH-1:0] third_data,
    output wire [LEVEL_W-1:0] level,
    output wire               empty,
    output wire               full
);

  localparam [LEVEL_W-1:0] LEVEL_FULL = DEPTH;

  reg  [    WIDTH-1:0] entry_reg                                        [0:DEPTH-1];
  reg  [POINTER_W-1:0] write_pointer_reg;
  reg  [POINTER_W-1:0] read_pointer_reg;
  reg  [  LEVEL_W-1:0] level_reg;

  // Refuse a push when full and a pop when empty, whatever the caller asks
  wire                 push_accept = push && level_reg != LEVEL_FULL;
  wire                 pop_accept = pop && level_reg != {LEVEL_W{1'b0}};

  // Store the command snapshot
  always @(posedge clk) begin
    if (push_accept && !clear) begin
      entry_reg[write_pointer_reg] <= push_data;
    end
  end

  // Move the pointers
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      write_pointer_reg <= {POINTER_W{1'b0}};
      read_pointer_reg  <= {POINTER_W{1'b0}};
      level_reg         <= {LEVEL_W{1'b0}};
    end else begin
      if (push_accept) begin
        write_pointer_reg <= write_pointer_reg + 1'b1;
      end
      if (pop_accept) begin
        read_pointer_reg <= read_pointer_reg + 1'b1;
      end
      if (push_accept && !pop_accept) begin
        level_reg <= level_reg + 1'b1;
      end else if (pop_accept && !push_accept) begin
        level_reg <= level_reg - 1'b1;
      end
    end
  end

  assign head_data = entry_reg[read_pointer_reg];
  assign next_data = entry_reg[read_pointer_reg+1'b1];
  assign third_data = entry_reg[read_pointer_reg+2'd2];
  assign level     = level_reg;
  assign empty     = level_reg == {LEVEL_W{1'b0}};
  assign full      = level_reg == LEVEL_FULL;

endmodule
