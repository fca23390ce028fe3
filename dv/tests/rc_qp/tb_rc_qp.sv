// Rate-control testbench

`include "jv_defs.vh"

module tb_rc_qp
  import jv_tb_pkg::*;
;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  localparam int STAGES = 4;
  localparam int SEARCH = 0;
  localparam int DECIDE = 2;
  localparam int RECON = 3;

  typedef struct {
    int width;
    int height;
    bit ten_bit;
    bit rate_control;
    int qp;
    int qp_min;
    int qp_max;
    int step;
    longint bits;
    int index;
    int abort_ctu;
    int ctus;
  } picture_t;

  typedef struct {
    longint rate;
    longint count;
    int qp;
  } ctu_t;

  typedef struct {
    logic [7:0] pic;
    logic [15:0] addr;
    logic [31:0] bits;
    longint due;
  } count_t;

  // Picture fields
  logic pic_start;
  logic [11:0] pic_width;
  logic [11:0] pic_height;
  logic pic_ten_bit;
  logic [7:0] pic_index;
  logic [6:0] pic_qp;
  logic [6:0] pic_qp_min;
  logic [6:0] pic_qp_max;
  logic [3:0] pic_qp_step;
  logic pic_rate_control;
  logic [31:0] pic_bits;

  // Packer ports, left quiet
  logic abort, idle;
  logic se_ready, se_abort_ready;
  logic m_se_tvalid, m_se_tlast;
  logic [127:0] m_se_tdata;
  logic [3:0] m_se_tuser;

  // Gate, estimates and counts
  logic qp_in_valid, qp_in_ready, qp_out_valid, qp_out_ready;
  logic [63:0] qp_in_desc, qp_out_desc;
  logic rctu_valid;
  logic [23:0] rctu_value;
  logic count_valid;
  logic [31:0] count_bits;
  logic [15:0] count_addr;
  logic [7:0] count_pic;

  // Bit-count port of the controller
  logic sent;
  logic [7:0] sent_pic;
  logic [15:0] sent_addr;
  logic s_bits_tvalid, s_bits_tready;
  logic [63:0] s_bits_tdata;
  logic aborted_valid;
  logic [7:0] aborted_pic;
  logic purge;
  logic bits_error;

  jv_rc u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .abort                (abort),
      .idle                 (idle),
      .pic_start            (pic_start),
      .pic_width            (pic_width),
      .pic_height           (pic_height),
      .pic_ten_bit          (pic_ten_bit),
      .pic_inter            (1'b0),
      .pic_forced_intra     (1'b0),
      .pic_constrained_intra(1'b0),
      .pic_index            (pic_index),
      .pic_qp               (pic_qp),
      .pic_refresh          (1'b0),
      .pic_refresh_column   (6'd0),
      .pic_refresh_width    (4'd0),
      .pic_intra_distance   (8'd0),
      .pic_qp_min           (pic_qp_min),
      .pic_qp_max           (pic_qp_max),
      .pic_qp_step          (pic_qp_step),
      .pic_rate_control     (pic_rate_control),
      .pic_bits             (pic_bits),
      .qp_in_valid          (qp_in_valid),
      .qp_in_ready          (qp_in_ready),
      .qp_in_desc           (qp_in_desc),
      .qp_out_valid         (qp_out_valid),
      .qp_out_ready         (qp_out_ready),
      .qp_out_desc          (qp_out_desc),
      .rctu_valid           (rctu_valid),
      .rctu_value           (rctu_value),
      .count_valid          (count_valid),
      .count_bits           (count_bits),
      .count_addr           (count_addr),
      .count_pic            (count_pic),
      .se_valid             (1'b0),
      .se_ready             (se_ready),
      .se_data              (128'd0),
      .se_type              (4'd0),
      .se_last              (1'b0),
      .se_abort_valid       (1'b0),
      .se_abort_ready       (se_abort_ready),
      .m_se_tvalid          (m_se_tvalid),
      .m_se_tready          (1'b1),
      .m_se_tdata           (m_se_tdata),
      .m_se_tuser           (m_se_tuser),
      .m_se_tlast           (m_se_tlast)
  );

  jv_ctl_bits u_bits (
      .clk          (clk),
      .rst_n        (rst_n),
      .sent         (sent),
      .sent_pic     (sent_pic),
      .sent_addr    (sent_addr),
      .s_bits_tvalid(s_bits_tvalid),
      .s_bits_tready(s_bits_tready),
      .s_bits_tdata (s_bits_tdata),
      .aborted_valid(aborted_valid),
      .aborted_pic  (aborted_pic),
      .purge        (purge),
      .matched_valid(count_valid),
      .matched_bits (count_bits),
      .matched_addr (count_addr),
      .matched_pic  (count_pic),
      .error        (bits_error)
  );

  bind jv_rc jv_rc_chk u_rc_chk (.*);

  jv_watchdog #(
      .NAME ("watchdog"),
      .LIMIT(1_000_000)
  ) u_watchdog (
      .clk     (clk),
      .progress(1'b1)
  );

  jv_rng rng;
  int failures = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    failures++;
    if (failures <= 20) $display("ERROR: %s", text);
  endfunction

  // Stimulus and expected QPs from the model
  picture_t pictures[$];
  ctu_t ctus[$][$];

  task automatic load_stimulus(string path);
    int file;
    int count;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "TEST FAILED: cannot open %s", path);
    if ($fscanf(file, "%d", count) != 1) $fatal(1, "TEST FAILED: %s has no picture count", path);
    for (int p = 0; p < count; p++) begin
      picture_t picture;
      ctu_t list[$];
      int fields;
      fields = $fscanf(file, "%d %d %d %d %d %d %d %d %d %d %d %d", picture.width, picture.height,
                       picture.ten_bit, picture.rate_control, picture.qp, picture.qp_min, picture.qp_max,
                       picture.step, picture.bits, picture.index, picture.abort_ctu, picture.ctus);
      if (fields != 12) $fatal(1, "TEST FAILED: picture %0d of %s is unreadable", p, path);
      for (int n = 0; n < picture.ctus; n++) begin
        ctu_t ctu;
        if ($fscanf(file, "%d %d %d", ctu.rate, ctu.count, ctu.qp) != 3)
          $fatal(1, "TEST FAILED: CTU %0d of picture %0d of %s is unreadable", n, p, path);
        list.push_back(ctu);
      end
      pictures.push_back(picture);
      ctus.push_back(list);
    end
    $fclose(file);
  endtask

  // Run settings
  int stage_min, stage_max, load_gap;
  int latency_min[2], latency_max[2];
  int hold_ctu, hold_cycles;
  int bits_gap;

  // Picture in flight
  int current;
  int columns;
  int taken;
  int finished;
  int observed[$];
  int observed_all[$][$];
  bit stop_load;
  longint wait_cycles;
  longint wait_picture;

  // SEARCH, REFINE, DECIDE and RECON, each holding one CTU for a random time
  int load_next;
  int load_wait;
  bit stage_full[STAGES];
  int stage_ctu[STAGES];
  int stage_left[STAGES];
  bit rate_sent;


  // Bit counts on their way back from the entropy engine
  count_t returns[$];
  longint last_due;
  bit stray_pending;
  bit stray_on_bus;
  int strays_sent;
  int errors_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < STAGES; s++) stage_full[s] = 1'b0;
      rctu_valid <= 1'b0;
      sent <= 1'b0;
      qp_out_ready <= 1'b0;
      rate_sent = 1'b0;
    end else begin
      rctu_valid <= 1'b0;
      sent <= 1'b0;

      // Count the cycles in which SEARCH is free and the CTU waits for its QP
      if (qp_in_valid && !qp_in_ready && qp_out_ready) begin
        wait_cycles++;
        wait_picture++;
      end

      if (abort) begin
        for (int s = 0; s < STAGES; s++) stage_full[s] = 1'b0;
        rate_sent = 1'b0;
        qp_in_valid <= 1'b0;
      end else begin
        // LOAD offers the next CTU after a gap
        if (qp_in_valid && qp_in_ready) begin
          qp_in_valid <= 1'b0;
          load_next++;
          load_wait = rng.range(0, load_gap);
        end else if (!qp_in_valid && !stop_load && load_next < pictures[current].ctus) begin
          if (load_wait > 0) begin
            load_wait--;
          end else begin
            qp_in_valid <= 1'b1;
            qp_in_desc <= descriptor(pictures[current], load_next);
          end
        end

        // RECON sends the packet, whose count comes back after the sink latency
        if (stage_full[RECON] && stage_left[RECON] == 0) begin
          count_t entry;
          int parity;
          int latency;
          parity = current % 2;
          latency = rng.range(latency_min[parity], latency_max[parity]);
          if (stage_ctu[RECON] == hold_ctu) latency += hold_cycles;
          entry.pic = pic_index;
          entry.addr = 16'(stage_ctu[RECON]);
          entry.bits = 32'(ctus[current][stage_ctu[RECON]].count);
          entry.due = cycle + latency > last_due ? cycle + latency : last_due + 1;
          last_due = entry.due;
          returns.push_back(entry);
          sent <= 1'b1;
          sent_pic <= pic_index;
          sent_addr <= 16'(stage_ctu[RECON]);
          stage_full[RECON] = 1'b0;
          finished++;
        end

        // DECIDE reports R_ctu when it finishes, then waits for RECON
        if (stage_full[DECIDE] && stage_left[DECIDE] == 0 && !rate_sent) begin
          rctu_valid <= 1'b1;
          rctu_value <= 24'(ctus[current][stage_ctu[DECIDE]].rate);
          rate_sent = 1'b1;
        end

        // Move finished CTUs on
        for (int s = STAGES - 2; s >= 0; s--) begin
          if (stage_full[s] && stage_left[s] == 0 && !stage_full[s+1] && (s != DECIDE || rate_sent)) begin
            stage_full[s+1] = 1'b1;
            stage_ctu[s+1]  = stage_ctu[s];
            stage_left[s+1] = rng.range(stage_min, stage_max);
            stage_full[s]   = 1'b0;
            if (s == DECIDE) rate_sent = 1'b0;
          end
        end
        for (int s = 0; s < STAGES; s++) if (stage_full[s] && stage_left[s] != 0) stage_left[s]--;

        // Take the CTU that passes the gate
        if (qp_out_valid && qp_out_ready) begin
          int address;
          int qp;
          address = int'(qp_out_desc[`JV_DESC_ADDR]);
          qp = int'($signed(qp_out_desc[`JV_DESC_QP]));
          if (address != taken) fail($sformatf("picture %0d: CTU %0d passed, %0d expected", current, address,
                                               taken));
          else if (qp != ctus[current][address].qp)
            fail($sformatf("picture %0d CTU %0d: QP %0d, model %0d", current, address, qp,
                           ctus[current][address].qp));
          observed.push_back(qp);
          stage_full[SEARCH] = 1'b1;
          stage_ctu[SEARCH]  = address;
          stage_left[SEARCH] = rng.range(stage_min, stage_max);
          taken++;
        end
      end

      // Register SEARCH's ready, so that the design and this model see the same handshake
      qp_out_ready <= !abort && !stage_full[SEARCH];
    end
  end

  // Report progress
  always @(posedge clk) begin
    if (cycle % 100000 == 0 && cycle != 0)
      $display("cycle %0d: picture %0d, %0d CTUs past the gate, %0d packets sent, %0d counts pending, rate control in state %0d at CTU %0d with %0d counts and %0d estimates",
               cycle, current, taken, finished, returns.size(), u_dut.u_qp.state_reg, u_dut.u_qp.ctu_reg,
               u_dut.u_qp.counts_reg, u_dut.u_qp.rates_reg);
  end

  // Entropy engine: returns the counts in order, with gaps, and one stray count when asked
  always @(posedge clk) begin
    if (!rst_n) begin
      s_bits_tvalid <= 1'b0;
    end else begin
      if (s_bits_tvalid && s_bits_tready) begin
        if (stray_on_bus) strays_sent++;
        else void'(returns.pop_front());
        s_bits_tvalid <= 1'b0;
      end else if (!s_bits_tvalid && !rng.chance(bits_gap)) begin
        if (stray_pending) begin
          stray_pending = 1'b0;
          stray_on_bus <= 1'b1;
          s_bits_tvalid <= 1'b1;
          s_bits_tdata <= {8'd0, pic_index, 16'(pictures[current].ctus + 3), 32'hFFFF_FFFF};
        end else if (returns.size() != 0 && returns[0].due <= cycle) begin
          stray_on_bus <= 1'b0;
          s_bits_tvalid <= 1'b1;
          s_bits_tdata <= {8'd0, returns[0].pic, returns[0].addr, returns[0].bits};
        end
      end
      if (bits_error) errors_seen++;
    end
  end

  // Descriptor of CTU n as LOAD passes it on
  function automatic logic [63:0] descriptor(picture_t picture, int n);
    int column = n % columns;
    int row = n / columns;
    logic [63:0] desc = '0;
    desc[`JV_DESC_ADDR] = 16'(n);
    desc[`JV_DESC_COL] = 6'(column);
    desc[`JV_DESC_ROW] = 6'(row);
    desc[`JV_DESC_QP] = 7'(picture.qp);
    desc[`JV_DESC_WIDTH] = 7'(column == columns - 1 ? picture.width - 64 * column : 64);
    desc[`JV_DESC_HEIGHT] = 7'(row == (picture.height + 63) / 64 - 1 ? picture.height - 64 * row : 64);
    desc[`JV_DESC_PIC] = 8'(picture.index);
    desc[`JV_DESC_FIRST] = n == 0;
    desc[`JV_DESC_LAST] = n == picture.ctus - 1;
    return desc;
  endfunction

  // LOAD: offers the CTUs of the picture in raster order with random gaps
  task automatic load_picture(picture_t picture);
    while (load_next < picture.ctus && !stop_load) @(posedge clk);
  endtask

  // Abort some time after a given CTU passed the gate, as the controller does
  task automatic abort_picture(picture_t picture);
    while (taken <= picture.abort_ctu) @(posedge clk);
    repeat (rng.range(0, 300)) @(posedge clk);
    $display("picture %0d: abort at cycle %0d, %0d CTUs past the gate, %0d packets sent", current, cycle, taken,
             finished);
    stop_load = 1'b1;
    abort <= 1'b1;
    aborted_valid <= 1'b1;
    aborted_pic <= pic_index;
    repeat (20) @(posedge clk);
    abort <= 1'b0;
    purge <= 1'b1;
    @(posedge clk);
    purge <= 1'b0;
  endtask

  // Send a count that matches no packet, once the picture is under way
  task automatic send_stray();
    if (jv_plusarg_int("stray", 0) != 0) begin
      while (taken <= 5 && !stop_load) @(posedge clk);
      stray_pending = 1'b1;
    end
  endtask

  task automatic run_picture(int p);
    picture_t picture = pictures[p];
    current = p;
    columns = (picture.width + 63) / 64;
    taken = 0;
    finished = 0;
    wait_picture = 0;
    load_wait = rng.range(0, load_gap);
    load_next = 0;
    observed.delete();
    pic_width <= 12'(picture.width);
    pic_height <= 12'(picture.height);
    pic_ten_bit <= picture.ten_bit;
    pic_index <= 8'(picture.index);
    pic_qp <= 7'(picture.qp);
    pic_qp_min <= 7'(picture.qp_min);
    pic_qp_max <= 7'(picture.qp_max);
    pic_qp_step <= 4'(picture.step);
    pic_rate_control <= picture.rate_control;
    pic_bits <= 32'(picture.bits);
    pic_start <= 1'b1;
    @(posedge clk);
    pic_start <= 1'b0;

    // Offer CTUs only once the picture has started, as the controller issues them
    @(posedge clk);
    stop_load = 1'b0;
    if (picture.abort_ctu >= 0) begin
      fork
        load_picture(picture);
        abort_picture(picture);
        send_stray();
      join
      while (abort) @(posedge clk);
      repeat (4) @(posedge clk);
      $display("picture %0d: aborted, %0d QPs checked", p, observed.size());
    end else begin
      fork
        load_picture(picture);
        send_stray();
      join
      while (finished != picture.ctus) @(posedge clk);
      $display("picture %0d: %0d QPs checked, %0d cycles waiting for rate control", p, observed.size(),
               wait_picture);
    end
    observed_all.push_back(observed);
  endtask

  initial begin
    int repeated;
    rng = new("tb_rc_qp");
    stage_min = jv_plusarg_int("stage_min", 20);
    stage_max = jv_plusarg_int("stage_max", 200);
    load_gap = jv_plusarg_int("load_gap", 100);
    latency_min[0] = jv_plusarg_int("lat_min", 10);
    latency_max[0] = jv_plusarg_int("lat_max", 100);
    latency_min[1] = jv_plusarg_int("lat2_min", latency_min[0]);
    latency_max[1] = jv_plusarg_int("lat2_max", latency_max[0]);
    hold_ctu = jv_plusarg_int("hold_ctu", -1);
    hold_cycles = jv_plusarg_int("hold_cycles", 0);
    bits_gap = jv_plusarg_int("bits_gap", 200);
    repeated = jv_plusarg_int("repeat", 0);
    abort = 1'b0;
    pic_start = 1'b0;
    qp_in_valid = 1'b0;
    qp_in_desc = '0;
    aborted_valid = 1'b0;
    aborted_pic = '0;
    purge = 1'b0;
    stray_pending = 1'b0;
    strays_sent = 0;
    errors_seen = 0;
    wait_cycles = 0;
    last_due = 0;
    load_stimulus("stim.txt");
    $display("tb_rc_qp: %0d pictures, stages %0d to %0d cycles, count latency %0d to %0d and %0d to %0d", 
             pictures.size(), stage_min, stage_max, latency_min[0], latency_max[0], latency_min[1],
             latency_max[1]);
    stop_load = 1'b1;
    current = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    foreach (pictures[p]) run_picture(p);

    // Let the last counts return, every one of them matched or dropped
    while (returns.size() != 0 || stray_pending || s_bits_tvalid) @(posedge clk);
    repeat (10) @(posedge clk);

    if (strays_sent != errors_seen)
      fail($sformatf("%0d stray counts sent, %0d bit-count errors reported", strays_sent, errors_seen));
    if (jv_plusarg_int("stray", 0) != 0 && strays_sent == 0) fail("no stray count was sent");
    if (jv_plusarg_int("expect_wait", 0) != 0 && wait_cycles == 0)
      fail("no CTU waited for rate control, so the late count was not late");
    if (repeated != 0) begin
      for (int p = 0; p + 1 < observed_all.size(); p += 2) begin
        if (observed_all[p] != observed_all[p+1])
          fail($sformatf("pictures %0d and %0d had the same input and different QPs", p, p + 1));
        else
          $display("pictures %0d and %0d: the same %0d QPs under both count latencies", p, p + 1,
                   observed_all[p].size());
      end
    end
    $display("tb_rc_qp: %0d cycles waiting for rate control, %0d stray counts, %0d errors reported", wait_cycles,
             strays_sent, errors_seen);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", failures);
    $finish;
  end

endmodule
