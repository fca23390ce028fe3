// RAM wrapper testbench on the macro models
module tb_ram;

  localparam int CASES = 11;
  localparam int DEPTHS[CASES] = '{132, 8, 768, 64, 85, 16, 16, 384, 40, 20, 16};
  localparam int WIDTHS[CASES] = '{80, 2063, 256, 133, 60, 320, 8, 160, 230, 12, 80};
  localparam int LANES[CASES] = '{1, 1, 1, 1, 1, 1, 1, 16, 5, 4, 1};
  localparam int ALWAYS_MACRO[CASES] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1};

  // Single-port shapes: each fakeram7 macro, multi-row, padded tilings and the behavioral array
  localparam int SP_CASES = 9;
  localparam int SP_DEPTHS[SP_CASES] = '{64, 40, 16, 100, 200, 256, 150, 3000, 64};
  localparam int SP_WIDTHS[SP_CASES] = '{1280, 180, 640, 50, 30, 34, 100, 20, 24};

  logic clk = 1'b0;
  always #5 clk = !clk;

  int cycles;
  int seed;
  int cycle = 0;
  int checked[CASES];
  int errors[CASES];

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ram: seed %0d, %0d cycles, %0d shapes", seed, cycles, CASES + SP_CASES);
  end

  for (genvar index = 0; index < CASES; index++) begin : g_case
    localparam int DEPTH = DEPTHS[index];
    localparam int WIDTH = WIDTHS[index];
    localparam int LANE_COUNT = LANES[index];
    localparam int LANE_W = WIDTH / LANE_COUNT;
    localparam int ADDR_W = $clog2(DEPTH);

    logic [LANE_COUNT-1:0] we;
    logic [ADDR_W-1:0] waddr;
    logic [WIDTH-1:0] wdata;
    logic re;
    logic [ADDR_W-1:0] raddr;
    logic [WIDTH-1:0] rdata;

    jv_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .LANES(LANE_COUNT),
        .ALWAYS_MACRO(ALWAYS_MACRO[index])
    ) dut (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );

    // Reference array, its written bits and the value the read port must show
    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] written[DEPTH];
    logic [WIDTH-1:0] expected;
    logic [WIDTH-1:0] expected_known = '0;

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word = '0;
      for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        word = (word << 32) | WIDTH'($urandom);
      end
      return word;
    endfunction

    initial begin
      for (int row = 0; row < DEPTH; row++) written[row] = '0;
      we = '0;
      re = 1'b0;
      waddr = '0;
      raddr = '0;
      wdata = '0;
    end

    // Check the read port, including the held output between reads
    always @(posedge clk) begin
      if (expected_known != '0) begin
        if (((rdata ^ expected) & expected_known) != '0) begin
          errors[index]++;
          if (errors[index] <= 5) begin
            $display("tb_ram: %0dx%0d mismatch at cycle %0d: got %h expected %h, known bits %h", DEPTH, WIDTH,
                     cycle, rdata, expected, expected_known);
          end
        end else begin
          checked[index]++;
        end
      end
    end

    // Follow the access that the RAM takes at this edge, reads see the old data
    always @(posedge clk) begin
      if (re) begin
        expected <= memory[raddr];
        expected_known <= written[raddr];
      end
      for (int lane = 0; lane < LANE_COUNT; lane++) begin
        if (we[lane]) begin
          memory[waddr][lane*LANE_W+:LANE_W]  <= wdata[lane*LANE_W+:LANE_W];
          written[waddr][lane*LANE_W+:LANE_W] <= '1;
        end
      end
    end

    // Drive random accesses, a quarter of the reads on the address being written. Half the writes
    // enable every lane and the rest a random set of lanes.
    always @(posedge clk) begin
      logic [ADDR_W-1:0] next_waddr;
      logic [LANE_COUNT-1:0] lanes;
      next_waddr = ADDR_W'($urandom % DEPTH);
      for (int lane = 0; lane < LANE_COUNT; lane++) lanes[lane] = ($urandom % 2) == 0;
      if (($urandom % 2) == 0) lanes = '1;
      we    <= (($urandom % 2) == 0) ? lanes : '0;
      waddr <= next_waddr;
      wdata <= random_word();
      re    <= ($urandom % 3) == 0;
      raddr <= (($urandom % 4) == 0) ? next_waddr : ADDR_W'($urandom % DEPTH);
    end
  end

  int sp_checked[SP_CASES];
  int sp_errors[SP_CASES];

  for (genvar index = 0; index < SP_CASES; index++) begin : g_sp_case
    localparam int DEPTH = SP_DEPTHS[index];
    localparam int WIDTH = SP_WIDTHS[index];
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

    logic [WIDTH-1:0] memory[DEPTH];
    logic written[DEPTH];
    logic [WIDTH-1:0] expected;
    logic expected_known = 1'b0;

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

    // Check the read port, including the held output across writes and idle cycles
    always @(posedge clk) begin
      if (expected_known) begin
        if (rdata !== expected) begin
          sp_errors[index]++;
          if (sp_errors[index] <= 5) begin
            $display("tb_ram: single-port %0dx%0d mismatch at cycle %0d: got %h expected %h", DEPTH, WIDTH,
                     cycle, rdata, expected);
          end
        end else begin
          sp_checked[index]++;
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

    // Drive random accesses, a third of them writes and a third reads
    always @(posedge clk) begin
      int choice;
      choice = $urandom % 3;
      en    <= choice != 0;
      we    <= choice == 1;
      addr  <= ADDR_W'($urandom % DEPTH);
      wdata <= random_word();
    end
  end

  // Finish and report
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == cycles) begin
      int total_errors = 0;
      int total_checked = 0;
      for (int index = 0; index < CASES; index++) begin
        string placement = "";
        if (ALWAYS_MACRO[index] != 0) placement = " as a macro";
        $display("tb_ram: %0dx%0d in %0d lanes%s, %0d cycles checked, %0d mismatches", DEPTHS[index],
                 WIDTHS[index], LANES[index], placement, checked[index], errors[index]);
        total_errors += errors[index];
        total_checked += checked[index];
        if (checked[index] == 0) total_errors++;
      end
      for (int index = 0; index < SP_CASES; index++) begin
        $display("tb_ram: single-port %0dx%0d, %0d cycles checked, %0d mismatches", SP_DEPTHS[index],
                 SP_WIDTHS[index], sp_checked[index], sp_errors[index]);
        total_errors += sp_errors[index];
        total_checked += sp_checked[index];
        if (sp_checked[index] == 0) total_errors++;
      end
      if (total_errors == 0 && total_checked > 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d mismatches", total_errors);
      $finish;
    end
  end

endmodule
