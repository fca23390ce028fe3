// Testbench of the RECON syntax side

`timescale 1ns / 1ps
`include "jv_defs.vh"

module tb_rec_syntax;

  // Clock, reset and settings
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.3 clk = ~clk;

  int unsigned seed = 1;
  int sink_pct = 70;
  int gap = 2;
  int abort_at = 0;
  int reset_at = 0;
  longint timeout = 1000000;
  int stage_limit = 2560;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  logic                        aborting = 1'b0;
  logic                        idle;
  logic                        pic_ten_bit = 1'b0;
  logic [`JV_QP_W-1:0]         pic_qp = '0;
  logic                        lv_wr_en = 1'b0;
  logic                        lv_wr_bank = 1'b0;
  logic [1:0]                  lv_wr_comp = '0;
  logic [3:0]                  lv_wr_x4 = '0;
  logic [3:0]                  lv_wr_y4 = '0;
  logic [16*`JV_COEF_W-1:0]    lv_wr_data = '0;
  logic [1:0]                  lv_bank_free;
  logic                        cu_valid = 1'b0;
  logic                        cu_ready;
  logic                        cu_bank = 1'b0;
  logic [2:0]                  cu_x8 = '0;
  logic [2:0]                  cu_y8 = '0;
  logic [2:0]                  cu_log2 = '0;
  logic [2:0]                  cu_pred = '0;
  logic                        cu_tu_split = 1'b0;
  logic [23:0]                 cu_modes = '0;
  logic [15:0]                 cu_cbf_y = '0;
  logic [15:0]                 cu_cbf_cb = '0;
  logic [15:0]                 cu_cbf_cr = '0;
  logic [`JV_MV_W-1:0]         cu_mv_x = '0;
  logic [`JV_MV_W-1:0]         cu_mv_y = '0;
  logic                        ctu_start_valid = 1'b0;
  logic                        ctu_start_ready;
  logic [`JV_DESC_W-1:0]       ctu_desc = '0;
  logic                        ctu_end_valid = 1'b0;
  logic                        ctu_end_ready;
  logic                        ro_side_en;
  logic [1:0]                  ro_side_beat;
  logic [`JV_AXI_DATA_W-1:0]   ro_side_data;
  logic                        side_done;
  logic                        se_valid;
  logic                        se_ready = 1'b0;
  logic [`JV_SE_DATA_W-1:0]    se_data;
  logic [`JV_SE_TYPE_W-1:0]    se_type;
  logic                        se_last;

  jv_rec_syntax dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .aborting       (aborting),
      .idle           (idle),
      .pic_ten_bit    (pic_ten_bit),
      .pic_qp         (pic_qp),
      .lv_wr_en       (lv_wr_en),
      .lv_wr_bank     (lv_wr_bank),
      .lv_wr_comp     (lv_wr_comp),
      .lv_wr_x4       (lv_wr_x4),
      .lv_wr_y4       (lv_wr_y4),
      .lv_wr_data     (lv_wr_data),
      .lv_bank_free   (lv_bank_free),
      .cu_valid       (cu_valid),
      .cu_ready       (cu_ready),
      .cu_bank        (cu_bank),
      .cu_x8          (cu_x8),
      .cu_y8          (cu_y8),
      .cu_log2        (cu_log2),
      .cu_pred        (cu_pred),
      .cu_tu_split    (cu_tu_split),
      .cu_modes       (cu_modes),
      .cu_cbf_y       (cu_cbf_y),
      .cu_cbf_cb      (cu_cbf_cb),
      .cu_cbf_cr      (cu_cbf_cr),
      .cu_mv_x        (cu_mv_x),
      .cu_mv_y        (cu_mv_y),
      .ctu_start_valid(ctu_start_valid),
      .ctu_start_ready(ctu_start_ready),
      .ctu_desc       (ctu_desc),
      .ctu_end_valid  (ctu_end_valid),
      .ctu_end_ready  (ctu_end_ready),
      .ro_side_en     (ro_side_en),
      .ro_side_beat   (ro_side_beat),
      .ro_side_data   (ro_side_data),
      .side_done      (side_done),
      .se_valid       (se_valid),
      .se_ready       (se_ready),
      .se_data        (se_data),
      .se_type        (se_type),
      .se_last        (se_last)
  );

  // Expected values
  int ctus;
  int total;
  logic [3:0]   exp_type[];
  logic         exp_last[];
  logic [127:0] exp_data[];
  logic [255:0] exp_side[];
  int errors = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("[%0d] mismatch: %s", cycle, text);
  endtask

  // Record sink with random stalls
  int taken = 0;
  bit discard = 1'b0;
  int discarded = 0;
  int ctu_records = 0;
  int ctu_done = 0;
  longint ctu_first = 0;
  int max_cycles = 0;
  int max_records = 0;

  always @(negedge clk) begin
    se_ready = 1'b0;
    if (rst_n) begin
      automatic bit ready = ($urandom_range(99) < sink_pct);
      se_ready = ready;
      if (se_valid && ready) begin
        if (discard) begin
          discarded++;
        end else if (taken >= total) begin
          fail($sformatf("record %0d beyond the %0d expected: type %0d data %032h", taken, total, se_type, se_data));
        end else begin
          if (se_type !== exp_type[taken] || se_last !== exp_last[taken] || se_data !== exp_data[taken]) begin
            fail($sformatf("record %0d: type %0d last %0d data %032h, expected type %0d last %0d data %032h",
                           taken, se_type, se_last, se_data, exp_type[taken], exp_last[taken], exp_data[taken]));
          end
          if (se_type == `JV_SE_CTU_START) begin
            ctu_first = cycle;
            ctu_records = 0;
          end
          ctu_records++;
          if (se_last) begin
            if (int'(cycle - ctu_first) + 1 > max_cycles) max_cycles = int'(cycle - ctu_first) + 1;
            if (ctu_records > max_records) max_records = ctu_records;
            ctu_done++;
            if (ctu_done % 4 == 0 || ctu_done == ctus) begin
              $display("[%0d] %0d of %0d CTU packets received, last one %0d records in %0d cycles", cycle,
                       ctu_done, ctus, ctu_records, cycle - ctu_first + 1);
            end
          end
          taken++;
        end
      end
    end
  end

  // Side-data monitor
  int side_index = 0;
  int side_seen = 0;
  logic [1:0] next_beat = 2'd0;

  always @(negedge clk) begin
    if (rst_n && !discard) begin
      if (ro_side_en) begin
        if (ro_side_beat !== next_beat) fail($sformatf("side beat %0d, expected %0d", ro_side_beat, next_beat));
        if (side_index >= ctus) begin
          fail("side data beyond the last CTU");
        end else if (ro_side_data !== exp_side[4*side_index+ro_side_beat]) begin
          fail($sformatf("CTU %0d side beat %0d: %064h, expected %064h", side_index, ro_side_beat, ro_side_data,
                         exp_side[4*side_index+ro_side_beat]));
        end
        next_beat = next_beat + 2'd1;
      end
      if (side_done) begin
        if (next_beat !== 2'd0) fail("side_done before four beats");
        side_index++;
      end
    end
  end

  // Driver, standing in for the RECON core
  // Read outputs only after the inputs of this cycle have propagated
  task automatic settle();
    #0.1;
  endtask

  task automatic wait_cycle();
    @(negedge clk);
    settle();
  endtask

  task automatic pause();
    repeat ($urandom_range(gap)) @(negedge clk);
  endtask

  task automatic drive_picture();
    int fd;
    int kind;
    int count;
    logic [63:0] desc;
    int comp, x4, y4, x8, y8, log2, pred, split;
    logic [255:0] data;
    logic [23:0] modes;
    logic [15:0] cbf_y, cbf_cb, cbf_cr;
    logic [15:0] mv_x, mv_y;
    logic bank;
    int ctu = 0;

    fd = $fopen("stim.txt", "r");
    if (fd == 0) $fatal(1, "cannot open stim.txt");
    forever begin
      count = $fscanf(fd, "%d", kind);
      if (count != 1) break;
      case (kind)
        0: begin
          void'($fscanf(fd, "%h", desc));
          bank = desc[0];
          pause();
          settle();
          while (!lv_bank_free[bank]) wait_cycle();
          ctu_desc = desc;
          ctu_start_valid = 1'b1;
          settle();
          while (!ctu_start_ready) wait_cycle();
          @(negedge clk);
          ctu_start_valid = 1'b0;
        end
        1: begin
          void'($fscanf(fd, "%d %d %d %h", comp, x4, y4, data));
          if ($urandom_range(3) == 0) pause();
          lv_wr_en = 1'b1;
          lv_wr_bank = bank;
          lv_wr_comp = comp[1:0];
          lv_wr_x4 = x4[3:0];
          lv_wr_y4 = y4[3:0];
          lv_wr_data = data;
          @(negedge clk);
          lv_wr_en = 1'b0;
          lv_wr_data = {16{16'hdead}};
        end
        2: begin
          void'($fscanf(fd, "%d %d %d %d %d %h %h %h %h %h %h", x8, y8, log2, pred, split, modes, cbf_y, cbf_cb, cbf_cr,
                        mv_x, mv_y));
          pause();
          cu_bank = bank;
          cu_x8 = x8[2:0];
          cu_y8 = y8[2:0];
          cu_log2 = log2[2:0];
          cu_pred = pred[2:0];
          cu_tu_split = split[0];
          cu_modes = modes;
          cu_cbf_y = cbf_y;
          cu_cbf_cb = cbf_cb;
          cu_cbf_cr = cbf_cr;
          cu_mv_x = mv_x;
          cu_mv_y = mv_y;
          cu_valid = 1'b1;
          settle();
          while (!cu_ready) wait_cycle();
          @(negedge clk);
          cu_valid = 1'b0;
          cu_x8 = 3'($urandom);
          cu_cbf_y = 16'($urandom);
          cu_mv_x = 16'($urandom);
        end
        default: begin
          pause();
          ctu_end_valid = 1'b1;
          settle();
          while (!ctu_end_ready) wait_cycle();
          @(negedge clk);
          ctu_end_valid = 1'b0;
          ctu++;
          while (side_index < ctu) @(negedge clk);
        end
      endcase
    end
    $fclose(fd);
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > timeout) begin
      $display("TEST FAILED: watchdog at cycle %0d (%0d of %0d records, %0d side packets)", cycle, taken, total,
               side_index);
      $finish;
    end
  end

  // Main sequence
  initial begin
    int fd;
    int ten;
    logic [6:0] qp;
    logic [127:0] data;
    logic [255:0] beat;
    int type_code, last;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("sink_pct=%d", sink_pct));
    void'($value$plusargs("gap=%d", gap));
    void'($value$plusargs("abort_at=%d", abort_at));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("timeout=%d", timeout));
    void'($value$plusargs("stage_limit=%d", stage_limit));
    void'($urandom(seed));

    fd = $fopen("cfg.txt", "r");
    if (fd == 0) $fatal(1, "cannot open cfg.txt");
    void'($fscanf(fd, "%d %h %d %d", ten, qp, ctus, total));
    $fclose(fd);
    pic_ten_bit = ten[0];
    pic_qp = qp;
    exp_type = new[total];
    exp_last = new[total];
    exp_data = new[total];
    exp_side = new[4 * ctus];
    fd = $fopen("records.txt", "r");
    for (int i = 0; i < total; i++) begin
      if ($fscanf(fd, "%h %d %h", type_code, last, data) != 3) $fatal(1, "records.txt ends at %0d", i);
      exp_type[i] = type_code[3:0];
      exp_last[i] = last[0];
      exp_data[i] = data;
    end
    $fclose(fd);
    fd = $fopen("side.txt", "r");
    for (int i = 0; i < 4 * ctus; i++) begin
      if ($fscanf(fd, "%h", beat) != 1) $fatal(1, "side.txt ends at %0d", i);
      exp_side[i] = beat;
    end
    $fclose(fd);
    $display("tb_rec_syntax: %0d CTUs, %0d records, %0d bits, slice QP %0d, sink ready %0d%%, seed %0d", ctus, total,
             ten ? 10 : 8, $signed(qp), sink_pct, seed);

    // Check the ports in reset, then leave it
    repeat (3) @(negedge clk);
    if (cu_ready || ctu_start_ready || ctu_end_ready || se_valid || ro_side_en || side_done) begin
      fail("a ready or valid output is high in reset");
    end
    rst_n = 1'b1;
    @(negedge clk);
    if (lv_bank_free !== 2'b11) fail($sformatf("banks %b after reset", lv_bank_free));

    // Abort part way through the picture, then code the picture again
    if (abort_at > 0) begin
      fork
        drive_picture();
        repeat (abort_at) @(negedge clk);
      join_any
      disable fork;
      $display("[%0d] abort after %0d records and %0d side packets", cycle, taken, side_index);
      ctu_start_valid = 1'b0;
      cu_valid = 1'b0;
      ctu_end_valid = 1'b0;
      lv_wr_en = 1'b0;
      discard = 1'b1;
      aborting = 1'b1;
      repeat (3) @(negedge clk);
      aborting = 1'b0;
      repeat (200) @(negedge clk);
      if (!idle || se_valid || lv_bank_free !== 2'b11) begin
        fail($sformatf("not idle after abort: idle %0d se_valid %0d banks %b", idle, se_valid, lv_bank_free));
      end
      if (discarded > 1) fail($sformatf("%0d records sent after the abort, at most one expected", discarded));
      taken = 0;
      side_index = 0;
      next_beat = 2'd0;
      ctu_done = 0;
      discard = 1'b0;
      $display("[%0d] picture restarts after the abort", cycle);
    end

    // Reset part way through the picture, then start again in the first cycle after it
    if (reset_at > 0) begin
      fork
        drive_picture();
        repeat (reset_at) @(negedge clk);
      join_any
      disable fork;
      $display("[%0d] reset after %0d records and %0d side packets", cycle, taken, side_index);
      ctu_start_valid = 1'b0;
      cu_valid = 1'b0;
      ctu_end_valid = 1'b0;
      lv_wr_en = 1'b0;
      discard = 1'b1;
      rst_n = 1'b0;
      @(negedge clk);
      if (cu_ready || ctu_start_ready || ctu_end_ready || se_valid) fail("a ready or valid output is high in reset");
      repeat (2) @(negedge clk);
      taken = 0;
      side_index = 0;
      next_beat = 2'd0;
      ctu_done = 0;
      discard = 1'b0;
      rst_n = 1'b1;
      if (lv_bank_free !== 2'b11) fail($sformatf("banks %b after reset", lv_bank_free));
      $display("[%0d] picture restarts in the first cycle after reset", cycle);
    end
    drive_picture();

    // Drain the records
    while (taken < total) @(negedge clk);
    repeat (50) @(negedge clk);
    if (!idle) fail("not idle at the end");
    if (side_index != ctus) fail($sformatf("%0d side packets, expected %0d", side_index, ctus));
    $display("tb_rec_syntax: %0d records, %0d side packets, most records in a CTU %0d, longest CTU packet %0d cycles",
             taken, side_index, max_records, max_cycles);
    if (sink_pct >= 100 && max_cycles > stage_limit) begin
      fail($sformatf("a CTU packet took %0d cycles with the sink always ready, above %0d", max_cycles, stage_limit));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
