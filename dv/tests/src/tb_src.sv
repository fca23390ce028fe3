// LOAD stage testbench, frame build
`include "jv_defs.vh"

module tb_src;
  import jv_tb_pkg::*;

  localparam int SLOTS = 6;
  localparam int PORTS = 4;
  localparam int READ_LATENCY = 2;
  localparam int RESET_CYCLES = 5;
  localparam int ABORT_LIMIT = 20000;
  localparam int REPORT_LIMIT = 40;
  localparam longint unsigned MEMORY_BASE = 64'h3A_0000_0000;

  logic clk;
  logic rst_n;

  // Picture parameters
  logic [`JV_DIM_W-1:0]         pic_width;
  logic                         pic_ten_bit;
  logic [`JV_ADDR_W-1:0]        pic_src_luma;
  logic [`JV_ADDR_W-1:0]        pic_src_chroma;
  logic [`JV_STRIDE_W-1:0]      pic_src_luma_stride;
  logic [`JV_STRIDE_W-1:0]      pic_src_chroma_stride;

  // Stage handshakes
  logic                         ctu_valid;
  logic                         ctu_ready;
  logic [`JV_DESC_W-1:0]        ctu_desc;
  logic                         out_valid;
  logic                         out_ready;
  logic [`JV_DESC_W-1:0]        out_desc;
  logic [2:0]                   out_slot;
  logic                         src_release;
  logic                         src_cons_valid;
  logic [2:0]                   src_cons_slot;

  // Read ports
  logic [3:0]                   rd_en;
  logic [11:0]                  rd_slot;
  logic [7:0]                   rd_plane;
  logic [11:0]                  rd_block_x;
  logic [11:0]                  rd_block_y;
  logic [2559:0]                rd_data;
  logic [3:0]                   nb_en;
  logic [11:0]                  nb_slot;
  logic [11:0]                  nb_line;
  logic [19:0]                  nb_group;
  logic [319:0]                 nb_data;

  logic                         stat_valid;
  logic [`JV_CYCLE_COUNT_W-1:0] stat_cycles;
  logic                         aborting;
  logic                         idle;

  // Source client between jv_src and jv_axi
  logic                         src_ar_valid;
  logic                         src_ar_ready;
  logic [`JV_ADDR_W-1:0]        src_ar_addr;
  logic [3:0]                   src_ar_len;
  logic                         src_r_valid;
  logic [`JV_AXI_DATA_W-1:0]    src_r_data;
  logic                         src_r_last;
  logic                         src_r_error;

  // Unused clients of jv_axi
  logic                         ref_ar_ready;
  logic                         ref_r_valid;
  logic [`JV_AXI_DATA_W-1:0]    ref_r_data;
  logic                         ref_r_last;
  logic                         ref_r_error;
  logic                         rec_aw_ready;
  logic                         rec_w_ready;
  logic                         rec_b_valid;
  logic                         rec_b_error;
  logic                         side_aw_ready;
  logic                         side_w_ready;
  logic                         side_b_valid;
  logic                         side_b_error;
  logic                         err_valid;
  logic                         err_write;
  logic [`JV_ADDR_W-1:0]        err_addr;
  logic                         axi_idle;

  // AXI4 master
  logic [`JV_AXI_ID_W-1:0]      m_axi_awid;
  logic [`JV_ADDR_W-1:0]        m_axi_awaddr;
  logic [`JV_AXI_LEN_W-1:0]     m_axi_awlen;
  logic [2:0]                   m_axi_awsize;
  logic [1:0]                   m_axi_awburst;
  logic                         m_axi_awlock;
  logic [3:0]                   m_axi_awcache;
  logic [2:0]                   m_axi_awprot;
  logic [3:0]                   m_axi_awqos;
  logic                         m_axi_awvalid;
  logic                         m_axi_awready;
  logic [`JV_AXI_DATA_W-1:0]    m_axi_wdata;
  logic [`JV_AXI_STRB_W-1:0]    m_axi_wstrb;
  logic                         m_axi_wlast;
  logic                         m_axi_wvalid;
  logic                         m_axi_wready;
  logic [`JV_AXI_ID_W-1:0]      m_axi_bid;
  logic [1:0]                   m_axi_bresp;
  logic                         m_axi_bvalid;
  logic                         m_axi_bready;
  logic [`JV_AXI_ID_W-1:0]      m_axi_arid;
  logic [`JV_ADDR_W-1:0]        m_axi_araddr;
  logic [`JV_AXI_LEN_W-1:0]     m_axi_arlen;
  logic [2:0]                   m_axi_arsize;
  logic [1:0]                   m_axi_arburst;
  logic                         m_axi_arlock;
  logic [3:0]                   m_axi_arcache;
  logic [2:0]                   m_axi_arprot;
  logic [3:0]                   m_axi_arqos;
  logic                         m_axi_arvalid;
  logic                         m_axi_arready;
  logic [`JV_AXI_ID_W-1:0]      m_axi_rid;
  logic [`JV_AXI_DATA_W-1:0]    m_axi_rdata;
  logic [1:0]                   m_axi_rresp;
  logic                         m_axi_rlast;
  logic                         m_axi_rvalid;
  logic                         m_axi_rready;

  jv_src dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pic_width            (pic_width),
    .pic_ten_bit          (pic_ten_bit),
    .pic_src_luma         (pic_src_luma),
    .pic_src_chroma       (pic_src_chroma),
    .pic_src_luma_stride  (pic_src_luma_stride),
    .pic_src_chroma_stride(pic_src_chroma_stride),
    .ctu_valid            (ctu_valid),
    .ctu_ready            (ctu_ready),
    .ctu_desc             (ctu_desc),
    .out_valid            (out_valid),
    .out_ready            (out_ready),
    .out_desc             (out_desc),
    .out_slot             (out_slot),
    .src_release          (src_release),
    .src_cons_valid       (src_cons_valid),
    .src_cons_slot        (src_cons_slot),
    .src_ar_valid         (src_ar_valid),
    .src_ar_ready         (src_ar_ready),
    .src_ar_addr          (src_ar_addr),
    .src_ar_len           (src_ar_len),
    .src_r_valid          (src_r_valid),
    .src_r_data           (src_r_data),
    .src_r_last           (src_r_last),
    .src_r_error          (src_r_error),
    .rd_en                (rd_en),
    .rd_slot              (rd_slot),
    .rd_plane             (rd_plane),
    .rd_block_x           (rd_block_x),
    .rd_block_y           (rd_block_y),
    .rd_data              (rd_data),
    .nb_en                (nb_en),
    .nb_slot              (nb_slot),
    .nb_line              (nb_line),
    .nb_group             (nb_group),
    .nb_data              (nb_data),
    .stat_valid           (stat_valid),
    .stat_cycles          (stat_cycles),
    .aborting             (aborting),
    .idle                 (idle)
  );

  jv_axi axi (
    .clk          (clk),
    .rst_n        (rst_n),
    .ref_ar_valid (1'b0),
    .ref_ar_ready (ref_ar_ready),
    .ref_ar_addr  ('0),
    .ref_ar_len   (4'd0),
    .ref_r_valid  (ref_r_valid),
    .ref_r_data   (ref_r_data),
    .ref_r_last   (ref_r_last),
    .ref_r_error  (ref_r_error),
    .src_ar_valid (src_ar_valid),
    .src_ar_ready (src_ar_ready),
    .src_ar_addr  (src_ar_addr),
    .src_ar_len   (src_ar_len),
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

  jv_axi4_chk #(
    .READY_ALWAYS(1'b1)
  ) axi_check (
    .clk    (clk),
    .rst_n  (rst_n),
    .awid   (m_axi_awid),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .awsize (m_axi_awsize),
    .awburst(m_axi_awburst),
    .awlock (m_axi_awlock),
    .awcache(m_axi_awcache),
    .awprot (m_axi_awprot),
    .awqos  (m_axi_awqos),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata  (m_axi_wdata),
    .wstrb  (m_axi_wstrb),
    .wlast  (m_axi_wlast),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .bid    (m_axi_bid),
    .bresp  (m_axi_bresp),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready),
    .arid   (m_axi_arid),
    .araddr (m_axi_araddr),
    .arlen  (m_axi_arlen),
    .arsize (m_axi_arsize),
    .arburst(m_axi_arburst),
    .arlock (m_axi_arlock),
    .arcache(m_axi_arcache),
    .arprot (m_axi_arprot),
    .arqos  (m_axi_arqos),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rid    (m_axi_rid),
    .rdata  (m_axi_rdata),
    .rresp  (m_axi_rresp),
    .rlast  (m_axi_rlast),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready)
  );

  jv_busy_chk #(
    .BOUND(`JV_STAGE_BOUND)
  ) busy_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .stat_valid (stat_valid),
    .stat_cycles(stat_cycles)
  );

  logic progress;

  jv_watchdog #(
    .NAME      ("watchdog"),
    .LIMIT     (4_000_000),
    .IDLE_LIMIT(30_000)
  ) watchdog (
    .clk     (clk),
    .progress(progress)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------------------------
  // Failures
  // ---------------------------------------------------------------------------------------------

  int failures;
  longint unsigned cycle;
  jv_rng rng;

  function automatic void fail(string text);
    failures++;
    if (failures <= REPORT_LIMIT) $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  always @(posedge clk) cycle++;

  // ---------------------------------------------------------------------------------------------
  // Pictures and expected slot contents
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    int width;
    int height;
    bit ten_bit;
    longint unsigned luma;
    longint unsigned chroma;
    int luma_stride;
    int chroma_stride;
  } layout_t;

  jv_picture pictures [int];

  function automatic int clamp(int value, int low, int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  // Sample of a plane of the CTU (col, row) at CTU-relative (x, y), with edge replication
  function automatic int ctu_sample(jv_picture picture, int col, int row, int plane, int x, int y);
    int size = plane == JV_PLANE_Y ? 64 : 32;
    int px = clamp(col * size + x, 0, picture.plane_width(plane) - 1);
    int py = clamp(row * size + y, 0, picture.plane_height(plane) - 1);
    return int'(picture.get(plane, px, py));
  endfunction

  function automatic int decimated_sample(jv_picture picture, int col, int row, int x, int y);
    int sum = 0;
    for (int j = 0; j < 4; j++) begin
      for (int i = 0; i < 4; i++) sum += ctu_sample(picture, col, row, JV_PLANE_Y, 4 * x + i, 4 * y + j);
    end
    return (sum + 8) >> 4;
  endfunction

  function automatic logic [639:0] expect_block(jv_picture picture, int col, int row, int plane, int block_x,
                                                int block_y);
    logic [639:0] data = '0;
    for (int y = 0; y < 8; y++) begin
      for (int x = 0; x < 8; x++) begin
        int value;
        if (plane == 3) value = decimated_sample(picture, col, row, 8 * block_x + x, 8 * block_y + y);
        else value = ctu_sample(picture, col, row, plane, 8 * block_x + x, 8 * block_y + y);
        data[10*(8*y+x)+:10] = 10'(value);
      end
    end
    return data;
  endfunction

  // Neighbor group: above lines run from x = -1, left columns from y = 0
  function automatic void expect_neighbor(jv_picture picture, int col, int row, int line, int group,
                                          output logic [79:0] data, output logic [79:0] mask);
    int plane = line < 2 ? JV_PLANE_Y : (line < 4 ? JV_PLANE_CB : JV_PLANE_CR);
    int size = plane == JV_PLANE_Y ? 64 : 32;
    bit above = line % 2 == 0;
    int length = above ? 2 * size + 1 : size;
    data = '0;
    mask = '0;
    for (int i = 0; i < 8; i++) begin
      int position = 8 * group + i;
      if (position < length) begin
        int value = above ? ctu_sample(picture, col, row, plane, position - 1, -1) :
                            ctu_sample(picture, col, row, plane, -1, position);
        data[10*i+:10] = 10'(value);
        mask[10*i+:10] = '1;
      end
    end
  endfunction

  function automatic int neighbor_groups(int line);
    case (line)
      0: return 17;
      1: return 8;
      2, 4: return 9;
      default: return 4;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Descriptors
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    logic [`JV_DESC_W-1:0] desc;
    int index;
    int col;
    int row;
  } ctu_t;

  ctu_t desc_queue [$];
  ctu_t sent [$];
  int desc_gap;

  function automatic logic [`JV_DESC_W-1:0] make_desc(int width, int height, int index, int address, int qp);
    logic [`JV_DESC_W-1:0] desc = '0;
    int columns = jv_ctu_columns(width);
    int rows = jv_ctu_rows(height);
    int col = address % columns;
    int row = address / columns;
    desc[`JV_DESC_ADDR] = 16'(address);
    desc[`JV_DESC_COL] = 6'(col);
    desc[`JV_DESC_ROW] = 6'(row);
    desc[`JV_DESC_QP] = 7'(qp);
    desc[`JV_DESC_WIDTH] = 7'(width - 64 * col < 64 ? width - 64 * col : 64);
    desc[`JV_DESC_HEIGHT] = 7'(height - 64 * row < 64 ? height - 64 * row : 64);
    desc[`JV_DESC_PIC] = 8'(index);
    desc[`JV_DESC_FIRST] = address == 0;
    desc[`JV_DESC_LAST] = address == columns * rows - 1;
    desc[`JV_DESC_INTRA] = 1'b0;
    desc[`JV_DESC_REFRESH] = 1'b0;
    desc[`JV_DESC_ROW_FIRST] = col == 0;
    desc[`JV_DESC_ROW_LAST] = col == columns - 1;
    return desc;
  endfunction

  // Offer descriptors in order; an abort withdraws the one on offer
  always @(posedge clk) begin
    if (!rst_n) begin
      ctu_valid <= 1'b0;
      ctu_desc <= '0;
    end else begin
      if (ctu_valid && ctu_ready && !aborting) begin
        sent.push_back(desc_queue.pop_front());
      end
      if (aborting) begin
        ctu_valid <= 1'b0;
      end else if (!ctu_valid || ctu_ready) begin
        if (desc_queue.size() > 0 && !rng.chance(desc_gap)) begin
          ctu_valid <= 1'b1;
          ctu_desc <= desc_queue[0].desc;
        end else begin
          ctu_valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // SEARCH side: take loaded CTUs and check slot order
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    ctu_t ctu;
    int id;
    int slot;
    int reads_left;
    int pass;
    longint unsigned hold_until;
  } loaded_t;

  loaded_t loaded [$];
  int out_stall;
  int next_slot;
  int loaded_count;
  int released_count;
  int stat_count;
  int stat_max;
  longint unsigned stat_total;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
      next_slot = 0;
    end else begin
      if (out_valid && out_ready && !aborting) begin
        loaded_t entry;
        if (sent.size() == 0) begin
          fail($sformatf("loaded CTU %0d with no descriptor taken", out_desc[`JV_DESC_ADDR]));
        end else begin
          entry.ctu = sent.pop_front();
          if (out_desc[62:0] !== entry.ctu.desc[62:0]) begin
            fail($sformatf("loaded descriptor %h, expected %h", out_desc, entry.ctu.desc));
          end
          if (next_slot >= 0 && int'(out_slot) != next_slot) begin
            fail($sformatf("CTU %0d of picture %0d loaded into slot %0d, ring order gives %0d", entry.ctu.col +
                           entry.ctu.row * 64, entry.ctu.index, out_slot, next_slot));
          end
          if (out_slot >= 3'(SLOTS)) fail($sformatf("slot number %0d", out_slot));
          next_slot = (int'(out_slot) + 1) % SLOTS;
          entry.slot = int'(out_slot);
          entry.id = ++entry_ids;
          entry.reads_left = 0;
          entry.pass = 0;
          entry.hold_until = 0;
          loaded.push_back(entry);
          loaded_count++;
          if (loaded.size() > SLOTS) fail($sformatf("%0d CTUs loaded and not released", loaded.size()));
          queue_slot_reads(loaded.size() - 1);
        end
      end
      out_ready <= !aborting && !rng.chance(out_stall);
      if (stat_valid) begin
        stat_count++;
        stat_total += stat_cycles;
        if (int'(stat_cycles) > stat_max) stat_max = int'(stat_cycles);
        check_load_schedule(out_desc, int'(stat_cycles));
      end
    end
  end

  // Busy cycles of a CTU against the frame build's LOAD schedule, (3 * h / 2) * ceil(bytes * w / 32) + 32
  // with at most 64 cycles of fill and drain
  int schedule_checked;
  int cut_worst;
  int cut_worst_figure;

  function automatic void check_load_schedule(logic [`JV_DESC_W-1:0] desc, int cycles);
    int width = int'(desc[`JV_DESC_WIDTH]);
    int height = int'(desc[`JV_DESC_HEIGHT]);
    int bytes = pic_ten_bit ? 2 : 1;
    int figure = (3 * height / 2) * ((bytes * width + 31) / 32) + 32;
    schedule_checked++;
    if (cycles < figure || cycles > figure + 64) begin
      fail($sformatf("CTU %0d (%0dx%0d at %0d bits) took %0d LOAD busy cycles, the schedule gives %0d plus at most 64",
                     desc[`JV_DESC_ADDR], width, height, pic_ten_bit ? 10 : 8, cycles, figure));
    end
    if ((width < 64 || height < 64) && cycles > cut_worst) begin
      cut_worst = cycles;
      cut_worst_figure = figure;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Read ports: every block and neighbor group of a slot, spread over the four ports
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    bit neighbor;
    int entry_id;
    int slot;
    int plane;
    int block_x;
    int block_y;
    logic [639:0] expected;
    logic [639:0] mask;
    bit valid;
  } read_t;

  read_t read_queue [2][PORTS][$];
  read_t pipe [2][PORTS][READ_LATENCY+1];
  bit spread_reads;
  int read_gap;
  int entry_ids;
  longint unsigned block_reads;
  longint unsigned neighbor_reads;
  longint unsigned concurrent_cycles;
  bit stop_reads;
  logic [7:0] slot_busy;

  // Entries are found by id, because the loaded list shifts as slots are released
  function automatic int find_entry(int id);
    foreach (loaded[i]) if (loaded[i].id == id) return i;
    return -1;
  endfunction

  // Every read of one pass goes through one port, as each stage reads only its own CTU's slot. With
  // +spread_reads=1 the reads of a slot are spread over all ports, which then take turns on the slot, because
  // two ports never address one slot in the same cycle.
  function automatic void queue_slot_reads(int position);
    ctu_t ctu = loaded[position].ctu;
    jv_picture picture = pictures[ctu.index];
    int id = loaded[position].id;
    int count = 0;
    int port = rng.range(0, PORTS - 1);
    for (int plane = 0; plane < 4; plane++) begin
      int blocks = plane == 0 ? 8 : (plane == 3 ? 2 : 4);
      for (int by = 0; by < blocks; by++) begin
        for (int bx = 0; bx < blocks; bx++) begin
          read_t request;
          request.neighbor = 1'b0;
          request.entry_id = id;
          request.slot = loaded[position].slot;
          request.plane = plane;
          request.block_x = bx;
          request.block_y = by;
          request.expected = expect_block(picture, ctu.col, ctu.row, plane, bx, by);
          request.mask = '1;
          request.valid = 1'b1;
          read_queue[0][spread_reads ? rng.range(0, PORTS - 1) : port].push_back(request);
          count++;
        end
      end
    end
    for (int line = 0; line < 6; line++) begin
      for (int group = 0; group < neighbor_groups(line); group++) begin
        read_t request;
        logic [79:0] data;
        logic [79:0] mask;
        expect_neighbor(picture, ctu.col, ctu.row, line, group, data, mask);
        request.neighbor = 1'b1;
        request.entry_id = id;
        request.slot = loaded[position].slot;
        request.plane = line;
        request.block_x = group;
        request.block_y = 0;
        request.expected = 640'(data);
        request.mask = 640'(mask);
        request.valid = 1'b1;
        read_queue[1][spread_reads ? rng.range(0, PORTS - 1) : port].push_back(request);
        count++;
      end
    end
    loaded[position].reads_left = count;
    loaded[position].pass++;
  endfunction

  function automatic string row_text(logic [639:0] data);
    string text = "";
    for (int i = 0; i < 8; i++) text = {text, $sformatf(" %0d", data[10*i+:10])};
    return text;
  endfunction

  function automatic void finish_read(read_t request, logic [639:0] data);
    int position = find_entry(request.entry_id);
    if ((data & request.mask) !== (request.expected & request.mask)) begin
      if (request.neighbor) begin
        fail($sformatf("slot %0d neighbor line %0d group %0d is %h, expected %h", request.slot, request.plane,
                       request.block_x, data[79:0] & request.mask[79:0], request.expected[79:0]));
      end else begin
        fail($sformatf("slot %0d plane %0d block (%0d, %0d) differs: first samples %s, expected %s", request.slot,
                       request.plane, request.block_x, request.block_y, row_text(data), row_text(request.expected)));
      end
    end
    if (position >= 0) loaded[position].reads_left--;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_en <= '0;
      nb_en <= '0;
      for (int kind = 0; kind < 2; kind++) begin
        for (int port = 0; port < PORTS; port++) begin
          read_queue[kind][port].delete();
          for (int stage = 0; stage <= READ_LATENCY; stage++) pipe[kind][port][stage].valid = 1'b0;
        end
      end
    end else begin
      if ($countones(rd_en | nb_en) >= 2) concurrent_cycles++;
      slot_busy = '0;
      for (int port = 0; port < PORTS; port++) begin

        // Compare the data of the requests made READ_LATENCY cycles ago
        if (pipe[0][port][READ_LATENCY].valid) finish_read(pipe[0][port][READ_LATENCY], rd_data[640*port+:640]);
        if (pipe[1][port][READ_LATENCY].valid) begin
          finish_read(pipe[1][port][READ_LATENCY], 640'(nb_data[80*port+:80]));
        end
        for (int kind = 0; kind < 2; kind++) begin
          for (int stage = READ_LATENCY; stage > 0; stage--) pipe[kind][port][stage] = pipe[kind][port][stage - 1];
          pipe[kind][port][0].valid = 1'b0;
        end

        // Issue the next request of each port
        if (read_queue[0][port].size() > 0 && !stop_reads && !rng.chance(read_gap) &&
            !slot_busy[read_queue[0][port][0].slot]) begin
          automatic read_t request = read_queue[0][port].pop_front();
          slot_busy[request.slot] = 1'b1;
          rd_en[port] <= 1'b1;
          rd_slot[3*port+:3] <= 3'(request.slot);
          rd_plane[2*port+:2] <= 2'(request.plane);
          rd_block_x[3*port+:3] <= 3'(request.block_x);
          rd_block_y[3*port+:3] <= 3'(request.block_y);
          pipe[0][port][0] = request;
          block_reads++;
        end else begin
          rd_en[port] <= 1'b0;
          rd_slot[3*port+:3] <= 3'(rng.next());
          rd_plane[2*port+:2] <= 2'(rng.next());
        end
        if (read_queue[1][port].size() > 0 && !stop_reads && !rng.chance(read_gap) &&
            !slot_busy[read_queue[1][port][0].slot]) begin
          automatic read_t request = read_queue[1][port].pop_front();
          slot_busy[request.slot] = 1'b1;
          nb_en[port] <= 1'b1;
          nb_slot[3*port+:3] <= 3'(request.slot);
          nb_line[3*port+:3] <= 3'(request.plane);
          nb_group[5*port+:5] <= 5'(request.block_x);
          pipe[1][port][0] = request;
          neighbor_reads++;
        end else begin
          nb_en[port] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // RECON side: release slots in ring order after a second read just before the release
  // ---------------------------------------------------------------------------------------------

  int hold_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      src_release <= 1'b0;
    end else begin
      src_release <= 1'b0;
      if (!aborting && !src_release && loaded.size() > 0 && loaded[0].reads_left == 0) begin
        if (loaded[0].pass == 1) begin
          if (loaded[0].hold_until == 0) loaded[0].hold_until = cycle + longint'(rng.range(0, hold_max));
          if (cycle >= loaded[0].hold_until) queue_slot_reads(0);
        end else begin
          if (!src_cons_valid || int'(src_cons_slot) != loaded[0].slot) begin
            fail($sformatf("release of slot %0d: cons_valid %0d cons_slot %0d", loaded[0].slot, src_cons_valid,
                           src_cons_slot));
          end
          src_release <= 1'b1;
          void'(loaded.pop_front());
          released_count++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Client-side bookkeeping: ID, outstanding reads, idle and error reports
  // ---------------------------------------------------------------------------------------------

  int reads_outstanding;
  int idle_bad;
  longint unsigned outside_bursts;
  layout_t current_layout;

  // A burst stays inside the bytes of the picture's luma or CbCr lines
  function automatic bit burst_inside(longint unsigned addr, int len);
    longint unsigned last = addr + 64'(len) * 32 + 31;
    layout_t layout = current_layout;
    int bytes = layout.ten_bit ? 2 : 1;
    longint unsigned row_bytes = 64'(layout.width * bytes);
    for (int plane = 0; plane < 2; plane++) begin
      longint unsigned base = plane == 0 ? layout.luma : layout.chroma;
      longint unsigned stride = 64'(plane == 0 ? layout.luma_stride : layout.chroma_stride);
      longint unsigned rows = 64'(plane == 0 ? layout.height : layout.height / 2);
      if (addr >= base && addr < base + rows * stride) begin
        longint unsigned line_start = base + ((addr - base) / stride) * stride;
        return last < line_start + ((row_bytes + 31) & ~64'd31);
      end
    end
    return 1'b0;
  endfunction
  longint unsigned error_reports [longint unsigned];
  bit abort_phase;
  bit ar_after_abort;
  bit ar_pending;
  bit aborting_before;
  longint unsigned abort_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_outstanding = 0;
      idle_bad = 0;
      ar_pending = 1'b0;
      aborting_before = 1'b0;
    end else begin
      if (src_ar_valid && src_ar_ready) begin
        reads_outstanding++;
        if (!burst_inside(64'(src_ar_addr), int'(src_ar_len))) begin
          outside_bursts++;
          if (outside_bursts <= 3) begin
            $display("note: source burst %h of %0d beats reaches outside the picture's planes", src_ar_addr,
                     src_ar_len + 1);
          end
        end
      end
      if (src_r_valid && src_r_last) reads_outstanding--;
      if (m_axi_arvalid && m_axi_arid !== `JV_AXI_ID_SRC) fail($sformatf("source read with id %0d", m_axi_arid));
      if (m_axi_awvalid || m_axi_wvalid) fail("write request from the source path");
      if (err_valid) begin
        if (err_write) fail($sformatf("write error reported at %h", err_addr));
        error_reports[64'(err_addr)] = error_reports.exists(64'(err_addr)) ? error_reports[64'(err_addr)] + 1 : 1;
      end
      if (abort_phase && aborting_before && src_ar_valid && !ar_pending && !ar_after_abort) begin
        ar_after_abort = 1'b1;
        $display("note: new source read %h presented %0d cycles after the abort was raised", src_ar_addr,
                 cycle - abort_cycle);
      end
      ar_pending = src_ar_valid && !src_ar_ready;
      aborting_before = aborting;

      // Idle only with nothing outstanding; one cycle of lag is allowed
      if (idle && reads_outstanding != 0) idle_bad++;
      else idle_bad = 0;
      if (idle_bad == 3) fail($sformatf("idle high with %0d source reads outstanding", reads_outstanding));
    end
  end

  assign progress = !rst_n || (m_axi_rvalid && m_axi_rready) || (out_valid && out_ready) || src_release ||
                    (rd_en != 0) || (nb_en != 0) || aborting;

  // ---------------------------------------------------------------------------------------------
  // Scenario
  // ---------------------------------------------------------------------------------------------


  longint unsigned next_base;
  int picture_index;

  // Planes are placed 1 MB apart, so that a read past a plane's last line meets no other plane
  function automatic layout_t place(int width, int height, bit ten_bit);
    layout_t layout;
    int extra = rng.range(0, 3) * 32;
    layout.width = width;
    layout.height = height;
    layout.ten_bit = ten_bit;
    layout.luma_stride = jv_min_stride(width, ten_bit) + extra;
    layout.chroma_stride = jv_min_stride(width, ten_bit) + rng.range(0, 3) * 32;
    layout.luma = next_base + 64'(rng.range(0, 63)) * 32;
    layout.chroma = layout.luma + 64'(height) * 64'(layout.luma_stride) + 64'h10_0000 + 64'(rng.range(1, 200)) * 32;
    next_base = (layout.chroma + 64'(height / 2) * 64'(layout.chroma_stride) + 64'h10_0000) & ~64'hFFFF;
    return layout;
  endfunction

  function automatic jv_picture make_picture(int width, int height, bit ten_bit, string content);
    jv_picture picture = new(width, height, ten_bit);
    if (content == "pattern") begin
      for (int plane = 0; plane < 3; plane++) begin
        for (int y = 0; y < picture.plane_height(plane); y++) begin
          for (int x = 0; x < picture.plane_width(plane); x++) begin
            picture.set(plane, x, y, 16'((x * 5 + y * 3 + (x * y) % 13 + plane * 97) % (picture.max_value() + 1)));
          end
        end
      end
    end else begin
      picture.fill_random(rng);
    end
    return picture;
  endfunction

  // Wait until every loaded CTU is released and the stage is idle, then set the next picture
  task automatic wait_empty(string label);
    longint unsigned start = cycle;
    while (desc_queue.size() != 0 || sent.size() != 0 || loaded.size() != 0 || ctu_valid || !idle) begin
      @(posedge clk);
      if (cycle - start > 400000) begin
        fail($sformatf("%s: pipeline not empty after %0d cycles (queued %0d, taken %0d, loaded %0d, idle %0d)",
                       label, cycle - start, desc_queue.size(), sent.size(), loaded.size(), idle));
        return;
      end
    end
  endtask

  task automatic start_picture(layout_t layout, string content);
    jv_picture picture = make_picture(layout.width, layout.height, layout.ten_bit, content);
    int index = picture_index;
    int qp = layout.ten_bit ? rng.range(-12, 51) : rng.range(0, 51);
    int columns = jv_ctu_columns(layout.width);
    picture_index = (picture_index + 1) % 256;
    pictures[index] = picture;
    current_layout = layout;
    mem.load_picture(picture, layout.luma, layout.chroma, layout.luma_stride, layout.chroma_stride);
    pic_width <= 12'(layout.width);
    pic_ten_bit <= layout.ten_bit;
    pic_src_luma <= layout.luma[`JV_ADDR_W-1:0];
    pic_src_chroma <= layout.chroma[`JV_ADDR_W-1:0];
    pic_src_luma_stride <= 16'(layout.luma_stride);
    pic_src_chroma_stride <= 16'(layout.chroma_stride);
    @(posedge clk);
    $display("picture %0d: %0dx%0d at %0d bits, %s content, luma %h stride %0d, chroma %h stride %0d", index,
             layout.width, layout.height, layout.ten_bit ? 10 : 8, content, layout.luma, layout.luma_stride,
             layout.chroma, layout.chroma_stride);
    for (int address = 0; address < columns * jv_ctu_rows(layout.height); address++) begin
      ctu_t ctu;
      ctu.desc = make_desc(layout.width, layout.height, index, address, qp);
      ctu.index = index;
      ctu.col = address % columns;
      ctu.row = address / columns;
      desc_queue.push_back(ctu);
    end
  endtask

  // Beats of a byte span of one line, from 32-byte aligned line starts
  function automatic int span_beats(int first_byte, int end_byte);
    return (end_byte + 31) / 32 - first_byte / 32;
  endfunction

  // Source beats of the architecture's traffic table: the whole CTU (384 beats at 10 bits) plus the above
  // luma and CbCr lines of 129 and 130 samples, each of which can touch one beat more than its length
  function automatic longint unsigned traffic_bound(layout_t layout);
    int bytes = layout.ten_bit ? 2 : 1;
    int above = 2 * ((130 * bytes + 31) / 32 + 1);
    return 64'(jv_ctu_columns(layout.width) * jv_ctu_rows(layout.height)) * 64'((layout.ten_bit ? 384 : 192) + above);
  endfunction

  // Beats of the CTU lines that lie inside the picture, for comparison
  function automatic longint unsigned inside_beats(layout_t layout);
    longint unsigned beats = 0;
    int bytes = layout.ten_bit ? 2 : 1;
    for (int row = 0; row < jv_ctu_rows(layout.height); row++) begin
      for (int col = 0; col < jv_ctu_columns(layout.width); col++) begin
        int x0 = 64 * col;
        int width = layout.width - x0 < 64 ? layout.width - x0 : 64;
        int height = layout.height - 64 * row < 64 ? layout.height - 64 * row : 64;
        beats += 64'(height + height / 2) * 64'(span_beats(x0 * bytes, (x0 + width) * bytes));
      end
    end
    return beats;
  endfunction

  // Beats that LOAD reads: the CTU lines and the above lines, each only as far as the picture reaches
  function automatic longint unsigned expected_beats(layout_t layout);
    longint unsigned beats = 0;
    int bytes = layout.ten_bit ? 2 : 1;
    int last_beat = (layout.width * bytes - 1) / 32;
    for (int row = 0; row < jv_ctu_rows(layout.height); row++) begin
      for (int col = 0; col < jv_ctu_columns(layout.width); col++) begin
        int height = layout.height - 64 * row < 64 ? layout.height - 64 * row : 64;
        int first = 2 * bytes * col;
        int above_first = col == 0 ? first : first - 1;
        int above_last = first + 4 * bytes - 1 < last_beat ? first + 4 * bytes - 1 : last_beat;
        int body_last = first + 2 * bytes - 1 < last_beat ? first + 2 * bytes - 1 : last_beat;
        beats += 64'(2 * (above_last - above_first + 1));
        beats += 64'(height + height / 2) * 64'(body_last - first + 1);
      end
    end
    return beats;
  endfunction

  task automatic run_picture(layout_t layout, string content);
    longint unsigned beats_before = mem.rd_beats[1];
    longint unsigned start = cycle;
    longint unsigned beats;
    longint unsigned bound = traffic_bound(layout);
    int ctus = jv_ctu_columns(layout.width) * jv_ctu_rows(layout.height);
    int released_before = released_count;
    longint unsigned outside_before = outside_bursts;
    start_picture(layout, content);
    wait_empty("picture");
    beats = mem.rd_beats[1] - beats_before;
    $display("picture %0d done: %0d CTUs in %0d cycles, %0d source beats (%0.1f per CTU), traffic table %0d, lines inside the picture %0d",
             picture_index - 1, released_count - released_before, cycle - start, beats,
             real'(beats) / real'(ctus), bound, inside_beats(layout));
    if (released_count - released_before != ctus) begin
      fail($sformatf("%0d CTUs released, picture has %0d", released_count - released_before, ctus));
    end
    $display("picture %0d: %0d source bursts reach outside the picture's planes", picture_index - 1,
             outside_bursts - outside_before);
    if (beats > bound) begin
      fail($sformatf("%0d source beats for the picture, above the %0d of the traffic table", beats, bound));
    end
    if (beats != expected_beats(layout)) begin
      fail($sformatf("%0d source beats for the picture, the lines inside it take %0d", beats, expected_beats(layout)));
    end
    if (outside_bursts != outside_before) begin
      fail($sformatf("%0d source bursts read outside the picture's planes", outside_bursts - outside_before));
    end
  endtask

  // Abort with source reads outstanding, then check that the stage empties and loads a new picture
  task automatic run_abort(int width, int height, bit ten_bit);
    longint unsigned start;
    int wait_loaded = jv_plusarg_int("abort_after", 2);
    start_picture(place(width, height, ten_bit), "random");
    start = cycle;
    while (!(loaded_count >= wait_loaded && reads_outstanding > 0 && mem.rd_queue[1].size() > 0)) begin
      @(posedge clk);
      if (cycle - start > 200000) begin
        fail("abort: no moment with source reads outstanding");
        break;
      end
    end
    $display("abort: raised at cycle %0d with %0d source reads outstanding, %0d CTUs loaded and held", cycle,
             reads_outstanding, loaded.size());
    aborting <= 1'b1;
    abort_cycle = cycle;
    abort_phase = 1'b1;
    @(posedge clk);
    ar_after_abort = 1'b0;
    stop_reads = 1'b1;

    // Wait for idle, which must not come before the outstanding reads are complete
    start = cycle;
    while (!idle) begin
      @(posedge clk);
      if (cycle - start > ABORT_LIMIT) begin
        fail($sformatf("abort: idle not raised within %0d cycles (%0d reads outstanding)", ABORT_LIMIT,
                       reads_outstanding));
        break;
      end
    end
    $display("abort: idle after %0d cycles", cycle - start);
    repeat (4) @(posedge clk);
    if (reads_outstanding != 0) fail($sformatf("abort: %0d reads outstanding after idle", reads_outstanding));
    if (ar_after_abort) fail("abort: source read requested during the abort");
    if (src_cons_valid) fail($sformatf("abort: ring not flushed, slot %0d still filled", src_cons_slot));
    if (out_valid) fail("abort: a loaded CTU still offered after the abort");

    // Drop the testbench state of the aborted picture and end the abort
    desc_queue.delete();
    sent.delete();
    loaded.delete();
    for (int kind = 0; kind < 2; kind++) begin
      for (int port = 0; port < PORTS; port++) read_queue[kind][port].delete();
    end
    repeat (3) @(posedge clk);
    aborting <= 1'b0;
    abort_phase = 1'b0;
    stop_reads = 1'b0;
    next_slot = -1;
    @(posedge clk);
    if (!idle) fail("abort: idle low after the abort with nothing to do");
  endtask

  function automatic void check_errors();
    int expected = 0;
    foreach (mem.error_log[i]) begin
      if (!mem.error_log[i].write) begin
        expected++;
        if (!error_reports.exists(mem.error_log[i].addr)) begin
          fail($sformatf("no error report for the read burst at %h", mem.error_log[i].addr));
        end
      end
    end
    foreach (error_reports[addr]) begin
      bit found = 1'b0;
      foreach (mem.error_log[i]) if (mem.error_log[i].addr == addr) found = 1'b1;
      if (!found) fail($sformatf("error report at %h, which had no error response", addr));
    end
    $display("errors: %0d read bursts answered with an error, %0d addresses reported", expected,
             error_reports.size());
  endfunction

  // Error spans on a few luma lines and the first chroma line of a picture
  function automatic void add_error_spans(layout_t layout);
    for (int i = 0; i < 4; i++) begin
      longint unsigned low = layout.luma + 64'(rng.range(0, layout.height - 1)) * 64'(layout.luma_stride);
      mem.add_error_range(low, low + 64'(rng.range(1, 3)) * 64 - 1, 2'(rng.range(2, 3)), 1'b1, 1'b0);
    end
    mem.add_error_range(layout.chroma, layout.chroma + 63, JV_RESP_SLVERR, 1'b1, 1'b0);
  endfunction

  // Read WxHxBITS
  function automatic bit parse_picture(string item, output int width, output int height, output int bits);
    int values [3];
    int field = 0;
    values = '{0, 0, 0};
    for (int i = 0; i < item.len(); i++) begin
      if (item[i] == "x") begin
        field++;
        if (field > 2) return 1'b0;
      end else if (item[i] >= "0" && item[i] <= "9") begin
        values[field] = values[field] * 10 + int'(item[i] - "0");
      end else begin
        return 1'b0;
      end
    end
    width = values[0];
    height = values[1];
    bits = values[2];
    return field == 2 && (bits == 8 || bits == 10) && width > 0 && height > 0;
  endfunction

  initial begin
    string scenario;
    int width;
    int height;
    int bits;
    failures = 0;
    cycle = 0;
    rng = new("tb");
    rst_n = 1'b0;
    aborting = 1'b0;
    pic_width = '0;
    pic_ten_bit = 1'b0;
    pic_src_luma = '0;
    pic_src_chroma = '0;
    pic_src_luma_stride = '0;
    pic_src_chroma_stride = '0;
    src_release = 1'b0;
    loaded_count = 0;
    released_count = 0;
    stat_count = 0;
    stat_max = 0;
    schedule_checked = 0;
    cut_worst = 0;
    cut_worst_figure = 0;
    stat_total = 0;
    entry_ids = 0;
    block_reads = 0;
    neighbor_reads = 0;
    concurrent_cycles = 0;
    stop_reads = 1'b0;
    outside_bursts = 0;
    abort_phase = 1'b0;
    ar_after_abort = 1'b0;
    picture_index = jv_plusarg_int("first_index", 0);
    next_base = MEMORY_BASE;
    desc_gap = jv_plusarg_int("desc_gap", 200);
    out_stall = jv_plusarg_int("out_stall", 200);
    read_gap = jv_plusarg_int("read_gap", 100);
    hold_max = jv_plusarg_int("hold_max", 3000);
    spread_reads = jv_plusarg_int("spread_reads", 0) != 0;
    scenario = jv_plusarg_string("scenario", "pictures");
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("tb_src: scenario %s, seed %0d", scenario, jv_plusarg_int("seed", 1));

    case (scenario)
      // Pictures listed as +pictures=WxHxBITS[,...] with +content=random or pattern
      "pictures": begin
        automatic string list = jv_plusarg_string("pictures", "128x128x8");
        automatic string content = jv_plusarg_string("content", "random");
        automatic int position = 0;
        while (position < list.len()) begin
          automatic int end_at = position;
          automatic string item;
          while (end_at < list.len() && list[end_at] != ",") end_at++;
          item = list.substr(position, end_at - 1);
          if (!parse_picture(item, width, height, bits)) begin
            fail($sformatf("unreadable picture %s", item));
            break;
          end
          begin
            automatic layout_t layout = place(width, height, bits == 10);
            if (jv_plusarg_int("errors", 0) != 0) add_error_spans(layout);
            run_picture(layout, content);
          end
          position = end_at + 1;
        end
      end
      "abort": begin
        run_abort(256, 192, 1'b1);
        run_picture(place(192, 120, 1'b0), "random");
        run_abort(128, 128, 1'b0);
        run_picture(place(200, 72, 1'b1), "random");
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    // Final checks
    repeat (20) @(posedge clk);
    if (!idle) fail("idle low at the end");
    if (src_cons_valid) fail("a source slot is still filled at the end");
    check_errors();
    $display("reads: %0d block reads and %0d neighbor reads checked over %0d CTUs loaded and %0d released, %0d cycles with two or more ports reading",
             block_reads, neighbor_reads, loaded_count, released_count, concurrent_cycles);
    $display("LOAD busy cycles: %0d CTUs reported, max %0d, mean %0d (bound %0d)", stat_count, stat_max,
             stat_count == 0 ? 0 : int'(stat_total / longint'(stat_count)), `JV_STAGE_BOUND);
    if (stat_count < released_count) fail($sformatf("%0d busy reports for %0d CTUs", stat_count, released_count));
    $display("LOAD schedule: %0d CTUs checked, worst CTU cut by the picture edge %0d busy cycles against %0d",
             schedule_checked, cut_worst, cut_worst_figure);
    if (schedule_checked != stat_count) fail("a busy report was not checked against the schedule");
    mem.print_counts();
    if (axi_check.failures != 0) fail($sformatf("%0d AXI protocol checker failures", axi_check.failures));
    if (mem.legal_errors != 0) fail($sformatf("%0d illegal bursts seen by the memory", mem.legal_errors));
    if (released_count == 0) fail("no CTU was loaded");
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", failures);
    $finish;
  end

endmodule
