// Mode decision testbench
`include "jv_defs.vh"

module tb_md;

  localparam int MAX_WIDTH = 512;
  localparam int MAX_HEIGHT = 512;
  localparam int MAX_SAMPLES = MAX_WIDTH * MAX_HEIGHT * 3 / 2;
  localparam int MAX_CTUS = 64;
  localparam int ERROR_LIMIT = 20;
  localparam int T_CLOSE = 96;
  localparam int DRAIN = 64;

  logic clk;
  logic rst_n;
  logic boot_done;
  logic reset_hold;

  assign rst_n = boot_done && !reset_hold;
  logic abort;
  logic idle;

  logic [`JV_DIM_W-1:0]         pic_width;
  logic [`JV_DIM_W-1:0]         pic_height;
  logic                         pic_ten_bit;
  logic [11:0]                  pic_md_budget;
  logic                         pic_inter;
  logic                         pic_refresh;
  logic [5:0]                   pic_refresh_column;

  logic                         in_valid;
  logic                         in_ready;
  logic [`JV_DESC_W-1:0]        in_desc;
  logic [2:0]                   in_src_slot;
  logic [1:0]                   in_cand_slot;
  logic                         out_valid;
  logic                         out_ready;
  logic [`JV_DESC_W-1:0]        out_desc;
  logic [2:0]                   out_src_slot;
  logic                         out_dec_slot;

  logic                         rd_en;
  logic [2:0]                   rd_slot;
  logic [1:0]                   rd_plane;
  logic [2:0]                   rd_block_x;
  logic [2:0]                   rd_block_y;
  logic [639:0]                 rd_data;
  logic                         nb_en;
  logic [2:0]                   nb_slot;
  logic [2:0]                   nb_line;
  logic [4:0]                   nb_group;
  logic [79:0]                  nb_data;

  logic                         cand_rd_en;
  logic [1:0]                   cand_rd_slot;
  logic [`JV_PU_W-1:0]          cand_rd_pu;
  logic [`JV_CAND_W-1:0]        cand_rd_data;
  logic                         cand_release;

  logic                         dec_rd_en;
  logic                         dec_rd_slot;
  logic [5:0]                   dec_rd_block;
  logic [`JV_DEC_W-1:0]         dec_rd_data;
  logic                         dec_release;

  logic                         rctu_valid;
  logic [`JV_RCTU_W-1:0]        rctu_value;
  logic [29:0]                  md_passes;
  logic                         stat_valid;
  logic [`JV_CYCLE_COUNT_W-1:0] stat_cycles;

  logic                         fmv_rd_en;
  logic [`JV_PU_W-1:0]          fmv_rd_pu;
  logic [`JV_FMV_W-1:0]         fmv_rd_data;
  logic [6:0]                   fmv_count;
  logic                         pred_req_valid;
  logic                         pred_req_ready;
  logic [`JV_PRED_POS_W-1:0]    pred_req_x;
  logic [`JV_PRED_POS_W-1:0]    pred_req_y;
  logic [`JV_PRED_SIZE_W-1:0]   pred_req_size;
  logic [`JV_PRED_MVX_W-1:0]    pred_req_mvx;
  logic [`JV_PRED_MVY_W-1:0]    pred_req_mvy;
  logic                         pred_req_score;
  logic                         pred_score_valid;
  logic                         pred_score_ready;
  logic [`JV_SATD_W-1:0]        pred_score_satd;
  logic [33:0]                  pred_score_sse_y;
  logic [33:0]                  pred_score_sse_cb;
  logic [33:0]                  pred_score_sse_cr;
  logic                         pred_valid;
  logic                         pred_slot;
  logic                         pred_rd_en;
  logic                         pred_rd_slot;
  logic [`JV_PRED_PLANE_W-1:0]  pred_rd_plane;
  logic [2:0]                   pred_rd_block_x;
  logic [2:0]                   pred_rd_block_y;
  logic [`JV_PRED_DATA_W-1:0]   pred_rd_data;
  logic                         pred_release;

  jv_md dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort             (abort),
      .idle              (idle),
      .pic_width         (pic_width),
      .pic_height        (pic_height),
      .pic_ten_bit       (pic_ten_bit),
      .pic_md_budget     (pic_md_budget),
      .pic_inter         (pic_inter),
      .pic_refresh       (pic_refresh),
      .pic_refresh_column(pic_refresh_column),
      .in_valid          (in_valid),
      .in_ready          (in_ready),
      .in_desc           (in_desc),
      .in_src_slot       (in_src_slot),
      .in_cand_slot      (in_cand_slot),
      .out_valid         (out_valid),
      .out_ready         (out_ready),
      .out_desc          (out_desc),
      .out_src_slot      (out_src_slot),
      .out_dec_slot      (out_dec_slot),
      .rd_en             (rd_en),
      .rd_slot           (rd_slot),
      .rd_plane          (rd_plane),
      .rd_block_x        (rd_block_x),
      .rd_block_y        (rd_block_y),
      .rd_data           (rd_data),
      .nb_en             (nb_en),
      .nb_slot           (nb_slot),
      .nb_line           (nb_line),
      .nb_group          (nb_group),
      .nb_data           (nb_data),
      .cand_rd_en        (cand_rd_en),
      .cand_rd_slot      (cand_rd_slot),
      .cand_rd_pu        (cand_rd_pu),
      .cand_rd_data      (cand_rd_data),
      .cand_release      (cand_release),
      .fmv_rd_en         (fmv_rd_en),
      .fmv_rd_pu         (fmv_rd_pu),
      .fmv_rd_data       (fmv_rd_data),
      .fmv_count         (fmv_count),
      .pred_req_valid    (pred_req_valid),
      .pred_req_ready    (pred_req_ready),
      .pred_req_x        (pred_req_x),
      .pred_req_y        (pred_req_y),
      .pred_req_size     (pred_req_size),
      .pred_req_mvx      (pred_req_mvx),
      .pred_req_mvy      (pred_req_mvy),
      .pred_req_score    (pred_req_score),
      .pred_score_valid  (pred_score_valid),
      .pred_score_ready  (pred_score_ready),
      .pred_score_satd   (pred_score_satd),
      .pred_score_sse_y  (pred_score_sse_y),
      .pred_score_sse_cb (pred_score_sse_cb),
      .pred_score_sse_cr (pred_score_sse_cr),
      .pred_valid        (pred_valid),
      .pred_slot         (pred_slot),
      .pred_rd_en        (pred_rd_en),
      .pred_rd_slot      (pred_rd_slot),
      .pred_rd_plane     (pred_rd_plane),
      .pred_rd_block_x   (pred_rd_block_x),
      .pred_rd_block_y   (pred_rd_block_y),
      .pred_rd_data      (pred_rd_data),
      .pred_release      (pred_release),
      .dec_rd_en         (dec_rd_en),
      .dec_rd_slot       (dec_rd_slot),
      .dec_rd_block      (dec_rd_block),
      .dec_rd_data       (dec_rd_data),
      .dec_release       (dec_release),
      .rctu_valid        (rctu_valid),
      .rctu_value        (rctu_value),
      .md_passes         (md_passes),
      .stat_valid        (stat_valid),
      .stat_cycles       (stat_cycles)
  );

  // Prediction service and jv_fme results from the model
  logic ctu_start;

  tb_md_pred #(
      .MAX_CTUS(MAX_CTUS)
  ) pred_model (
      .clk              (clk),
      .rst_n            (rst_n),
      .abort            (abort),
      .ctu              (current_ctu),
      .ctu_start        (ctu_start),
      .fmv_rd_en        (fmv_rd_en),
      .fmv_rd_pu        (fmv_rd_pu),
      .fmv_rd_data      (fmv_rd_data),
      .fmv_count        (fmv_count),
      .pred_req_valid   (pred_req_valid),
      .pred_req_ready   (pred_req_ready),
      .pred_req_x       (pred_req_x),
      .pred_req_y       (pred_req_y),
      .pred_req_size    (pred_req_size),
      .pred_req_mvx     (pred_req_mvx),
      .pred_req_mvy     (pred_req_mvy),
      .pred_req_score   (pred_req_score),
      .pred_score_valid (pred_score_valid),
      .pred_score_ready (pred_score_ready),
      .pred_score_satd  (pred_score_satd),
      .pred_score_sse_y (pred_score_sse_y),
      .pred_score_sse_cb(pred_score_sse_cb),
      .pred_score_sse_cr(pred_score_sse_cr),
      .pred_valid       (pred_valid),
      .pred_slot        (pred_slot),
      .pred_rd_en       (pred_rd_en),
      .pred_rd_slot     (pred_rd_slot),
      .pred_rd_plane    (pred_rd_plane),
      .pred_rd_block_x  (pred_rd_block_x),
      .pred_rd_block_y  (pred_rd_block_y),
      .pred_rd_data     (pred_rd_data),
      .pred_release     (pred_release)
  );

  assign ctu_start = in_valid && in_ready;

  bind jv_quant jv_quant_chk #(
      .USER_W(USER_W)
  ) quant_checker (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (s_valid),
      .s_size       (s_size),
      .s_last       (s_last),
      .s_user       (s_user),
      .m_valid      (m_valid),
      .m_level      (m_level),
      .m_dequant    (m_dequant),
      .m_last       (m_last),
      .m_size       (m_size),
      .m_user       (m_user),
      .m_est_valid  (m_est_valid),
      .m_est_rate   (m_est_rate),
      .m_est_dist   (m_est_dist),
      .m_est_nonzero(m_est_nonzero),
      .m_est_user   (m_est_user)
  );

  // Picture and expected results
  int width;
  int height;
  int bits;
  int budget;
  int inter;
  int ctus;
  int ctu_col[MAX_CTUS];
  int ctu_row[MAX_CTUS];
  int ctu_qp[MAX_CTUS];
  int ctu_w[MAX_CTUS];
  int ctu_h[MAX_CTUS];
  int ctu_rctu[MAX_CTUS];
  int ctu_passes[MAX_CTUS];
  int ctu_tend[MAX_CTUS];
  int ctu_beff[MAX_CTUS];
  int ctu_beats[MAX_CTUS];
  int ctu_first_beat[MAX_CTUS];

  logic [9:0]            samples[MAX_SAMPLES];
  logic [`JV_CAND_W-1:0] cand_words[MAX_CTUS*85];
  logic [`JV_DEC_W-1:0]  dec_words[MAX_CTUS*64];
  logic [6:0]            beat_ctrl[$];
  logic [511:0]          beat_data[$];

  // Merge and AMVP candidates of the model, by CTU and PU
  int     list_line[longint];
  longint list_fields[$][24];
  bit     list_seen[longint];
  int     lists_checked;

  // Options
  int lists_only;
  int seed;
  int gap_max;
  int out_stall;
  int abort_ctu;
  int abort_delay;
  int abort_out;
  int reset_ctu;
  int reset_delay;
  int verbose;
  int trace_ctu;

  // Progress and figures
  longint cycle;
  int     errors;
  int     next_ctu;
  int     ctus_checked;
  int     rctu_checked;
  int     stats_seen;
  int     beat_index;
  int     aborts_done;
  int     accepted_queue[$];
  int     rctu_queue[$];
  int     stat_queue[$];
  int     read_queue[$];
  int     read_slot_queue[$];
  int     current_ctu;
  int     worst_margin;
  int     worst_cycles;
  int     bubbles;
  int     motion_bubbles;
  longint accept_cycle;

  task automatic error(input string text);
    errors++;
    if (errors <= ERROR_LIMIT) $display("ERROR cycle %0d: %s", cycle, text);
    if (errors == ERROR_LIMIT) $display("further errors are counted only");
  endtask

  // Samples, with positions outside the picture clamped to the nearest sample inside
  function automatic logic [9:0] sample(input int plane, input int x, input int y);
    int plane_width;
    int plane_height;
    int base;
    plane_width = (plane == 0) ? width : width / 2;
    plane_height = (plane == 0) ? height : height / 2;
    base = (plane == 0) ? 0 : (plane == 1) ? width * height : width * height + (width / 2) * (height / 2);
    if (x < 0) x = 0;
    if (y < 0) y = 0;
    if (x >= plane_width) x = plane_width - 1;
    if (y >= plane_height) y = plane_height - 1;
    return samples[base + y * plane_width + x];
  endfunction

  // Slot owners
  int src_owner[6];
  int cand_owner[3];

  // Source slot read port, data two cycles after the request
  logic       rd_pipe_valid;
  logic [2:0] rd_pipe_slot;
  logic [1:0] rd_pipe_plane;
  logic [2:0] rd_pipe_x;
  logic [2:0] rd_pipe_y;
  logic       nb_pipe_valid;
  logic [2:0] nb_pipe_slot;
  logic [2:0] nb_pipe_line;
  logic [4:0] nb_pipe_group;
  logic       cand_pipe_valid;
  logic [1:0] cand_pipe_slot;
  logic [6:0] cand_pipe_pu;

  always @(posedge clk) begin
    int owner;
    int scale;
    int x0;
    int y0;
    int plane;
    rd_pipe_valid <= rd_en && !abort && rst_n;
    rd_pipe_slot <= rd_slot;
    rd_pipe_plane <= rd_plane;
    rd_pipe_x <= rd_block_x;
    rd_pipe_y <= rd_block_y;
    nb_pipe_valid <= nb_en && !abort && rst_n;
    nb_pipe_slot <= nb_slot;
    nb_pipe_line <= nb_line;
    nb_pipe_group <= nb_group;
    cand_pipe_valid <= cand_rd_en && !abort && rst_n;
    cand_pipe_slot <= cand_rd_slot;
    cand_pipe_pu <= cand_rd_pu;

    // Block reads
    if (rd_pipe_valid && rst_n) begin
      owner = src_owner[rd_pipe_slot];
      if (owner != current_ctu) error($sformatf("block read of source slot %0d, owned by CTU %0d, during CTU %0d",
                                                rd_pipe_slot, owner, current_ctu));
      if (rd_pipe_plane == 2'd3) error("read of the decimated plane");
      plane = rd_pipe_plane;
      scale = (plane == 0) ? 64 : 32;
      x0 = ctu_col[owner] * scale + 8 * rd_pipe_x;
      y0 = ctu_row[owner] * scale + 8 * rd_pipe_y;
      for (int r = 0; r < 8; r++)
        for (int c = 0; c < 8; c++) rd_data[10*(8*r+c)+:10] <= sample(plane, x0 + c, y0 + r);
    end else begin
      rd_data <= {20{$urandom}};
    end

    // Neighbor lines: above lines start at x = -1
    if (nb_pipe_valid && rst_n) begin
      owner = src_owner[nb_pipe_slot];
      if (owner != current_ctu) error($sformatf("neighbor read of slot %0d during CTU %0d", nb_pipe_slot, current_ctu));
      plane = nb_pipe_line / 2;
      scale = (plane == 0) ? 64 : 32;
      x0 = ctu_col[owner] * scale;
      y0 = ctu_row[owner] * scale;
      for (int i = 0; i < 8; i++) begin
        if (nb_pipe_line[0] == 1'b0) nb_data[10*i+:10] <= sample(plane, x0 - 1 + 8 * nb_pipe_group + i, y0 - 1);
        else nb_data[10*i+:10] <= sample(plane, x0 - 1, y0 + 8 * nb_pipe_group + i);
      end
      if (nb_pipe_line > 3'd5) error($sformatf("neighbor line %0d", nb_pipe_line));
    end else begin
      nb_data <= {3{$urandom}};
    end

    // Candidate words
    if (cand_pipe_valid && rst_n) begin
      owner = cand_owner[cand_pipe_slot];
      if (owner != current_ctu) error($sformatf("candidate read of slot %0d during CTU %0d", cand_pipe_slot,
                                                current_ctu));
      if (cand_pipe_pu > 7'd84) error($sformatf("candidate read of PU %0d", cand_pipe_pu));
      cand_rd_data <= cand_words[owner*85+cand_pipe_pu];
    end else begin
      cand_rd_data <= {5{$urandom}};
    end
  end

  // Load the vectors
  initial begin
    int handle;
    int code;
    int ctrl;
    logic [511:0] data;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", gap_max)) gap_max = 0;
    if (!$value$plusargs("out_stall=%d", out_stall)) out_stall = 0;
    if (!$value$plusargs("abort_ctu=%d", abort_ctu)) abort_ctu = -1;
    if (!$value$plusargs("abort_delay=%d", abort_delay)) abort_delay = 500;
    if (!$value$plusargs("abort_out=%d", abort_out)) abort_out = 0;
    if (!$value$plusargs("reset_ctu=%d", reset_ctu)) reset_ctu = -1;
    if (!$value$plusargs("reset_delay=%d", reset_delay)) reset_delay = 900;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    if (!$value$plusargs("trace_ctu=%d", trace_ctu)) trace_ctu = -1;
    if (!$value$plusargs("lists_only=%d", lists_only)) lists_only = 0;
    void'($urandom(seed));

    handle = $fopen("md_config.txt", "r");
    if (handle == 0) $fatal(1, "TEST FAILED: cannot open md_config.txt");
    code = $fscanf(handle, "%d %d %d %d %d %d\n", width, height, bits, budget, inter, ctus);
    if (code != 6 || ctus < 1 || ctus > MAX_CTUS || width > MAX_WIDTH || height > MAX_HEIGHT)
      $fatal(1, "TEST FAILED: unreadable configuration");
    for (int n = 0; n < ctus; n++) begin
      code = $fscanf(handle, "%d %d %d %d %d %d %d %d %d %d\n", ctu_col[n], ctu_row[n], ctu_qp[n], ctu_w[n], ctu_h[n],
                     ctu_rctu[n], ctu_passes[n], ctu_tend[n], ctu_beff[n], ctu_beats[n]);
      if (code != 10) $fatal(1, "TEST FAILED: unreadable line for CTU %0d in md_config.txt", n);
      ctu_first_beat[n] = (n == 0) ? 0 : ctu_first_beat[n-1] + ctu_beats[n-1];
    end
    $fclose(handle);
    $readmemh("md_planes.hex", samples, 0, width * height * 3 / 2 - 1);
    $readmemh("md_cand.hex", cand_words, 0, ctus * 85 - 1);
    $readmemh("md_words.hex", dec_words, 0, ctus * 64 - 1);

    handle = $fopen("md_beats.hex", "r");
    if (handle == 0) $fatal(1, "TEST FAILED: cannot open md_beats.hex");
    forever begin
      code = $fscanf(handle, "%h %h\n", ctrl, data);
      if (code != 2) break;
      beat_ctrl.push_back(7'(ctrl));
      beat_data.push_back(data);
    end
    $fclose(handle);
    if (beat_ctrl.size() != ctu_first_beat[ctus-1] + ctu_beats[ctus-1])
      $fatal(1, "TEST FAILED: %0d engine beats in md_beats.hex, expected %0d", beat_ctrl.size(),
             ctu_first_beat[ctus-1] + ctu_beats[ctus-1]);
    if (inter == 2) begin
      int count;
      longint fields[24];
      pred_model.load(ctus);
      handle = $fopen("md_lists.txt", "r");
      if (handle == 0) $fatal(1, "TEST FAILED: cannot open md_lists.txt");
      code = $fscanf(handle, "%d\n", count);
      if (code != 1) $fatal(1, "TEST FAILED: unreadable md_lists.txt");
      for (int line = 0; line < count; line++) begin
        for (int f = 0; f < 24; f++) begin
          code = $fscanf(handle, "%d", fields[f]);
          if (code != 1) $fatal(1, "TEST FAILED: unreadable line %0d of md_lists.txt", line + 2);
        end
        list_fields.push_back(fields);
        list_line[{32'(fields[0]), 32'(fields[1])}] = line;
      end
      $fclose(handle);
    end
    $display("tb_md: %0dx%0d at %0d bits, budget %0d, %s picture, %0d CTUs, %0d engine beats, seed %0d", width,
             height, bits, budget, inter ? "P" : "I", ctus, beat_ctrl.size(), seed);
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Descriptor of CTU n
  function automatic logic [`JV_DESC_W-1:0] descriptor(input int n);
    logic [`JV_DESC_W-1:0] desc;
    desc = '0;
    desc[`JV_DESC_ADDR] = 16'(n);
    desc[`JV_DESC_COL] = 6'(ctu_col[n]);
    desc[`JV_DESC_ROW] = 6'(ctu_row[n]);
    desc[`JV_DESC_QP] = 7'(ctu_qp[n]);
    desc[`JV_DESC_WIDTH] = 7'(ctu_w[n]);
    desc[`JV_DESC_HEIGHT] = 7'(ctu_h[n]);
    desc[`JV_DESC_PIC] = 8'd3;
    desc[`JV_DESC_FIRST] = (n == 0);
    desc[`JV_DESC_LAST] = (n == ctus - 1);
    desc[`JV_DESC_INTRA] = (inter != 2) || (pred_model.ctu_kind[n] == 2);
    desc[`JV_DESC_REFRESH] = (inter == 2) && (pred_model.ctu_kind[n] == 2);
    desc[`JV_DESC_ROW_FIRST] = (ctu_col[n] == 0);
    desc[`JV_DESC_ROW_LAST] = (n == ctus - 1) || (ctu_row[n+1] != ctu_row[n]);
    return desc;
  endfunction

  // Reset, then run
  int  gap_count;
  int  stall_count;
  int  read_block;
  int  read_issued;
  bit  reading;
  bit  releasing;
  logic [6:0] read_pipe_block[3];
  logic       read_pipe_valid[3];
  int  abort_count;
  int  resets_done;
  int  reset_count;
  bit  resetting;
  bit  aborting;
  bit  restart_pending;
  longint first_beat_cycle;
  longint last_beat_cycle;
  int  ctu_bubbles;
  bit  beats_started;

  initial begin
    boot_done = 1'b0;
    abort = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    dec_rd_en = 1'b0;
    dec_release = 1'b0;
    cycle = 0;
    errors = 0;
    next_ctu = 0;
    ctus_checked = 0;
    rctu_checked = 0;
    stats_seen = 0;
    beat_index = 0;
    aborts_done = 0;
    resets_done = 0;
    resetting = 0;
    current_ctu = -1;
    worst_margin = 1 << 30;
    worst_cycles = 0;
    bubbles = 0;
    motion_bubbles = 0;
    gap_count = 0;
    reading = 0;
    releasing = 0;
    aborting = 0;
    restart_pending = 0;
    beats_started = 0;
    for (int s = 0; s < 6; s++) src_owner[s] = -1;
    for (int s = 0; s < 3; s++) cand_owner[s] = -1;
    for (int s = 0; s < 3; s++) read_pipe_valid[s] = 0;
    pic_width = 12'(width);
    pic_height = 12'(height);
    pic_ten_bit = (bits == 10);
    pic_md_budget = 12'(budget);
    pic_inter = (inter != 0);
    pic_refresh = 1'b0;
    pic_refresh_column = 6'd0;
    repeat (5) @(posedge clk);
    #1;
    pic_width = 12'(width);
    pic_height = 12'(height);
    pic_ten_bit = (bits == 10);
    pic_md_budget = 12'(budget);
    pic_inter = (inter != 0);
    pic_refresh = (inter == 2) && (pred_model.refresh_first >= 0);
    pic_refresh_column = (inter == 2 && pred_model.refresh_first >= 0) ? 6'(pred_model.refresh_first) : 6'd0;
    boot_done = 1'b1;
  end

  always @(posedge clk) begin
    if (!resetting) reset_hold <= 1'b0;
    if (rst_n) begin
      cycle <= cycle + 1;

      // Descriptors, with random gaps
      if (in_valid && in_ready) begin
        accepted_queue.push_back(next_ctu);
        rctu_queue.push_back(next_ctu);
        stat_queue.push_back(next_ctu);
        current_ctu = next_ctu;
        accept_cycle = cycle;
        next_ctu++;
        in_valid <= 1'b0;
        gap_count <= (gap_max > 0) ? $urandom_range(gap_max) : 0;
        if (verbose) $display("tb_md: CTU %0d accepted at cycle %0d", current_ctu, cycle);
      end else if (!in_valid && !aborting && next_ctu < ctus) begin
        if (gap_count > 0) begin
          gap_count <= gap_count - 1;
        end else begin
          src_owner[next_ctu%6] = next_ctu;
          cand_owner[next_ctu%3] = next_ctu;
          in_desc <= descriptor(next_ctu);
          in_src_slot <= 3'(next_ctu % 6);
          in_cand_slot <= 2'(next_ctu % 3);
          in_valid <= 1'b1;
        end
      end

      // Output handshake, with random stalls
      if (out_valid && out_ready) begin
        int n;
        n = accepted_queue.pop_front();
        if (out_desc !== descriptor(n)) error($sformatf("CTU %0d: output descriptor %h, expected %h", n, out_desc,
                                                         descriptor(n)));
        if (out_src_slot !== 3'(n % 6)) error($sformatf("CTU %0d: output source slot %0d", n, out_src_slot));
        read_queue.push_back(n);
        read_slot_queue.push_back(int'(out_dec_slot));
      end
      out_ready <= !aborting && (out_stall == 0 || $urandom_range(99) >= out_stall);

      // Read the decision words of each finished CTU, then free its slot
      dec_rd_en <= 1'b0;
      dec_release <= 1'b0;
      if (read_pipe_valid[2]) begin
        int n;
        int b;
        n = read_queue[0];
        b = int'(read_pipe_block[2]);
        if (!lists_only && dec_rd_data !== dec_words[n*64+b])
          error($sformatf("CTU %0d block %0d: decision word %h, expected %h", n, b, dec_rd_data, dec_words[n*64+b]));
      end
      read_pipe_valid[2] = read_pipe_valid[1];
      read_pipe_block[2] = read_pipe_block[1];
      read_pipe_valid[1] = read_pipe_valid[0];
      read_pipe_block[1] = read_pipe_block[0];
      read_pipe_valid[0] = 0;
      if (!aborting && read_queue.size() > 0) begin
        if (!reading && !releasing) begin
          reading = 1;
          read_block = 0;
        end
        if (reading && read_block < 64) begin
          dec_rd_en <= 1'b1;
          dec_rd_slot <= 1'(read_slot_queue[0]);
          dec_rd_block <= 6'(read_block);
          read_pipe_valid[0] = 1;
          read_pipe_block[0] = 7'(read_block);
          read_block++;
        end else if (reading && !read_pipe_valid[1] && !read_pipe_valid[2]) begin
          reading = 0;
          releasing = 1;
          dec_release <= 1'b1;
        end else if (releasing) begin
          releasing = 0;
          ctus_checked++;
          if (verbose) $display("tb_md: CTU %0d decision words read at cycle %0d", read_queue[0], cycle);
          void'(read_queue.pop_front());
          void'(read_slot_queue.pop_front());
        end
      end

      if (trace_ctu >= 0 && current_ctu == trace_ctu && cycle - accept_cycle < 100)
        $display("tb_md: %0d tu %0d/%0d tudata %h ref %0d/%0d issue %0d half %0d fifo %0d infl %0d xfm %0d/%0d evals_empty %0d seq_push %0d",
                 cycle - accept_cycle, dut.tu_valid, dut.tu_ready, dut.tu_data, dut.ref_valid, dut.ref_ready,
                 dut.u_pred.issue, dut.u_pred.half_reg, dut.u_pred.fifo_count, dut.u_pred.inflight_reg,
                 dut.xfm_in_valid, dut.xfm_in_ready, dut.eval_empty, dut.eval_push);
      if (verbose > 2 && dut.state_reg == 3'd2 && (cycle - accept_cycle) % 500 == 499)
        $display("tb_md: CTU %0d at %0d: seq active %0d pass %0d index %0d t %0d issued %0d done %0d ranked %0d tu %0d/%0d ref %0d/%0d evals_empty %0d blocks %0d groups %0d lines %h",
                 current_ctu, cycle - accept_cycle, dut.u_seq.active_reg, dut.u_seq.pass, dut.u_seq.index_reg,
                 dut.u_seq.time_reg, dut.evals_issued, dut.evals_done, dut.post_count, dut.tu_valid, dut.tu_ready,
                 dut.ref_valid, dut.ref_ready, dut.eval_empty, dut.blocks_reg, dut.groups_loaded, dut.lines_loaded);
      if (verbose > 1 && dut.est_valid) $display("tb_md: est at %0d", cycle - accept_cycle);
      if (verbose > 1 && dut.run_end) $display("tb_md: run end at %0d", cycle - accept_cycle);
      if (verbose > 1 && dut.commit) $display("tb_md: commit at %0d", cycle - accept_cycle);

      // Estimated rate and pass counts
      if (rctu_valid) begin
        int n;
        n = rctu_queue.pop_front();
        if (!lists_only && int'(rctu_value) != ctu_rctu[n]) error($sformatf("CTU %0d: R_ctu %0d, expected %0d", n, rctu_value,
                                                             ctu_rctu[n]));
        if (!lists_only && int'(md_passes) != ctu_passes[n])
          error($sformatf("CTU %0d: pass counts %0d/%0d/%0d, expected %0d/%0d/%0d", n, md_passes[9:0],
                          md_passes[19:10], md_passes[29:20], ctu_passes[n] & 1023, (ctu_passes[n] >> 10) & 1023,
                          (ctu_passes[n] >> 20) & 1023));
        rctu_checked++;
      end

      // Busy cycles against t + T_close + 64
      if (stat_valid) begin
        int n;
        int bound;
        n = stat_queue.pop_front();
        bound = ctu_tend[n] + T_CLOSE + DRAIN;
        $display("tb_md: CTU %0d busy %0d cycles, t_end %0d, bound t_end + T_close + 64 = %0d, margin %0d, B_eff %0d",
                 n, stat_cycles, ctu_tend[n], bound, bound - int'(stat_cycles), ctu_beff[n]);
        if (!lists_only && int'(stat_cycles) > bound) error($sformatf("CTU %0d busy %0d cycles, above %0d", n, stat_cycles, bound));
        if (bound - int'(stat_cycles) < worst_margin) worst_margin = bound - int'(stat_cycles);
        if (int'(stat_cycles) > worst_cycles) worst_cycles = int'(stat_cycles);
        stats_seen++;
      end

      // Engine A input against the model's residual beats
      if (dut.xfm_in_valid && dut.xfm_in_ready && !abort) begin
        logic [6:0] seen;
        seen = {dut.xfm_in_user[2], dut.xfm_in_user[1], dut.xfm_in_user[0], dut.xfm_in_last, dut.xfm_in_dst,
                dut.xfm_in_size};
        if (beat_index >= beat_ctrl.size() && !lists_only) begin
          error("engine beat beyond the expected ones");
        end else begin
          if (!lists_only && (seen !== beat_ctrl[beat_index] || dut.xfm_in_data !== beat_data[beat_index])) begin
            error($sformatf("engine beat %0d (CTU %0d, beat %0d of it): control %h data %h, expected %h %h",
                            beat_index, current_ctu, beat_index - ctu_first_beat[current_ctu], seen,
                            dut.xfm_in_data, beat_ctrl[beat_index], beat_data[beat_index]));
          end
        end
        if (!beats_started) first_beat_cycle = cycle;
        beats_started = 1;
        last_beat_cycle = cycle;
        beat_index++;
        if (!lists_only && current_ctu >= 0 && beat_index == ctu_first_beat[current_ctu] + ctu_beats[current_ctu]) begin
          if (verbose || ctu_bubbles > 0)
            $display("tb_md: CTU %0d engine beats from cycle %0d to %0d, %0d idle ready cycles", current_ctu,
                     first_beat_cycle - accept_cycle, last_beat_cycle - accept_cycle, ctu_bubbles);
          // Inter evaluations wait for the prediction service, which the time counter does not model, so only
          // CTUs without motion must keep the engine fed; the busy bound holds for every CTU
          if (inter == 2 && pred_model.ctu_kind[current_ctu] != 2) motion_bubbles += ctu_bubbles;
          else bubbles += ctu_bubbles;
          ctu_bubbles = 0;
          beats_started = 0;
        end
      end else if (beats_started && dut.xfm_in_ready && !abort) begin
        ctu_bubbles++;
        if (verbose > 2)
          $display("tb_md: idle row cycle %0d: tugen active %0d loaded %0d inter %0d copies %0d of %0d evals %0d samples %0d unsent %0d fill %0d pred_valid %0d seq pass %0d index %0d ranked %0d",
                   cycle - accept_cycle, dut.u_tugen.active_reg, dut.u_tugen.loaded, dut.u_tugen.inter,
                   dut.copies_filled, dut.u_tugen.inter_count_reg, dut.eval_count, dut.u_fill.count_reg,
                   dut.u_fill.unsent_reg, dut.u_fill.active_reg, pred_valid, dut.u_seq.pass,
                   dut.u_seq.index_reg, dut.post_count);
      end

      // Abort once, in the middle of a CTU, and start the picture again
      if (abort_ctu >= 0 && aborts_done == 0 && current_ctu == abort_ctu && !aborting
          && (abort_out ? (out_valid && !out_ready) : (cycle == accept_cycle + abort_delay))) begin
        $display("tb_md: abort at cycle %0d, %0d cycles into CTU %0d%s", cycle, cycle - accept_cycle, current_ctu,
                 out_valid ? ", while it waits at the output" : "");
        aborting = 1;
        abort <= 1'b1;
        in_valid <= 1'b0;
        abort_count = 0;
      end else if (aborting) begin
        abort_count++;
        if (idle && abort_count > 2) begin
          $display("tb_md: idle after %0d cycles of abort", abort_count);
          abort <= 1'b0;
          aborting = 0;
          aborts_done++;
          restart();
        end
      end

      // Reset once, in the middle of a CTU, and start the picture again
      if (reset_ctu >= 0 && resets_done == 0 && current_ctu == reset_ctu && !aborting
          && cycle == accept_cycle + reset_delay) begin
        $display("tb_md: reset at cycle %0d, %0d cycles into CTU %0d", cycle, reset_delay, current_ctu);
        resetting = 1;
        reset_count = 0;
        reset_hold <= 1'b1;
        in_valid <= 1'b0;
        out_ready <= 1'b0;
        dec_rd_en <= 1'b0;
        dec_release <= 1'b0;
        resets_done++;
      end

      if (ctus_checked == ctus && rctu_checked == ctus && !aborting) finish();
    end else if (resetting) begin
      // Restart the picture in the first reset cycle. The service model still takes a request in the cycle in
      // which the reset is raised, and looks it up under the CTU of that cycle.
      if (reset_count == 0) restart();

      // Outputs stay low while the stage is in reset, from the second reset cycle on
      cycle <= cycle + 1;
      reset_count++;
      if (reset_count > 1 && (in_ready || out_valid || rctu_valid || stat_valid || cand_release || rd_en || nb_en
                              || cand_rd_en || dut.xfm_in_valid || fmv_rd_en || pred_req_valid || pred_rd_en
                              || pred_release))
        error("an output is high while the stage is in reset");
      if (reset_count == 6) begin
        reset_hold <= 1'b0;
        resetting = 0;
        $display("tb_md: reset released at cycle %0d", cycle);
      end
      if (errors > 200) finish();
    end
  end

  // Merge and AMVP candidates of each CU against the model
  function automatic logic [31:0] vector(input int mvx, input int mvy);
    return {16'(mvy), 16'(mvx)};
  endfunction

  always @(posedge clk) begin
    if (rst_n && !abort && dut.mvp_valid) begin
      longint key;
      int line;
      longint f[24];
      key = {32'(current_ctu), 32'(dut.mvp_pu)};
      if (inter != 2 || !list_line.exists(key)) begin
        error($sformatf("CTU %0d: candidates of PU %0d, which the model does not list", current_ctu, dut.mvp_pu));
      end else begin
        line = list_line[key];
        f = list_fields[line];
        for (int m = 0; m < 3; m++) begin
          if (dut.mvp_merge_exists[m] !== 1'(f[2+3*m])
              || (f[2+3*m] != 0 && dut.mvp_merge_mv[32*m+:32] !== vector(f[3+3*m], f[4+3*m])))
            error($sformatf("CTU %0d PU %0d: merge candidate %0d exists %0d vector (%0d, %0d), expected %0d (%0d, %0d)",
                            current_ctu, dut.mvp_pu, m, dut.mvp_merge_exists[m],
                            shortint'(dut.mvp_merge_mv[32*m+:16]), shortint'(dut.mvp_merge_mv[32*m+16+:16]),
                            f[2+3*m], f[3+3*m], f[4+3*m]));
        end
        if (dut.mvp_amvp_valid !== 1'(f[11])
            || (f[11] != 0 && (dut.mvp_amvp_mv !== vector(f[12], f[13]) || int'(dut.mvp_amvp_satd) != f[14]
                               || int'(dut.mvp_idx) != f[15] || int'(dut.mvp_amvp_header) != f[16])))
          error($sformatf("CTU %0d PU %0d: AMVP %0d (%0d, %0d) SATD %0d predictor %0d R_hdr %0d, expected %0d (%0d, %0d) %0d %0d %0d",
                          current_ctu, dut.mvp_pu, dut.mvp_amvp_valid, shortint'(dut.mvp_amvp_mv[15:0]),
                          shortint'(dut.mvp_amvp_mv[31:16]), dut.mvp_amvp_satd, dut.mvp_idx, dut.mvp_amvp_header,
                          f[11], f[12], f[13], f[14], f[15], f[16]));
        if (!list_seen.exists(key)) lists_checked++;
        list_seen[key] = 1;
      end
    end
  end

  // J_satd and J_skip of each CU's merge candidates and J_satd of its AMVP candidate against the model
  int costs_checked;

  always @(posedge clk) begin
    if (rst_n && !abort && dut.score_valid) begin
      longint key;
      longint f[24];
      key = {32'(current_ctu), 32'(dut.score_pu)};
      if (inter != 2 || !list_line.exists(key)) begin
        error($sformatf("CTU %0d: scores of PU %0d, which the model does not list", current_ctu, dut.score_pu));
      end else begin
        f = list_fields[list_line[key]];
        for (int m = 0; m < 3; m++) begin
          if (f[2+3*m] != 0 && (longint'(dut.score_merge_cost[29*m+:29]) != f[17+m]
                                || longint'(dut.score_skip_cost[40*m+:40]) != f[20+m]))
            error($sformatf("CTU %0d PU %0d: merge candidate %0d J_satd %0d J_skip %0d, expected %0d %0d", current_ctu,
                            dut.score_pu, m, dut.score_merge_cost[29*m+:29], dut.score_skip_cost[40*m+:40],
                            f[17+m], f[20+m]));
        end
        if (dut.score_merge_exists !== {1'(f[8]), 1'(f[5]), 1'(f[2])})
          error($sformatf("CTU %0d PU %0d: scored merge candidates %b", current_ctu, dut.score_pu,
                          dut.score_merge_exists));
        if (f[11] != 0 && longint'(dut.score_amvp_cost) != f[23])
          error($sformatf("CTU %0d PU %0d: AMVP J_satd %0d, expected %0d", current_ctu, dut.score_pu,
                          dut.score_amvp_cost, f[23]));
        costs_checked++;
      end
    end
  end

  // Cycle limit: every CTU within its stage time, plus slack
  jv_watchdog #(
      .NAME ("md_watchdog"),
      .LIMIT(400_000)
  ) watchdog (
      .clk     (clk),
      .progress(dut.xfm_in_valid || out_valid || dec_rd_en)
  );

  // Start the picture again after an abort or a reset
  task automatic restart();
    next_ctu = 0;
    current_ctu = -1;
    beat_index = 0;
    beats_started = 0;
    ctu_bubbles = 0;
    ctus_checked = 0;
    rctu_checked = 0;
    accepted_queue.delete();
    rctu_queue.delete();
    stat_queue.delete();
    read_queue.delete();
    read_slot_queue.delete();
    reading = 0;
    releasing = 0;
    for (int s = 0; s < 3; s++) read_pipe_valid[s] = 0;
  endtask

  task automatic finish();
    errors += pred_model.errors;
    if (inter == 2 && lists_checked != list_fields.size())
      error($sformatf("candidates of %0d of %0d CUs checked", lists_checked, list_fields.size()));
    if (inter == 2 && costs_checked < list_fields.size())
      error($sformatf("scores of %0d of %0d CUs checked", costs_checked, list_fields.size()));
    if (lists_only) $display("tb_md: decisions, rates and engine beats not compared in this run");
    if (inter == 2)
      $display("tb_md: candidates of %0d CUs and scores of %0d checked", lists_checked, costs_checked);
    if (inter == 2)
      $display("tb_md: %0d score and %0d sample requests, %0d unknown, worst score latency %0d cycles, %0d motion reads",
               pred_model.score_requests, pred_model.sample_requests, pred_model.unknown_requests,
               pred_model.worst_latency, pred_model.fmv_reads);
    if (inter == 2 && !lists_only)
      $display("tb_md: engine A idle for %0d row cycles of CTUs with motion, while their beats waited for predictions",
               motion_bubbles);
    if (!lists_only && bubbles > 0) error($sformatf("engine A missed %0d row cycles while a CTU had beats to send", bubbles));
    if (ctus_checked != ctus) error($sformatf("%0d of %0d CTUs checked", ctus_checked, ctus));
    if (abort_ctu >= 0 && aborts_done == 0) error("the abort was never applied");
    if (reset_ctu >= 0 && resets_done == 0) error("the reset was never applied");
    $display("tb_md: %0d CTUs checked, %0d engine beats, worst busy %0d cycles, smallest margin to t_end + 160 %0d",
             ctus_checked, beat_index, worst_cycles, worst_margin);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

endmodule
