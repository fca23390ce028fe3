// Syntax record FIFO

module jv_rc_fifo #(
    parameter WIDTH   = 133,
    parameter DEPTH   = 64,
    parameter PTR_W   = $clog2(DEPTH),
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             flush,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    output wire             full,
    input  wire             pop,
    output wire             head_valid,
    output wire [WIDTH-1:0] head_data,
    output wire             empty
);

  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];

  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] ram_count_reg;
  reg read_pending_reg;
  reg [1:0] held_reg;
  reg [WIDTH-1:0] head_reg;
  reg [WIDTH-1:0] next_reg;
  reg write_valid_reg;
  reg [PTR_W-1:0] write_address_reg;
  reg [WIDTH-1:0] write_data_reg;

  wire [WIDTH-1:0] ram_data;

  // Prefetch into a two-entry buffer so the head is a register
  wire take = pop && held_reg != 2'd0;
  wire [1:0] kept = held_reg - {1'b0, take};
  wire do_push = push && ram_count_reg != COUNT_FULL;
  wire [COUNT_W-1:0] written = ram_count_reg - {{(COUNT_W - 1) {1'b0}}, write_valid_reg};
  wire fetch = written != {COUNT_W{1'b0}} && ({1'b0, kept} + {2'd0, read_pending_reg}) < 3'd2;

  // Register the record before the RAM write, so that no port drives the macro inputs directly. A record is
  // fetched only once it is written.
  always @(posedge clk) begin
    if (do_push) begin
      write_address_reg <= write_ptr_reg;
      write_data_reg    <= push_data;
    end
  end

  jv_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (write_valid_reg),
      .waddr(write_address_reg),
      .wdata(write_data_reg),
      .re   (fetch),
      .raddr(read_ptr_reg),
      .rdata(ram_data)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr_reg    <= {PTR_W{1'b0}};
      read_ptr_reg     <= {PTR_W{1'b0}};
      ram_count_reg    <= {COUNT_W{1'b0}};
      read_pending_reg <= 1'b0;
      held_reg         <= 2'd0;
      write_valid_reg  <= 1'b0;
    end else begin
      if (do_push) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (fetch) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      if (do_push && !fetch) begin
        ram_count_reg <= ram_count_reg + 1'b1;
      end else if (fetch && !do_push) begin
        ram_count_reg <= ram_count_reg - 1'b1;
      end
      read_pending_reg <= fetch;
      held_reg         <= kept + {1'b0, read_pending_reg};
      write_valid_reg  <= do_push;
    end
  end

  // Shift the buffer and place the arriving record
  always @(posedge clk) begin
    if (take) begin
      head_reg <= next_reg;
    end
    if (read_pending_reg) begin
      if (kept == 2'd0) begin
        head_reg <= ram_data;
      end else begin
        next_reg <= ram_data;
      end
    end
  end

  assign full       = ram_count_reg == COUNT_FULL;
  assign head_valid = held_reg != 2'd0;
  assign head_data  = head_reg;
  assign empty      = ram_count_reg == {COUNT_W{1'b0}} && !read_pending_reg && held_reg == 2'd0;

endmodule
