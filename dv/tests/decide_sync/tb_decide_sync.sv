// DECIDE join testbench

module tb_decide_sync
  import jv_tb_pkg::*;
;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic aborting = 1'b0;
  logic accept = 1'b0;
  logic md_commit = 1'b0;
  logic fme_done = 1'b0;
  logic fme_free = 1'b0;
  logic pred_idle = 1'b1;
  logic fme_rd_grant;
  logic all_lanes;
  logic win_free;
  logic imv_release;

  jv_decide_sync u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .aborting    (aborting),
      .accept      (accept),
      .md_commit   (md_commit),
      .fme_done    (fme_done),
      .fme_free    (fme_free),
      .pred_idle   (pred_idle),
      .fme_rd_grant(fme_rd_grant),
      .all_lanes   (all_lanes),
      .win_free    (win_free),
      .imv_release (imv_release)
  );

  jv_watchdog #(
      .NAME ("watchdog"),
      .LIMIT(400_000)
  ) u_watchdog (
      .clk     (clk),
      .progress(1'b1)
  );

  jv_rng rng;
  int failures = 0;
  longint unsigned cycle = 0;
  longint unsigned checks = 0;

  function automatic void fail(string text);
    failures++;
    if (failures <= 20) $display("ERROR: cycle %0d: %s", cycle, text);
  endfunction

  // Reference model of the join
  bit in_ctu;
  bit md_seen;
  bit fme_seen;
  bit free_seen;
  int ctu_cycle;
  bit ended_last;
  int ctus_ended;
  int ctus_aborted;
  int ctus_reset;
  int windows_freed;
  int lanes_high;

  task automatic clear_model();
    in_ctu = 1'b0;
    md_seen = 1'b0;
    fme_seen = 1'b0;
    free_seen = 1'b0;
    ctu_cycle = 0;
    ended_last = 1'b0;
  endtask

  function automatic void expect_bit(string what, logic seen, bit expected);
    checks++;
    if (seen !== expected) fail($sformatf("%s is %b, expected %b", what, seen, expected));
  endfunction

  // Compare every output with the model, then step the model
  always @(posedge clk) begin
    bit md_now, fme_now, free_now, finish;
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (in_ctu) ctus_reset++;
      clear_model();
    end else if (aborting) begin
      expect_bit("imv_release during an abort", imv_release, 1'b0);
      expect_bit("win_free during an abort", win_free, 1'b0);
      if (in_ctu) ctus_aborted++;
      clear_model();
    end else begin
      md_now = md_seen || md_commit;
      fme_now = fme_seen || fme_done;
      free_now = free_seen || fme_free;
      finish = in_ctu && md_now && fme_now && pred_idle;
      expect_bit("imv_release", imv_release, finish);
      expect_bit("win_free", win_free, finish && free_now);

      // The edges of the lending are open by one cycle: the done cycle and the end cycle
      if (in_ctu && fme_seen && !finish) expect_bit("all_lanes after fme done", all_lanes, 1'b1);
      else if (!(in_ctu && (fme_done || finish))) expect_bit("all_lanes outside the lending", all_lanes, 1'b0);
      if (all_lanes === 1'b1) lanes_high++;

      // Port 2 goes to jv_fme in the odd cycles counted from the accept
      if (accept) expect_bit("fme_rd_grant in the accept cycle", fme_rd_grant, 1'b0);
      else if (in_ctu) expect_bit($sformatf("fme_rd_grant %0d cycles after the accept", ctu_cycle + 1),
                                  fme_rd_grant, 1'((ctu_cycle + 1) % 2));

      if (finish) begin
        ctus_ended++;
        if (free_now) windows_freed++;
        clear_model();
        ended_last = 1'b1;
      end else begin
        ended_last = 1'b0;
        if (in_ctu) begin
          md_seen = md_now;
          fme_seen = fme_now;
          free_seen = free_now;
          ctu_cycle++;
        end
      end
      if (accept) begin
        if (in_ctu) fail("accept during a CTU");
        in_ctu = 1'b1;
        ctu_cycle = 0;
        md_seen = 1'b0;
        fme_seen = 1'b0;
        free_seen = 1'b0;
      end
    end
  end

  // Stimulus: one CTU at a time, as DECIDE runs them
  int gap_max;
  int busy_permille;
  bit busy_after_commit;
  int abort_permille;
  int reset_permille;
  int ctus;
  int aborts_done;
  int resets_done;
  bit stop_ctu;

  task automatic drive_idle();
    accept = 1'b0;
    md_commit = 1'b0;
    fme_done = 1'b0;
    fme_free = 1'b0;
  endtask

  task automatic next_cycle();
    @(posedge clk);
    @(negedge clk);
    drive_idle();
  endtask

  // Abort level of 1 to 6 cycles, or a reset of 1 to 4, at a random point
  task automatic maybe_interrupt();
    if (rng.chance(abort_permille)) begin
      int length = rng.range(1, 6);
      drive_idle();
      $display("abort of %0d cycles at cycle %0d, CTU running %0d", length, cycle, in_ctu);
      aborting = 1'b1;
      pred_idle = 1'b0;
      repeat (length) begin
        next_cycle();
        pred_idle = 1'b1;
      end
      aborting = 1'b0;
      aborts_done++;
      stop_ctu = 1'b1;
    end else if (rng.chance(reset_permille)) begin
      int length = rng.range(1, 4);
      drive_idle();
      $display("reset of %0d cycles at cycle %0d, CTU running %0d", length, cycle, in_ctu);
      rst_n = 1'b0;
      repeat (length) next_cycle();
      rst_n = 1'b1;
      resets_done++;
      stop_ctu = 1'b1;
    end
  endtask

  task automatic run_ctu(int number);
    int md_at = rng.range(2, 120);
    int fme_at = rng.range(1, 120);
    bit window = rng.chance(700);
    int free_at = rng.chance(800) ? fme_at : rng.range(1, fme_at);
    bit md_done = 1'b0;
    bit fme_finished = 1'b0;
    int t = 0;

    // Accept on an idle service
    repeat (rng.range(0, gap_max)) begin
      pred_idle = !rng.chance(busy_permille);
      maybe_interrupt();
      next_cycle();
    end
    pred_idle = 1'b1;
    accept = 1'b1;
    stop_ctu = 1'b0;
    next_cycle();

    // Commit, done and free in a random order, the service busy at random
    while (!(md_done && fme_finished) || in_ctu) begin
      t++;
      if (!md_done) pred_idle = !rng.chance(busy_permille);
      else pred_idle = !(busy_after_commit && rng.chance(busy_permille));
      if (!md_done && t >= md_at && pred_idle) begin
        md_commit = 1'b1;
        md_done = 1'b1;
      end
      if (!fme_finished && t >= fme_at) begin
        fme_done = 1'b1;
        fme_finished = 1'b1;
      end
      if (window && t == free_at) fme_free = 1'b1;
      maybe_interrupt();
      if (stop_ctu) return;
      next_cycle();
      if (t > 2000) begin
        fail($sformatf("CTU %0d did not end in the model after 2000 cycles", number));
        return;
      end
    end
    if (!ended_last) fail($sformatf("CTU %0d left the model without an end", number));
  endtask

  initial begin
    rng = new("decide_sync");
    ctus = jv_plusarg_int("ctus", 400);
    gap_max = jv_plusarg_int("gap_max", 4);
    busy_permille = jv_plusarg_int("busy", 300);
    busy_after_commit = jv_plusarg_int("busy_after_commit", 0) != 0;
    abort_permille = jv_plusarg_int("abort", 0);
    reset_permille = jv_plusarg_int("reset", 0);
    clear_model();
    ctus_ended = 0;
    ctus_aborted = 0;
    ctus_reset = 0;
    windows_freed = 0;
    lanes_high = 0;
    aborts_done = 0;
    resets_done = 0;
    $display("tb_decide_sync: %0d CTUs, seed %0d, busy %0d permille, abort %0d, reset %0d", ctus,
             jv_plusarg_int("seed", 1), busy_permille, abort_permille, reset_permille);

    // Reset, then CTUs from the first cycle after it
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < ctus; i++) begin
      run_ctu(i);
      if (i % 100 == 99) $display("%0d CTUs run, %0d ended, cycle %0d", i + 1, ctus_ended, cycle);
    end
    repeat (4) next_cycle();

    // Require the cases that the run asks for
    $display("CTUs: %0d ended, %0d windows freed, %0d dropped by aborts, %0d by resets; %0d lending cycles",
             ctus_ended, windows_freed, ctus_aborted, ctus_reset, lanes_high);
    $display("checks: %0d", checks);
    if (ctus_ended < ctus / 2) fail($sformatf("only %0d CTUs ended", ctus_ended));
    if (windows_freed == 0) fail("no CTU freed its window");
    if (abort_permille != 0 && ctus_aborted == 0) fail("no abort in mid-CTU");
    if (reset_permille != 0 && ctus_reset == 0) fail("no reset in mid-CTU");
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", failures);
    $finish;
  end

endmodule
