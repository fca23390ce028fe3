// Register FIFO

module jv_recw_fifo #(
    parameter WIDTH   = 16,
    parameter DEPTH   = 4,
    parameter FLAG_W  = 0,
    parameter PTR_W   = $clog2(DEPTH),
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               flush,
    input  wire               push,
    input  wire [  WIDTH-1:0] push_data,
    input  wire               pop,
    output wire               head_valid,
    output wire [  WIDTH-1:0] head_data,
    output wire [COUNT_W-1:0] count
);

  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST_INDEX[PTR_W-1:0];

  reg [WIDTH-1:FLAG_W] entry_reg[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;

  wire do_push = push && (count_reg != DEPTH[COUNT_W-1:0]);
  wire do_pop = pop && (count_reg != {COUNT_W{1'b0}});

  // Store the entry
  always @(posedge clk) begin
    if (do_push) begin
      entry_reg[write_ptr_reg] <= push_data[WIDTH-1:FLAG_W];
    end
  end

  // Keep the low FLAG_W bits of every entry in reset flops, so that the flags at the head of an empty FIFO
  // are known from reset
  generate
    if (FLAG_W > 0) begin : g_flags
      reg [FLAG_W-1:0] flag_reg[0:DEPTH-1];
      integer e;

      always @(posedge clk) begin
        if (!rst_n) begin
          for (e = 0; e < DEPTH; e = e + 1) begin
            flag_reg[e] <= {FLAG_W{1'b0}};
          end
        end else if (do_push) begin
          flag_reg[write_ptr_reg] <= push_data[FLAG_W-1:0];
        end
      end

      assign head_data = {entry_reg[read_ptr_reg], flag_reg[read_ptr_reg]};
    end else begin : g_no_flags
      assign head_data = entry_reg[read_ptr_reg];
    end
  endgenerate

  // Move the pointers
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
    end else begin
      if (do_push) begin
        write_ptr_reg <= (write_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;
      end
      if (do_pop) begin
        read_ptr_reg <= (read_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;
      end
      if (do_push && !do_pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (do_pop && !do_push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  assign head_valid = count_reg != {COUNT_W{1'b0}};
  assign count      = count_reg;

endmodule
