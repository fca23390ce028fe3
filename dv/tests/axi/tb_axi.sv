// AXI master testbench
`include "jv_defs.vh"

package tb_axi_pkg;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
  } span_t;

  // Error spans shared by the memory rules and the clients
  span_t read_spans[$];
  span_t write_spans[$];

  typedef struct {
    longint unsigned addr;
    int len;
    longint unsigned cycle;
  } read_burst_t;

  typedef struct {
    longint unsigned addr;
    int len;
    longint unsigned seq;
    bit error;
    longint unsigned cycle;
  } write_burst_t;

  // Messages and failures of every testbench module
  int failures = 0;

  // Tag of a data beat on the master W channel
  function automatic logic [31:0] beat_tag(int client, longint unsigned seq, int beat);
    return {8'(client), 16'(seq), 8'(beat)};
  endfunction

  function automatic void fail(string text);
    failures++;
    if (failures <= 30) $display("ERROR: %s", text);
  endfunction

  // Read regions hold a line pattern that depends only on the address
  function automatic bit [255:0] line_pattern(longint unsigned addr);
    bit [255:0] line;
    longint unsigned value = (addr >> 5) * 64'h9E37_79B9_7F4A_7C15 + 64'h0123_4567_89AB_CDEF;
    for (int i = 0; i < 4; i++) begin
      value ^= value >> 29;
      value *= 64'hBF58_476D_1CE4_E5B9;
      value ^= value >> 32;
      line[64*i+:64] = value;
    end
    return line;
  endfunction

  function automatic bit read_error_at(longint unsigned addr);
    foreach (read_spans[i]) begin
      if (addr + 31 >= read_spans[i].low && addr <= read_spans[i].high) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit write_error_at(longint unsigned addr);
    foreach (write_spans[i]) begin
      if (addr + 31 >= write_spans[i].low && addr <= write_spans[i].high) return 1'b1;
    end
    return 1'b0;
  endfunction

endpackage

// Read client driver
module tb_axi_reader
  import jv_tb_pkg::*;
  import tb_axi_pkg::*;
#(
  parameter string NAME = "reader",
  parameter longint unsigned BASE = 0,
  parameter int LINES = 2048
) (
  input  logic                      clk,
  input  logic                      rst_n,
  output logic                      ar_valid,
  input  logic                      ar_ready,
  output logic [`JV_ADDR_W-1:0]     ar_addr,
  output logic [3:0]                ar_len,
  input  logic                      r_valid,
  input  logic [`JV_AXI_DATA_W-1:0] r_data,
  input  logic                      r_last,
  input  logic                      r_error
);

  typedef read_burst_t burst_t;

  // Knobs
  bit enable;
  int gap;
  bit full;
  int limit;
  longint unsigned target;

  // Results
  burst_t outstanding [$];
  burst_t accepted_log [$];
  longint unsigned error_bursts [$];
  int error_beat_counts [$];
  longint unsigned issued;
  longint unsigned completed;
  longint unsigned beats;
  longint unsigned error_beats;
  longint unsigned latency_max;

  longint unsigned cycle;
  jv_rng rng;
  burst_t current;
  int beat;

  initial begin
    rng = new(NAME);
    enable = 1'b0;
    gap = 300;
    full = 1'b0;
    limit = 1000;
    target = 0;
    issued = 0;
    completed = 0;
    beats = 0;
    error_beats = 0;
    latency_max = 0;
    cycle = 0;
    beat = 0;
  end

  function automatic burst_t draw();
    burst_t burst;
    int line = rng.range(0, LINES - 1);
    int room;
    if (full) line = line & ~15;
    burst.addr = BASE + 64'(line) * 32;
    burst.len = full ? 15 : (rng.chance(300) ? 15 : rng.range(0, 15));
    room = (4096 - int'(burst.addr & 64'hFFF)) / 32 - 1;
    if (burst.len > room) burst.len = room;
    burst.cycle = cycle;
    return burst;
  endfunction

  function automatic int burst_error_beats(burst_t burst);
    int count = 0;
    for (int i = 0; i <= burst.len; i++) begin
      if (read_error_at(burst.addr + 64'(i) * 32)) count++;
    end
    return count;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      ar_valid <= 1'b0;
      ar_addr <= '0;
      ar_len <= '0;
      outstanding.delete();
      accepted_log.delete();
      error_bursts.delete();
      error_beat_counts.delete();
      beat = 0;
    end else begin

      // Check the data beat against the oldest burst
      if (r_valid) begin
        if (outstanding.size() == 0) begin
          fail($sformatf("%s: read beat with no burst outstanding", NAME));
        end else begin
          automatic burst_t burst = outstanding[0];
          automatic longint unsigned addr = burst.addr + 64'(beat) * 32;
          automatic bit expect_error = read_error_at(addr);
          beats++;
          if (r_data !== line_pattern(addr)) begin
            fail($sformatf("%s: data of %h (beat %0d of burst %h) is %h, expected %h", NAME, addr, beat,
                           burst.addr, r_data[63:0], line_pattern(addr) >> 0));
          end
          if (r_error !== expect_error) begin
            fail($sformatf("%s: error flag %0d on the beat at %h, expected %0d", NAME, r_error, addr, expect_error));
          end
          if (r_error) error_beats++;
          if (r_last !== (beat == burst.len)) begin
            fail($sformatf("%s: last flag %0d on beat %0d of %0d of burst %h", NAME, r_last, beat, burst.len + 1,
                           burst.addr));
          end
          if (beat == burst.len) begin
            if (cycle - burst.cycle > latency_max) latency_max = cycle - burst.cycle;
            void'(outstanding.pop_front());
            completed++;
            beat = 0;
          end else begin
            beat++;
          end
        end
      end

      // Record an accepted request
      if (ar_valid && ar_ready) begin
        current.cycle = cycle;
        outstanding.push_back(current);
        accepted_log.push_back(current);
        if (burst_error_beats(current) != 0) begin
          error_bursts.push_back(current.addr);
          error_beat_counts.push_back(burst_error_beats(current));
        end
        issued++;
      end

      // Offer the next request
      if (!ar_valid || ar_ready) begin
        if (enable && issued < target && outstanding.size() < limit && !rng.chance(gap)) begin
          current = draw();
          ar_valid <= 1'b1;
          ar_addr <= current.addr[`JV_ADDR_W-1:0];
          ar_len <= 4'(current.len);
        end else begin
          ar_valid <= 1'b0;
        end
      end
    end
  end

