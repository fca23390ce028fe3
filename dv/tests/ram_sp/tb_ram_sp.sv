// Single-port RAM wrapper testbench on the macro models
module tb_ram_sp;

  localparam int CASES = 8;
  localparam int DEPTHS[CASES] = '{64, 40, 16, 100, 256, 200, 256, 3000};
  localparam int WIDTHS[CASES] = '{1280, 180, 640, 130, 32, 34, 300, 80};

  logic clk = 1'b0;
  always #5 clk = !clk;

  int cycles;
  int seed;
  int rows;
  int cycle = 0;
  int checked[CASES];
  int errors[CASES];

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rows=%d", rows)) rows = 0;
    void'($urandom(seed));
    if (rows == 0) $display("tb_ram_sp: seed %0d, %0d cycles, every shape", seed, cycles);
    else if (rows == 1) $display("tb_ram_sp: seed %0d, %0d cycles, shapes of one macro row", seed, cycles);
    else $display("tb_ram_sp: seed %0d, %0d cycles, shapes of several macro rows", seed, cycles);
  end

  for (genvar index = 0; index < CASES; index++) begin : g_case
    localparam int DEPTH = DEPTHS[index];
    localparam int WIDTH = WIDTHS[index];
    localparam int ADDR_W = $clog2(DEPTH);

    logic en;
    logic we;
    logic [ADDR_W-1:0] addr;
    logic [WIDTH-1:0] wdata;
    logic [WIDTH-1:0] rdata;

    jv_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    // Reference array, its written words and the value the read port must show
    logic [WIDTH-1:0] memory[DEPTH];
    bit written[DEPTH];
    logic [WIDTH-1:0] expected;
    bit expected_known = 1'b0;

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word = '0;
      for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        word = (word << 32) | WIDTH'($urandom);
      end
      return word;
    endfunction

    initial begin
      for (int row = 0; row < DEPTH; row++) written[row] = 1'b0;
      en = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
    end

    // Check the read port, including the held output between reads
    always @(posedge clk) begin
      if (expected_known) begin
        if (rdata !== expected) begin
          errors[index]++;
          if (errors[index] <= 5) begin
            $display("tb_ram_sp: %0dx%0d mismatch at cycle %0d: got %h expected %h", DEPTH, WIDTH, cycle, rdata,
                     expected);
          end
        end else begin
          checked[index]++;
        end
      end
    end

    // Follow the access that the RAM takes at this edge
    always @(posedge clk) begin
      if (en && we) begin
        memory[addr]  <= wdata;
        written[addr] <= 1'b1;
      end else if (en) begin
        expected <= memory[addr];
        expected_known <= written[addr];
      end
    end

    // Drive random accesses, half of them writes, and a quarter of the cycles idle
    always @(posedge clk) begin
      en    <= ($urandom % 4) != 0;
      we    <= ($urandom % 2) == 0;
      addr  <= ADDR_W'($urandom % DEPTH);
      wdata <= random_word();
    end
  end

  // Pick the shapes by the number of macro rows they take, one below 2,049 words and several above
  function automatic bit selected(int index);
    return rows == 0 || (rows == 1) == (DEPTHS[index] <= 2048);
  endfunction

  // Finish and report
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == cycles) begin
      int total_errors = 0;
      int total_checked = 0;
      for (int index = 0; index < CASES; index++) begin
        if (!selected(index)) continue;
        $display("tb_ram_sp: %0dx%0d, %0d cycles checked, %0d mismatches", DEPTHS[index], WIDTHS[index],
                 checked[index], errors[index]);
        total_errors += errors[index];
        total_checked += checked[index];
        if (checked[index] == 0) total_errors++;
      end
      if (total_errors == 0 && total_checked > 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d mismatches", total_errors);
      $finish;
    end
  end

endmodule
