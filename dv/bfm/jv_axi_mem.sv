// AXI4 memory slave model
`include "jv_defs.vh"

module jv_axi_mem
  import jv_tb_pkg::*;
#(
  parameter string NAME = "mem",
  parameter bit QUIET = 1'b0
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic [`JV_AXI_ID_W-1:0]     s_axi_awid,
  input  logic [`JV_ADDR_W-1:0]       s_axi_awaddr,
  input  logic [`JV_AXI_LEN_W-1:0]    s_axi_awlen,
  input  logic [2:0]                  s_axi_awsize,
  input  logic [1:0]                  s_axi_awburst,
  input  logic                        s_axi_awlock,
  input  logic [3:0]                  s_axi_awcache,
  input  logic [2:0]                  s_axi_awprot,
  input  logic [3:0]                  s_axi_awqos,
  input  logic                        s_axi_awvalid,
  output logic                        s_axi_awready,
  input  logic [`JV_AXI_DATA_W-1:0]   s_axi_wdata,
  input  logic [`JV_AXI_STRB_W-1:0]   s_axi_wstrb,
  input  logic                        s_axi_wlast,
  input  logic                        s_axi_wvalid,
  output logic                        s_axi_wready,
  output logic [`JV_AXI_ID_W-1:0]     s_axi_bid,
  output logic [1:0]                  s_axi_bresp,
  output logic                        s_axi_bvalid,
  input  logic                        s_axi_bready,
  input  logic [`JV_AXI_ID_W-1:0]     s_axi_arid,
  input  logic [`JV_ADDR_W-1:0]       s_axi_araddr,
  input  logic [`JV_AXI_LEN_W-1:0]    s_axi_arlen,
  input  logic [2:0]                  s_axi_arsize,
  input  logic [1:0]                  s_axi_arburst,
  input  logic                        s_axi_arlock,
  input  logic [3:0]                  s_axi_arcache,
  input  logic [2:0]                  s_axi_arprot,
  input  logic [3:0]                  s_axi_arqos,
  input  logic                        s_axi_arvalid,
  output logic                        s_axi_arready,
  output logic [`JV_AXI_ID_W-1:0]     s_axi_rid,
  output logic [`JV_AXI_DATA_W-1:0]   s_axi_rdata,
  output logic [1:0]                  s_axi_rresp,
  output logic                        s_axi_rlast,
  output logic                        s_axi_rvalid,
  input  logic                        s_axi_rready
);

  localparam int IDS = 1 << `JV_AXI_ID_W;
  localparam int LINE_BYTES = `JV_AXI_STRB_W;
  localparam int W_BUFFER_BEATS = 64;

  typedef longint unsigned address_t;
  typedef bit [`JV_AXI_DATA_W-1:0] line_t;

  typedef struct {
    address_t addr;
    int len;
    int id;
    int beat;
    logic [1:0] resp;
    longint unsigned ready_cycle;
    longint unsigned accept_cycle;
    longint unsigned seq;
  } burst_t;

  typedef struct {
    line_t data;
    bit [`JV_AXI_STRB_W-1:0] strb;
    bit last;
  } w_beat_t;

  typedef struct {
    bit write;
    int id;
    longint unsigned number;
    logic [1:0] resp;
  } burst_rule_t;

  typedef struct {
    address_t low;
    address_t high;
    logic [1:0] resp;
    bit reads;
    bit writes;
  } range_rule_t;

  typedef struct {
    bit write;
    int id;
    address_t addr;
    logic [1:0] resp;
    longint unsigned cycle;
  } error_event_t;

  // Knobs
  int rd_lat_min;
  int rd_lat_max;
  int wr_lat_min;
  int wr_lat_max;
  int long_lat;
  int long_permille;
  int aw_stall;
  int w_stall;
  int ar_stall;
  int r_gap;
  int b_gap;
  int r_interleave;
  bit reorder;
  int max_reads;
  int max_writes;
  byte unsigned fill_byte;
  bit junk_msb;
  bit verbose;

  // Storage, one entry per 32-byte line
  line_t lines [address_t];

  // Statistics per ID
  longint unsigned rd_bursts [IDS];
  longint unsigned rd_beats [IDS];
  longint unsigned rd_bytes [IDS];
  longint unsigned wr_bursts [IDS];
  longint unsigned wr_beats [IDS];
  longint unsigned wr_bytes [IDS];
  longint unsigned rd_error_bursts [IDS];
  longint unsigned wr_error_bursts [IDS];
  longint unsigned uninit_beats [IDS];
  int rd_outstanding_max [IDS];
  int wr_outstanding_max [IDS];
  longint unsigned rd_latency_min [IDS];
  longint unsigned rd_latency_max [IDS];
  longint unsigned interleaves;
  longint unsigned reorders;
  longint unsigned w_before_aw;
  int legal_errors;
  error_event_t error_log [$];

  // Channel state
  longint unsigned cycle;
  longint unsigned seq_counter;
  longint unsigned rd_issued [IDS];
  longint unsigned wr_issued [IDS];
  burst_t rd_queue [IDS][$];
  burst_t aw_queue [$];
  w_beat_t w_queue [$];
  burst_t b_queue [IDS][$];
  burst_rule_t burst_rules [$];
  range_rule_t range_rules [$];
  int reads_outstanding;
  int writes_outstanding;
  int r_current;
  int b_current;
  jv_rng rng;

  logic awready_reg;
  logic wready_reg;
  logic arready_reg;
  logic rvalid_reg;
  logic bvalid_reg;

  // Gate the handshake outputs with reset, so they are low in every reset cycle
  assign s_axi_awready = awready_reg & rst_n;
  assign s_axi_wready = wready_reg & rst_n;
  assign s_axi_arready = arready_reg & rst_n;
  assign s_axi_rvalid = rvalid_reg & rst_n;
  assign s_axi_bvalid = bvalid_reg & rst_n;

  initial begin
    rng = new(NAME);
    rd_lat_min = jv_plusarg_int({NAME, "_rd_lat_min"}, 8);
    rd_lat_max = jv_plusarg_int({NAME, "_rd_lat_max"}, 60);
    wr_lat_min = jv_plusarg_int({NAME, "_wr_lat_min"}, 4);
    wr_lat_max = jv_plusarg_int({NAME, "_wr_lat_max"}, 40);
    long_lat = jv_plusarg_int({NAME, "_long_lat"}, 500);
    long_permille = jv_plusarg_int({NAME, "_long_permille"}, 0);
    aw_stall = jv_plusarg_int({NAME, "_aw_stall"}, 150);
    w_stall = jv_plusarg_int({NAME, "_w_stall"}, 150);
    ar_stall = jv_plusarg_int({NAME, "_ar_stall"}, 150);
    r_gap = jv_plusarg_int({NAME, "_r_gap"}, 150);
    b_gap = jv_plusarg_int({NAME, "_b_gap"}, 150);
    r_interleave = jv_plusarg_int({NAME, "_r_interleave"}, 250);
    reorder = jv_plusarg_int({NAME, "_reorder"}, 1) != 0;
    max_reads = jv_plusarg_int({NAME, "_max_reads"}, 32);
    max_writes = jv_plusarg_int({NAME, "_max_writes"}, 32);
    fill_byte = 8'(jv_plusarg_int({NAME, "_fill"}, 0));
    junk_msb = jv_plusarg_int({NAME, "_junk_msb"}, 0) != 0;
    verbose = jv_plusarg_int({NAME, "_verbose"}, 0) != 0;
    cycle = 0;
    seq_counter = 0;
    legal_errors = 0;
    foreach (rd_issued[id]) begin
      rd_issued[id] = 0;
      wr_issued[id] = 0;
    end
    clear_counts();
    reset_channels();
    begin
      automatic longint unsigned low = jv_plusarg_hex({NAME, "_err_lo"}, 0);
      automatic longint unsigned high = jv_plusarg_hex({NAME, "_err_hi"}, 0);
      automatic int resp = jv_plusarg_int({NAME, "_err_resp"}, 2);
      automatic int dir = jv_plusarg_int({NAME, "_err_dir"}, 3);
      int id;
      int nth;
      if (high != 0) add_error_range(low, high, 2'(resp), dir[0], dir[1]);
      id = jv_plusarg_int({NAME, "_rd_err_id"}, -1);
      nth = jv_plusarg_int({NAME, "_rd_err_nth"}, 1);
      if (id >= 0) add_error_burst(1'b0, id, nth, 2'(jv_plusarg_int({NAME, "_rd_err_resp"}, 2)));
      id = jv_plusarg_int({NAME, "_wr_err_id"}, -1);
      nth = jv_plusarg_int({NAME, "_wr_err_nth"}, 1);
      if (id >= 0) add_error_burst(1'b1, id, nth, 2'(jv_plusarg_int({NAME, "_wr_err_resp"}, 2)));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Knob tasks
  // ---------------------------------------------------------------------------------------------

  function automatic void set_read_latency(int low, int high);
    rd_lat_min = low;
    rd_lat_max = high;
  endfunction

  function automatic void set_write_latency(int low, int high);
    wr_lat_min = low;
    wr_lat_max = high;
  endfunction

  // A burst takes cycles of latency instead of its random one with probability permille / 1000
  function automatic void set_long_latency(int cycles, int permille);
    long_lat = cycles;
    long_permille = permille;
  endfunction

  function automatic void set_stalls(int aw, int w, int ar);
    aw_stall = aw;
    w_stall = w;
    ar_stall = ar;
  endfunction

  function automatic void set_gaps(int r, int b);
    r_gap = r;
    b_gap = b;
  endfunction

  function automatic void set_interleave(int permille, bit random_order);
    r_interleave = permille;
    reorder = random_order;
  endfunction

  function automatic void set_outstanding(int reads, int writes);
    max_reads = reads;
    max_writes = writes;
  endfunction

  // Make the nth next burst of id on one channel (nth = 1 is the next one) answer with resp
  function automatic void add_error_burst(bit write, int id, int nth, logic [1:0] resp);
    burst_rule_t rule;
    rule.write = write;
    rule.id = id;
    rule.number = (write ? wr_issued[id] : rd_issued[id]) + longint'(nth);
    rule.resp = resp;
    burst_rules.push_back(rule);
  endfunction

  // Answer every beat inside [low, high] with resp (reads per beat, writes for the whole burst)
  function automatic void add_error_range(address_t low, address_t high, logic [1:0] resp, bit reads, bit writes);
    range_rule_t rule;
    rule.low = low;
    rule.high = high;
    rule.resp = resp;
    rule.reads = reads;
    rule.writes = writes;
    range_rules.push_back(rule);
  endfunction

  function automatic void clear_error_rules();
    burst_rules.delete();
    range_rules.delete();
  endfunction

  function automatic void clear_counts();
    foreach (rd_bursts[id]) begin
      rd_bursts[id] = 0;
      rd_beats[id] = 0;
      rd_bytes[id] = 0;
      wr_bursts[id] = 0;
      wr_beats[id] = 0;
      wr_bytes[id] = 0;
      rd_error_bursts[id] = 0;
      wr_error_bursts[id] = 0;
      uninit_beats[id] = 0;
      rd_outstanding_max[id] = 0;
      wr_outstanding_max[id] = 0;
      rd_latency_min[id] = '1;
      rd_latency_max[id] = 0;
    end
    interleaves = 0;
    reorders = 0;
    w_before_aw = 0;
    error_log.delete();
  endfunction

  function automatic int outstanding();
    return reads_outstanding + writes_outstanding + w_queue.size();
  endfunction

  task automatic wait_idle();
    do @(posedge clk); while (outstanding() != 0);
  endtask

  function automatic void print_counts();
    for (int id = 0; id < IDS; id++) begin
      if (rd_bursts[id] != 0 || wr_bursts[id] != 0) begin
        $display("%s: id %0d read %0d bursts %0d bytes, wrote %0d bursts %0d bytes, errors %0d/%0d", NAME, id,
                 rd_bursts[id], rd_bytes[id], wr_bursts[id], wr_bytes[id], rd_error_bursts[id],
                 wr_error_bursts[id]);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Backdoor access
  // ---------------------------------------------------------------------------------------------

  function automatic line_t read_line(address_t addr);
    address_t key = addr >> 5;
    if (lines.exists(key)) return lines[key];
    return {LINE_BYTES{fill_byte}};
  endfunction

  function automatic void write_line(address_t addr, line_t data, bit [`JV_AXI_STRB_W-1:0] strb);
    address_t key = addr >> 5;
    line_t value = read_line(addr);
    for (int i = 0; i < LINE_BYTES; i++) begin
      if (strb[i]) value[8*i+:8] = data[8*i+:8];
    end
    lines[key] = value;
  endfunction

  function automatic byte unsigned read_byte(address_t addr);
    line_t value = read_line(addr);
    return value[8*addr[4:0]+:8];
  endfunction

  function automatic void write_byte(address_t addr, byte unsigned data);
    line_t value = '0;
    value[8*addr[4:0]+:8] = data;
    write_line(addr, value, 32'h1 << addr[4:0]);
  endfunction

  function automatic bit [15:0] read_word(address_t addr);
    return {read_byte(addr + 1), read_byte(addr)};
  endfunction

  function automatic void write_word(address_t addr, bit [15:0] data);
    write_byte(addr, data[7:0]);
    write_byte(addr + 1, data[15:8]);
  endfunction

  function automatic void fill(address_t addr, longint unsigned bytes, byte unsigned value);
    for (longint unsigned i = 0; i < bytes; i++) write_byte(addr + i, value);
  endfunction

  function automatic void copy(address_t source, address_t destination, longint unsigned bytes);
    for (longint unsigned i = 0; i < bytes; i++) write_byte(destination + i, read_byte(source + i));
  endfunction

  function automatic void copy_region(address_t source, int source_stride, address_t destination,
                                      int destination_stride, int row_bytes, int rows);
    for (int row = 0; row < rows; row++) begin
      copy(source + longint'(row) * source_stride, destination + longint'(row) * destination_stride, row_bytes);
    end
  endfunction

  // Forget every written line
  function automatic void clear_memory();
    lines.delete();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Pictures in the memory format
  // ---------------------------------------------------------------------------------------------

  // Write a run of bytes one 32-byte line at a time
  function automatic void write_bytes(address_t addr, byte unsigned data [$]);
    address_t line = addr & ~64'h1F;
    line_t value = '0;
    bit [`JV_AXI_STRB_W-1:0] strb = '0;
    foreach (data[i]) begin
      address_t current = addr + i;
      if ((current & ~64'h1F) != line) begin
        write_line(line, value, strb);
        line = current & ~64'h1F;
        strb = '0;
      end
      value[8*current[4:0]+:8] = data[i];
      strb[current[4:0]] = 1'b1;
    end
    if (strb != 0) write_line(line, value, strb);
  endfunction

  function automatic void read_bytes(address_t addr, int count, output byte unsigned data [$]);
    address_t line = '1;
    line_t value;
    data.delete();
    for (int i = 0; i < count; i++) begin
      address_t current = addr + i;
      if ((current & ~64'h1F) != line) begin
        line = current & ~64'h1F;
        value = read_line(line);
      end
      data.push_back(value[8*current[4:0]+:8]);
    end
  endfunction

  function automatic void push_sample(ref byte unsigned row [$], input bit ten_bit, input bit [15:0] value);
    if (ten_bit) begin
      bit [15:0] word = {6'b0, value[9:0]};
      if (junk_msb) word[15:10] = 6'(rng.next() | 1);
      row.push_back(word[7:0]);
      row.push_back(word[15:8]);
    end else begin
      row.push_back(value[7:0]);
    end
  endfunction

  function automatic void load_picture(jv_picture picture, address_t luma, address_t chroma, int luma_stride,
                                       int chroma_stride);
    byte unsigned row [$];
    for (int y = 0; y < picture.height; y++) begin
      row.delete();
      for (int x = 0; x < picture.width; x++) push_sample(row, picture.ten_bit, picture.get(JV_PLANE_Y, x, y));
      write_bytes(luma + longint'(y) * luma_stride, row);
    end
    for (int y = 0; y < picture.chroma_height(); y++) begin
      row.delete();
      for (int x = 0; x < picture.chroma_width(); x++) begin
        push_sample(row, picture.ten_bit, picture.get(JV_PLANE_CB, x, y));
        push_sample(row, picture.ten_bit, picture.get(JV_PLANE_CR, x, y));
      end
      write_bytes(chroma + longint'(y) * chroma_stride, row);
    end
  endfunction

  function automatic bit load_picture_file(string path, int frame, int width, int height, bit ten_bit,
                                           address_t luma, address_t chroma, int luma_stride, int chroma_stride);
    jv_picture picture = new(width, height, ten_bit);
    if (!picture.read_file(path, frame)) begin
      $error("%s: cannot load frame %0d of %s", NAME, frame, path);
      return 1'b0;
    end
    load_picture(picture, luma, chroma, luma_stride, chroma_stride);
    return 1'b1;
  endfunction

  // Read a region (x0, y0, width, height in luma samples, even) of a picture as raw 16-bit samples
  function automatic jv_picture read_picture(int x0, int y0, int width, int height, bit ten_bit, address_t luma,
                                             address_t chroma, int luma_stride, int chroma_stride);
    jv_picture picture = new(width, height, ten_bit);
    int size = ten_bit ? 2 : 1;
    byte unsigned row [$];
    for (int y = 0; y < height; y++) begin
      read_bytes(luma + longint'(y0 + y) * luma_stride + longint'(x0) * size, width * size, row);
      for (int x = 0; x < width; x++) begin
        picture.set(JV_PLANE_Y, x, y, ten_bit ? {row[2*x+1], row[2*x]} : 16'(row[x]));
      end
    end
    for (int y = 0; y < picture.chroma_height(); y++) begin
      read_bytes(chroma + longint'(y0 / 2 + y) * chroma_stride + longint'(x0 / 2) * 2 * size,
                 picture.chroma_width() * 2 * size, row);
      for (int x = 0; x < picture.chroma_width(); x++) begin
        if (ten_bit) begin
          picture.set(JV_PLANE_CB, x, y, {row[4*x+1], row[4*x]});
          picture.set(JV_PLANE_CR, x, y, {row[4*x+3], row[4*x+2]});
        end else begin
          picture.set(JV_PLANE_CB, x, y, 16'(row[2*x]));
          picture.set(JV_PLANE_CR, x, y, 16'(row[2*x+1]));
        end
      end
    end
    return picture;
  endfunction

  function automatic bit capture_picture(string path, int x0, int y0, int width, int height, bit ten_bit,
                                         address_t luma, address_t chroma, int luma_stride, int chroma_stride);
    jv_picture picture = read_picture(x0, y0, width, height, ten_bit, luma, chroma, luma_stride, chroma_stride);
    return picture.write_file(path, 1'b0);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Channel engine
  // ---------------------------------------------------------------------------------------------

  function automatic void complain(string text);
    legal_errors++;
    if (!QUIET) $error("%s: %s", NAME, text);
    else if (verbose) $display("%s: %s", NAME, text);
  endfunction

  function automatic void check_burst(string channel, int id, address_t addr, int len, logic [2:0] size,
                                      logic [1:0] burst, logic lock, logic [3:0] cache, logic [2:0] prot,
                                      logic [3:0] qos);
    string where = $sformatf("%s id %0d addr %h len %0d", channel, id, addr, len);
    if (burst !== `JV_AXI_BURST_INCR) complain($sformatf("%s: burst type %0d, not INCR", where, burst));
    if (size !== `JV_AXI_SIZE_32B) complain($sformatf("%s: size %0d, not 32 bytes", where, size));
    if (len > `JV_AXI_MAX_BEATS - 1) complain($sformatf("%s: more than 16 beats", where));
    if (addr[4:0] != 0) complain($sformatf("%s: not 32-byte aligned", where));
    if ((addr & 64'hFFF) + longint'(len + 1) * LINE_BYTES > 4096) complain($sformatf("%s: crosses 4 KB", where));
    if (lock !== 1'b0 || cache !== 4'b0 || prot !== 3'b0 || qos !== 4'b0) begin
      complain($sformatf("%s: lock %0d cache %0d prot %0d qos %0d, not zero", where, lock, cache, prot, qos));
    end
  endfunction

  function automatic logic [1:0] worse(logic [1:0] first, logic [1:0] second);
    return first > second ? first : second;
  endfunction

  function automatic logic [1:0] rule_resp(bit write, int id, longint unsigned number);
    logic [1:0] resp = JV_RESP_OKAY;
    foreach (burst_rules[i]) begin
      if (burst_rules[i].write == write && burst_rules[i].id == id && burst_rules[i].number == number) begin
        resp = worse(resp, burst_rules[i].resp);
      end
    end
    return resp;
  endfunction

  function automatic logic [1:0] range_resp(bit write, address_t addr);
    logic [1:0] resp = JV_RESP_OKAY;
    foreach (range_rules[i]) begin
      if ((write ? range_rules[i].writes : range_rules[i].reads) &&
          addr + LINE_BYTES - 1 >= range_rules[i].low && addr <= range_rules[i].high) begin
        resp = worse(resp, range_rules[i].resp);
      end
    end
    return resp;
  endfunction

  function automatic int latency(int low, int high);
    if (rng.chance(long_permille)) return long_lat;
    return rng.range(low, high);
  endfunction

  function automatic void log_error(bit write, int id, address_t addr, logic [1:0] resp);
    error_event_t event_record;
    event_record.write = write;
    event_record.id = id;
    event_record.addr = addr;
    event_record.resp = resp;
    event_record.cycle = cycle;
    error_log.push_back(event_record);
    if (write) wr_error_bursts[id]++;
    else rd_error_bursts[id]++;
  endfunction

  function automatic void reset_channels();
    foreach (rd_queue[id]) begin
      rd_queue[id].delete();
      b_queue[id].delete();
    end
    aw_queue.delete();
    w_queue.delete();
    reads_outstanding = 0;
    writes_outstanding = 0;
    r_current = -1;
    b_current = -1;
  endfunction

  function automatic void accept_aw();
    burst_t burst;
    int id = int'(s_axi_awid);
    check_burst("AW", id, s_axi_awaddr, int'(s_axi_awlen), s_axi_awsize, s_axi_awburst, s_axi_awlock,
                s_axi_awcache, s_axi_awprot, s_axi_awqos);
    wr_issued[id]++;
    wr_bursts[id]++;
    burst.addr = s_axi_awaddr;
    burst.len = int'(s_axi_awlen);
    burst.id = id;
    burst.beat = 0;
    burst.resp = rule_resp(1'b1, id, wr_issued[id]);
    burst.accept_cycle = cycle;
    burst.ready_cycle = 0;
    burst.seq = seq_counter++;
    aw_queue.push_back(burst);
    writes_outstanding++;
  endfunction

  function automatic void accept_ar();
    burst_t burst;
    int id = int'(s_axi_arid);
    logic [1:0] resp;
    check_burst("AR", id, s_axi_araddr, int'(s_axi_arlen), s_axi_arsize, s_axi_arburst, s_axi_arlock,
                s_axi_arcache, s_axi_arprot, s_axi_arqos);
    rd_issued[id]++;
    rd_bursts[id]++;
    burst.addr = s_axi_araddr;
    burst.len = int'(s_axi_arlen);
    burst.id = id;
    burst.beat = 0;
    burst.resp = rule_resp(1'b0, id, rd_issued[id]);
    burst.accept_cycle = cycle;
    burst.ready_cycle = cycle + longint'(latency(rd_lat_min, rd_lat_max));
    burst.seq = seq_counter++;
    resp = burst.resp;
    for (int beat = 0; beat <= burst.len; beat++) begin
      resp = worse(resp, range_resp(1'b0, burst.addr + beat * LINE_BYTES));
    end
    if (resp != JV_RESP_OKAY) log_error(1'b0, id, burst.addr, resp);
    rd_queue[id].push_back(burst);
    reads_outstanding++;
    if (rd_queue[id].size() > rd_outstanding_max[id]) rd_outstanding_max[id] = rd_queue[id].size();
  endfunction

  // Match buffered W beats with accepted AW bursts and write them to the store
  function automatic void apply_writes();
    while (aw_queue.size() > 0 && w_queue.size() > 0) begin
      w_beat_t beat = w_queue.pop_front();
      burst_t burst = aw_queue[0];
      address_t addr = burst.addr + burst.beat * LINE_BYTES;
      bit expect_last = burst.beat == burst.len;
      write_line(addr, beat.data, beat.strb);
      wr_beats[burst.id]++;
      wr_bytes[burst.id] += $countones(beat.strb);
      burst.resp = worse(burst.resp, range_resp(1'b1, addr));
      if (beat.last != expect_last) begin
        complain($sformatf("W id %0d addr %h: WLAST %0d on beat %0d of %0d", burst.id, burst.addr, beat.last,
                           burst.beat + 1, burst.len + 1));
      end
      burst.beat++;
      if (beat.last || expect_last) begin
        void'(aw_queue.pop_front());
        burst.ready_cycle = cycle + longint'(latency(wr_lat_min, wr_lat_max));
        if (burst.resp != JV_RESP_OKAY) log_error(1'b1, burst.id, burst.addr, burst.resp);
        b_queue[burst.id].push_back(burst);
        if (b_queue[burst.id].size() > wr_outstanding_max[burst.id]) begin
          wr_outstanding_max[burst.id] = b_queue[burst.id].size();
        end
      end else begin
        aw_queue[0] = burst;
      end
    end
  endfunction

  // Pick the ID whose head burst goes next. In random order: the current burst, or else any ready
  // head. In strict order: the oldest outstanding burst of all IDs, once it is ready.
  function automatic int pick(burst_t heads [$], bit keep_current, int current);
    int ready [$];
    int oldest = -1;
    foreach (heads[i]) begin
      if (oldest < 0 || heads[i].seq < heads[oldest].seq) oldest = i;
      if (heads[i].ready_cycle <= cycle) ready.push_back(i);
    end
    if (oldest < 0) return -1;
    if (!reorder) return heads[oldest].ready_cycle <= cycle ? heads[oldest].id : -1;
    if (ready.size() == 0) return -1;
    if (keep_current) return current;
    return heads[ready[rng.range(0, ready.size() - 1)]].id;
  endfunction

  function automatic int pick_read();
    burst_t heads [$];
    bit keep_current;
    for (int id = 0; id < IDS; id++) begin
      if (rd_queue[id].size() > 0) heads.push_back(rd_queue[id][0]);
    end
    keep_current = r_current >= 0 && rd_queue[r_current].size() > 0 && rd_queue[r_current][0].beat > 0 &&
                   !rng.chance(r_interleave);
    return pick(heads, keep_current, r_current);
  endfunction

  function automatic int pick_write();
    burst_t heads [$];
    for (int id = 0; id < IDS; id++) begin
      if (b_queue[id].size() > 0) heads.push_back(b_queue[id][0]);
    end
    return pick(heads, 1'b0, -1);
  endfunction

  function automatic bit older_pending(longint unsigned seq, int except);
    for (int id = 0; id < IDS; id++) begin
      if (id != except) begin
        foreach (rd_queue[id][i]) begin
          if (rd_queue[id][i].seq < seq) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      reset_channels();
      awready_reg <= 1'b0;
      wready_reg <= 1'b0;
      arready_reg <= 1'b0;
      rvalid_reg <= 1'b0;
      bvalid_reg <= 1'b0;
      s_axi_rid <= '0;
      s_axi_rdata <= '0;
      s_axi_rresp <= '0;
      s_axi_rlast <= 1'b0;
      s_axi_bid <= '0;
      s_axi_bresp <= '0;
    end else begin
      bit r_busy;
      bit b_busy;
      int id;

      // Take requests and write data
      if (s_axi_awvalid && awready_reg) accept_aw();
      if (s_axi_wvalid && wready_reg) begin
        w_beat_t beat;
        beat.data = s_axi_wdata;
        beat.strb = s_axi_wstrb;
        beat.last = s_axi_wlast;
        if (aw_queue.size() == 0) w_before_aw++;
        w_queue.push_back(beat);
      end
      if (s_axi_arvalid && arready_reg) accept_ar();
      apply_writes();

      // Retire the presented read beat
      r_busy = rvalid_reg;
      if (rvalid_reg && s_axi_rready) begin
        automatic burst_t burst = rd_queue[r_current][0];
        rd_beats[burst.id]++;
        rd_bytes[burst.id] += LINE_BYTES;
        burst.beat++;
        if (burst.beat > burst.len) begin
          void'(rd_queue[r_current].pop_front());
          reads_outstanding--;
          if (older_pending(burst.seq, burst.id)) reorders++;
        end else begin
          rd_queue[r_current][0] = burst;
        end
        r_busy = 1'b0;
      end

      // Present the next read beat
      if (!r_busy) begin
        id = rng.chance(r_gap) ? -1 : pick_read();
        if (id >= 0) begin
          automatic burst_t burst = rd_queue[id][0];
          automatic address_t addr = burst.addr + burst.beat * LINE_BYTES;
          automatic longint unsigned wait_cycles = cycle - burst.accept_cycle;
          if (r_current >= 0 && r_current != id && rd_queue[r_current].size() > 0 &&
              rd_queue[r_current][0].beat > 0) begin
            interleaves++;
          end
          if (burst.beat == 0) begin
            if (wait_cycles < rd_latency_min[id]) rd_latency_min[id] = wait_cycles;
            if (wait_cycles > rd_latency_max[id]) rd_latency_max[id] = wait_cycles;
          end
          if (!lines.exists(addr >> 5)) uninit_beats[id]++;
          r_current = id;
          rvalid_reg <= 1'b1;
          s_axi_rid <= `JV_AXI_ID_W'(id);
          s_axi_rdata <= read_line(addr);
          s_axi_rresp <= worse(burst.resp, range_resp(1'b0, addr));
          s_axi_rlast <= burst.beat == burst.len;
        end else begin
          rvalid_reg <= 1'b0;
        end
      end

      // Retire and present write responses
      b_busy = bvalid_reg;
      if (bvalid_reg && s_axi_bready) begin
        void'(b_queue[b_current].pop_front());
        writes_outstanding--;
        b_busy = 1'b0;
      end
      if (!b_busy) begin
        id = rng.chance(b_gap) ? -1 : pick_write();
        if (id >= 0) begin
          b_current = id;
          bvalid_reg <= 1'b1;
          s_axi_bid <= `JV_AXI_ID_W'(id);
          s_axi_bresp <= b_queue[id][0].resp;
        end else begin
          bvalid_reg <= 1'b0;
        end
      end

      // Decide the ready outputs of the next cycle
      awready_reg <= !rng.chance(aw_stall) && writes_outstanding < max_writes;
      wready_reg <= !rng.chance(w_stall) && w_queue.size() < W_BUFFER_BEATS;
      arready_reg <= !rng.chance(ar_stall) && reads_outstanding < max_reads;
    end
  end

endmodule