endmodule

// Write client driver
module tb_axi_writer
  import jv_tb_pkg::*;
  import tb_axi_pkg::*;
#(
  parameter string NAME = "writer",
  parameter int CLIENT = 0,
  parameter longint unsigned BASE = 0,
  parameter int LINES = 1024
) (
  input  logic                      clk,
  input  logic                      rst_n,
  output logic                      aw_valid,
  input  logic                      aw_ready,
  output logic [`JV_ADDR_W-1:0]     aw_addr,
  output logic [3:0]                aw_len,
  output logic                      w_valid,
  input  logic                      w_ready,
  output logic [`JV_AXI_DATA_W-1:0] w_data,
  output logic [`JV_AXI_STRB_W-1:0] w_strb,
  output logic                      w_last,
  input  logic                      b_valid,
  input  logic                      b_error
);

  typedef write_burst_t burst_t;

  // Knobs
  bit enable;
  int aw_gap;
  int w_gap;
  bit w_early;
  longint unsigned target;
  int half;

  // Results
  burst_t accepted_log [$];
  longint unsigned error_bursts [$];
  bit [`JV_AXI_DATA_W-1:0] image [longint unsigned];
  longint unsigned created;
  longint unsigned aw_accepted;
  longint unsigned w_bursts;
  longint unsigned responses;
  longint unsigned error_responses;

  longint unsigned cycle;
  jv_rng rng;
  burst_t current;
  burst_t w_queue [$];
  burst_t b_queue [$];
  int w_beat;
  longint unsigned next_line;

  initial begin
    rng = new(NAME);
    enable = 1'b0;
    aw_gap = 300;
    w_gap = 200;
    w_early = 1'b1;
    target = 0;
    half = 0;
    created = 0;
    aw_accepted = 0;
    w_bursts = 0;
    responses = 0;
    error_responses = 0;
    cycle = 0;
    w_beat = 0;
    next_line = 0;
  end

  function automatic longint unsigned region_base();
    return BASE + 64'(half) * 64'(LINES) * 32;
  endfunction

  // Bursts walk through the region, so the image holds the last write of each line
  function automatic burst_t draw();
    burst_t burst;
    int room;
    next_line += 64'(rng.range(0, 3));
    if (next_line >= 64'(LINES)) next_line = 64'(rng.range(0, 7));
    burst.addr = region_base() + next_line * 32;
    burst.len = rng.chance(300) ? 15 : rng.range(0, 15);
    room = (4096 - int'(burst.addr & 64'hFFF)) / 32 - 1;
    if (burst.len > room) burst.len = room;
    if (next_line + 64'(burst.len) >= 64'(LINES)) burst.len = int'(64'(LINES) - 1 - next_line);
    next_line += 64'(burst.len) + 1;
    burst.seq = created;
    burst.error = 1'b0;
    for (int i = 0; i <= burst.len; i++) begin
      if (write_error_at(burst.addr + 64'(i) * 32)) burst.error = 1'b1;
    end
    burst.cycle = cycle;
    return burst;
  endfunction

  function automatic bit [`JV_AXI_DATA_W-1:0] beat_data(burst_t burst, int beat);
    bit [`JV_AXI_DATA_W-1:0] data;
    for (int i = 0; i < `JV_AXI_DATA_W / 32; i++) data[32*i+:32] = rng.next();
    data[31:0] = beat_tag(CLIENT, burst.seq, beat);
    return data;
  endfunction

  function automatic int outstanding();
    return b_queue.size();
  endfunction

  // Start a fresh half of the region after a reset, whose interrupted writes leave unknown data
  function automatic void restart();
    half = 1 - half;
    image.delete();
    next_line = 0;
    created = 0;
    aw_accepted = 0;
    w_bursts = 0;
    responses = 0;
    error_responses = 0;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      aw_valid <= 1'b0;
      w_valid <= 1'b0;
      aw_addr <= '0;
      aw_len <= '0;
      w_data <= '0;
      w_strb <= '0;
      w_last <= 1'b0;
      accepted_log.delete();
      error_bursts.delete();
      w_queue.delete();
      b_queue.delete();
      w_beat = 0;
    end else begin

      // Check a response against the oldest burst
      if (b_valid) begin
        if (b_queue.size() == 0) begin
          fail($sformatf("%s: write response with no burst outstanding", NAME));
        end else begin
          automatic burst_t burst = b_queue.pop_front();
          if (w_bursts <= burst.seq) begin
            fail($sformatf("%s: response of burst %0d before its last data beat", NAME, burst.seq));
          end
          if (b_error !== burst.error) begin
            fail($sformatf("%s: response of burst %h has error %0d, expected %0d", NAME, burst.addr, b_error,
                           burst.error));
          end
          if (b_error) error_responses++;
          responses++;
        end
      end

      // Record an accepted request
      if (aw_valid && aw_ready) begin
        accepted_log.push_back(current);
        b_queue.push_back(current);
        if (current.error) error_bursts.push_back(current.addr);
        aw_accepted++;
      end

      // Offer the next request
      if (!aw_valid || aw_ready) begin
        if (enable && created < target && !rng.chance(aw_gap)) begin
          current = draw();
          created++;
          w_queue.push_back(current);
          aw_valid <= 1'b1;
          aw_addr <= current.addr[`JV_ADDR_W-1:0];
          aw_len <= 4'(current.len);
        end else begin
          aw_valid <= 1'b0;
        end
      end

      // Apply an accepted data beat to the image
      if (w_valid && w_ready) begin
        automatic longint unsigned key = (w_queue[0].addr >> 5) + 64'(w_beat);
        automatic bit [`JV_AXI_DATA_W-1:0] line = image.exists(key) ? image[key] : '0;
        for (int i = 0; i < `JV_AXI_STRB_W; i++) begin
          if (w_strb[i]) line[8*i+:8] = w_data[8*i+:8];
        end
        image[key] = line;
        if (w_beat == w_queue[0].len) begin
          void'(w_queue.pop_front());
          w_bursts++;
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      // Offer the next data beat, before its request is accepted when early data is allowed
      if (!w_valid || w_ready) begin
        if (w_queue.size() > 0 && (w_early || w_queue[0].seq < aw_accepted) && !rng.chance(w_gap)) begin
          w_valid <= 1'b1;
          w_data <= beat_data(w_queue[0], w_beat);
          w_strb <= rng.chance(500) ? '1 : `JV_AXI_STRB_W'({rng.next()});
          w_last <= w_beat == w_queue[0].len;
        end else begin
          w_valid <= 1'b0;
        end
      end
    end
  end

endmodule

module tb_axi;
  import jv_tb_pkg::*;
  import tb_axi_pkg::*;

  localparam longint unsigned REF_BASE = 64'h12_3456_0000;
  localparam longint unsigned SRC_BASE = 64'hAB_0000_0000;
  localparam longint unsigned REC_BASE = 64'h05_0010_0000;
  localparam longint unsigned SIDE_BASE = 64'hF0_0FF0_0000;
  localparam int READ_LINES = 2048;
  localparam int WRITE_LINES = 1024;
  localparam int RESET_CYCLES = 5;
  localparam int DRAIN_LIMIT = 200000;

  logic clk;
  logic rst_n;

  // Clients
  logic                      ref_ar_valid;
  logic                      ref_ar_ready;
  logic [`JV_ADDR_W-1:0]     ref_ar_addr;
  logic [3:0]                ref_ar_len;
  logic                      ref_r_valid;
  logic [`JV_AXI_DATA_W-1:0] ref_r_data;
  logic                      ref_r_last;
  logic                      ref_r_error;
  logic                      src_ar_valid;
  logic                      src_ar_ready;
  logic [`JV_ADDR_W-1:0]     src_ar_addr;
  logic [3:0]                src_ar_len;
  logic                      src_r_valid;
  logic [`JV_AXI_DATA_W-1:0] src_r_data;
  logic                      src_r_last;
  logic                      src_r_error;
  logic                      rec_aw_valid;
  logic                      rec_aw_ready;
  logic [`JV_ADDR_W-1:0]     rec_aw_addr;
  logic [3:0]                rec_aw_len;
  logic                      rec_w_valid;
  logic                      rec_w_ready;
  logic [`JV_AXI_DATA_W-1:0] rec_w_data;
  logic [`JV_AXI_STRB_W-1:0] rec_w_strb;
  logic                      rec_w_last;
  logic                      rec_b_valid;
  logic                      rec_b_error;
  logic                      side_aw_valid;
  logic                      side_aw_ready;
  logic [`JV_ADDR_W-1:0]     side_aw_addr;
  logic [3:0]                side_aw_len;
  logic                      side_w_valid;
  logic                      side_w_ready;
  logic [`JV_AXI_DATA_W-1:0] side_w_data;
  logic [`JV_AXI_STRB_W-1:0] side_w_strb;
  logic                      side_w_last;
  logic                      side_b_valid;
  logic                      side_b_error;

  // AXI4 master
  logic [`JV_AXI_ID_W-1:0]   m_axi_awid;
  logic [`JV_ADDR_W-1:0]     m_axi_awaddr;
  logic [`JV_AXI_LEN_W-1:0]  m_axi_awlen;
  logic [2:0]                m_axi_awsize;
  logic [1:0]                m_axi_awburst;
  logic                      m_axi_awlock;
  logic [3:0]                m_axi_awcache;
  logic [2:0]                m_axi_awprot;
  logic [3:0]                m_axi_awqos;
  logic                      m_axi_awvalid;
  logic                      m_axi_awready;
  logic [`JV_AXI_DATA_W-1:0] m_axi_wdata;
  logic [`JV_AXI_STRB_W-1:0] m_axi_wstrb;
  logic                      m_axi_wlast;
  logic                      m_axi_wvalid;
  logic                      m_axi_wready;
  logic [`JV_AXI_ID_W-1:0]   m_axi_bid;
  logic [1:0]                m_axi_bresp;
  logic                      m_axi_bvalid;
  logic                      m_axi_bready;
  logic [`JV_AXI_ID_W-1:0]   m_axi_arid;
  logic [`JV_ADDR_W-1:0]     m_axi_araddr;
  logic [`JV_AXI_LEN_W-1:0]  m_axi_arlen;
  logic [2:0]                m_axi_arsize;
  logic [1:0]                m_axi_arburst;
  logic                      m_axi_arlock;
  logic [3:0]                m_axi_arcache;
  logic [2:0]                m_axi_arprot;
  logic [3:0]                m_axi_arqos;
  logic                      m_axi_arvalid;
  logic                      m_axi_arready;
  logic [`JV_AXI_ID_W-1:0]   m_axi_rid;
  logic [`JV_AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0]                m_axi_rresp;
  logic                      m_axi_rlast;
  logic                      m_axi_rvalid;
  logic                      m_axi_rready;

  logic                      err_valid;
  logic                      err_write;
  logic [`JV_ADDR_W-1:0]     err_addr;
  logic                      idle;

  jv_axi dut (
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
    .src_ar_valid (src_ar_valid),
    .src_ar_ready (src_ar_ready),
    .src_ar_addr  (src_ar_addr),
    .src_ar_len   (src_ar_len),
    .src_r_valid  (src_r_valid),
    .src_r_data   (src_r_data),
    .src_r_last   (src_r_last),
    .src_r_error  (src_r_error),
    .rec_aw_valid (rec_aw_valid),
    .rec_aw_ready (rec_aw_ready),
    .rec_aw_addr  (rec_aw_addr),
    .rec_aw_len   (rec_aw_len),
    .rec_w_valid  (rec_w_valid),
    .rec_w_ready  (rec_w_ready),
    .rec_w_data   (rec_w_data),
    .rec_w_strb   (rec_w_strb),
    .rec_w_last   (rec_w_last),
    .rec_b_valid  (rec_b_valid),
    .rec_b_error  (rec_b_error),
    .side_aw_valid(side_aw_valid),
    .side_aw_ready(side_aw_ready),
    .side_aw_addr (side_aw_addr),
    .side_aw_len  (side_aw_len),
    .side_w_valid (side_w_valid),
    .side_w_ready (side_w_ready),
    .side_w_data  (side_w_data),
    .side_w_strb  (side_w_strb),
    .side_w_last  (side_w_last),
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
    .idle         (idle)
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

  tb_axi_reader #(
    .NAME ("ref"),
    .BASE (REF_BASE),
    .LINES(READ_LINES)
  ) ref_client (
    .clk     (clk),
    .rst_n   (rst_n),
    .ar_valid(ref_ar_valid),
    .ar_ready(ref_ar_ready),
    .ar_addr (ref_ar_addr),
    .ar_len  (ref_ar_len),
    .r_valid (ref_r_valid),
    .r_data  (ref_r_data),
    .r_last  (ref_r_last),
    .r_error (ref_r_error)
  );

  tb_axi_reader #(
    .NAME ("src"),
    .BASE (SRC_BASE),
    .LINES(READ_LINES)
  ) src_client (
    .clk     (clk),
    .rst_n   (rst_n),
    .ar_valid(src_ar_valid),
    .ar_ready(src_ar_ready),
    .ar_addr (src_ar_addr),
    .ar_len  (src_ar_len),
    .r_valid (src_r_valid),
    .r_data  (src_r_data),
    .r_last  (src_r_last),
    .r_error (src_r_error)
  );

  tb_axi_writer #(
    .NAME  ("rec"),
    .CLIENT(2),
    .BASE  (REC_BASE),
    .LINES (WRITE_LINES)
  ) rec_client (
    .clk     (clk),
    .rst_n   (rst_n),
    .aw_valid(rec_aw_valid),
    .aw_ready(rec_aw_ready),
    .aw_addr (rec_aw_addr),
    .aw_len  (rec_aw_len),
    .w_valid (rec_w_valid),
    .w_ready (rec_w_ready),
    .w_data  (rec_w_data),
    .w_strb  (rec_w_strb),
    .w_last  (rec_w_last),
    .b_valid (rec_b_valid),
    .b_error (rec_b_error)
  );

  tb_axi_writer #(
    .NAME  ("side"),
    .CLIENT(3),
    .BASE  (SIDE_BASE),
    .LINES (WRITE_LINES)
  ) side_client (
    .clk     (clk),
    .rst_n   (rst_n),
    .aw_valid(side_aw_valid),
    .aw_ready(side_aw_ready),
    .aw_addr (side_aw_addr),
    .aw_len  (side_aw_len),
    .w_valid (side_w_valid),
    .w_ready (side_w_ready),
    .w_data  (side_w_data),
    .w_strb  (side_w_strb),
    .w_last  (side_w_last),
    .b_valid (side_b_valid),
    .b_error (side_b_error)
  );

  logic progress;
  assign progress = (m_axi_arvalid && m_axi_arready) || (m_axi_rvalid && m_axi_rready) ||
                    (m_axi_wvalid && m_axi_wready) || (m_axi_bvalid && m_axi_bready) || !rst_n;

  jv_watchdog #(
    .NAME      ("watchdog"),
    .LIMIT     (3_000_000),
    .IDLE_LIMIT(20_000)
  ) watchdog (
    .clk     (clk),
    .progress(progress)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------------------------
  // Master-side monitor
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    int id;
    longint unsigned addr;
    int len;
  } request_t;

  request_t ar_events [$];
  request_t aw_events [$];
  logic [31:0] w_events [$];
  logic [31:0] aw_order [$];
  logic [31:0] w_order [$];
  longint unsigned order_checked;
  logic [31:0] w_current;
  bit w_in_burst;
  int w_next_beat;
  longint unsigned cycle;
  int idle_bad;
  int ready_low;
  longint unsigned read_beats;
  longint unsigned both_errors;
  longint unsigned err_reports [string];

  function automatic string error_key(bit write, longint unsigned addr);
    return $sformatf("%s %h", write ? "write" : "read", addr);
  endfunction

  // Match a master request with the oldest accepted request of its client
  function automatic void match_ar(request_t event_ar);
    read_burst_t burst;
    if (event_ar.id == int'(`JV_AXI_ID_REF)) begin
      if (ref_client.accepted_log.size() == 0) begin
        fail($sformatf("AR id 0 at %h with no accepted reference read", event_ar.addr));
        return;
      end
      burst = ref_client.accepted_log.pop_front();
    end else if (event_ar.id == int'(`JV_AXI_ID_SRC)) begin
      if (src_client.accepted_log.size() == 0) begin
        fail($sformatf("AR id 1 at %h with no accepted source read", event_ar.addr));
        return;
      end
      burst = src_client.accepted_log.pop_front();
    end else begin
      fail($sformatf("AR with id %0d at %h", event_ar.id, event_ar.addr));
      return;
    end
    if (burst.addr[`JV_ADDR_W-1:0] != event_ar.addr[`JV_ADDR_W-1:0] || burst.len != event_ar.len) begin
      fail($sformatf("AR id %0d is %h len %0d, the client asked for %h len %0d", event_ar.id, event_ar.addr,
                     event_ar.len, burst.addr, burst.len));
    end
  endfunction

  function automatic void match_aw(request_t event_aw);
    write_burst_t burst;
    int client;
    if (event_aw.id == int'(`JV_AXI_ID_REC)) begin
      if (rec_client.accepted_log.size() == 0) begin
        fail($sformatf("AW id 2 at %h with no accepted reconstruction write", event_aw.addr));
        return;
      end
      burst = rec_client.accepted_log.pop_front();
      client = 2;
    end else if (event_aw.id == int'(`JV_AXI_ID_SIDE)) begin
      if (side_client.accepted_log.size() == 0) begin
        fail($sformatf("AW id 3 at %h with no accepted side-data write", event_aw.addr));
        return;
      end
      burst = side_client.accepted_log.pop_front();
      client = 3;
    end else begin
      fail($sformatf("AW with id %0d at %h", event_aw.id, event_aw.addr));
      return;
    end
    if (burst.addr[`JV_ADDR_W-1:0] != event_aw.addr[`JV_ADDR_W-1:0] || burst.len != event_aw.len) begin
      fail($sformatf("AW id %0d is %h len %0d, the client asked for %h len %0d", event_aw.id, event_aw.addr,
                     event_aw.len, burst.addr, burst.len));
    end
    aw_order.push_back(beat_tag(client, burst.seq, 0));
  endfunction

  // Follow the W beats of one burst and compare the burst order with the AW order
  function automatic void follow_w(logic [31:0] beat_tag);
    if (!w_in_burst) begin
      w_current = {beat_tag[31:8], 8'h00};
      w_in_burst = 1'b1;
      w_next_beat = 0;
      w_order.push_back(w_current);
    end
    if (beat_tag[31:8] != w_current[31:8] || int'(beat_tag[7:0]) != w_next_beat) begin
      fail($sformatf("W beat of client %0d burst %0d beat %0d inside client %0d burst %0d at beat %0d",
                     beat_tag[31:24], beat_tag[23:8], beat_tag[7:0], w_current[31:24], w_current[23:8],
                     w_next_beat));
    end
    w_next_beat++;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if ((m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_rready || m_axi_bready)) begin
        fail($sformatf("in reset at %0t: awvalid %0d wvalid %0d arvalid %0d rready %0d bready %0d", $time, m_axi_awvalid,
                       m_axi_wvalid, m_axi_arvalid, m_axi_rready, m_axi_bready));
      end
      ar_events.delete();
      aw_events.delete();
      w_events.delete();
      aw_order.delete();
      w_order.delete();
      order_checked = 0;
      w_in_burst = 1'b0;
      idle_bad = 0;
      ready_low = 0;
      err_reports.delete();
    end else begin

      // Match the events of earlier cycles, whose client records are complete by now
      while (ar_events.size() > 0) match_ar(ar_events.pop_front());
      while (aw_events.size() > 0) match_aw(aw_events.pop_front());
      while (order_checked < aw_order.size() && order_checked < w_order.size()) begin
        if (aw_order[order_checked] != w_order[order_checked]) begin
          fail($sformatf("W burst %0d is client %0d burst %0d, AW order has client %0d burst %0d", order_checked,
                         w_order[order_checked][31:24], w_order[order_checked][23:8], aw_order[order_checked][31:24],
                         aw_order[order_checked][23:8]));
        end
        order_checked++;
      end

      // Record this cycle's events
      if (m_axi_arvalid && m_axi_arready) ar_events.push_back('{int'(m_axi_arid), 64'(m_axi_araddr), int'(m_axi_arlen)});
      if (m_axi_awvalid && m_axi_awready) aw_events.push_back('{int'(m_axi_awid), 64'(m_axi_awaddr), int'(m_axi_awlen)});
      if (m_axi_wvalid && m_axi_wready) begin
        follow_w(m_axi_wdata[31:0]);
        if (m_axi_wlast) w_in_burst = 1'b0;
      end
      if (m_axi_rvalid && m_axi_rready) read_beats++;
      if (m_axi_rvalid && m_axi_rready && m_axi_rresp != JV_RESP_OKAY && m_axi_bvalid && m_axi_bready &&
          m_axi_bresp != JV_RESP_OKAY) begin
        both_errors++;
      end
      if (err_valid) begin
        automatic string key = error_key(err_write, 64'(err_addr));
        err_reports[key] = err_reports.exists(key) ? err_reports[key] + 1 : 1;
      end

      // Keep RREADY and BREADY high from the second cycle out of reset
      ready_low = (!m_axi_rready || !m_axi_bready) ? ready_low + 1 : 0;
      if (ready_low > 1) fail($sformatf("RREADY %0d BREADY %0d out of reset", m_axi_rready, m_axi_bready));

      // Idle only with nothing outstanding; one cycle of lag is allowed
      if (idle && outstanding_total() != 0) idle_bad++;
      else idle_bad = 0;
      if (idle_bad == 3) fail($sformatf("idle high with %0d bursts outstanding", outstanding_total()));
    end
  end

  function automatic int outstanding_total();
    return ref_client.outstanding.size() + src_client.outstanding.size() + rec_client.outstanding() +
           side_client.outstanding();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Scenario control
  // ---------------------------------------------------------------------------------------------

  string scenario;
  jv_rng rng;

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  function automatic void preload();
    for (int line = 0; line < READ_LINES; line++) begin
      mem.write_line(REF_BASE + 64'(line) * 32, line_pattern(REF_BASE + 64'(line) * 32), '1);
      mem.write_line(SRC_BASE + 64'(line) * 32, line_pattern(SRC_BASE + 64'(line) * 32), '1);
    end
  endfunction

  // Error spans inside each region, used by the memory rules and by the clients
  function automatic void add_spans();
    longint unsigned bases [2];
    bases[0] = REF_BASE;
    bases[1] = SRC_BASE;
    foreach (bases[b]) begin
      for (int i = 0; i < 6; i++) begin
        span_t span;
        span.low = bases[b] + 64'(rng.range(0, READ_LINES - 64)) * 32;
        span.high = span.low + 64'(pick(1, 40)) * 32 - 1;
        read_spans.push_back(span);
        mem.add_error_range(span.low, span.high, rng.chance(500) ? JV_RESP_SLVERR : JV_RESP_DECERR, 1'b1,
                            1'b0);
      end
    end
    bases[0] = REC_BASE;
    bases[1] = SIDE_BASE;
    foreach (bases[b]) begin
      for (int i = 0; i < 4; i++) begin
        span_t span;
        span.low = bases[b] + 64'(rng.range(0, 2 * WRITE_LINES - 16)) * 32;
        span.high = span.low + 64'(rng.range(1, 8)) * 32 - 1;
        write_spans.push_back(span);
        mem.add_error_range(span.low, span.high, rng.chance(500) ? JV_RESP_SLVERR : JV_RESP_DECERR, 1'b0,
                            1'b1);
      end
    end
  endfunction

  // Every beat of every region answers with an error, or with writes=0 only the read regions
  function automatic void add_storm_spans(bit writes);
    span_t span;
    span.low = REF_BASE;
    span.high = REF_BASE + 64'(READ_LINES) * 32 - 1;
    read_spans.push_back(span);
    mem.add_error_range(span.low, span.high, JV_RESP_SLVERR, 1'b1, 1'b0);
    span.low = SRC_BASE;
    span.high = SRC_BASE + 64'(READ_LINES) * 32 - 1;
    read_spans.push_back(span);
    mem.add_error_range(span.low, span.high, JV_RESP_DECERR, 1'b1, 1'b0);
    if (!writes) return;
    span.low = REC_BASE;
    span.high = REC_BASE + 64'(2 * WRITE_LINES) * 32 - 1;
    write_spans.push_back(span);
    mem.add_error_range(span.low, span.high, JV_RESP_SLVERR, 1'b0, 1'b1);
    span.low = SIDE_BASE;
    span.high = SIDE_BASE + 64'(2 * WRITE_LINES) * 32 - 1;
    write_spans.push_back(span);
    mem.add_error_range(span.low, span.high, JV_RESP_DECERR, 1'b0, 1'b1);
  endfunction

  function automatic int pick(int low, int high);
    return rng.range(low, high);
  endfunction

  function automatic void set_targets(longint unsigned reads, longint unsigned writes);
    ref_client.target = ref_client.issued + reads;
    src_client.target = src_client.issued + reads;
    rec_client.target = rec_client.created + writes;
    side_client.target = side_client.created + writes;
  endfunction

  function automatic void enable_all(bit value);
    ref_client.enable = value;
    src_client.enable = value;
    rec_client.enable = value;
    side_client.enable = value;
  endfunction

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Wait until every client has issued its target and all bursts are complete
  task automatic drain(string label);
    longint unsigned start = cycle;
    while (!(ref_client.issued >= ref_client.target && src_client.issued >= src_client.target &&
             rec_client.created >= rec_client.target && side_client.created >= side_client.target &&
             outstanding_total() == 0 && !ref_ar_valid && !src_ar_valid &&
             rec_client.responses == rec_client.created && side_client.responses == side_client.created &&
             mem.outstanding() == 0)) begin
      @(posedge clk);
      if (cycle - start > DRAIN_LIMIT) begin
        fail($sformatf("%s: traffic did not drain within %0d cycles (ref %0d/%0d src %0d/%0d rec %0d/%0d side %0d/%0d)",
                       label, DRAIN_LIMIT, ref_client.completed, ref_client.target, src_client.completed,
                       src_client.target, rec_client.responses, rec_client.target, side_client.responses,
                       side_client.target));
        return;
      end
    end
    repeat (4) @(posedge clk);
    $display("%s: drained at cycle %0d", label, cycle);
  endtask

  function automatic int compare_image(string label, bit [`JV_AXI_DATA_W-1:0] image [longint unsigned]);
    int bad = 0;
    foreach (image[key]) begin
      bit [`JV_AXI_DATA_W-1:0] stored = mem.read_line(key << 5);
      if (stored !== image[key]) begin
        if (bad < 4) fail($sformatf("%s: line %h holds %h, expected %h", label, key << 5, stored[63:0],
                                    image[key][63:0]));
        bad++;
      end
    end
    return bad;
  endfunction

  // Compare the error reports with the responses that met an error span: one per read beat, at most one per
  // write burst
  function automatic void check_errors();
    int expected [string];
    int bursts = 0;
    foreach (ref_client.error_bursts[i]) begin
      automatic string key = error_key(1'b0, ref_client.error_bursts[i]);
      expected[key] = (expected.exists(key) ? expected[key] : 0) + ref_client.error_beat_counts[i];
      bursts++;
    end
    foreach (src_client.error_bursts[i]) begin
      automatic string key = error_key(1'b0, src_client.error_bursts[i]);
      expected[key] = (expected.exists(key) ? expected[key] : 0) + src_client.error_beat_counts[i];
      bursts++;
    end
    foreach (rec_client.error_bursts[i]) begin
      automatic string key = error_key(1'b1, rec_client.error_bursts[i]);
      expected[key] = (expected.exists(key) ? expected[key] : 0) + 1;
      bursts++;
    end
    foreach (side_client.error_bursts[i]) begin
      automatic string key = error_key(1'b1, side_client.error_bursts[i]);
      expected[key] = (expected.exists(key) ? expected[key] : 0) + 1;
      bursts++;
    end
    foreach (err_reports[key]) begin
      if (!expected.exists(key)) fail($sformatf("%0d error reports for %s, which met no error span", err_reports[key], key));
    end
    // Write errors that find a write report waiting are merged into it, so a write address may have fewer
    foreach (expected[key]) begin
      automatic longint unsigned seen = err_reports.exists(key) ? err_reports[key] : 0;
      automatic bit write = key.substr(0, 4) == "write";
      if (write ? seen > longint'(expected[key]) : seen != longint'(expected[key])) begin
        fail($sformatf("%0d error reports for %s, expected %s%0d", seen, key, write ? "at most " : "",
                       expected[key]));
      end
    end
    begin
      automatic longint unsigned write_expected = 0;
      automatic longint unsigned write_seen = 0;
      foreach (expected[key]) if (key.substr(0, 4) == "write") write_expected += longint'(expected[key]);
      foreach (err_reports[key]) if (key.substr(0, 4) == "write") write_seen += err_reports[key];
      if (write_expected != 0 && write_seen == 0) fail("write error responses but no write error report");
    end
    $display("errors: %0d bursts with an error response at %0d addresses, %0d reports expected, %0d seen", bursts,
             expected.size(), expected_total(expected), report_count());
    for (int write = 0; write < 2; write++) begin
      longint unsigned wanted = 0;
      longint unsigned seen = 0;
      foreach (expected[key]) if ((key.substr(0, 4) == "write") == write) wanted += longint'(expected[key]);
      foreach (err_reports[key]) if ((key.substr(0, 4) == "write") == write) seen += err_reports[key];
      $display("errors: %s reports %0d expected, %0d seen", write ? "write" : "read", wanted, seen);
    end
    $display("errors: %0d cycles with a read error beat and a write error response together", both_errors);
  endfunction

  function automatic int expected_total(int expected [string]);
    int total = 0;
    foreach (expected[key]) total += expected[key];
    return total;
  endfunction

  function automatic int report_count();
    int total = 0;
    foreach (err_reports[key]) total += int'(err_reports[key]);
    return total;
  endfunction

  function automatic void print_counts(string label);
    $display("%s: ref %0d bursts, src %0d bursts, rec %0d bursts, side %0d bursts, read beats %0d", label,
             ref_client.completed, src_client.completed, rec_client.responses, side_client.responses,
             read_beats);
  endfunction

  // Random traffic on every client at once
  task automatic run_random();
    int bursts = jv_plusarg_int("bursts", 600);
    set_targets(longint'(bursts), longint'(bursts) / 2);
    enable_all(1'b1);
    drain("random");
    print_counts("random");
  endtask

  // Reads complete while the write channels are stalled completely
  task automatic run_write_stall();
    longint unsigned reads_before;
    longint unsigned writes_before;
    longint unsigned start;
    set_targets(100000, 100000);
    enable_all(1'b1);
    wait_cycles(2000);
    mem.set_stalls(1000, 1000, 100);
    wait_cycles(200);
    reads_before = ref_client.completed + src_client.completed;
    writes_before = rec_client.responses + side_client.responses;
    $display("write_stall: AW and W stalled at cycle %0d", cycle);
    wait_cycles(6000);

    // Stop new reads and wait for the outstanding ones with the writes still blocked
    ref_client.target = ref_client.issued;
    src_client.target = src_client.issued;
    start = cycle;
    while (ref_client.outstanding.size() != 0 || src_client.outstanding.size() != 0 || ref_ar_valid ||
           src_ar_valid) begin
      @(posedge clk);
      if (cycle - start > 5000) begin
        fail($sformatf("write_stall: %0d reads still outstanding behind stalled writes",
                       ref_client.outstanding.size() + src_client.outstanding.size()));
        break;
      end
    end
    $display("write_stall: %0d reads completed and %0d write responses while AW and W were stalled",
             ref_client.completed + src_client.completed - reads_before,
             rec_client.responses + side_client.responses - writes_before);
    if (ref_client.completed + src_client.completed - reads_before < 200) begin
      fail("write_stall: fewer than 200 reads completed while the write channels were stalled");
    end
    if (!rec_aw_valid && !side_aw_valid && !rec_w_valid && !side_w_valid) begin
      fail("write_stall: no write was waiting at the end of the stall");
    end

    // Release the writes and finish
    mem.set_stalls(150, 150, 150);
    rec_client.target = rec_client.created + 50;
    side_client.target = side_client.created + 50;
    drain("write_stall");
    print_counts("write_stall");
  endtask

  // Sustained reads under 500 cycles of latency
  task automatic run_long_latency();
    longint unsigned beats_before;
    longint unsigned start;
    real rate;
    real needed;
    int window = jv_plusarg_int("window", 20000);
    mem.set_read_latency(500, 500);
    mem.set_gaps(0, 100);
    mem.set_stalls(100, 100, 0);
    mem.set_outstanding(1024, 32);
    ref_client.gap = 0;
    src_client.gap = 0;
    ref_client.full = 1'b1;
    src_client.full = 1'b1;
    rec_client.aw_gap = 900;
    side_client.aw_gap = 950;
    set_targets(100000, 100000);
    enable_all(1'b1);
    wait_cycles(2000);
    beats_before = read_beats;
    start = cycle;
    wait_cycles(window);
    rate = real'(read_beats - beats_before) / real'(cycle - start);

    // Source and reference reads of one CTU at 10 bits: 1,000 + 384 beats plus about 20 of the above line
    needed = (1000.0 + 384.0 + 20.0) / 3000.0;
    $display("long_latency: %0.3f read beats per cycle at 500 cycles of latency (needed %0.3f), outstanding max ref %0d src %0d, latency ref %0d..%0d",
             rate, needed, mem.rd_outstanding_max[0], mem.rd_outstanding_max[1], mem.rd_latency_min[0],
             mem.rd_latency_max[0]);
    if (rate < needed) fail($sformatf("long_latency: read rate %0.3f below %0.3f", rate, needed));
    ref_client.target = ref_client.issued;
    src_client.target = src_client.issued;
    rec_client.target = rec_client.created;
    side_client.target = side_client.created;
    drain("long_latency");
    print_counts("long_latency");
  endtask

  // Reset with traffic in flight, then a second round of traffic
  task automatic run_reset();
    int bursts = jv_plusarg_int("bursts", 300);
    set_targets(100000, 100000);
    enable_all(1'b1);
    wait_cycles(pick(1500, 2500));
    $display("reset: reset at cycle %0d with %0d bursts outstanding, idle %0d", cycle, outstanding_total(), idle);
    if (outstanding_total() == 0) fail("reset: nothing outstanding when reset was applied");
    enable_all(1'b0);
    rst_n <= 1'b0;
    @(posedge clk);
    rec_client.restart();
    side_client.restart();
    ref_client.issued = 0;
    src_client.issued = 0;
    ref_client.completed = 0;
    src_client.completed = 0;
    wait_cycles(pick(1, 6));
    rst_n <= 1'b1;
    @(posedge clk);
    if (!idle) fail("reset: idle low in the first cycle after reset");
    set_targets(longint'(bursts), longint'(bursts) / 2);
    enable_all(1'b1);
    drain("reset");
    print_counts("reset");
  endtask

  initial begin
    int image_bad;
    rng = new("tb");
    cycle = 0;
    read_beats = 0;
    both_errors = 0;
    scenario = jv_plusarg_string("scenario", "random");
    rst_n = 1'b0;
    preload();
    if (jv_plusarg_int("errors", 0) == 1) add_spans();
    if (jv_plusarg_int("errors", 0) == 2) add_storm_spans(1'b1);

    // Dense read errors with a few write errors among them
    if (jv_plusarg_int("errors", 0) == 3) begin
      add_storm_spans(1'b0);
      add_spans();
    end
    rec_client.w_early = jv_plusarg_int("w_early", 1) != 0;
    side_client.w_early = rec_client.w_early;
    if (jv_plusarg_int("busy", 0) != 0) begin
      ref_client.gap = 0;
      src_client.gap = 0;
      rec_client.aw_gap = 0;
      side_client.aw_gap = 0;
      rec_client.w_gap = 0;
      side_client.w_gap = 0;
    end
    $display("tb_axi: scenario %s, seed %0d", scenario, jv_plusarg_int("seed", 1));
    wait_cycles(RESET_CYCLES);
    rst_n <= 1'b1;
    @(posedge clk);
    wait_cycles(2);
    if (!idle) fail("idle low after reset with no traffic");

    case (scenario)
      "random": run_random();
      "write_stall": run_write_stall();
      "long_latency": run_long_latency();
      "reset": run_reset();
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    // Final checks
    wait_cycles(4);
    if (!idle) fail("idle low after all traffic completed");
    image_bad = compare_image("rec", rec_client.image);
    image_bad += compare_image("side", side_client.image);
    $display("images: rec %0d lines, side %0d lines, %0d wrong", rec_client.image.size(), side_client.image.size(),
             image_bad);
    if (rec_client.image.size() == 0 || side_client.image.size() == 0) fail("a write client wrote nothing");
    check_errors();
    if (jv_plusarg_int("errors", 0) != 0 && report_count() == 0) fail("no error report in a run with error spans");
    $display("read latency max: ref %0d src %0d cycles; memory reorders %0d interleaves %0d; early W beats %0d",
             ref_client.latency_max, src_client.latency_max, mem.reorders, mem.interleaves, mem.w_before_aw);
    mem.print_counts();
    if (axi_check.failures != 0) fail($sformatf("%0d AXI protocol checker failures", axi_check.failures));
    if (mem.legal_errors != 0) fail($sformatf("%0d illegal bursts seen by the memory", mem.legal_errors));
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", failures);
    $finish;
  end

endmodule
