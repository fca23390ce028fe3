// Burst address FIFO

module jv_axi_fifo #(
    parameter WIDTH     = 40,
    parameter DEPTH     = 64,
    parameter POINTER_W = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire [WIDTH-1:0] head_data,
    output wire             empty,
    output wire             full
);

  reg [POINTER_W-1:0] write_pointer_reg;
  reg [POINTER_W-1:0] read_pointer_reg;
  reg [POINTER_W:0] level_reg;

  wire push_accept = push && !full;
  wire pop_accept = pop && !empty;

  // Read the head of the next cycle, so the head entry is ready two cycles after its push
  wire [POINTER_W-1:0] read_pointer_next = pop_accept ? read_pointer_reg + 1'b1 : read_pointer_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {POINTER_W{1'b0}};
      read_pointer_reg  <= {POINTER_W{1'b0}};
      level_reg         <= {(POINTER_W + 1) {1'b0}};
    end else begin
      if (push_accept) begin
        write_pointer_reg <= write_pointer_reg + 1'b1;
      end
      read_pointer_reg <= read_pointer_next;
      if (push_accept && !pop_accept) begin
        level_reg <= level_reg + 1'b1;
      end else if (pop_accept && !push_accept) begin
        level_reg <= level_reg - 1'b1;
      end
    end
  end

  jv_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (push_accept),
      .waddr(write_pointer_reg),
      .wdata(push_data),
      .re   (1'b1),
      .raddr(read_pointer_next),
      .rdata(head_data)
  );

  assign empty = level_reg == {(POINTER_W + 1) {1'b0}};
  assign full  = level_reg[POINTER_W];

endmodule
