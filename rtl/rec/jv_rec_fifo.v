// RAM FIFO with a visible head

module jv_rec_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 16,
    parameter PTR_W   = $clog2(DEPTH),
    parameter COUNT_W = PTR_W + 2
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

  localparam [PTR_W:0] MEM_FULL = DEPTH;

  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] fetch_ptr_reg;
  reg [PTR_W:0]   mem_count_reg;
  reg             fetch_busy_reg;
  reg             head_valid_reg;
  reg [WIDTH-1:0] head_reg;

  wire [WIDTH-1:0] ram_rdata;

  // The head is the returning RAM word or the head register, never both
  wire visible = fetch_busy_reg || head_valid_reg;
  wire take = pop && visible;
  wire head_free_next = take || !visible;

  wire mem_empty = (mem_count_reg == {(PTR_W + 1) {1'b0}});
  wire fetch = head_free_next && !mem_empty;
  wire direct = push && mem_empty && head_free_next;
  wire store = push && !direct;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr_reg  <= {PTR_W{1'b0}};
      fetch_ptr_reg  <= {PTR_W{1'b0}};
      mem_count_reg  <= {(PTR_W + 1) {1'b0}};
      fetch_busy_reg <= 1'b0;
      head_valid_reg <= 1'b0;
    end else begin
      if (store) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (fetch) begin
        fetch_ptr_reg <= fetch_ptr_reg + 1'b1;
      end
      if (store && !fetch) begin
        mem_count_reg <= mem_count_reg + 1'b1;
      end else if (fetch && !store) begin
        mem_count_reg <= mem_count_reg - 1'b1;
      end
      fetch_busy_reg <= fetch;
      head_valid_reg <= direct || (visible && !take);
    end
  end

  // Park the returning word when it is not taken
  always @(posedge clk) begin
    if (direct) begin
      head_reg <= push_data;
    end else if (fetch_busy_reg && !take) begin
      head_reg <= ram_rdata;
    end
  end

  jv_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (store),
      .waddr(write_ptr_reg),
      .wdata(push_data),
      .re   (fetch),
      .raddr(fetch_ptr_reg),
      .rdata(ram_rdata)
  );

  assign head_valid = visible;
  assign head_data  = fetch_busy_reg ? ram_rdata : head_reg;
  assign count      = {1'b0, mem_count_reg} + {{(COUNT_W - 1) {1'b0}}, visible};
  assign full       = (mem_count_reg == MEM_FULL);

endmodule
