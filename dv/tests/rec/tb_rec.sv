// RECON testbench

module tb_rec;

  localparam int RESET_CYCLES = 8;
  localparam int ERROR_LIMIT = 20;
  localparam int PROGRESS_LIMIT = 40000;
  localparam int LEVEL_WORDS = 4096 + 1024 + 1024;

  logic clk;
  logic rst_n;
  logic abort;

  // DUT ports
  logic                 idle;
  logic [11:0]          pic_width;
  logic [11:0]          pic_height;
  logic                 pic_ten_bit;
  logic                 pic_constrained_intra;
  logic                 pic_inter;
  logic [6:0]           pic_qp;
  logic                 in_valid;
  logic                 in_ready;
  logic [63:0]          in_desc;
  logic [2:0]           in_src_slot;
  logic                 in_dec_slot;
  logic                 src_rd_en;
  logic [2:0]           src_rd_slot;
  logic [1:0]           src_rd_plane;
  logic [2:0]           src_rd_block_x;
  logic [2:0]           src_rd_block_y;
  logic [639:0]         src_rd_data;
  logic                 src_release;
  logic                 win_req;
  logic [5:0]           win_req_col;
  logic [5:0]           win_req_row;
  logic                 win_grant;
  logic                 win_free;
  logic                 win_rd_en;
  logic                 win_rd_plane;
  logic [7:0]           win_rd_col;
  logic [6:0]           win_rd_word;
  logic [3839:0]        win_rd_data;
  logic [2:0]           win_phase;
  logic                 dec_rd_en;
  logic                 dec_rd_slot;
  logic [5:0]           dec_rd_block;
  logic [63:0]          dec_rd_data;
  logic                 dec_release;
  logic                 ro_ready;
  logic                 ro_slot;
  logic                 ro_wr_en;
  logic [1:0]           ro_wr_plane;
  logic [5:0]           ro_wr_y;
  logic [1:0]           ro_wr_x16;
  logic [15:0]          ro_wr_mask;
  logic [159:0]         ro_wr_data;
  logic                 ro_side_en;
  logic [1:0]           ro_side_beat;
  logic [255:0]         ro_side_data;
  logic                 ro_commit;
  logic [63:0]          ro_desc;
  logic                 se_valid;
  logic                 se_ready;
  logic [127:0]         se_data;
  logic [3:0]           se_type;
  logic                 se_last;
  logic                 stat_valid;
  logic [15:0]          stat_cycles;

  jv_rec dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .aborting             (abort),
      .idle                 (idle),
      .pic_width            (pic_width),
      .pic_height           (pic_height),
      .pic_ten_bit          (pic_ten_bit),
      .pic_constrained_intra(pic_constrained_intra),
      .pic_inter            (pic_inter),
      .pic_qp               (pic_qp),
      .in_valid             (in_valid),
      .in_ready             (in_ready),
      .in_desc              (in_desc),
      .in_src_slot          (in_src_slot),
      .in_dec_slot          (in_dec_slot),
      .src_rd_en            (src_rd_en),
      .src_rd_slot          (src_rd_slot),
      .src_rd_plane         (src_rd_plane),
      .src_rd_block_x       (src_rd_block_x),
      .src_rd_block_y       (src_rd_block_y),
      .src_rd_data          (src_rd_data),
      .src_release          (src_release),
      .win_req              (win_req),
      .win_req_col          (win_req_col),
      .win_req_row          (win_req_row),
      .win_grant            (win_grant),
      .win_free             (win_free),
      .win_rd_en            (win_rd_en),
      .win_rd_plane         (win_rd_plane),
      .win_rd_col           (win_rd_col),
      .win_rd_word          (win_rd_word),
      .win_rd_data          (win_rd_data),
      .win_phase            (win_phase),
      .dec_rd_en            (dec_rd_en),
      .dec_rd_slot          (dec_rd_slot),
      .dec_rd_block         (dec_rd_block),
      .dec_rd_data          (dec_rd_data),
      .dec_release          (dec_release),
      .ro_ready             (ro_ready),
      .ro_slot              (ro_slot),
      .ro_wr_en             (ro_wr_en),
      .ro_wr_plane          (ro_wr_plane),
      .ro_wr_y              (ro_wr_y),
      .ro_wr_x16            (ro_wr_x16),
      .ro_wr_mask           (ro_wr_mask),
      .ro_wr_data           (ro_wr_data),
      .ro_side_en           (ro_side_en),
      .ro_side_beat         (ro_side_beat),
      .ro_side_data         (ro_side_data),
      .ro_commit            (ro_commit),
      .ro_desc              (ro_desc),
      .se_valid             (se_valid),
      .se_ready             (se_ready),
      .se_data              (se_data),
      .se_type              (se_type),
      .se_last              (se_last),
      .stat_valid           (stat_valid),
      .stat_cycles          (stat_cycles)
  );

  // Interface between the core and the syntax side, observed
  wire         lv_wr_en = dut.lv_wr_en;
  wire         lv_wr_bank = dut.lv_wr_bank;
  wire [1:0]   lv_wr_comp = dut.lv_wr_comp;
  wire [3:0]   lv_wr_x4 = dut.lv_wr_x4;
  wire [3:0]   lv_wr_y4 = dut.lv_wr_y4;
  wire [255:0] lv_wr_data = dut.lv_wr_data;
  wire         cu_valid = dut.cu_valid;
  wire         cu_ready = dut.cu_ready;
  wire         cu_bank = dut.cu_bank;
  wire [2:0]   cu_x8 = dut.cu_x8;
  wire [2:0]   cu_y8 = dut.cu_y8;
  wire [2:0]   cu_log2 = dut.cu_log2;
  wire [2:0]   cu_pred = dut.cu_pred;
  wire         cu_tu_split = dut.cu_tu_split;
  wire [23:0]  cu_modes = dut.cu_modes;
  wire [15:0]  cu_cbf_y = dut.cu_cbf_y;
  wire [15:0]  cu_cbf_cb = dut.cu_cbf_cb;
  wire [15:0]  cu_cbf_cr = dut.cu_cbf_cr;
  wire [15:0]  cu_mv_x = dut.cu_mv_x;
  wire [15:0]  cu_mv_y = dut.cu_mv_y;
  wire         ctu_start_valid = dut.ctu_start_valid;
  wire         ctu_start_ready = dut.ctu_start_ready;
  wire [63:0]  ctu_desc = dut.ctu_desc;
  wire         ctu_end_valid = dut.ctu_end_valid;
  wire         ctu_end_ready = dut.ctu_end_ready;

  bind jv_x4 jv_x4_chk #(
      .USER_W(3)
  ) x4_checker (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (s_valid),
      .s_pred       (s_pred),
      .s_ten_bit    (s_ten_bit),
      .s_no_residual(s_no_residual),
      .s_user       (s_user),
      .m_valid      (m_valid),
      .m_level      (m_level),
      .m_recon      (m_recon),
      .m_rate       (m_rate),
      .m_dist       (m_dist),
      .m_nonzero    (m_nonzero),
      .m_user       (m_user)
  );

  bind jv_quant jv_quant_chk #(
      .USER_W(3)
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

  jv_busy_chk busy_checker (
      .clk        (clk),
      .rst_n      (rst_n),
      .stat_valid (stat_valid),
      .stat_cycles(stat_cycles)
  );

  // Vectors
  int width;
  int height;
  int bitdepth;
  int constrained;
  int inter;
  logic [6:0] slice_qp;
  logic [127:0] expect_side[];
  int cols;
  int rows;
  int ctus;
  logic [6:0]  ctu_qp[$];
  logic [9:0]  source[3][];
  logic [9:0]  expect_recon[3][];
  logic [9:0]  reference[3][];
  logic [63:0] words[];
  logic [15:0] expect_level[];
  typedef struct packed {
    logic [2:0]  x8;
    logic [2:0]  y8;
    logic [2:0]  log2;
    logic [2:0]  pred;
    logic        split;
    logic [23:0] modes;
    logic [15:0] cbf_y;
    logic [15:0] cbf_cb;
    logic [15:0] cbf_cr;
    logic [15:0] mv_x;
    logic [15:0] mv_y;
  } cu_event_t;
  cu_event_t expect_cu[$][$];

  // Options
  int seed;
  int se_stall;
  int se_hold_at;
  int se_hold;
  int ro_hold;
  int gap;
  int abort_at;
  int abort_short;
  int reset_at;
  int limit;
  int max4x4;
  int max8x8;
  int schedule;
  int syntax;
  int grant_delay;

  // State
  longint cycle;

  function automatic int plane_width(int plane);
    return plane == 0 ? width : width / 2;
  endfunction

  function automatic int plane_height(int plane);
    return plane == 0 ? height : height / 2;
  endfunction

  string name_list[2] = '{"rec_src.hex", "rec_recon.hex"};

  // Load the vectors of gen.py
  task automatic load_vectors();
    int handle;
    int count;
    int value;
    int fields[11];
    string name;
    handle = $fopen("rec_params.txt", "r");
    if (handle == 0) $fatal(1, "TEST FAILED: cannot open rec_params.txt");
    if ($fscanf(handle, "%d %d %d %d %d %d %h %d\n", width, height, bitdepth, constrained, cols, rows, slice_qp,
                inter) != 8)
      $fatal(1, "TEST FAILED: unreadable rec_params.txt");
    ctus = cols * rows;
    for (int n = 0; n < ctus; n++) begin
      if ($fscanf(handle, "%h\n", value) != 1) $fatal(1, "TEST FAILED: missing QP of CTU %0d", n);
      ctu_qp.push_back(value[6:0]);
    end
    $fclose(handle);

    foreach (name_list[file]) begin
      name = name_list[file];
      handle = $fopen(name, "r");
      if (handle == 0) $fatal(1, "TEST FAILED: cannot open %s", name);
      for (int plane = 0; plane < 3; plane++) begin
        count = plane_width(plane) * plane_height(plane);
        if (file == 0) source[plane] = new[count];
        else expect_recon[plane] = new[count];
        for (int i = 0; i < count; i++) begin
          if ($fscanf(handle, "%h\n", value) != 1) $fatal(1, "TEST FAILED: short file %s", name);
          if (file == 0) source[plane][i] = value[9:0];
          else expect_recon[plane][i] = value[9:0];
        end
      end
      $fclose(handle);
    end

    if (inter != 0) begin
      handle = $fopen("rec_ref.hex", "r");
      if (handle == 0) $fatal(1, "TEST FAILED: cannot open rec_ref.hex");
      for (int plane = 0; plane < 3; plane++) begin
        count = plane_width(plane) * plane_height(plane);
        reference[plane] = new[count];
        for (int i = 0; i < count; i++) begin
          if ($fscanf(handle, "%h\n", value) != 1) $fatal(1, "TEST FAILED: short rec_ref.hex");
          reference[plane][i] = value[9:0];
        end
      end
      $fclose(handle);
    end

    words = new[ctus * 64];
    handle = $fopen("rec_dec.hex", "r");
    if (handle == 0) $fatal(1, "TEST FAILED: cannot open rec_dec.hex");
    for (int i = 0; i < ctus * 64; i++) begin
      if ($fscanf(handle, "%h\n", words[i]) != 1) $fatal(1, "TEST FAILED: short rec_dec.hex");
    end
    $fclose(handle);

    expect_level = new[ctus * LEVEL_WORDS];
    handle = $fopen("rec_levels.hex", "r");
    if (handle == 0) $fatal(1, "TEST FAILED: cannot open rec_levels.hex");
    for (int i = 0; i < ctus * LEVEL_WORDS; i++) begin
      if ($fscanf(handle, "%h\n", expect_level[i]) != 1) $fatal(1, "TEST FAILED: short rec_levels.hex");
    end
    $fclose(handle);

    handle = $fopen("rec_records.hex", "r");
    if (handle == 0) $fatal(1, "TEST FAILED: cannot open rec_records.hex");
    begin
      logic [3:0] kind;
      logic last;
      logic [127:0] data;
      while ($fscanf(handle, "%h %h %h\n", kind, last, data) == 3) begin
        expect_type.push_back(kind);
        expect_last.push_back(last);
        expect_data.push_back(data);
      end
    end
    if (!$feof(handle)) $fatal(1, "TEST FAILED: unreadable line in rec_records.hex");
    $fclose(handle);

    expect_side = new[ctus * 8];
    handle = $fopen("rec_side.hex", "r");
    if (handle == 0) $fatal(1, "TEST FAILED: cannot open rec_side.hex");
    for (int i = 0; i < ctus * 8; i++) begin
      logic [127:0] part;
      if ($fscanf(handle, "%h\n", part) != 1) $fatal(1, "TEST FAILED: short rec_side.hex");
      expect_side[i] = part;
    end
    $fclose(handle);

    handle = $fopen("rec_cus.hex", "r");
    if (handle == 0) $fatal(1, "TEST FAILED: cannot open rec_cus.hex");
    for (int n = 0; n < ctus; n++) begin
      cu_event_t list[$];
      if ($fscanf(handle, "%h\n", count) != 1) $fatal(1, "TEST FAILED: short rec_cus.hex");
      for (int i = 0; i < count; i++) begin
        cu_event_t event_value;
        if ($fscanf(handle, "%h %h %h %h %h %h %h %h %h %h %h\n", fields[0], fields[1], fields[2], fields[3],
                    fields[4], fields[5], fields[6], fields[7], fields[8], fields[9], fields[10]) != 11)
          $fatal(1, "TEST FAILED: unreadable CU line in rec_cus.hex");
        event_value = '{fields[0], fields[1], fields[2], fields[3], fields[4], fields[5], fields[6], fields[7],
                        fields[8], fields[9], fields[10]};
        list.push_back(event_value);
      end
      expect_cu.push_back(list);
    end
    $fclose(handle);
  endtask

  function automatic logic [63:0] descriptor(int n);
    logic [63:0] desc;
    int cx = n % cols;
    int cy = n / cols;
    int w = (width - 64 * cx) < 64 ? width - 64 * cx : 64;
    int h = (height - 64 * cy) < 64 ? height - 64 * cy : 64;
    desc = '0;
    desc[15:0] = n[15:0];
    desc[21:16] = cx[5:0];
    desc[27:22] = cy[5:0];
    desc[34:28] = ctu_qp[n];
    desc[41:35] = w[6:0];
    desc[48:42] = h[6:0];
    desc[57] = (n == 0);
    desc[58] = (n == ctus - 1);
    desc[59] = 1'b1;
    desc[61] = (cx == 0);
    desc[62] = (cx == cols - 1);
    return desc;
  endfunction

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Cycle count and the model clear that starts or restarts the picture
  logic clear_models;
  logic clear_errors;

  always @(posedge clk) cycle <= cycle + 1;

  // Source, decision and CTU stream models
  int dec_owner[2];
  int dec_free_ptr;
  int src_owner[6];
  int src_free_ptr;
  int offered;
  int offer_wait;
  int port_errors;
  logic [63:0]  dec_pipe[2];
  logic [639:0] src_pipe[2];

  always @(posedge clk) begin
    logic [63:0]  word;
    logic [639:0] block;
    int n;
    int px;
    int py;

    // Answer reads before an abort frees the slots, because the core can still read in the abort's first cycle

    // Decision words, two cycles of latency
    word = 'x;
    if (dec_rd_en && rst_n) begin
      if (dec_owner[dec_rd_slot] < 0) begin
        port_errors++;
        $display("ERROR cycle %0d: decision read of free slot %0d", cycle, dec_rd_slot);
      end else begin
        word = words[dec_owner[dec_rd_slot]*64+dec_rd_block];
      end
    end
    dec_pipe[0] <= word;
    dec_pipe[1] <= dec_pipe[0];

    // Source blocks, two cycles of latency, picture edges repeated
    block = 'x;
    if (src_rd_en && rst_n) begin
      n = src_owner[src_rd_slot];
      if (n < 0 || src_rd_plane > 2) begin
        port_errors++;
        $display("ERROR cycle %0d: source read of slot %0d plane %0d", cycle, src_rd_slot, src_rd_plane);
      end else begin
        for (int y = 0; y < 8; y++) begin
          for (int x = 0; x < 8; x++) begin
            px = (n % cols) * (src_rd_plane == 0 ? 64 : 32) + 8 * src_rd_block_x + x;
            py = (n / cols) * (src_rd_plane == 0 ? 64 : 32) + 8 * src_rd_block_y + y;
            if (px >= plane_width(src_rd_plane)) px = plane_width(src_rd_plane) - 1;
            if (py >= plane_height(src_rd_plane)) py = plane_height(src_rd_plane) - 1;
            block[10*(8*y+x)+:10] = source[src_rd_plane][py*plane_width(src_rd_plane)+px];
          end
        end
      end
    end
    src_pipe[0] <= block;
    src_pipe[1] <= src_pipe[0];

    if (clear_models || !rst_n || abort) begin
      for (int s = 0; s < 2; s++) dec_owner[s] = -1;
      for (int s = 0; s < 6; s++) src_owner[s] = -1;
      dec_free_ptr = 0;
      src_free_ptr = 0;
      offered = 0;
      offer_wait = 0;
      in_valid <= 1'b0;
      if (clear_errors) port_errors = 0;

      // Offer the first CTU again in the cycle in which a short abort ends
      if (abort_short != 0 && abort && idle && rst_n) begin
        dec_owner[0] = 0;
        src_owner[0] = 0;
        in_valid <= 1'b1;
        in_desc <= descriptor(0);
        in_src_slot <= 3'd0;
        in_dec_slot <= 1'b0;
      end
    end else begin
      // Offer the next CTU once its slots are free
      if (in_valid && in_ready) begin
        in_valid <= 1'b0;
        offered++;
        offer_wait = gap > 0 ? $urandom_range(gap, 0) : 0;
      end else if (!in_valid && offered < ctus) begin
        if (offer_wait > 0) begin
          offer_wait--;
        end else if (dec_owner[offered%2] < 0 && src_owner[offered%6] < 0) begin
          dec_owner[offered%2] = offered;
          src_owner[offered%6] = offered;
          in_valid <= 1'b1;
          in_desc <= descriptor(offered);
          in_src_slot <= 3'(offered % 6);
          in_dec_slot <= 1'(offered % 2);
        end
      end

      // Release slots in ring order
      if (dec_release) begin
        if (dec_owner[dec_free_ptr] < 0) begin
          port_errors++;
          $display("ERROR cycle %0d: decision release of a free slot", cycle);
        end
        dec_owner[dec_free_ptr] = -1;
        dec_free_ptr = 1 - dec_free_ptr;
      end
      if (src_release) begin
        if (src_owner[src_free_ptr] < 0) begin
          port_errors++;
          $display("ERROR cycle %0d: source release of a free slot", cycle);
        end
        src_owner[src_free_ptr] = -1;
        src_free_ptr = (src_free_ptr + 1) % 6;
      end
    end

  end

  assign dec_rd_data = dec_pipe[1];
  assign src_rd_data = src_pipe[1];

  // Window port 3: CTU handshake with a random grant delay, and row-pair reads of the padded reference
  int  win_errors;
  int  win_reads;
  int  win_held;
  int  win_pending;
  int  win_wait;
  int  win_next;
  logic          win_pipe_valid;
  logic [3839:0] win_pipe_data;

  always @(posedge clk) begin
    if (!rst_n) win_phase <= 3'd0;
    else win_phase <= win_phase + 3'd1;
  end

  function automatic logic [9:0] reference_sample(int plane, int x, int y);
    int w = plane_width(plane);
    int h = plane_height(plane);
    if (x < 0) x = 0;
    if (x >= w) x = w - 1;
    if (y < 0) y = 0;
    if (y >= h) y = h - 1;
    return reference[plane][y*w+x];
  endfunction

  always @(posedge clk) begin
    logic [3839:0] data;
    int n;
    int column;
    data = 'x;
    if (clear_models || !rst_n || abort) begin
      win_grant <= 1'b0;
      win_held = -1;
      win_pending = -1;
      win_next = 0;
      if (clear_models) win_reads = 0;
      if (clear_errors) win_errors = 0;
    end else begin
      win_grant <= 1'b0;

      // Take a request, which must name the next CTU in raster order, and grant it after a delay
      if (win_req && win_pending < 0 && win_held < 0) begin
        n = int'(win_req_row) * cols + int'(win_req_col);
        if (inter == 0 || n != win_next) begin
          win_errors++;
          $display("ERROR cycle %0d: window request for CTU %0d, expected %0s", cycle, n,
                   inter == 0 ? "none in an I picture" : $sformatf("CTU %0d", win_next));
        end
        win_pending = n;
        win_wait = grant_delay > 0 ? $urandom_range(grant_delay, 0) : 0;
      end
      if (win_pending >= 0) begin
        if (!win_req) begin
          win_errors++;
          $display("ERROR cycle %0d: window request of CTU %0d dropped before its grant", cycle, win_pending);
        end
        if (win_wait == 0) begin
          win_grant <= 1'b1;
          win_held = win_pending;
          win_pending = -1;
          win_next++;
        end else begin
          win_wait--;
        end
      end
      if (win_free) begin
        if (win_held < 0) begin
          win_errors++;
          $display("ERROR cycle %0d: window freed while not held", cycle);
        end
        win_held = -1;
      end

      // Answer a read and check its column range, word range and bank phase
      if (win_rd_en) begin
        n = win_held;
        column = $signed(win_rd_col);
        win_reads++;
        if (n < 0) begin
          win_errors++;
          $display("ERROR cycle %0d: window read without a grant", cycle);
        end else begin
          if (column < n % cols - 2 || column > n % cols + 2) begin
            win_errors++;
            $display("ERROR cycle %0d: window read of column %0d for CTU %0d", cycle, column, n);
          end
          if (((int'(win_rd_word) - int'(win_phase)) & 7) != 1) begin
            win_errors++;
            $display("ERROR cycle %0d: window word %0d read at phase %0d", cycle, win_rd_word, win_phase);
          end
          if (win_rd_word > (win_rd_plane ? 40 : 82)) begin
            win_errors++;
            $display("ERROR cycle %0d: window word %0d of plane %0d out of range", cycle, win_rd_word, win_rd_plane);
          end
          for (int half = 0; half < 2; half++) begin
            automatic int row = 2 * int'(win_rd_word) + half;
            for (int j = 0; j < 192; j++) begin
              if (!win_rd_plane)
                data[1920*half+10*j+:10] = reference_sample(0, 64 * (column - 1) + j, 64 * (n / cols) - 51 + row);
              else
                data[1920*half+10*j+:10] = reference_sample(1 + j % 2, 32 * (column - 1) + j / 2,
                                                            32 * (n / cols) - 25 + row);
            end
          end
        end
      end
    end

    // Data two cycles after the read, held until the next
    win_pipe_valid <= rst_n && win_rd_en;
    win_pipe_data <= data;
    if (win_pipe_valid) win_rd_data <= win_pipe_data;
  end

  // Recon-out ring of two slots, each drained after a random hold
  logic [10:0] ro_buffer[2][3][4096];
  int ro_count;
  int ro_write_ptr;
  int ro_hold_left[$];
  int committed;
  int expected_commit;
  int ro_errors;
  longint last_progress;
  logic [255:0] side_buffer[2][4];
  logic [3:0]   side_written[2];

  assign ro_ready = (ro_count < 2);
  assign ro_slot = 1'(ro_write_ptr);

  always @(posedge clk) begin
    if (clear_models || !rst_n || abort) begin
      ro_count = 0;
      ro_write_ptr = 0;
      ro_hold_left.delete();
      for (int s = 0; s < 2; s++) poison_slot(s);
      for (int s = 0; s < 2; s++) side_written[s] = 4'd0;
      if (clear_models) begin
        committed = 0;
        expected_commit = 0;
        last_progress = cycle;
      end
      if (clear_errors) ro_errors = 0;
    end else begin
      if (ro_wr_en) begin
        for (int i = 0; i < 16; i++) begin
          if (ro_wr_mask[i]) begin
            automatic int row = ro_wr_y;
            automatic int column = 16 * ro_wr_x16 + i;
            automatic int side = (ro_wr_plane == 0) ? 64 : 32;
            if (ro_wr_plane > 2 || row >= side || column >= side) begin
              ro_errors++;
              $display("ERROR cycle %0d: recon write outside the CTU: plane %0d row %0d column %0d", cycle,
                       ro_wr_plane, row, column);
            end else begin
              ro_buffer[ro_write_ptr][ro_wr_plane][row*side+column] = {1'b0, ro_wr_data[10*i+:10]};
            end
          end
        end
      end
      if (ro_side_en) begin
        side_buffer[ro_write_ptr][ro_side_beat] = ro_side_data;
        side_written[ro_write_ptr][ro_side_beat] = 1'b1;
      end
      if (ro_hold_left.size() > 0) begin
        if (ro_hold_left[0] == 0) begin
          void'(ro_hold_left.pop_front());
          ro_count--;
        end else begin
          ro_hold_left[0]--;
        end
      end
      if (ro_commit) begin
        if (ro_count >= 2) begin
          ro_errors++;
          $display("ERROR cycle %0d: commit without a free slot", cycle);
        end
        check_recon(ro_write_ptr, int'(ro_desc[15:0]));
        if (syntax != 0) check_side(ro_write_ptr, int'(ro_desc[15:0]));
        poison_slot(ro_write_ptr);
        side_written[ro_write_ptr] = 4'd0;
        ro_write_ptr = 1 - ro_write_ptr;
        ro_hold_left.push_back(ro_hold > 0 ? $urandom_range(ro_hold, 0) : 0);
        ro_count++;
        committed++;
        last_progress = cycle;
      end
    end
  end

  task automatic check_side(int slot, int n);
    int bad = 0;
    if (side_written[slot] != 4'hf) begin
      ro_errors++;
      $display("ERROR cycle %0d: CTU %0d committed with side beats %b written", cycle, n, side_written[slot]);
      return;
    end
    for (int b = 0; b < 128; b++) begin
      logic [7:0] got = side_buffer[slot][b/32][8*(b%32)+:8];
      logic [7:0] want = expect_side[8*n+b/16][8*(b%16)+:8];
      if (got !== want) begin
        bad++;
        if (bad <= 4) $display("ERROR cycle %0d: CTU %0d side byte %0d is %h, expected %h", cycle, n, b, got, want);
      end
    end
    if (bad > 0) ro_errors++;
  endtask

  task automatic poison_slot(int slot);
    for (int plane = 0; plane < 3; plane++) begin
      for (int i = 0; i < 4096; i++) ro_buffer[slot][plane][i] = 11'h400;
    end
  endtask

  task automatic check_recon(int slot, int n);
    int cx = n % cols;
    int cy = n / cols;
    int bad = 0;
    for (int plane = 0; plane < 3; plane++) begin
      int side = plane == 0 ? 64 : 32;
      for (int y = 0; y < side; y++) begin
        for (int x = 0; x < side; x++) begin
          int px = cx * side + x;
          int py = cy * side + y;
          if (px < plane_width(plane) && py < plane_height(plane)) begin
            logic [10:0] got = ro_buffer[slot][plane][y*side+x];
            logic [9:0] want = expect_recon[plane][py*plane_width(plane)+px];
            if (got !== {1'b0, want}) begin
              bad++;
              if (bad <= 4)
                $display("ERROR cycle %0d: CTU %0d plane %0d sample (%0d, %0d): recon %0s, expected %0d", cycle, n,
                         plane, px, py, got[10] ? "not written" : $sformatf("%0d", got[9:0]), want);
            end
          end
        end
      end
    end
    if (bad > 0) ro_errors++;
    if (bad > 4) $display("ERROR cycle %0d: CTU %0d: %0d recon samples differ", cycle, n, bad);
    if (n != expected_commit) begin
      ro_errors++;
      $display("ERROR cycle %0d: commit of CTU %0d, expected CTU %0d", cycle, n, expected_commit);
    end
    expected_commit++;
    $display("tb_rec: CTU %0d committed at cycle %0d, %0s", n, cycle, bad == 0 ? "recon matches" : "recon differs");
  endtask

  // Core to syntax side: CTU events, CU events and a copy of the two level banks
  logic [16:0] level_bank[2][3][4096];
  int  bank_ctu[2];
  int  cu_index[2];
  int  current_ctu;
  int  syntax_errors;

  always @(posedge clk) begin
    if (clear_models || !rst_n || abort) begin
      for (int b = 0; b < 2; b++) begin
        bank_ctu[b] = -1;
        cu_index[b] = 0;
      end
      current_ctu = -1;
      if (clear_errors) syntax_errors = 0;
    end else begin
      // Start of a CTU
      if (ctu_start_valid && ctu_start_ready) begin
        automatic int n = int'(ctu_desc[15:0]);
        automatic int b = n % 2;
        bank_ctu[b] = n;
        cu_index[b] = 0;
        current_ctu = n;
        for (int c = 0; c < 3; c++) for (int i = 0; i < 4096; i++) level_bank[b][c][i] = 17'h10000;
      end

      // Level writes
      if (lv_wr_en) begin
        automatic int b = lv_wr_bank;
        automatic int side = lv_wr_comp == 0 ? 64 : 32;
        if (bank_ctu[b] != current_ctu) begin
          syntax_errors++;
          $display("ERROR cycle %0d: level write to bank %0d of CTU %0d", cycle, b, bank_ctu[b]);
        end
        if (lv_wr_comp > 2 || 4 * lv_wr_x4 >= side || 4 * lv_wr_y4 >= side) begin
          syntax_errors++;
          $display("ERROR cycle %0d: level write outside the plane: comp %0d block (%0d, %0d)", cycle, lv_wr_comp,
                   lv_wr_x4, lv_wr_y4);
        end else begin
          for (int r = 0; r < 4; r++) begin
            for (int c = 0; c < 4; c++) begin
              level_bank[b][lv_wr_comp][(4*lv_wr_y4+r)*side+4*lv_wr_x4+c] = {1'b0, lv_wr_data[16*(4*r+c)+:16]};
            end
          end
        end
      end

      // CU events
      if (cu_valid && cu_ready) begin
        automatic int b = cu_bank;
        check_cu(bank_ctu[b], cu_index[b]);
        cu_index[b]++;
      end

      // End of a CTU
      if (ctu_end_valid && ctu_end_ready) begin
        automatic int n = current_ctu;
        automatic int b = n % 2;
        if (cu_index[b] != expect_cu[n].size()) begin
          syntax_errors++;
          $display("ERROR cycle %0d: CTU %0d ended after %0d CU events, expected %0d", cycle, n, cu_index[b],
                   expect_cu[n].size());
        end
        check_levels(b, n);
      end
    end
  end

  // Syntax sink: random stalls and one long stall, every record compared in order
  logic [3:0]   expect_type[$];
  logic         expect_last[$];
  logic [127:0] expect_data[$];
  int  record_index;
  int  record_errors;
  int  hold_left;

  always @(posedge clk) begin
    if (clear_models || !rst_n || abort) begin
      // Keep taking records during an abort, as the packer does, and drop them
      se_ready <= rst_n && abort;
      record_index = 0;
      hold_left = 0;
      if (clear_errors) record_errors = 0;
    end else begin
      if (se_hold > 0 && cycle == se_hold_at) hold_left = se_hold;
      if (hold_left > 0) hold_left--;
      se_ready <= (hold_left == 0) && ((se_stall == 0) || ($urandom_range(99, 0) >= se_stall));
      if (se_valid && se_ready && syntax == 0) begin
        record_index++;
      end else if (se_valid && se_ready) begin
        if (record_index >= expect_type.size()) begin
          record_errors++;
          $display("ERROR cycle %0d: record %0d beyond the %0d expected", cycle, record_index, expect_type.size());
        end else if (se_type !== expect_type[record_index] || se_last !== expect_last[record_index]
                     || se_data !== expect_data[record_index]) begin
          record_errors++;
          if (record_errors <= ERROR_LIMIT)
            $display("ERROR cycle %0d: record %0d type %0d last %0d data %h, expected type %0d last %0d data %h",
                     cycle, record_index, se_type, se_last, se_data, expect_type[record_index],
                     expect_last[record_index], expect_data[record_index]);
        end
        record_index++;
      end
    end
  end

  task automatic check_cu(int n, int index);
    cu_event_t want;
    cu_event_t got;
    if (n < 0 || index >= expect_cu[n].size()) begin
      syntax_errors++;
      $display("ERROR cycle %0d: unexpected CU event %0d of CTU %0d", cycle, index, n);
      return;
    end
    want = expect_cu[n][index];
    got = '{cu_x8, cu_y8, cu_log2, cu_pred, cu_tu_split, cu_modes, cu_cbf_y, cu_cbf_cb, cu_cbf_cr, cu_mv_x, cu_mv_y};
    if (got !== want) begin
      syntax_errors++;
      $display("ERROR cycle %0d: CTU %0d CU %0d: got x8 %0d y8 %0d log2 %0d pred %0d split %0d modes %h cbf %h %h %h mv %0d %0d, expected x8 %0d y8 %0d log2 %0d pred %0d split %0d modes %h cbf %h %h %h mv %0d %0d",
               cycle, n, index, got.x8, got.y8, got.log2, got.pred, got.split, got.modes, got.cbf_y, got.cbf_cb,
               got.cbf_cr, $signed(got.mv_x), $signed(got.mv_y), want.x8, want.y8, want.log2, want.pred, want.split,
               want.modes, want.cbf_y, want.cbf_cb, want.cbf_cr, $signed(want.mv_x), $signed(want.mv_y));
    end
  endtask

  task automatic check_levels(int b, int n);
    int cx = n % cols;
    int cy = n / cols;
    int bad = 0;
    int base = n * LEVEL_WORDS;
    for (int c = 0; c < 3; c++) begin
      int side = c == 0 ? 64 : 32;
      int offset = c == 0 ? 0 : (c == 1 ? 4096 : 5120);
      for (int y = 0; y < side; y++) begin
        for (int x = 0; x < side; x++) begin
          if (cx * side + x < plane_width(c) && cy * side + y < plane_height(c)) begin
            logic [16:0] got = level_bank[b][c][y*side+x];
            logic [15:0] want = expect_level[base+offset+y*side+x];
            if (got !== {1'b0, want}) begin
              bad++;
              if (bad <= 4)
                $display("ERROR cycle %0d: CTU %0d comp %0d level (%0d, %0d): %0s, expected %0d", cycle, n, c, x, y,
                         got[16] ? "not written" : $sformatf("%0d", $signed(got[15:0])), $signed(want));
            end
          end
        end
      end
    end
    if (bad > 0) syntax_errors++;
    if (bad > 4) $display("ERROR cycle %0d: CTU %0d: %0d levels differ", cycle, n, bad);
  endtask

  // Statistics of the stage and latencies of the luma chain
  int     stat_max;
  int     stat_count;
  int     stat_ctu;
  int     schedule_errors;
  longint issue_cycle[3];
  int     chain4_min;
  int     chain4_max;
  int     chain8_min;
  int     chain8_max;
  int     chain4_count;
  int     chain8_count;

  longint start_cycle;
  longint first_issue;
  longint last_recon;

  always @(posedge clk) begin
    if (rst_n && !abort) begin
      if (ctu_start_valid && ctu_start_ready) begin
        start_cycle = cycle;
        first_issue = -1;
      end
      if (dut.u_core.issue_valid && first_issue < 0) first_issue = cycle;
      if (dut.u_core.x4_out_valid || dut.u_core.recon_valid) last_recon = cycle;
      if (ro_commit)
        $display("tb_rec: CTU %0d took %0d cycles from its start to its first TU, %0d from its last TU to the commit",
                 ro_desc[15:0], first_issue - start_cycle, cycle - last_recon);
    end
  end

  always @(posedge clk) begin
    if (clear_models) begin
      stat_max = 0;
      stat_count = 0;
      schedule_errors = 0;
      chain4_min = 1 << 30;
      chain4_max = -1;
      chain8_min = 1 << 30;
      chain8_max = -1;
      chain4_count = 0;
      chain8_count = 0;
    end else if (rst_n && !abort) begin
      if (ro_commit) stat_ctu = int'(ro_desc[15:0]);
      if (stat_valid) begin
        automatic int w = (width - 64 * (stat_ctu % cols)) < 64 ? width - 64 * (stat_ctu % cols) : 64;
        automatic int h = (height - 64 * (stat_ctu / cols)) < 64 ? height - 64 * (stat_ctu / cols) : 64;
        automatic int bound = 40 * (w / 8) * (h / 8) + 64;
        stat_count++;
        if (stat_cycles > stat_max) stat_max = stat_cycles;
        $display("tb_rec: CTU %0d RECON busy cycles %0d, schedule %0d", stat_ctu, stat_cycles, bound);
        if (schedule != 0 && stat_cycles > bound) begin
          schedule_errors++;
          $display("ERROR cycle %0d: CTU %0d took %0d busy cycles, above the schedule of %0d", cycle, stat_ctu,
                   stat_cycles, bound);
        end
      end
      if (dut.u_core.x4_out_valid && dut.u_core.x4_out_user[1:0] == 2'd0) begin
        automatic int latency = int'(cycle - issue_cycle[0]);
        chain4_count++;
        if (latency < chain4_min) chain4_min = latency;
        if (latency > chain4_max) chain4_max = latency;
      end
      if (dut.u_core.recon_valid && dut.u_core.recon_last && dut.u_core.recon_comp == 2'd0 && dut.u_core.recon_log2 == 3'd3) begin
        automatic int latency = int'(cycle - issue_cycle[0]);
        chain8_count++;
        if (latency < chain8_min) chain8_min = latency;
        if (latency > chain8_max) chain8_max = latency;
      end
      if (dut.u_core.issue_valid) issue_cycle[dut.u_core.issue_comp] = cycle;
    end
  end

  // Short abort on the last word of the first luma block of a CTU
  wire mc_last_next = dut.u_core.u_mc.issue && !dut.u_core.u_mc.block_chroma_reg
      && dut.u_core.u_mc.cu_reg == 9'd0 && dut.u_core.u_mc.part_reg == 2'd0
      && dut.u_core.u_mc.index_reg == dut.u_core.u_mc.word_count_reg - 5'd2;
  logic short_done;
  logic [1:0] short_state;
  int short_flush;
  logic short_last;

  // Measure the flush of the short abort and whether the block's last word was read in its first cycle
  always @(posedge clk) begin
    if (abort_short == 0 || (!rst_n && short_state != 2'd2)) begin
      short_state <= 2'd0;
      short_flush <= 0;
      short_last <= 1'b0;
    end else if (short_state == 2'd0 && abort) begin
      short_state <= 2'd1;
      short_flush <= 1;
      short_last <= dut.u_core.u_mc.issue_last;
    end else if (short_state == 2'd1 && dut.u_core.flush) begin
      short_flush <= short_flush + 1;
    end else if (short_state == 2'd1) begin
      short_state <= 2'd2;
      $display("tb_rec: the short abort flushed RECON for %0d cycles, last word of the block %0s in its first cycle",
               short_flush, short_last ? "read" : "not read");
    end
  end

  // Abort as the block's last word is read, hold it only until RECON is idle and offer the first CTU at once
  task automatic short_abort();
    $display("tb_rec: short abort at cycle %0d after %0d CTUs, in the last word of the first block", cycle + 1,
             committed);
    abort <= 1'b1;
    clear_models <= 1'b1;
    short_done = 1'b1;
    @(posedge clk);
    do @(posedge clk); while (!idle && cycle - last_progress < PROGRESS_LIMIT);
    if (!idle) begin
      $display("TEST FAILED: not idle %0d cycles after the abort", PROGRESS_LIMIT);
      $fatal(1, "watchdog");
    end
    abort <= 1'b0;
    clear_models <= 1'b0;
    $display("tb_rec: idle at cycle %0d, picture restarts", cycle);
  endtask

  // Main sequence
  task automatic restart_picture();
    clear_models <= 1'b1;
    @(posedge clk);
    clear_models <= 1'b0;
  endtask

  int errors;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("se_stall=%d", se_stall)) se_stall = 0;
    if (!$value$plusargs("se_hold_at=%d", se_hold_at)) se_hold_at = 0;
    if (!$value$plusargs("se_hold=%d", se_hold)) se_hold = 0;
    if (!$value$plusargs("ro_hold=%d", ro_hold)) ro_hold = 0;
    if (!$value$plusargs("gap=%d", gap)) gap = 0;
    if (!$value$plusargs("abort_at=%d", abort_at)) abort_at = 0;
    if (!$value$plusargs("abort_short=%d", abort_short)) abort_short = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("limit=%d", limit)) limit = 2000000;
    if (!$value$plusargs("max4x4=%d", max4x4)) max4x4 = 0;
    if (!$value$plusargs("max8x8=%d", max8x8)) max8x8 = 0;
    if (!$value$plusargs("schedule=%d", schedule)) schedule = 0;
    if (!$value$plusargs("syntax=%d", syntax)) syntax = 1;
    if (!$value$plusargs("grant_delay=%d", grant_delay)) grant_delay = 0;
    void'($urandom(seed));
    load_vectors();
    $display("tb_rec: %0dx%0d, %0d bits, %0d CTUs, %0d records, seed %0d, sink stall %0d%%, hold %0d, gap %0d",
             width, height, bitdepth, ctus, expect_type.size(), seed, se_stall, ro_hold, gap);

    pic_width = 12'(width);
    pic_height = 12'(height);
    pic_ten_bit = (bitdepth == 10);
    pic_constrained_intra = constrained[0];
    pic_inter = inter[0];
    if (syntax == 0) $display("tb_rec: syntax records and side data are not compared in this run");
    pic_qp = slice_qp;
    cycle = 0;
    abort = 1'b0;
    short_done = 1'b0;
    clear_models = 1'b0;
    clear_errors = 1'b1;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    restart_picture();
    clear_errors <= 1'b0;
    rst_n <= 1'b1;

    // Run the picture; an abort or a reset part way restarts it from its first CTU
    forever begin
      @(posedge clk);
      if (abort_short != 0 && abort_at > 0 && cycle >= abort_at && !short_done && mc_last_next) begin
        short_abort();
      end
      if (abort_short == 0 && abort_at > 0 && cycle == abort_at) begin
        $display("tb_rec: abort at cycle %0d after %0d CTUs", cycle, committed);
        abort <= 1'b1;
        @(posedge clk);
        while (!idle && cycle - last_progress < PROGRESS_LIMIT) @(posedge clk);
        if (!idle) begin
          $display("TEST FAILED: not idle %0d cycles after the abort (core %0d, syntax %0d)", PROGRESS_LIMIT,
                   dut.core_idle, dut.syntax_idle);
          $fatal(1, "watchdog");
        end
        @(posedge clk);
        abort <= 1'b0;
        restart_picture();
        $display("tb_rec: idle at cycle %0d, picture restarts", cycle);
      end
      if (reset_at > 0 && cycle == reset_at) begin
        $display("tb_rec: reset at cycle %0d after %0d CTUs", cycle, committed);
        rst_n <= 1'b0;
        repeat (RESET_CYCLES) @(posedge clk);
        restart_picture();
        rst_n <= 1'b1;
      end
      if (committed == ctus) break;
      if (cycle - last_progress > PROGRESS_LIMIT) begin
        $display("TEST FAILED: no CTU committed for %0d cycles (%0d of %0d done)", PROGRESS_LIMIT, committed, ctus);
        $fatal(1, "watchdog");
      end
      if (cycle > limit) begin
        $display("TEST FAILED: cycle limit %0d reached (%0d of %0d CTUs)", limit, committed, ctus);
        $fatal(1, "watchdog");
      end
    end

    // Wait for the records of the last CTUs, which may follow the commit
    while (syntax != 0 && record_index < expect_type.size() && cycle - last_progress < PROGRESS_LIMIT) @(posedge clk);
    while (syntax == 0 && !idle && cycle - last_progress < PROGRESS_LIMIT) @(posedge clk);
    repeat (20) @(posedge clk);
    errors = port_errors + ro_errors + syntax_errors + schedule_errors + record_errors + win_errors;
    if (inter != 0) $display("tb_rec: %0d window reads", win_reads);
    if (inter != 0 && win_held >= 0) begin
      errors++;
      $display("ERROR: the window of CTU %0d is still held after the last CTU", win_held);
    end
    if (syntax != 0 && record_index != expect_type.size()) begin
      errors++;
      $display("ERROR: %0d records received, %0d expected", record_index, expect_type.size());
    end
    if (!idle) begin
      errors++;
      $display("ERROR: not idle after the last CTU (core %0d, syntax %0d)", dut.core_idle, dut.syntax_idle);
    end
    if (abort_short != 0 && !(short_state == 2'd2 && short_last && short_flush <= 4)) begin
      errors++;
      $display("ERROR: no flush of at most 4 cycles with the last word of a block in the filter");
    end
    if (stat_count != ctus) begin
      errors++;
      $display("ERROR: %0d statistics reports for %0d CTUs", stat_count, ctus);
    end
    $display("tb_rec: %0d CTUs, largest RECON busy count %0d cycles", ctus, stat_max);
    if (chain4_count > 0)
      $display("tb_rec: luma 4x4 TUs, issue to reconstruction %0d to %0d cycles over %0d TUs", chain4_min, chain4_max,
               chain4_count);
    if (chain8_count > 0)
      $display("tb_rec: luma 8x8 TUs, issue to reconstruction %0d to %0d cycles over %0d TUs", chain8_min, chain8_max,
               chain8_count);
    if (max4x4 > 0 && (chain4_count == 0 || chain4_max > max4x4)) begin
      errors++;
      $display("ERROR: luma 4x4 TUs took up to %0d cycles from issue to reconstruction, limit %0d", chain4_max, max4x4);
    end
    if (max8x8 > 0 && (chain8_count == 0 || chain8_max > max8x8)) begin
      errors++;
      $display("ERROR: luma 8x8 TUs took up to %0d cycles from issue to reconstruction, limit %0d", chain8_max, max8x8);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
