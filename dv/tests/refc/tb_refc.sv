// Reference window testbench
`include "jv_defs.vh"

module tb_refc;
  import jv_tb_pkg::*;

  localparam int REPORT_LIMIT = 20;
  localparam int CW = `JV_CTU_COL_W;
  localparam int RW = `JV_CTU_ROW_W;
  localparam int DW = `JV_WIN_PAIR_DATA_W;
  localparam int LANES = `JV_WIN_LANES;
  localparam int LW = `JV_WIN_LANE_DATA_W;
  localparam int WW = `JV_WIN_WORD_W;
  localparam int XW = `JV_WIN_LANE_X_W;
  localparam longint unsigned LUMA_BASE = 64'h0010_0020;

  logic clk;
  logic rst_n;
  logic aborting;
  logic pic_start;
  logic pic_inter;
  logic [`JV_DIM_W-1:0] pic_width;
  logic [`JV_DIM_W-1:0] pic_height;
  logic pic_ten_bit;
  logic [`JV_ADDR_W-1:0] pic_ref_luma;
  logic [`JV_ADDR_W-1:0] pic_ref_chroma;
  logic [`JV_STRIDE_W-1:0] pic_ref_luma_stride;
  logic [`JV_STRIDE_W-1:0] pic_ref_chroma_stride;
  logic [`JV_CTU_ROW_W:0] ref_rows;
  logic ref_last;
  logic pic_ref_complete;
  logic ref_ar_valid;
  logic ref_ar_ready;
  logic [`JV_ADDR_W-1:0] ref_ar_addr;
  logic [3:0] ref_ar_len;
  logic ref_r_valid;
  logic [`JV_AXI_DATA_W-1:0] ref_r_data;
  logic ref_r_last;
  logic ref_r_error;
  logic [3:0] win_req;
  logic [4*CW-1:0] win_req_col;
  logic [4*RW-1:0] win_req_row;
  logic [3:0] win_grant;
  logic [3:0] win_free;
  logic [3:0] win_rd_en;
  logic [3:0] win_rd_plane;
  logic [4*`JV_WIN_COL_W-1:0] win_rd_col;
  logic [4*`JV_WIN_ROW_W-1:0] win_rd_row;
  logic [4*DW-1:0] win_rd_data;
  logic [`JV_WIN_PHASE_W-1:0] win_phase;
  logic win_frame;
  logic [LANES-1:0] win_lane_rd_en;
  logic [LANES-1:0] win_lane_rd_plane;
  logic [LANES*XW-1:0] win_lane_rd_x;
  logic [LANES*WW-1:0] win_lane_rd_word;
  logic [LANES*LW-1:0] win_lane_rd_data;
  logic idle;

  // AXI master wires
  logic [`JV_AXI_ID_W-1:0] m_axi_awid, m_axi_bid, m_axi_arid, m_axi_rid;
  logic [`JV_ADDR_W-1:0] m_axi_awaddr, m_axi_araddr;
  logic [`JV_AXI_LEN_W-1:0] m_axi_awlen, m_axi_arlen;
  logic [2:0] m_axi_awsize, m_axi_awprot, m_axi_arsize, m_axi_arprot;
  logic [1:0] m_axi_awburst, m_axi_bresp, m_axi_arburst, m_axi_rresp;
  logic m_axi_awlock, m_axi_arlock;
  logic [3:0] m_axi_awcache, m_axi_awqos, m_axi_arcache, m_axi_arqos;
  logic m_axi_awvalid, m_axi_awready, m_axi_wlast, m_axi_wvalid, m_axi_wready, m_axi_bvalid, m_axi_bready;
  logic m_axi_arvalid, m_axi_arready, m_axi_rlast, m_axi_rvalid, m_axi_rready;
  logic [`JV_AXI_DATA_W-1:0] m_axi_wdata, m_axi_rdata;
  logic [`JV_AXI_STRB_W-1:0] m_axi_wstrb;
  logic src_ar_ready, src_r_valid, src_r_last, src_r_error;
  logic [`JV_AXI_DATA_W-1:0] src_r_data;
  logic rec_aw_ready, rec_w_ready, rec_b_valid, rec_b_error;
  logic side_aw_ready, side_w_ready, side_b_valid, side_b_error;
  logic err_valid, err_write;
  logic [`JV_ADDR_W-1:0] err_addr;
  logic axi_idle;

  jv_refc dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .aborting             (aborting),
    .pic_start            (pic_start),
    .pic_inter            (pic_inter),
    .pic_width            (pic_width),
    .pic_height           (pic_height),
    .pic_ten_bit          (pic_ten_bit),
    .pic_ref_luma         (pic_ref_luma),
    .pic_ref_chroma       (pic_ref_chroma),
    .pic_ref_luma_stride  (pic_ref_luma_stride),
    .pic_ref_chroma_stride(pic_ref_chroma_stride),
    .ref_rows             (ref_rows),
    .ref_last             (ref_last),
    .pic_ref_complete     (pic_ref_complete),
    .ref_ar_valid         (ref_ar_valid),
    .ref_ar_ready         (ref_ar_ready),
    .ref_ar_addr          (ref_ar_addr),
    .ref_ar_len           (ref_ar_len),
    .ref_r_valid          (ref_r_valid),
    .ref_r_data           (ref_r_data),
    .ref_r_last           (ref_r_last),
    .win_req              (win_req),
    .win_req_col          (win_req_col),
    .win_req_row          (win_req_row),
    .win_grant            (win_grant),
    .win_free             (win_free),
    .win_rd_en            (win_rd_en),
    .win_rd_plane         (win_rd_plane),
    .win_rd_col           (win_rd_col),
    .win_rd_row           (win_rd_row),
    .win_rd_data          (win_rd_data),
    .win_phase            (win_phase),
    .win_frame            (win_frame),
    .win_lane_rd_en       (win_lane_rd_en),
    .win_lane_rd_plane    (win_lane_rd_plane),
    .win_lane_rd_x        (win_lane_rd_x),
    .win_lane_rd_word     (win_lane_rd_word),
    .win_lane_rd_data     (win_lane_rd_data),
    .idle                 (idle)
  );

  jv_axi axi (
    .clk          (clk),
    .rst_n        (rst_n),
    .ref_ar_valid (ref_ar_valid),
    .ref_ar_ready (ref_ar_ready),
    .ref_ar_addr  (ref_ar_addr),
    .ref_ar_len   (ref_ar_len),
    .ref_r_valid  (ref_r_valid),
    .ref_r_data   (ref_r_data),
    .ref_r_last   (ref_r_last),
    .ref_r_error  (ref_r_error),
    .src_ar_valid (1'b0),
    .src_ar_ready (src_ar_ready),
    .src_ar_addr  ('0),
    .src_ar_len   (4'd0),
    .src_r_valid  (src_r_valid),
    .src_r_data   (src_r_data),
    .src_r_last   (src_r_last),
    .src_r_error  (src_r_error),
    .rec_aw_valid (1'b0),
    .rec_aw_ready (rec_aw_ready),
    .rec_aw_addr  ('0),
    .rec_aw_len   (4'd0),
    .rec_w_valid  (1'b0),
    .rec_w_ready  (rec_w_ready),
    .rec_w_data   ('0),
    .rec_w_strb   ('0),
    .rec_w_last   (1'b0),
    .rec_b_valid  (rec_b_valid),
    .rec_b_error  (rec_b_error),
    .side_aw_valid(1'b0),
    .side_aw_ready(side_aw_ready),
    .side_aw_addr ('0),
    .side_aw_len  (4'd0),
    .side_w_valid (1'b0),
    .side_w_ready (side_w_ready),
    .side_w_data  ('0),
    .side_w_strb  ('0),
    .side_w_last  (1'b0),
    .side_b_valid (side_b_valid),
    .side_b_error (side_b_error),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock (m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awqos  (m_axi_awqos),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arlock (m_axi_arlock),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_arqos  (m_axi_arqos),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .err_valid    (err_valid),
    .err_write    (err_write),
    .err_addr     (err_addr),
    .idle         (axi_idle)
  );

  jv_axi_mem #(
    .NAME("mem")
  ) mem (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axi_awid   (m_axi_awid),
    .s_axi_awaddr (m_axi_awaddr),
    .s_axi_awlen  (m_axi_awlen),
    .s_axi_awsize (m_axi_awsize),
    .s_axi_awburst(m_axi_awburst),
    .s_axi_awlock (m_axi_awlock),
    .s_axi_awcache(m_axi_awcache),
    .s_axi_awprot (m_axi_awprot),
    .s_axi_awqos  (m_axi_awqos),
    .s_axi_awvalid(m_axi_awvalid),
    .s_axi_awready(m_axi_awready),
    .s_axi_wdata  (m_axi_wdata),
    .s_axi_wstrb  (m_axi_wstrb),
    .s_axi_wlast  (m_axi_wlast),
    .s_axi_wvalid (m_axi_wvalid),
    .s_axi_wready (m_axi_wready),
    .s_axi_bid    (m_axi_bid),
    .s_axi_bresp  (m_axi_bresp),
    .s_axi_bvalid (m_axi_bvalid),
    .s_axi_bready (m_axi_bready),
    .s_axi_arid   (m_axi_arid),
    .s_axi_araddr (m_axi_araddr),
    .s_axi_arlen  (m_axi_arlen),
    .s_axi_arsize (m_axi_arsize),
    .s_axi_arburst(m_axi_arburst),
    .s_axi_arlock (m_axi_arlock),
    .s_axi_arcache(m_axi_arcache),
    .s_axi_arprot (m_axi_arprot),
    .s_axi_arqos  (m_axi_arqos),
    .s_axi_arvalid(m_axi_arvalid),
    .s_axi_arready(m_axi_arready),
    .s_axi_rid    (m_axi_rid),
    .s_axi_rdata  (m_axi_rdata),
    .s_axi_rresp  (m_axi_rresp),
    .s_axi_rlast  (m_axi_rlast),
    .s_axi_rvalid (m_axi_rvalid),
    .s_axi_rready (m_axi_rready)
  );

  logic progress;

  jv_watchdog #(
    .NAME      ("watchdog"),
    .LIMIT     (20_000_000),
    .IDLE_LIMIT(40_000)
  ) watchdog (
    .clk     (clk),
    .progress(progress)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int failures;
  longint unsigned cycle;
  jv_rng rng;

  function automatic void fail(string text);
    failures++;
    if (failures <= REPORT_LIMIT) $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  always @(posedge clk) cycle++;

  // Picture and test knobs
  int width;
  int height;
  int bits;
  int columns;
  int rows;
  int luma_stride;
  int chroma_stride;
  longint unsigned chroma_base;
  string scenario;
  int pace_max;
  int read_gap;
  int progress_every;
  bit complete_flag;
  bit pipeline;
  int work_cycles;
  int check_reads;

  // Per-port drives, packed onto the buses
  logic [CW-1:0] req_col_drive[4];
  logic [RW-1:0] req_row_drive[4];
  logic [`JV_WIN_COL_W-1:0] rd_col_drive[4];
  logic [`JV_WIN_ROW_W-1:0] rd_row_drive[4];
  logic lane_en_drive[LANES];
  logic lane_plane_drive[LANES];
  logic [XW-1:0] lane_x_drive[LANES];
  logic [WW-1:0] lane_word_drive[LANES];
  logic req_drive[4];
  logic free_drive[4];
  logic rd_en_drive[4];
  logic rd_plane_drive[4];
  assign win_req = {req_drive[3], req_drive[2], req_drive[1], req_drive[0]};
  assign win_free = {free_drive[3], free_drive[2], free_drive[1], free_drive[0]};
  assign win_rd_en = {rd_en_drive[3], rd_en_drive[2], rd_en_drive[1], rd_en_drive[0]};
  assign win_rd_plane = {rd_plane_drive[3], rd_plane_drive[2], rd_plane_drive[1], rd_plane_drive[0]};
  assign win_req_col = {req_col_drive[3], req_col_drive[2], req_col_drive[1], req_col_drive[0]};
  assign win_req_row = {req_row_drive[3], req_row_drive[2], req_row_drive[1], req_row_drive[0]};
  assign win_rd_col = {rd_col_drive[3], rd_col_drive[2], rd_col_drive[1], rd_col_drive[0]};
  assign win_rd_row = {rd_row_drive[3], rd_row_drive[2], rd_row_drive[1], rd_row_drive[0]};
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_drive
    assign win_lane_rd_en[lane] = lane_en_drive[lane];
    assign win_lane_rd_plane[lane] = lane_plane_drive[lane];
    assign win_lane_rd_x[lane*XW+:XW] = lane_x_drive[lane];
    assign win_lane_rd_word[lane*WW+:WW] = lane_word_drive[lane];
  end

  // Expected reads from the reference model, per reader in CTU order: ports 0, 1 and 3, then the lanes
  typedef struct {
    int ctu;
    int plane;
    int place;
    int index;
    int follow;
    logic [DW-1:0] data;
  } read_t;
  localparam int READERS = 4 + LANES;
  read_t script[READERS][$];

  function automatic int reader_of(int port, int lane);
    return (port == 2) ? 4 + lane : port;
  endfunction

  function automatic void load_files();
    int handle;
    int value;
    int count;
    handle = $fopen("picture.hex", "r");
    if (handle == 0) begin
      fail("picture.hex is missing");
      return;
    end
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        void'($fscanf(handle, "%h", value));
        if (bits == 10) mem.write_word(LUMA_BASE + longint'(y) * luma_stride + 2 * x, 16'(value));
        else mem.write_byte(LUMA_BASE + longint'(y) * luma_stride + x, 8'(value));
      end
    end
    for (int y = 0; y < height / 2; y++) begin
      for (int x = 0; x < width; x++) begin
        void'($fscanf(handle, "%h", value));
        if (bits == 10) mem.write_word(chroma_base + longint'(y) * chroma_stride + 2 * x, 16'(value));
        else mem.write_byte(chroma_base + longint'(y) * chroma_stride + x, 8'(value));
      end
    end
    $fclose(handle);
    handle = $fopen("reads.hex", "r");
    if (handle == 0) begin
      fail("reads.hex is missing");
      return;
    end
    count = 0;
    while (!$feof(handle)) begin
      read_t entry;
      int port;
      int lane;
      if ($fscanf(handle, "%d %d %d %d %d %d %d %h\n", port, lane, entry.ctu, entry.plane, entry.place, entry.index,
                  entry.follow, entry.data) != 8) break;
      script[reader_of(port, lane)].push_back(entry);
      count++;
    end
    $fclose(handle);
    $display("tb: loaded a %0dx%0d reference at %0d bits and %0d expected reads", width, height, bits, count);
  endfunction

  // Read checks two cycles after each request
  typedef struct {
    logic [DW-1:0] data;
    int ctu;
    int place;
    int index;
    int plane;
  } pending_t;
  pending_t pending[READERS][$];
  int reads_checked;
  int lane_checked;
  bit aligned_seen[2][64];

  logic [READERS-1:0] issued_now;
  logic [READERS-1:0] issued_once;
  logic [READERS-1:0] issued_twice;
  assign issued_now = {win_lane_rd_en, win_rd_en[3], 1'b0, win_rd_en[1:0]};
  initial begin
    issued_once = '0;
    issued_twice = '0;
  end
  always @(posedge clk) begin
    issued_twice <= issued_once;
    issued_once <= rst_n ? issued_now : '0;
  end

  always @(negedge clk) begin
    for (int reader = 0; reader < READERS; reader++) begin
      string name;
      int width_bits;
      logic [DW-1:0] got;
      if (reader == 2) continue;
      name = (reader >= 4) ? $sformatf("lane %0d", reader - 4) : $sformatf("port %0d", reader);
      width_bits = (reader >= 4) ? LW : (reader == 0) ? `JV_WIN_DEC_DATA_W : DW;
      got = (reader >= 4) ? DW'(win_lane_rd_data[(reader-4)*LW+:LW]) : win_rd_data[reader*DW+:DW];
      if (reader == 0) got = DW'(got[`JV_WIN_DEC_DATA_W-1:0]);
      if (issued_twice[reader] === 1'b1) begin
        pending_t entry;
        if (pending[reader].size() == 0) begin
          fail($sformatf("%s: read data with no expected read", name));
        end else begin
          entry = pending[reader].pop_front();
          if (got !== entry.data) begin
            fail($sformatf("%s CTU %0d plane %0d at %0d, row or word %0d: read differs from the model", name,
                           entry.ctu, entry.plane, entry.place, entry.index));
            if (failures <= 3) begin
              int shown;
              shown = 0;
              for (int sample = 0; sample < width_bits / 10 && shown < 100; sample++) begin
                if (got[sample*10+:10] !== entry.data[sample*10+:10]) begin
                  $display("  sample %0d: got %0d, expected %0d", sample, got[sample*10+:10],
                           entry.data[sample*10+:10]);
                  shown++;
                end
              end
            end
          end
          reads_checked++;
          if (reader >= 4) begin
            lane_checked++;
            aligned_seen[entry.plane][entry.place & 63] = 1'b1;
          end
        end
      end
    end
  end

  // The phase seen after an edge is the one before it, so a request driven now lands one step later
  function automatic bit turn_ok(int reader, int index);
    int landing;
    landing = (int'({win_frame, win_phase}) + 1) & 15;
    case (reader)
      0: return 1'b1;
      1: return ((index - landing) & 7) == 0 && landing >= 8;
      3: return ((index - landing) & 7) == 1;
      default: return ((index - landing) & 7) == reader - 2;
    endcase
  endfunction

  int next_read[READERS];

  // Issue the reads of one reader for one CTU, waiting for its phase before every read
  task automatic issue_reads(int port, int lane, int ctu);
    int reader;
    int index;
    reader = reader_of(port, lane);
    index = next_read[reader];
    while (index < script[reader].size() && script[reader][index].ctu == ctu) begin
      read_t entry;
      entry = script[reader][index];
      while (!turn_ok(reader, entry.index)) begin
        if (port == 2) lane_en_drive[lane] <= 1'b0;
        else rd_en_drive[port] <= 1'b0;
        @(posedge clk);
      end
      if (port == 2) begin
        lane_en_drive[lane] <= 1'b1;
        lane_plane_drive[lane] <= entry.plane[0];
        lane_x_drive[lane] <= XW'(entry.place);
        lane_word_drive[lane] <= WW'(entry.index);
      end else begin
        rd_en_drive[port] <= 1'b1;
        rd_plane_drive[port] <= entry.plane[0];
        rd_col_drive[port] <= `JV_WIN_COL_W'(entry.place);
        rd_row_drive[port] <= `JV_WIN_ROW_W'(entry.index);
      end
      pending[reader].push_back('{data: entry.data, ctu: ctu, place: entry.place, index: entry.index,
                                  plane: entry.plane});
      index++;
      @(posedge clk);
      if (index < script[reader].size() && script[reader][index].follow != 0) continue;
      if (port == 2) lane_en_drive[lane] <= 1'b0;
      else rd_en_drive[port] <= 1'b0;
      if (rng.chance(500)) repeat (rng.range(0, read_gap)) @(posedge clk);
    end
    if (port == 2) lane_en_drive[lane] <= 1'b0;
    else rd_en_drive[port] <= 1'b0;
    next_read[reader] = index;
  endtask

  // Pipeline of consumers: port 0 is SEARCH, 3 is RECON
  int started[4];
  int finished[4];
  longint unsigned grant_wait_max;
  longint unsigned grant_wait_full;
  longint unsigned recon_last;
  longint unsigned recon_period_max;
  int pipeline_full_ctu;

  task automatic consumer(int port);
    int total;
    total = columns * rows;
    for (int lane = 0; lane < ((port == 2) ? LANES : 1); lane++) next_read[reader_of(port, lane)] = 0;
    for (int ctu = 0; ctu < total; ctu++) begin
      longint unsigned asked;
      longint unsigned work_start;
      if (pipeline) begin
        while (!((port == 0 || finished[port-1] > ctu) && (port == 3 || started[port+1] >= ctu))) @(posedge clk);
      end else begin
        repeat (rng.range(0, pace_max)) @(posedge clk);
      end
      req_drive[port] <= 1'b1;
      req_col_drive[port] <= CW'(ctu % columns);
      req_row_drive[port] <= RW'(ctu / columns);
      asked = cycle;
      @(posedge clk);
      while (!win_grant[port]) @(posedge clk);
      req_drive[port] <= 1'b0;
      started[port] = ctu + 1;
      work_start = cycle;
      if (cycle - asked > grant_wait_max) grant_wait_max = cycle - asked;
      if (ctu >= pipeline_full_ctu && cycle - asked > grant_wait_full) grant_wait_full = cycle - asked;
      if (port == 2) begin
        fork
          issue_reads(2, 0, ctu);
          issue_reads(2, 1, ctu);
          issue_reads(2, 2, ctu);
          issue_reads(2, 3, ctu);
          issue_reads(2, 4, ctu);
          issue_reads(2, 5, ctu);
        join
      end else begin
        issue_reads(port, 0, ctu);
      end
      if (pipeline) begin
        while (cycle - work_start < longint'(work_cycles)) @(posedge clk);
      end
      free_drive[port] <= 1'b1;
      @(posedge clk);
      free_drive[port] <= 1'b0;
      finished[port] = ctu + 1;
      if (port == 3) begin
        if (ctu > pipeline_full_ctu && cycle - recon_last > recon_period_max) recon_period_max = cycle - recon_last;
        recon_last = cycle;
      end
    end
  endtask

  // Bytes requested on ID 0, and every new burst inside reported reference rows (a burst presented before an
  // abort is still accepted during it)
  longint unsigned bytes_requested;
  int error_beats;
  int intra_activity;
  always @(posedge clk) begin
    if (rst_n && ref_ar_valid && ref_ar_ready) begin
      longint unsigned addr;
      int line;
      int reported;
      bytes_requested += 32 * (longint'(ref_ar_len) + 1);
      addr = longint'(ref_ar_addr);
      if (addr >= chroma_base) begin
        line = int'((addr - chroma_base) / longint'(chroma_stride));
        reported = 32 * int'(ref_rows);
      end else begin
        line = int'((addr - LUMA_BASE) / longint'(luma_stride));
        reported = 64 * int'(ref_rows);
      end
      if (!aborting && !pic_ref_complete && !ref_last && line >= reported)
        fail($sformatf("burst at %h reads line %0d with %0d CTU rows reported", addr, line, ref_rows));
    end
    if (rst_n && ref_r_valid && ref_r_error) error_beats++;
    if (rst_n && !pic_inter && (ref_ar_valid || win_grant != 4'd0)) intra_activity++;
  end

  assign progress = (ref_r_valid === 1'b1) || (win_grant !== 4'd0) || (win_free !== 4'd0) || (win_rd_en !== 4'd0);

  // Reference progress reports
  task automatic report_rows();
    ref_rows <= '0;
    ref_last <= 1'b0;
    if (progress_every == 0) return;
    for (int row = 1; row <= rows; row++) begin
      repeat (progress_every) @(posedge clk);
      ref_rows <= (RW + 1)'(row);
      if (row == rows) ref_last <= 1'b1;
    end
  endtask

  task automatic reset_inputs();
    aborting <= 1'b0;
    pic_start <= 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_en_drive[lane] <= 1'b0;
      lane_plane_drive[lane] <= 1'b0;
      lane_x_drive[lane] <= '0;
      lane_word_drive[lane] <= '0;
    end
    for (int port = 0; port < 4; port++) begin
      req_col_drive[port] <= '0;
      req_row_drive[port] <= '0;
      rd_col_drive[port] <= '0;
      rd_row_drive[port] <= '0;
      req_drive[port] <= 1'b0;
      free_drive[port] <= 1'b0;
      rd_en_drive[port] <= 1'b0;
      rd_plane_drive[port] <= 1'b0;
    end
  endtask

  task automatic start_picture();
    pic_start <= 1'b1;
    @(posedge clk);
    pic_start <= 1'b0;
  endtask

  task automatic run_picture();
    for (int port = 0; port < 4; port++) begin
      started[port] = 0;
      finished[port] = 0;
    end
    fork
      report_rows();
      consumer(0);
      consumer(1);
      consumer(2);
      consumer(3);
    join
    forever begin
      int left;
      left = 0;
      for (int reader = 0; reader < READERS; reader++) left += pending[reader].size();
      if (left == 0) break;
      @(posedge clk);
    end
  endtask

  task automatic wait_idle();
    int count;
    count = 0;
    while (count < 4) begin
      @(posedge clk);
      count = idle ? count + 1 : 0;
    end
  endtask

  // Abort or reset while the window is filling, then run the picture again
  task automatic interrupt(bit by_reset, bit busy);
    start_picture();
    ref_rows <= (RW + 1)'(rows);
    if (busy) begin
      for (int port = 0; port < 4; port++) begin
        started[port] = 0;
        finished[port] = 0;
      end
      fork
        consumer(0);
        consumer(1);
        consumer(2);
        consumer(3);
      join_none
      repeat (rng.range(2000, 6000)) @(posedge clk);
    end else begin
      repeat (rng.range(300, 3000)) @(posedge clk);
    end
    if (by_reset) begin
      $display("tb: reset in mid-%s at cycle %0d", busy ? "picture" : "fetch", cycle);
      rst_n <= 1'b0;
    end else begin
      $display("tb: abort in mid-%s at cycle %0d", busy ? "picture" : "fetch", cycle);
      aborting <= 1'b1;
      ref_rows <= '0;
    end
    disable fork;
    reset_inputs();
    if (by_reset) aborting <= 1'b0;
    else aborting <= 1'b1;

    // Let the reads already issued come back, then forget them
    repeat (3) @(posedge clk);
    if (by_reset) begin
      rst_n <= 1'b1;
      mem.clear_counts();
    end else begin
      wait_idle();
      aborting <= 1'b0;
      $display("tb: idle after abort at cycle %0d", cycle);
    end
    @(negedge clk);
    for (int reader = 0; reader < READERS; reader++) pending[reader].delete();
  endtask

  initial begin
    rng = new("tb_refc");
    failures = 0;
    reads_checked = 0;
    lane_checked = 0;
    bytes_requested = 0;
    error_beats = 0;
    intra_activity = 0;
    grant_wait_max = 0;
    grant_wait_full = 0;
    recon_period_max = 0;
    width = jv_plusarg_int("width", 128);
    height = jv_plusarg_int("height", 128);
    bits = jv_plusarg_int("bits", 8);
    scenario = jv_plusarg_string("scenario", "normal");
    pace_max = jv_plusarg_int("pace", 200);
    read_gap = jv_plusarg_int("read_gap", 6);
    progress_every = jv_plusarg_int("progress", 0);
    complete_flag = jv_plusarg_int("complete", 1) != 0;
    pipeline = jv_plusarg_int("pipeline", 0) != 0;
    work_cycles = jv_plusarg_int("work", 3000);
    pipeline_full_ctu = 4;
    columns = (width + 63) / 64;
    rows = (height + 63) / 64;
    luma_stride = ((width * (bits == 10 ? 2 : 1) + 31) / 32) * 32 + 32 * jv_plusarg_int("stride_pad", 3);
    chroma_stride = luma_stride + 32;
    chroma_base = LUMA_BASE + longint'(luma_stride) * height + 64'h2000;
    if (width > 1024) watchdog.set_limit(200_000_000);

    rst_n = 1'b0;
    reset_inputs();
    pic_inter = 1'b1;
    pic_width = `JV_DIM_W'(width);
    pic_height = `JV_DIM_W'(height);
    pic_ten_bit = bits == 10;
    pic_ref_luma = `JV_ADDR_W'(LUMA_BASE);
    pic_ref_chroma = `JV_ADDR_W'(chroma_base);
    pic_ref_luma_stride = `JV_STRIDE_W'(luma_stride);
    pic_ref_chroma_stride = `JV_STRIDE_W'(chroma_stride);
    pic_ref_complete = complete_flag;
    ref_rows = '0;
    ref_last = 1'b0;
    load_files();
    if (jv_plusarg_int("error", 0) != 0) mem.add_error_burst(1'b0, 0, 5, JV_RESP_SLVERR);
    repeat (5) @(posedge clk);

    if (scenario == "abort" || scenario == "reset") begin
      rst_n <= 1'b1;
      @(posedge clk);
      interrupt(scenario == "reset", jv_plusarg_int("busy", 0) != 0);
    end

    // Start an I picture with the last picture's progress still reported, then expect no burst and no grant
    if (scenario == "intra") begin
      rst_n <= 1'b1;
      pic_inter <= 1'b0;
      ref_rows <= (RW + 1)'(rows);
      ref_last <= 1'b1;
      @(posedge clk);
      start_picture();
      repeat (3000) @(posedge clk);
      $display("tb: I picture ran 3000 cycles, %0d cycles with a burst or a grant", intra_activity);
      if (intra_activity != 0) fail("an I picture fetched or granted");
      if (!idle) fail("not idle in an I picture");
    end

    // The first cycle after reset starts the picture and requests the first CTU, while an earlier picture's
    // progress may still be reported in it
    $display("tb: %s picture %0dx%0d at %0d bits, %0d CTUs", scenario, width, height, bits, columns * rows);
    rst_n <= 1'b1;
    pic_inter <= 1'b1;
    pic_start <= 1'b1;
    req_drive[0] <= 1'b1;
    @(posedge clk);
    pic_start <= 1'b0;
    bytes_requested = 0;
    run_picture();
    wait_idle();

    $display("tb: %0d reads compared with the model, %0d of them on the lanes of DECIDE", reads_checked,
             lane_checked);
    $display("tb: bytes requested on ID 0: %0d, reference bytes %0d", bytes_requested,
             (bits == 10 ? 2 : 1) * width * height * 3 / 2);
    $display("tb: largest grant wait %0d cycles, after the pipeline filled %0d cycles", grant_wait_max,
             grant_wait_full);
    if (pipeline) $display("tb: largest RECON period %0d cycles", recon_period_max);
    begin
      int expected_bytes;
      int handle;
      handle = $fopen("fetch_bytes.txt", "r");
      if (handle == 0) fail("fetch_bytes.txt is missing");
      else begin
        void'($fscanf(handle, "%d", expected_bytes));
        $fclose(handle);
        $display("tb: read ratio %0.4f, model window_fetch_bytes %0d", real'(bytes_requested) /
                 real'((bits == 10 ? 2 : 1) * width * height * 3 / 2), expected_bytes);
        if (longint'(expected_bytes) != bytes_requested) fail("bytes requested differ from the model");
        if (real'(bytes_requested) > 2.6 * real'((bits == 10 ? 2 : 1) * width * height * 3 / 2))
          fail("read ratio above 2.6");
      end
    end
    $display("tb: %0d read beats carried an error response", error_beats);
    if (jv_plusarg_int("error", 0) != 0 && error_beats == 0) fail("the error response was never seen");
    if (pipeline && grant_wait_full > 4) fail("a grant held a consumer after the pipeline filled");
    if (reads_checked == 0 && jv_plusarg_int("reads", 1) != 0) fail("no read was compared");
    if (lane_checked == 0 && jv_plusarg_int("reads", 1) != 0) fail("no lane read was compared");

    // A lane sweep must have read at every x alignment in both planes
    if (jv_plusarg_int("lane_sweep", 0) != 0) begin
      int missing;
      missing = 0;
      for (int plane = 0; plane < 2; plane++)
        for (int alignment = 0; alignment < 64; alignment++) missing += aligned_seen[plane][alignment] ? 0 : 1;
      $display("tb: lane sweep left %0d of 128 plane and x alignments unread", missing);
      if (missing != 0) fail("the lane sweep missed x alignments");
    end
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", failures);
    $finish;
  end

endmodule
