// Syntax packer testbench

`include "jv_defs.vh"

module tb_rc
  import jv_tb_pkg::*;
;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  typedef struct {
    logic [127:0] data;
    logic [3:0] kind;
    bit last;
  } record_t;

  // Picture fields
  logic pic_start;
  logic [11:0] pic_width;
  logic [11:0] pic_height;
  logic pic_ten_bit, pic_inter, pic_forced_intra, pic_constrained_intra, pic_refresh;
  logic [7:0] pic_index;
  logic [6:0] pic_qp;
  logic [5:0] pic_refresh_column;
  logic [3:0] pic_refresh_width;
  logic [7:0] pic_intra_distance;

  logic abort, idle;
  logic se_valid, se_ready, se_last;
  logic [127:0] se_data;
  logic [3:0] se_type;
  logic se_abort_valid, se_abort_ready;
  logic m_se_tvalid, m_se_tready, m_se_tlast;
  logic [127:0] m_se_tdata;
  logic [3:0] m_se_tuser;

  jv_rc u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .abort                (abort),
      .idle                 (idle),
      .pic_start            (pic_start),
      .pic_width            (pic_width),
      .pic_height           (pic_height),
      .pic_ten_bit          (pic_ten_bit),
      .pic_inter            (pic_inter),
      .pic_forced_intra     (pic_forced_intra),
      .pic_constrained_intra(pic_constrained_intra),
      .pic_index            (pic_index),
      .pic_qp               (pic_qp),
      .pic_refresh          (pic_refresh),
      .pic_refresh_column   (pic_refresh_column),
      .pic_refresh_width    (pic_refresh_width),
      .pic_intra_distance   (pic_intra_distance),
      .pic_qp_min           (7'd0),
      .pic_qp_max           (7'd51),
      .pic_qp_step          (4'd2),
      .pic_rate_control     (1'b0),
      .pic_bits             (32'd0),
      .qp_in_valid          (1'b0),
      .qp_in_ready          (),
      .qp_in_desc           (64'd0),
      .qp_out_valid         (),
      .qp_out_ready         (1'b1),
      .qp_out_desc          (),
      .rctu_valid           (1'b0),
      .rctu_value           (24'd0),
      .count_valid          (1'b0),
      .count_bits           (32'd0),
      .count_addr           (16'd0),
      .count_pic            (8'd0),
      .se_valid             (se_valid),
      .se_ready             (se_ready),
      .se_data              (se_data),
      .se_type              (se_type),
      .se_last              (se_last),
      .se_abort_valid       (se_abort_valid),
      .se_abort_ready       (se_abort_ready),
      .m_se_tvalid          (m_se_tvalid),
      .m_se_tready          (m_se_tready),
      .m_se_tdata           (m_se_tdata),
      .m_se_tuser           (m_se_tuser),
      .m_se_tlast           (m_se_tlast)
  );

  bind jv_rc jv_rc_chk u_rc_chk (.*);

  jv_watchdog #(
      .NAME ("watchdog"),
      .LIMIT(2_000_000)
  ) u_watchdog (
      .clk     (clk),
      .progress(1'b1)
  );

  jv_rng rng;
  int failures = 0;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    failures++;
    if (failures <= 20) $display("ERROR: %s", text);
  endfunction

  // RECON model: sends the queued records with random gaps
  record_t source[$];
  int source_gap;
  bit source_stop;

  always @(posedge clk) begin
    if (!rst_n || source_stop) begin
      se_valid <= 1'b0;
      if (source_stop) source.delete();
    end else begin
      if (se_valid && se_ready) void'(source.pop_front());
      if (!se_valid || se_ready) begin
        if (source.size() != 0 && !rng.chance(source_gap)) begin
          se_valid <= 1'b1;
          se_data <= source[0].data;
          se_type <= source[0].kind;
          se_last <= source[0].last;
        end else begin
          se_valid <= 1'b0;
        end
      end
    end
  end

  // Sink with random stalls and one long stall
  int ready_permille;
  int long_stall_at;
  int long_stall;
  int stall_left;
  record_t received[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      m_se_tready <= 1'b0;
      stall_left <= 0;
    end else begin
      if (long_stall != 0 && cycle == long_stall_at) begin
        stall_left <= long_stall;
        $display("sink stalls for %0d cycles at cycle %0d", long_stall, cycle);
      end else if (stall_left != 0) begin
        stall_left <= stall_left - 1;
      end
      m_se_tready <= stall_left <= 1 && !(long_stall != 0 && cycle == long_stall_at) && rng.chance(ready_permille);
      if (m_se_tvalid && m_se_tready) begin
        record_t r;
        r.data = m_se_tdata;
        r.kind = m_se_tuser;
        r.last = m_se_tlast;
        received.push_back(r);
      end
    end
  end

  // Count RECON stall cycles against the FIFO
  int full_cycles;
  always @(posedge clk) if (rst_n && se_valid && !se_ready) full_cycles <= full_cycles + 1;

  // Expected picture-start record, from the field table
  function automatic record_t start_record();
    record_t r;
    r.data = '0;
    r.data[11:0] = pic_width;
    r.data[23:12] = pic_height;
    r.data[24] = pic_ten_bit;
    r.data[25] = pic_inter;
    r.data[26] = pic_forced_intra;
    r.data[27] = pic_constrained_intra;
    r.data[35:28] = pic_index;
    r.data[42:36] = pic_qp;
    r.data[43] = pic_refresh;
    r.data[49:44] = pic_refresh_column;
    r.data[53:50] = pic_refresh_width;
    r.data[61:54] = pic_intra_distance;
    r.kind = 4'd0;
    r.last = 1'b1;
    return r;
  endfunction

  function automatic record_t end_record(int packets, bit aborted);
    record_t r;
    r.data = '0;
    r.data[7:0] = pic_index;
    r.data[8] = aborted;
    r.data[24:9] = 16'(packets);
    r.kind = 4'd9;
    r.last = 1'b1;
    return r;
  endfunction

  function automatic bit same(record_t a, record_t b);
    return a.data == b.data && a.kind == b.kind && a.last == b.last;
  endfunction

  // Make the packets of one picture
  task automatic make_picture(int ctus, int max_records, ref record_t packets[$]);
    for (int a = 0; a < ctus; a++) begin
      record_t r;
      int count = rng.range(0, max_records);
      r.data = {rng.next(), rng.next(), rng.next(), rng.next()};
      r.data[15:0] = 16'(a);
      r.data[43] = a == ctus - 1;
      r.data[51:44] = pic_index;
      r.kind = 4'd1;
      r.last = count == 0;
      packets.push_back(r);
      for (int i = 0; i < count; i++) begin
        r.data = {rng.next(), rng.next(), rng.next(), rng.next()};
        r.kind = 4'(rng.range(2, 8));
        r.last = i == count - 1;
        packets.push_back(r);
      end
    end
  endtask

  task automatic start_picture(int index);
    pic_width <= 12'(8 * rng.range(2, 480));
    pic_height <= 12'(8 * rng.range(2, 270));
    pic_ten_bit <= 1'(rng.range(0, 1));
    pic_inter <= 1'(rng.range(0, 1));
    pic_forced_intra <= 1'(rng.range(0, 1));
    pic_constrained_intra <= 1'(rng.range(0, 1));
    pic_index <= 8'(index);
    pic_qp <= 7'(rng.range(-12, 51));
    pic_refresh <= 1'(rng.range(0, 1));
    pic_refresh_column <= 6'(rng.range(0, 59));
    pic_refresh_width <= 4'(rng.range(1, 15));
    pic_intra_distance <= 8'(rng.range(0, 255));
    @(posedge clk);
    pic_start <= 1'b1;
    @(posedge clk);
    pic_start <= 1'b0;
  endtask

  // Compare the received stream of one picture
  task automatic check_picture(record_t expected[$], bit aborted);
    int packets = 0;
    int n = 0;
    if (!aborted && received.size() != expected.size())
      fail($sformatf("picture %0d: %0d records out, %0d expected", pic_index, received.size(), expected.size()));
    if (aborted) begin
      if (received.size() < 2) begin
        fail("aborted picture: fewer than two records");
        return;
      end
      n = received.size() - 1;
      if (n > expected.size() - 1) fail("aborted picture: more records than sent");
    end else begin
      n = received.size();
    end
    for (int i = 0; i < n && i < expected.size(); i++) begin
      if (!same(received[i], expected[i])) begin
        fail($sformatf("picture %0d record %0d: type %0d last %0b data %h, expected type %0d last %0b data %h",
                       pic_index, i, received[i].kind, received[i].last, received[i].data, expected[i].kind,
                       expected[i].last, expected[i].data));
        break;
      end
      if (i > 0 && received[i].last && received[i].kind != 4'd9) packets++;
    end
    if (aborted) begin
      if (!same(received[n], end_record(packets, 1'b1)))
        fail($sformatf("aborted picture: last record type %0d data %h, expected PIC_END abort with %0d packets",
                       received[n].kind, received[n].data, packets));
    end
    $display("picture %0d: %0d records checked%s", pic_index, received.size(), aborted ? " (aborted)" : "");
    received.delete();
  endtask

  initial begin
    int seed = jv_plusarg_int("seed", 1);
    int pictures = jv_plusarg_int("pictures", 3);
    int abort_picture = jv_plusarg_int("abort_picture", -1);
    int max_records = jv_plusarg_int("max_records", 40);
    int abort_delay = jv_plusarg_int("abort_delay", 3000);
    rng = new("tb_rc");
    source_gap = jv_plusarg_int("source_gap", 100);
    ready_permille = jv_plusarg_int("ready", 700);
    long_stall = jv_plusarg_int("long_stall", 0);
    long_stall_at = jv_plusarg_int("long_stall_at", 2000);
    abort = 1'b0;
    pic_start = 1'b0;
    se_abort_valid = 1'b0;
    source_stop = 1'b0;
    se_valid = 1'b0;
    se_data = '0;
    se_type = '0;
    se_last = 1'b0;
    full_cycles = 0;
    $display("tb_rc: seed %0d, %0d pictures", seed, pictures);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int p = 0; p < pictures; p++) begin
      record_t expected[$];
      record_t packets[$];
      int ctus;
      bit ended;
      expected.delete();
      packets.delete();
      ctus = rng.range(1, jv_plusarg_int("ctus", 30));
      start_picture(p);
      make_picture(ctus, max_records, packets);
      expected.push_back(start_record());
      foreach (packets[i]) begin
        expected.push_back(packets[i]);
        source.push_back(packets[i]);
      end
      if (p == abort_picture) begin
        int waited;
        waited = 0;
        repeat (rng.range(abort_delay / 4, abort_delay)) @(posedge clk);
        $display("abort at cycle %0d, %0d records out", cycle, received.size());
        // Hold abort until the packer is idle, as the controller does
        abort <= 1'b1;
        source_stop <= 1'b1;
        repeat (2) @(posedge clk);
        while (!idle && waited < 20000) begin
          @(posedge clk);
          waited++;
        end
        if (!idle) fail("packer not idle during the abort");
        abort <= 1'b0;
        source_stop <= 1'b0;
        // Ask for the abort PIC_END only when the normal one was not sent
        ended = 1'b0;
        foreach (received[i]) if (received[i].kind == 4'd9) ended = 1'b1;
        if (ended) begin
          $display("picture %0d ended before the abort", p);
          if (jv_plusarg_int("require_abort", 0) != 0) fail("the abort came after the picture ended");
          expected.push_back(end_record(ctus, 1'b0));
          check_picture(expected, 1'b0);
        end else begin
          se_abort_valid <= 1'b1;
          do @(posedge clk); while (!se_abort_ready);
          se_abort_valid <= 1'b0;
          repeat (2) @(posedge clk);
          check_picture(expected, 1'b1);
        end
      end else begin
        int waited;
        waited = 0;
        expected.push_back(end_record(ctus, 1'b0));
        while ((received.size() < expected.size() || !idle) && waited < 400000) begin
          @(posedge clk);
          waited++;
        end
        repeat (20) @(posedge clk);
        check_picture(expected, 1'b0);
      end
    end
    $display("RECON saw a full FIFO in %0d cycles", full_cycles);
    if (long_stall != 0 && abort_picture < 0 && full_cycles < long_stall / 2) fail("the long stall did not reach RECON");
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", failures);
    $finish;
  end

endmodule
