// Control unit testbench

`include "jv_defs.vh"

// One jv_ctl with its APB master and a model of the stages behind it
module tb_ctl_bench
  import jv_tb_pkg::*;
#(
    parameter int STREAM_BUILD = 0
) (
    input logic clk,
    input logic enable
);

  localparam string BUILD_NAME = STREAM_BUILD != 0 ? "stream" : "frame";

  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int failures = 0;
  longint unsigned checks = 0;
  jv_rng rng;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    failures++;
    if (failures <= 30) $display("ERROR: %s build, cycle %0d: %s", BUILD_NAME, cycle, text);
  endfunction

  function automatic void expect_equal(string what, longint unsigned seen, longint unsigned expected);
    checks++;
    if (seen != expected) fail($sformatf("%s is %h, expected %h", what, seen, expected));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------------------------

  logic s_apb_psel, s_apb_penable, s_apb_pwrite;
  logic [`JV_APB_ADDR_W-1:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata, s_apb_prdata;
  logic [3:0] s_apb_pstrb;
  logic [2:0] s_apb_pprot;
  logic s_apb_pready, s_apb_pslverr, irq;

  logic pic_start;
  logic [`JV_PIC_INDEX_W-1:0] pic_index;
  logic ctu_valid;
  logic ctu_ready;
  logic [`JV_DESC_W-1:0] ctu_desc;
  logic abort_units;
  logic units_idle;
  logic [`JV_STAGES-1:0] stat_valid = '0;
  logic [`JV_STAGES*`JV_CYCLE_COUNT_W-1:0] stat_cycles = '0;
  logic md_passes_valid = 1'b0;
  logic [29:0] md_passes = '0;
  logic axi_err_valid = 1'b0;
  logic axi_err_write = 1'b0;
  logic [`JV_ADDR_W-1:0] axi_err_addr = '0;
  logic stream_err_line = 1'b0;
  logic stream_err_sof = 1'b0;
  logic stream_sof;
  logic [`JV_DIM_W-1:0] stream_width, stream_height;
  logic stream_ten_bit;
  logic rec_done_valid;
  logic rec_done_ready;
  logic [`JV_DONE_DATA_W-1:0] rec_done_data;
  logic m_done_tvalid;
  logic m_done_tready;
  logic [`JV_DONE_DATA_W-1:0] m_done_tdata;
  logic se_mon_tvalid;
  logic se_mon_tready;
  logic [`JV_SE_TYPE_W-1:0] se_mon_tuser;
  logic [`JV_SE_DATA_W-1:0] se_mon_tdata;
  logic se_abort_valid;
  logic se_abort_ready;
  logic s_bits_tvalid = 1'b0;
  logic s_bits_tready;
  logic [`JV_BITS_DATA_W-1:0] s_bits_tdata = '0;
  logic rc_count_valid;
  logic [31:0] rc_count_bits;
  logic [`JV_CTU_ADDR_W-1:0] rc_count_addr;
  logic [`JV_PIC_INDEX_W-1:0] rc_count_pic;
  logic s_ref_tready;

  jv_ctl #(
      .STREAM_BUILD(STREAM_BUILD)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_apb_psel           (s_apb_psel),
      .s_apb_penable        (s_apb_penable),
      .s_apb_pwrite         (s_apb_pwrite),
      .s_apb_paddr          (s_apb_paddr),
      .s_apb_pwdata         (s_apb_pwdata),
      .s_apb_pstrb          (s_apb_pstrb),
      .s_apb_pprot          (s_apb_pprot),
      .s_apb_prdata         (s_apb_prdata),
      .s_apb_pready         (s_apb_pready),
      .s_apb_pslverr        (s_apb_pslverr),
      .irq                  (irq),
      .pic_start            (pic_start),
      .pic_width            (),
      .pic_height           (),
      .pic_ten_bit          (),
      .pic_inter            (),
      .pic_forced_intra     (),
      .pic_constrained_intra(),
      .pic_index            (pic_index),
      .pic_intra_distance   (),
      .pic_qp               (),
      .pic_md_budget        (),
      .pic_qp_min           (),
      .pic_qp_max           (),
      .pic_qp_step          (),
      .pic_rate_control     (),
      .pic_bits             (),
      .pic_ref_complete     (),
      .pic_refresh          (),
      .pic_refresh_column   (),
      .pic_refresh_width    (),
      .pic_src_luma         (),
      .pic_src_chroma       (),
      .pic_ref_luma         (),
      .pic_ref_chroma       (),
      .pic_rec_luma         (),
      .pic_rec_chroma       (),
      .pic_side             (),
      .pic_src_luma_stride  (),
      .pic_src_chroma_stride(),
      .pic_ref_luma_stride  (),
      .pic_ref_chroma_stride(),
      .pic_rec_luma_stride  (),
      .pic_rec_chroma_stride(),
      .ctu_valid            (ctu_valid),
      .ctu_ready            (ctu_ready),
      .ctu_desc             (ctu_desc),
      .abort_units          (abort_units),
      .units_idle           (units_idle),
      .stat_valid           (stat_valid),
      .stat_cycles          (stat_cycles),
      .md_passes_valid      (md_passes_valid),
      .md_passes            (md_passes),
      .axi_err_valid        (axi_err_valid),
      .axi_err_write        (axi_err_write),
      .axi_err_addr         (axi_err_addr),
      .stream_err_line      (stream_err_line),
      .stream_err_sof       (stream_err_sof),
      .stream_sof           (stream_sof),
      .stream_width         (stream_width),
      .stream_height        (stream_height),
      .stream_ten_bit       (stream_ten_bit),
      .rec_done_valid       (rec_done_valid),
      .rec_done_ready       (rec_done_ready),
      .rec_done_data        (rec_done_data),
      .m_done_tvalid        (m_done_tvalid),
      .m_done_tready        (m_done_tready),
      .m_done_tdata         (m_done_tdata),
      .se_mon_tvalid        (se_mon_tvalid),
      .se_mon_tready        (se_mon_tready),
      .se_mon_tuser         (se_mon_tuser),
      .se_mon_tdata         (se_mon_tdata),
      .se_abort_valid       (se_abort_valid),
      .se_abort_ready       (se_abort_ready),
      .s_bits_tvalid        (s_bits_tvalid),
      .s_bits_tready        (s_bits_tready),
      .s_bits_tdata         (s_bits_tdata),
      .rc_count_valid       (rc_count_valid),
      .rc_count_bits        (rc_count_bits),
      .rc_count_addr        (rc_count_addr),
      .rc_count_pic         (rc_count_pic),
      .s_ref_tvalid         (1'b0),
      .s_ref_tready         (s_ref_tready),
      .s_ref_tdata          ('0),
      .ref_rows             (),
      .ref_last             ()
  );

  jv_apb_master #(
      .NAME("apb")
  ) apb (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_apb_psel   (s_apb_psel),
      .m_apb_penable(s_apb_penable),
      .m_apb_pwrite (s_apb_pwrite),
      .m_apb_paddr  (s_apb_paddr),
      .m_apb_pwdata (s_apb_pwdata),
      .m_apb_pstrb  (s_apb_pstrb),
      .m_apb_pprot  (s_apb_pprot),
      .m_apb_prdata (s_apb_prdata),
      .m_apb_pready (s_apb_pready),
      .m_apb_pslverr(s_apb_pslverr)
  );

  jv_apb_chk #(
      .ADDR_W      (`JV_APB_ADDR_W),
      .ALWAYS_READY(1'b1)
  ) apb_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (s_apb_psel),
      .penable(s_apb_penable),
      .pwrite (s_apb_pwrite),
      .paddr  (s_apb_paddr),
      .pwdata (s_apb_pwdata),
      .pstrb  (s_apb_pstrb),
      .pprot  (s_apb_pprot),
      .prdata (s_apb_prdata),
      .pready (s_apb_pready),
      .pslverr(s_apb_pslverr)
  );

  // ---------------------------------------------------------------------------------------------
  // Stages behind jv_ctl
  // ---------------------------------------------------------------------------------------------

  // LOAD takes CTUs at random, in the stream build only once the picture's first beat has landed, and
  // stops at load_cap CTUs since time 0 when a test sets it.
  // RECON returns each CTU's done record after a random latency, and the packer sends its CTU_START
  // and, after the last CTU, the PIC_END record on the monitored syntax port.
  typedef struct {
    logic [`JV_DESC_W-1:0] desc;
    longint unsigned due;
  } ctu_t;

  typedef struct {
    logic [`JV_SE_TYPE_W-1:0] kind;
    logic [`JV_SE_DATA_W-1:0] data;
  } record_t;

  ctu_t inflight[$];
  record_t records[$];
  int packets[int];
  int ready_permille = 600;
  int latency_max = 40;
  int done_ready_permille = 700;
  int ctus_taken = 0;
  int load_cap = -1;
  bit verbose = jv_plusarg_int("verbose", 0) != 0;
  int pictures_ended = 0;

  // Pops and first beats since reset or the end of an abort, restarted by the testbench through
  // restart_count, because only this block writes them
  int pops;
  int sofs;
  int restart_count = 0;
  int restart_seen;
  bit stream_hold = 1'b1;
  bit check_hold = 1'b1;

  logic [`JV_DONE_DATA_W-1:0] done_log[$];

  function automatic logic [`JV_DONE_DATA_W-1:0] done_record(logic [`JV_DESC_W-1:0] desc);
    logic [`JV_DONE_DATA_W-1:0] data = '0;
    data[`JV_DONE_ADDR] = desc[`JV_DESC_ADDR];
    data[`JV_DONE_COL] = desc[`JV_DESC_COL];
    data[`JV_DONE_ROW] = desc[`JV_DESC_ROW];
    data[`JV_DONE_PIC] = desc[`JV_DESC_PIC];
    data[`JV_DONE_LAST] = desc[`JV_DESC_LAST];
    return data;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || abort_units) begin
      inflight.delete();
      records.delete();
      packets.delete();
      if (!rst_n) begin
        pops <= 0;
        sofs <= 0;
        restart_seen <= restart_count;
      end
    end else if (restart_seen != restart_count) begin
      pops <= 0;
      sofs <= 0;
      restart_seen <= restart_count;
    end else begin
      if (ctu_valid && ctu_ready) begin
        ctu_t entry;
        entry.desc = ctu_desc;
        entry.due = cycle + longint'(rng.range(2, latency_max));
        inflight.push_back(entry);
        ctus_taken++;
      end
      if (rec_done_valid && rec_done_ready) begin
        record_t start;
        logic [`JV_DESC_W-1:0] desc;
        int picture;
        desc = inflight[0].desc;
        picture = int'(desc[`JV_DESC_PIC]);
        void'(inflight.pop_front());
        start.kind = `JV_SE_CTU_START;
        start.data = '0;
        start.data[`JV_SE_CTU_ADDR] = desc[`JV_DESC_ADDR];
        start.data[`JV_SE_CTU_COL] = desc[`JV_DESC_COL];
        start.data[`JV_SE_CTU_ROW] = desc[`JV_DESC_ROW];
        start.data[`JV_SE_CTU_LAST] = desc[`JV_DESC_LAST];
        start.data[`JV_SE_CTU_PIC] = desc[`JV_DESC_PIC];
        records.push_back(start);
        packets[picture] = packets.exists(picture) ? packets[picture] + 1 : 1;
        if (desc[`JV_DESC_LAST]) begin
          record_t finish;
          finish.kind = `JV_SE_PIC_END;
          finish.data = '0;
          finish.data[`JV_SE_END_PIC] = desc[`JV_DESC_PIC];
          finish.data[`JV_SE_END_PACKETS] = 16'(packets[picture]);
          records.push_back(finish);
          packets.delete(picture);
          pictures_ended++;
        end
      end
      if (se_mon_tvalid && se_mon_tready) begin
        if (verbose) $display("cycle %0d: record type %0d %h", cycle, se_mon_tuser, se_mon_tdata[63:0]);
        void'(records.pop_front());
      end
      if (verbose && ctu_valid && ctu_ready) $display("cycle %0d: CTU %h taken", cycle, ctu_desc);
      if (verbose && rec_done_valid && rec_done_ready) $display("cycle %0d: done %h", cycle, rec_done_data);
      if (verbose && m_done_tvalid && m_done_tready) $display("cycle %0d: m_done %h", cycle, m_done_tdata);
      if (verbose && pic_start) $display("cycle %0d: pic_start %0d", cycle, pic_index);
      if (m_done_tvalid && m_done_tready) done_log.push_back(m_done_tdata);
      if (u_dut.queue_pop) pops <= pops + 1;
      if (stream_sof) sofs <= sofs + 1;
    end
  end

  // Drive the stage outputs in the low half of the cycle
  always @(negedge clk) begin
    bit load_ok;
    load_ok = STREAM_BUILD == 0 || sofs >= pops;
    ctu_ready <= rst_n && !abort_units && load_ok && (load_cap < 0 || ctus_taken < load_cap) &&
        rng.chance(ready_permille);
    rec_done_valid <= rst_n && !abort_units && inflight.size() != 0 && inflight[0].due <= cycle;
    rec_done_data <= inflight.size() != 0 ? done_record(inflight[0].desc) : '0;
    if (rst_n && !abort_units && records.size() != 0 && rng.chance(500)) begin
      se_mon_tvalid <= 1'b1;
      se_mon_tready <= 1'b1;
      se_mon_tuser <= records[0].kind;
      se_mon_tdata <= records[0].data;
    end else begin
      se_mon_tvalid <= 1'b0;
      se_mon_tready <= 1'b0;
    end
    m_done_tready <= rst_n && rng.chance(done_ready_permille);
    se_abort_ready <= rst_n && rng.chance(500);
    units_idle <= inflight.size() == 0;
  end

  // ---------------------------------------------------------------------------------------------
  // Geometry of the picture on the stream
  // ---------------------------------------------------------------------------------------------

  // The commands accepted since reset or the end of an abort, in push order. The next first beat on the
  // stream belongs to command number sofs, which jv_ctl must present whenever it is the running
  // picture's, the oldest queued command's or the one after it.
  typedef struct {
    int width;
    int height;
    bit ten_bit;
  } geometry_t;

  geometry_t commands[$];
  int sof_permille = 20;
  int coincide_permille = 500;
  int sof_after_pop = 0;
  int sof_with_pop = 0;
  int sof_head = 0;
  int sof_next = 0;
  int sof_running_before = 0;
  longint unsigned geometry_checks = 0;
  int geometry_failures = 0;

  always @(posedge clk) begin
    if (rst_n && !check_hold && restart_seen == restart_count && sofs < commands.size() && sofs <= pops + 1) begin
      geometry_checks++;
      if (stream_width != `JV_DIM_W'(commands[sofs].width) || stream_height != `JV_DIM_W'(commands[sofs].height) ||
          stream_ten_bit != commands[sofs].ten_bit) begin
        geometry_failures++;
        fail($sformatf("stream geometry %0dx%0d %0d-bit, expected %0dx%0d %0d-bit of command %0d (%0d popped%s)",
                       stream_width, stream_height, stream_ten_bit ? 10 : 8, commands[sofs].width,
                       commands[sofs].height, commands[sofs].ten_bit ? 10 : 8, sofs, pops,
                       stream_sof ? ", first beat in this cycle" : ""));
      end
    end
  end

  // The running picture has handed its last CTU to LOAD, so it holds no row-store half
  bit running_loaded;
  always @(posedge clk) begin
    if (!rst_n || u_dut.queue_pop) running_loaded <= 1'b0;
    else if (ctu_valid && ctu_ready && ctu_desc[`JV_DESC_LAST]) running_loaded <= 1'b1;
  end

  // Send a first beat for the running picture or the oldest queued command, sometimes in the cycle of a pop.
  // With +ahead=1 it may also belong to the command after the oldest queued, as the interface specification
  // allows, which the row store permits only once the running picture is loaded and while the oldest queued
  // picture is one CTU row high.
  bit allow_ahead;
  always @(negedge clk) begin
    bit fire;
    bit reach;
    fire = 1'b0;
    reach = sofs <= pops || (allow_ahead && sofs == pops + 1 && running_loaded && sofs < commands.size() &&
                             commands[pops].height <= 64);
    if (rst_n && !stream_hold && restart_seen == restart_count && sofs < commands.size() && reach) begin
      fire = rng.chance(sof_permille) || (u_dut.queue_pop && rng.chance(coincide_permille));
    end
    stream_sof <= fire;
    if (fire) begin
      if (u_dut.queue_pop) sof_with_pop++;
      else if (sofs < pops) sof_after_pop++;
      else if (sofs == pops) sof_head++;
      else begin
        sof_next++;
        $display("cycle %0d: first beat of command %0d, the one after the oldest queued, %0d popped", cycle, sofs,
                 pops);
      end
      if (sofs >= pops && ctu_valid) sof_running_before++;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // APB helpers
  // ---------------------------------------------------------------------------------------------

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data, output bit slverr);
    apb.read(addr, data, slverr);
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data, output bit slverr);
    apb.write(addr, data, slverr);
  endtask

  task automatic check_reg(input string what, input logic [11:0] addr, input logic [31:0] expected,
                           input logic [31:0] mask = '1, input bit expect_slverr = 1'b0);
    logic [31:0] data;
    bit slverr;
    read_reg(addr, data, slverr);
    checks++;
    if (slverr !== expect_slverr) begin
      fail($sformatf("%s: read of %h answered PSLVERR %0d, expected %0d", what, addr, slverr, expect_slverr));
    end else if ((data & mask) !== (expected & mask)) begin
      fail($sformatf("%s: read of %h gave %h, expected %h under mask %h", what, addr, data, expected, mask));
    end
  endtask

  task automatic check_write(input string what, input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb, input bit expect_slverr);
    logic [31:0] unused;
    bit slverr;
    apb.access(1'b1, addr, data, strb, unused, slverr);
    checks++;
    if (slverr !== expect_slverr) begin
      fail($sformatf("%s: write of %h to %h with strobes %b answered PSLVERR %0d, expected %0d", what, data, addr,
                     strb, slverr, expect_slverr));
    end
  endtask

  task automatic reset_for(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Register map of the interface specification
  // ---------------------------------------------------------------------------------------------

  typedef enum int {
    RO,
    RW,
    W1C,
    WO,
    SPECIAL
  } access_t;

  typedef struct {
    logic [11:0] addr;
    string name;
    access_t access;
    logic [31:0] reset;
    logic [31:0] mask;
  } register_t;

  register_t registers[$];

  function automatic void add(logic [11:0] addr, string name, access_t access, logic [31:0] reset,
                              logic [31:0] mask);
    register_t entry;
    entry.addr = addr;
    entry.name = name;
    entry.access = access;
    entry.reset = reset;
    entry.mask = mask;
    registers.push_back(entry);
  endfunction

  function automatic void build_map();
    string bases[7] = '{"SRC_LUMA", "SRC_CHROMA", "REF_LUMA", "REF_CHROMA", "REC_LUMA", "REC_CHROMA", "SIDE"};
    registers.delete();
    add(12'h000, "ID", RO, 32'h4A56_0001, '1);
    add(12'h004, "BUILD", RO, 32'h0000_0400 | 32'(STREAM_BUILD != 0), 32'h0000_FF01);
    add(12'h008, "CTRL", SPECIAL, 32'h0, 32'h3);
    add(12'h00C, "STATUS", RO, 32'h0, '1);
    add(12'h010, "IRQ_STATUS", W1C, 32'h0, 32'h7);
    add(12'h014, "IRQ_ENABLE", RW, 32'h0, 32'h7);
    add(12'h018, "ERR_CAUSE", W1C, 32'h0, 32'h1F);
    add(12'h01C, "ERR_ADDR_LO", RO, 32'h0, '1);
    add(12'h020, "ERR_ADDR_HI", RO, 32'h0, 32'hFF);
    add(12'h030, "MD_BUDGET", SPECIAL, 32'd2900, 32'hFFF);
    add(12'h034, "RC_LIMITS", RW, 32'h0002_3374, 32'h000F_7F7F);
    add(12'h040, "PIC_SIZE", RW, 32'h0, 32'h0FFF_0FFF);
    add(12'h044, "PIC_CTRL", RW, 32'h0, 32'h0F3F_001F);
    add(12'h048, "PIC_QP", RW, 32'h0, 32'h7F);
    add(12'h04C, "PIC_BITS", RW, 32'h0, '1);
    for (int i = 0; i < 7; i++) begin
      add(12'h050 + 12'(8 * i), {bases[i], "_LO"}, RW, 32'h0, '1);
      add(12'h054 + 12'(8 * i), {bases[i], "_HI"}, RW, 32'h0, 32'hFF);
    end
    add(12'h088, "SRC_STRIDE", RW, 32'h0, '1);
    add(12'h08C, "REF_STRIDE", RW, 32'h0, '1);
    add(12'h090, "REC_STRIDE", RW, 32'h0, '1);
    add(12'h0A0, "CMD", WO, 32'h0, '1);
    for (int i = 0; i < 5; i++) begin
      add(12'h0C0 + 12'(4 * i), $sformatf("STAGE_LAST%0d", i), RO, 32'h0, 32'hFFFF);
      add(12'h0E0 + 12'(4 * i), $sformatf("STAGE_MAX%0d", i), RO, 32'h0, 32'hFFFF);
    end
    add(12'h100, "MD_PASSES", RO, 32'h0, 32'h3FFF_FFFF);
    add(12'h108, "PIC_DONE_COUNT", RO, 32'h0, '1);
    add(12'h10C, "CTU_DONE_COUNT", RO, 32'h0, '1);
  endfunction

  function automatic bit mapped(logic [11:0] addr);
    foreach (registers[i]) if (registers[i].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  // Every register holds its reset value; reserved bits of BUILD are not specified
  task automatic check_reset_values(string label);
    foreach (registers[i]) begin
      logic [31:0] mask = registers[i].name == "BUILD" ? registers[i].mask : '1;
      check_reg($sformatf("%s: %s", label, registers[i].name), registers[i].addr, registers[i].reset, mask);
    end
  endtask

  // Write and read back every RW register twice, then every RO register keeps its value under writes
  task automatic walk_registers();
    foreach (registers[i]) begin
      register_t entry = registers[i];
      if (entry.access == RW) begin
        for (int pass = 0; pass < 3; pass++) begin
          logic [31:0] value = pass == 0 ? entry.mask : pass == 1 ? rng.next() : 32'h0;
          check_write(entry.name, entry.addr, value, 4'hF, 1'b0);
          check_reg({entry.name, " read back"}, entry.addr, value & entry.mask, entry.mask);
        end
      end else if (entry.access == RO) begin
        check_write({entry.name, " (read only)"}, entry.addr, rng.next(), 4'hF, 1'b0);
        check_reg({entry.name, " after a write"}, entry.addr, entry.reset,
                  entry.name == "BUILD" ? entry.mask : '1);
      end
    end

    // Leave each RW register at a value of its own, then read every one again
    foreach (registers[i]) begin
      if (registers[i].access == RW) begin
        check_write(registers[i].name, registers[i].addr, 32'h5A5A_0000 ^ (32'(i) * 32'h0101_0101), 4'hF, 1'b0);
      end
    end
    foreach (registers[i]) begin
      if (registers[i].access == RW) begin
        check_reg({registers[i].name, " after writes of the others"}, registers[i].addr,
                  32'h5A5A_0000 ^ (32'(i) * 32'h0101_0101), registers[i].mask);
      end
    end
  endtask

  task automatic check_md_budget();
    int values[6] = '{1872, 2900, 2000, 1871, 2901, 32'h1000_0B54};
    bit refused[6] = '{0, 0, 0, 1, 1, 1};
    int kept = 2900;
    foreach (values[i]) begin
      check_write($sformatf("MD_BUDGET %0d", values[i]), 12'h030, values[i], 4'hF, refused[i]);
      if (!refused[i]) kept = values[i];
      check_reg($sformatf("MD_BUDGET after writing %0d", values[i]), 12'h030, kept);
    end
    check_write("MD_BUDGET back to reset", 12'h030, 2900, 4'hF, 1'b0);
  endtask

  // Writes with partial strobes, unmapped and unaligned offsets answer PSLVERR and change nothing
  task automatic check_errors();
    logic [11:0] unmapped[12] = '{12'h024, 12'h028, 12'h02C, 12'h038, 12'h03C, 12'h094, 12'h098, 12'h0A4,
                                  12'h0D4, 12'h0F4, 12'h104, 12'hFFC};
    logic [11:0] unaligned[4] = '{12'h001, 12'h042, 12'h053, 12'h10E};
    check_write("PIC_BITS", 12'h04C, 32'h1234_5678, 4'hF, 1'b0);
    check_write("PIC_BITS with strobes 0111", 12'h04C, 32'hFFFF_FFFF, 4'b0111, 1'b1);
    check_write("PIC_BITS with strobes 0001", 12'h04C, 32'hFFFF_FFFF, 4'b0001, 1'b1);
    check_write("PIC_BITS with strobes 0000", 12'h04C, 32'hFFFF_FFFF, 4'b0000, 1'b1);
    check_reg("PIC_BITS after partial writes", 12'h04C, 32'h1234_5678);
    foreach (unmapped[i]) begin
      if (mapped(unmapped[i])) fail($sformatf("offset %h listed as unmapped", unmapped[i]));
      check_reg("unmapped read", unmapped[i], 32'h0, '1, 1'b1);
      check_write("unmapped write", unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    foreach (unaligned[i]) begin
      check_reg("unaligned read", unaligned[i], 32'h0, '1, 1'b1);
      check_write("unaligned write", unaligned[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    check_reg("PIC_BITS after unaligned writes", 12'h04C, 32'h1234_5678);
  endtask

  // CMD reads zero, a write of 0 does nothing and a push of the reset frame registers is refused
  task automatic check_cmd();
    check_reg("CMD read", 12'h0A0, 32'h0);
    check_write("CMD write of 0", 12'h0A0, 32'h0, 4'hF, 1'b0);
    check_write("PIC_SIZE of zero", 12'h040, 32'h0, 4'hF, 1'b0);
    check_write("CMD push with width 0", 12'h0A0, 32'h1, 4'hF, 1'b1);
    check_reg("STATUS after refused pushes", 12'h00C, 32'h0);
  endtask

  // Error causes, ERR_ADDR, the interrupt and the W1C clears
  task automatic pulse_error(bit axi, bit write, longint unsigned addr, bit line, bit sof);
    @(negedge clk);
    axi_err_valid = axi;
    axi_err_write = write;
    axi_err_addr = `JV_ADDR_W'(addr);
    stream_err_line = line;
    stream_err_sof = sof;
    @(negedge clk);
    axi_err_valid = 1'b0;
    axi_err_write = 1'b0;
    stream_err_line = 1'b0;
    stream_err_sof = 1'b0;
  endtask

  task automatic check_w1c();
    check_write("IRQ_STATUS ones while clear", 12'h010, 32'h7, 4'hF, 1'b0);
    check_reg("IRQ_STATUS", 12'h010, 32'h0);
    check_write("ERR_CAUSE ones while clear", 12'h018, 32'h1F, 4'hF, 1'b0);
    check_reg("ERR_CAUSE", 12'h018, 32'h0);
    check_write("IRQ_ENABLE", 12'h014, 32'h2, 4'hF, 1'b0);

    // The first error loads ERR_ADDR, later ones keep it
    pulse_error(1'b1, 1'b0, 64'hA5_1234_5660, 1'b0, 1'b0);
    check_reg("ERR_CAUSE after a read error", 12'h018, 32'h01);
    check_reg("ERR_ADDR_LO", 12'h01C, 32'h1234_5660);
    check_reg("ERR_ADDR_HI", 12'h020, 32'hA5);
    check_reg("IRQ_STATUS after a read error", 12'h010, 32'h2);
    expect_equal("irq with ERROR enabled", 64'(irq), 1);
    pulse_error(1'b1, 1'b1, 64'h03_0000_1000, 1'b1, 1'b0);
    check_reg("ERR_CAUSE after a write and a line error", 12'h018, 32'h07);
    check_reg("ERR_ADDR_LO kept", 12'h01C, 32'h1234_5660);
    check_reg("ERR_ADDR_HI kept", 12'h020, 32'hA5);

    // Clear one cause at a time
    check_write("ERR_CAUSE clear of bit 0", 12'h018, 32'h1, 4'hF, 1'b0);
    check_reg("ERR_CAUSE", 12'h018, 32'h06);
    check_reg("ERR_ADDR_LO while a cause is set", 12'h01C, 32'h1234_5660);
    check_write("ERR_CAUSE clear", 12'h018, 32'h6, 4'hF, 1'b0);
    check_reg("ERR_CAUSE cleared", 12'h018, 32'h0);
    check_write("IRQ_STATUS clear", 12'h010, 32'h2, 4'hF, 1'b0);
    check_reg("IRQ_STATUS cleared", 12'h010, 32'h0);
    expect_equal("irq after the clear", 64'(irq), 0);

    // An error without an address loads zero
    pulse_error(1'b0, 1'b0, 64'h0, 1'b0, 1'b1);
    check_reg("ERR_CAUSE after an early start of frame", 12'h018, 32'h08);
    check_reg("ERR_ADDR_LO of a stream error", 12'h01C, 32'h0);
    check_reg("ERR_ADDR_HI of a stream error", 12'h020, 32'h0);
    check_write("ERR_CAUSE clear", 12'h018, 32'h1F, 4'hF, 1'b0);
    check_write("IRQ_STATUS clear", 12'h010, 32'h7, 4'hF, 1'b0);
    check_write("IRQ_ENABLE back to 0", 12'h014, 32'h0, 4'hF, 1'b0);
    check_reg("IRQ_STATUS", 12'h010, 32'h0);
  endtask

  // STAGE_LAST follows every report, STAGE_MAX keeps the largest until STATS_CLEAR
  task automatic report_stage(int stage, int count);
    @(negedge clk);
    stat_valid = '0;
    stat_valid[stage] = 1'b1;
    stat_cycles = '0;
    stat_cycles[stage*`JV_CYCLE_COUNT_W+:`JV_CYCLE_COUNT_W] = `JV_CYCLE_COUNT_W'(count);
    @(negedge clk);
    stat_valid = '0;
  endtask

  task automatic check_stats();
    int first[5];
    int second[5];
    for (int i = 0; i < 5; i++) begin
      first[i] = rng.range(1, 65535);
      second[i] = rng.range(1, 65535);
      report_stage(i, first[i]);
      report_stage(i, second[i]);
    end
    @(negedge clk);
    md_passes_valid = 1'b1;
    md_passes = 30'h1234_5678;
    @(negedge clk);
    md_passes_valid = 1'b0;
    for (int i = 0; i < 5; i++) begin
      check_reg($sformatf("STAGE_LAST%0d", i), 12'h0C0 + 12'(4 * i), 32'(second[i]));
      check_reg($sformatf("STAGE_MAX%0d", i), 12'h0E0 + 12'(4 * i),
                32'(first[i] > second[i] ? first[i] : second[i]));
    end
    check_reg("MD_PASSES", 12'h100, 32'h1234_5678);
    check_write("CTRL.STATS_CLEAR", 12'h008, 32'h2, 4'hF, 1'b0);
    check_reg("CTRL after STATS_CLEAR", 12'h008, 32'h0);
    for (int i = 0; i < 5; i++) begin
      check_reg($sformatf("STAGE_MAX%0d after STATS_CLEAR", i), 12'h0E0 + 12'(4 * i), 32'h0);
      check_reg($sformatf("STAGE_LAST%0d after STATS_CLEAR", i), 12'h0C0 + 12'(4 * i), 32'(second[i]));
    end
  endtask

  // An abort with nothing running ends with the abort record of picture 0 and ABORT_DONE
  task automatic check_idle_abort();
    bit found;
    int first_record = done_log.size();
    check_write("CTRL.ABORT", 12'h008, 32'h1, 4'hF, 1'b0);
    apb.poll(12'h010, 32'h4, 32'h4, 200, found);
    if (!found) fail("no ABORT_DONE after an idle abort");
    check_reg("CTRL after the abort", 12'h008, 32'h0);
    check_reg("STATUS after the abort", 12'h00C, 32'h0);
    repeat (4) @(posedge clk);
    expect_equal("records on m_done after an idle abort", done_log.size() - first_record, 1);
    if (done_log.size() > first_record) begin
      logic [`JV_DONE_DATA_W-1:0] record = done_log[first_record];
      expect_equal("abort record flag", 64'(record[`JV_DONE_ABORT]), 1);
      expect_equal("abort record picture", 64'(record[`JV_DONE_PIC]), 0);
      expect_equal("abort record address fields", 64'(record[27:0]), 0);
      expect_equal("abort record last flag", 64'(record[`JV_DONE_LAST]), 0);
    end
    check_write("IRQ_STATUS clear", 12'h010, 32'h4, 4'hF, 1'b0);
    check_reg("IRQ_STATUS", 12'h010, 32'h0);
  endtask

  // Reset in the access phase of a write, then an access in the first cycle after it
  task automatic check_reset_mid_access();
    logic [31:0] value;
    bit slverr;
    bit returned = 1'b0;
    check_write("SRC_LUMA_LO", 12'h050, 32'hDEAD_BEE0, 4'hF, 1'b0);
    check_write("MD_BUDGET", 12'h030, 32'd2000, 4'hF, 1'b0);
    fork
      begin
        logic [31:0] unused;
        apb.immediate();
        apb.access(1'b1, 12'h058, 32'hCAFE_0000, 4'hF, unused, slverr);
        returned = 1'b1;
      end
    join_none
    @(posedge clk);
    reset_for(3);
    apb.immediate();
    read_reg(12'h050, value, slverr);
    expect_equal("write dropped by the reset returned", 64'(returned), 1);
    expect_equal("PSLVERR of the first access after reset", 64'(slverr), 0);
    expect_equal("SRC_LUMA_LO in the first access after reset", 64'(value), 0);
    check_reset_values("after a reset");
  endtask

  task automatic run_regs();
    build_map();
    check_reset_values("reset value");
    walk_registers();
    check_md_budget();
    check_errors();
    check_cmd();
    check_w1c();
    check_stats();
    check_idle_abort();
    check_reset_mid_access();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Stream pictures
  // ---------------------------------------------------------------------------------------------

  longint unsigned next_base = 64'h10_0000_0000;
  jv_frame_cmd_t plan[$];

  function automatic jv_frame_cmd_t command(int width, int height, bit ten_bit, bit inter);
    jv_frame_cmd_t cmd = jv_frame_cmd_layout(width, height, ten_bit, inter, ten_bit ? -6 : 30, next_base);
    next_base = (cmd.side + 64'h10_0000) & ~64'hF_FFFF;
    cmd.bits = 32'd50000;
    return cmd;
  endfunction

  // Plan pictures: two equal ones back to back, a size change, a bit-depth change, then random geometry
  // that differs from the picture before in size or bit depth
  function automatic void plan_pictures(int count, bit fixed_start);
    int widths[8] = '{16, 24, 64, 72, 120, 128, 136, 192};
    int heights[6] = '{16, 40, 64, 72, 128, 136};
    plan.delete();
    if (fixed_start) begin
      plan.push_back(command(64, 64, 1'b0, 1'b0));
      plan.push_back(command(64, 64, 1'b0, 1'b1));
      plan.push_back(command(128, 72, 1'b0, 1'b1));
      plan.push_back(command(128, 72, 1'b1, 1'b1));
    end
    while (plan.size() < count) begin
      int width = widths[rng.range(0, 7)];
      int height = heights[rng.range(0, 5)];
      bit ten_bit = rng.chance(500);
      if (plan.size() != 0 && plan[$].width == width && plan[$].height == height && plan[$].ten_bit == ten_bit)
        continue;
      plan.push_back(command(width, height, ten_bit, rng.chance(500)));
    end
  endfunction

  task automatic push_command(jv_frame_cmd_t cmd);
    bit slverr;
    geometry_t entry;
    while (commands.size() - pops >= 4) @(posedge clk);
    apb.push_frame(cmd, slverr);
    if (slverr) begin
      fail($sformatf("push of a %0dx%0d command refused", cmd.width, cmd.height));
      return;
    end
    entry.width = cmd.width;
    entry.height = cmd.height;
    entry.ten_bit = cmd.ten_bit;
    commands.push_back(entry);
    $display("cycle %0d: command %0d pushed, %0dx%0d %0d-bit, %0d popped, %0d first beats", cycle,
             commands.size() - 1, cmd.width, cmd.height, cmd.ten_bit ? 10 : 8, pops, sofs);
  endtask

  // Push the planned pictures with pauses, changing the first-beat rate now and then
  task automatic push_plan();
    foreach (plan[i]) begin
      push_command(plan[i]);
      if (rng.chance(300)) begin
        repeat (rng.range(20, 400)) @(posedge clk);
      end
      sof_permille = rng.chance(500) ? rng.range(1, 5) : rng.range(50, 300);
    end
  endtask

  // Wait for every pushed picture to take its first beat and complete
  task automatic drain(string label);
    logic [31:0] value;
    bit slverr;
    longint unsigned start = cycle;
    sof_permille = 100;
    while (cycle - start < 400000) begin
      read_reg(12'h00C, value, slverr);
      if (sofs == commands.size() && pops == commands.size() && value[0] == 1'b0 && value[6:4] == 0) break;
      repeat (16) @(posedge clk);
    end
    if (cycle - start >= 400000) fail($sformatf("%s: pictures did not complete, STATUS %h", label, value));
    $display("%s: %0d pictures complete at cycle %0d", label, commands.size(), cycle);
  endtask

  // Restart the count of first beats, as a reset or the end of an abort does
  task automatic restart_stream();
    commands.delete();
    restart_count++;
    @(posedge clk);
    @(negedge clk);
  endtask

  task automatic abort_now(string label);
    bit slverr;
    bit found;
    check_hold = 1'b1;
    stream_hold = 1'b1;
    $display("%s: abort at cycle %0d, %0d commands, %0d first beats, %0d popped", label, cycle, commands.size(),
             sofs, pops);
    write_reg(12'h008, 32'h1, slverr);
    if (slverr) fail("CTRL.ABORT refused");
    apb.poll(12'h010, 32'h4, 32'h4, 20000, found);
    if (!found) fail($sformatf("%s: no ABORT_DONE", label));
    restart_stream();
    write_reg(12'h010, 32'h4, slverr);
    check_hold = 1'b0;
    stream_hold = 1'b0;
  endtask

  task automatic reset_now(string label);
    check_hold = 1'b1;
    stream_hold = 1'b1;
    $display("%s: reset at cycle %0d, %0d commands, %0d first beats, %0d popped", label, cycle, commands.size(),
             sofs, pops);
    reset_for(rng.range(1, 5));
    restart_stream();
    check_hold = 1'b0;
    stream_hold = 1'b0;
  endtask

  // Push part of a plan and interrupt it while pictures run
  task automatic interrupted(string label, int count, bit abort);
    longint unsigned deadline = cycle + longint'(rng.range(1500, 4000));
    plan_pictures(count, 1'b0);
    foreach (plan[i]) begin
      while (commands.size() - pops >= 4 && cycle < deadline) @(posedge clk);
      if (cycle >= deadline) break;
      push_command(plan[i]);
      sof_permille = rng.chance(500) ? rng.range(1, 5) : rng.range(50, 300);
    end
    while (cycle < deadline) @(posedge clk);
    if (abort) abort_now(label);
    else reset_now(label);
  endtask

  task automatic run_stream();
    int pictures = jv_plusarg_int("pictures", 12);
    bit with_abort = jv_plusarg_int("abort", 0) != 0;
    bit with_reset = jv_plusarg_int("reset", 0) != 0;
    allow_ahead = jv_plusarg_int("ahead", 0) != 0;
    if (STREAM_BUILD == 0) begin
      fail("the stream scenario needs the stream build (+build=stream)");
      return;
    end
    check_hold = 1'b0;
    stream_hold = 1'b0;

    plan_pictures(pictures, 1'b1);
    push_plan();
    drain("pictures");
    if (with_reset) begin
      interrupted("reset", 8, 1'b0);
      plan_pictures(pictures / 2, 1'b1);
      push_plan();
      drain("pictures after the reset");
    end
    if (with_abort) begin
      interrupted("abort", 8, 1'b1);
      plan_pictures(pictures / 2, 1'b1);
      push_plan();
      drain("pictures after the abort");
    end

    $display("first beats: %0d before the pop while a picture runs, %0d for the command after the oldest queued, %0d in a pop cycle, %0d after the pop; %0d while the picture before still took CTUs",
             sof_head, sof_next, sof_with_pop, sof_after_pop, sof_running_before);
    $display("geometry: %0d cycles compared, %0d mismatches", geometry_checks, geometry_failures);
    if (sof_head == 0) fail("no first beat arrived while the picture before ran");
    if (sof_with_pop == 0) fail("no first beat arrived in a pop cycle");
    if (sof_after_pop == 0) fail("no first beat arrived after its pop");
    if (allow_ahead && sof_next == 0) fail("no first beat belonged to the command after the oldest queued");
    if (sof_running_before == 0) fail("no first beat arrived while the picture before took CTUs");
  endtask

  // Frame build: pictures run through the stage model with no first beats
  task automatic run_pictures();
    int pictures = jv_plusarg_int("pictures", 6);
    plan_pictures(pictures, 1'b1);
    foreach (plan[i]) push_command(plan[i]);
    begin
      logic [31:0] value;
      bit slverr;
      longint unsigned start = cycle;
      while (cycle - start < 200000) begin
        read_reg(12'h108, value, slverr);
        if (value == 32'(pictures)) break;
        repeat (16) @(posedge clk);
      end
      expect_equal("PIC_DONE_COUNT", 64'(value), 64'(pictures));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Bit counts
  // ---------------------------------------------------------------------------------------------

  // Counts wait in count_queue until s_bits_* takes them. A count marked passed must come out on
  // rc_count_* in order, and any other count must not.
  typedef struct {
    logic [`JV_BITS_DATA_W-1:0] data;
    bit passed;
  } count_t;

  count_t count_queue[$];
  count_t counts_held[$];
  logic [`JV_BITS_DATA_W-1:0] counts_expected[$];
  bit count_offered = 1'b0;
  bit bits_hold = 1'b0;
  bit auto_counts = 1'b0;
  bit index_check = 1'b0;
  int counts_sent = 0;
  int counts_passed = 0;
  int abort_requests = 0;
  int pictures_started = 0;
  int last_packet_pic = -1;
  int last_packet_addr = -1;

  function automatic count_t make_count(int index, int address, bit passed);
    count_t entry;
    entry.data = jv_bits_record(32'(rng.range(64, 60000)), address, index);
    entry.passed = passed;
    return entry;
  endfunction

  function automatic string count_text(logic [`JV_BITS_DATA_W-1:0] data);
    return $sformatf("picture %0d CTU %0d (%0d bits)", data[`JV_BITS_PIC], data[`JV_BITS_ADDR], data[`JV_BITS_COUNT]);
  endfunction

  // Follow CTU packets, picture starts and abort requests, and return a count for each packet when asked
  always @(posedge clk) begin
    if (!rst_n) begin
      pictures_started <= 0;
    end else begin
      if (se_mon_tvalid && se_mon_tready && se_mon_tuser == `JV_SE_CTU_START) begin
        last_packet_pic <= int'(se_mon_tdata[`JV_SE_CTU_PIC]);
        last_packet_addr <= int'(se_mon_tdata[`JV_SE_CTU_ADDR]);
        if (auto_counts) begin
          count_queue.push_back(make_count(int'(se_mon_tdata[`JV_SE_CTU_PIC]), int'(se_mon_tdata[`JV_SE_CTU_ADDR]),
                                           1'b1));
        end
      end
      if (pic_start) begin
        pictures_started <= pictures_started + 1;
        if (index_check) expect_equal("index of a started picture", 64'(pic_index), 64'(pictures_started % 256));
      end
      if (se_abort_valid && se_abort_ready) abort_requests++;
    end
  end

  // Offer the head of count_queue, and keep an offer until s_bits_tready takes it
  always @(negedge clk) begin
    if (!rst_n) begin
      s_bits_tvalid <= 1'b0;
    end else if (!count_offered) begin
      s_bits_tvalid <= !bits_hold && count_queue.size() != 0;
      if (count_queue.size() != 0) s_bits_tdata <= count_queue[0].data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_offered = 1'b0;
    end else begin
      if (s_bits_tvalid && s_bits_tready) begin
        count_t entry;
        entry = count_queue.pop_front();
        counts_sent++;
        if (entry.passed) counts_expected.push_back(entry.data);
        if (verbose) $display("cycle %0d: count of %s sent", cycle, count_text(entry.data));
        count_offered = 1'b0;
      end else begin
        count_offered = s_bits_tvalid;
      end
      if (rc_count_valid) begin
        logic [`JV_BITS_DATA_W-1:0] seen;
        seen = '0;
        seen[`JV_BITS_COUNT] = rc_count_bits;
        seen[`JV_BITS_ADDR] = rc_count_addr;
        seen[`JV_BITS_PIC] = rc_count_pic;
        checks++;
        if (counts_expected.size() == 0) begin
          fail($sformatf("count of %s passed to rate control, which should have been dropped", count_text(seen)));
        end else begin
          logic [`JV_BITS_DATA_W-1:0] want;
          want = counts_expected.pop_front();
          if (seen != want) fail($sformatf("rate control got the count of %s, expected %s", count_text(seen),
                                           count_text(want)));
          counts_passed++;
        end
      end
    end
  end

  function automatic void send_count(int index, int address, bit passed);
    count_queue.push_back(make_count(index, address, passed));
  endfunction

  function automatic jv_frame_cmd_t counted_command(int width, bit rate_control);
    jv_frame_cmd_t cmd = command(width, 16, 1'b0, 1'b0);
    cmd.rate_control = rate_control;
    cmd.bits = rate_control ? 32'd20000 : 32'd50000;
    return cmd;
  endfunction

  // Wait until every queued count is taken and each passed one has come out
  task automatic wait_counts(string label);
    longint unsigned start = cycle;
    while (count_queue.size() != 0 && cycle - start < 20000) @(posedge clk);
    repeat (32) @(posedge clk);
    checks += 2;
    if (count_queue.size() != 0) fail($sformatf("%s: %0d counts not taken on s_bits_*", label, count_queue.size()));
    if (counts_expected.size() != 0) begin
      fail($sformatf("%s: %0d counts not passed to rate control, the first of %s", label, counts_expected.size(),
                     count_text(counts_expected[0])));
    end
    count_queue.delete();
    counts_expected.delete();
    $display("%s: %0d counts sent, %0d passed to rate control, cycle %0d", label, counts_sent, counts_passed, cycle);
  endtask

  // Read ERR_CAUSE and IRQ_STATUS.ERROR, then clear both for the next step
  task automatic expect_cause(string label, logic [31:0] cause);
    bit slverr;
    check_reg({label, ": ERR_CAUSE"}, `JV_REG_ERR_CAUSE, cause);
    check_reg({label, ": IRQ_STATUS.ERROR"}, `JV_REG_IRQ_STATUS, cause != 0 ? 32'h2 : 32'h0, 32'h2);
    write_reg(`JV_REG_ERR_CAUSE, 32'h1F, slverr);
    write_reg(`JV_REG_IRQ_STATUS, 32'h2, slverr);
  endtask

  // Send one count that rate control must not see, and check the error it leaves
  task automatic check_stray_count(int index, int address, string label, logic [31:0] cause);
    send_count(index, address, 1'b0);
    wait_counts(label);
    expect_cause(label, cause);
  endtask

  task automatic wait_packet(string label, int index, int address);
    longint unsigned start = cycle;
    while (!(last_packet_pic == index && last_packet_addr == address) && cycle - start < 20000) @(posedge clk);
    checks++;
    if (cycle - start >= 20000) fail($sformatf("%s: no CTU packet of picture %0d CTU %0d", label, index, address));
  endtask

  task automatic wait_done_count(string label, int count);
    logic [31:0] value;
    bit slverr;
    longint unsigned start = cycle;
    forever begin
      read_reg(`JV_REG_PIC_DONE_COUNT, value, slverr);
      if (value == 32'(count) || cycle - start > 400000) break;
      repeat (16) @(posedge clk);
    end
    expect_equal({label, ": PIC_DONE_COUNT"}, 64'(value), 64'(count));
  endtask

  // Abort a running picture, which must ask the packer for its aborted PIC_END
  task automatic abort_running(string label);
    bit slverr;
    bit found;
    bit geometry = check_hold;
    int requests = abort_requests;
    check_hold = 1'b1;
    stream_hold = 1'b1;
    write_reg(`JV_REG_CTRL, 32'h1, slverr);
    apb.poll(`JV_REG_IRQ_STATUS, 32'h4, 32'h4, 20000, found);
    if (!found) fail($sformatf("%s: no ABORT_DONE", label));
    restart_stream();
    write_reg(`JV_REG_IRQ_STATUS, 32'h4, slverr);
    checks++;
    if (abort_requests == requests) fail($sformatf("%s: no picture was running", label));
    $display("%s: done at cycle %0d", label, cycle);
    check_hold = geometry;
    stream_hold = STREAM_BUILD == 0;
  endtask

  // Push a picture of the given width, let LOAD take packets of it, then abort it
  task automatic abort_after(string label, int width, int packets);
    int index = pictures_started % 256;
    load_cap = ctus_taken + packets;
    push_command(counted_command(width, 1'b0));
    wait_packet(label, index, packets - 1);
    abort_running(label);
    load_cap = -1;
  endtask

  task automatic start_counts();
    check_hold = STREAM_BUILD == 0;
    stream_hold = STREAM_BUILD == 0;
    sof_permille = 300;
    index_check = 1'b1;
  endtask

  // Picture 0 is aborted after its first packet, then 255 one-CTU pictures make the index wrap, and a
  // ten-CTU picture with rate control gets index 0 again. Every count comes as its packet is sent.
  task automatic run_bits_wrap();
    start_counts();
    auto_counts = 1'b1;

    // Abort picture 0 once the count of its first packet has been taken
    load_cap = ctus_taken + 1;
    push_command(counted_command(128, 1'b0));
    wait_packet("picture 0", 0, 0);
    wait_counts("picture 0 before the abort");
    abort_running("abort of picture 0");
    load_cap = -1;

    // Run indices 1 to 255
    for (int i = 1; i < 256; i++) push_command(counted_command(16, 1'b0));
    wait_done_count("indices 1 to 255", 255);
    wait_counts("indices 1 to 255");
    expect_cause("indices 1 to 255", 32'h0);

    // Reuse index 0 with rate control on
    push_command(counted_command(640, 1'b1));
    wait_done_count("index 0 after the wrap", 256);
    wait_counts("index 0 after the wrap");
    expect_cause("index 0 after the wrap", 32'h0);

    // Count index 1, whose counts must find their own packets
    push_command(counted_command(128, 1'b0));
    wait_done_count("index 1 after the wrap", 257);
    wait_counts("index 1 after the wrap");
    expect_cause("index 1 after the wrap", 32'h0);
    expect_equal("pictures started", 64'(pictures_started), 258);
  endtask

  // Two pictures aborted after their first packet with every count held back, then their counts, then a
  // complete picture and a count of a picture never started
  task automatic run_bits_aborted();
    start_counts();
    abort_after("abort of picture 0", 128, 1);
    abort_after("abort of picture 1", 128, 1);

    check_stray_count(0, 0, "count of aborted picture 0", 32'h0);
    check_stray_count(1, 0, "count of aborted picture 1", 32'h0);

    auto_counts = 1'b1;
    push_command(counted_command(256, 1'b0));
    wait_done_count("picture 2", 1);
    wait_counts("picture 2");
    expect_cause("picture 2", 32'h0);
    auto_counts = 1'b0;

    check_stray_count(9, 0, "count of picture 9, never started", 32'h10);
  endtask

  // Counts lag across an abort while the next picture's counts follow in order, and counts of an aborted
  // picture that arrive after a later picture's counts find nothing held
  task automatic run_bits_lag();
    start_counts();

    // Return the first count of picture 0 before its abort and three after it
    load_cap = ctus_taken + 4;
    push_command(counted_command(320, 1'b0));
    wait_packet("picture 0", 0, 3);
    send_count(0, 0, 1'b1);
    wait_counts("picture 0 before the abort");
    abort_running("abort of picture 0");
    load_cap = -1;
    bits_hold = 1'b1;
    send_count(0, 1, 1'b0);
    send_count(0, 2, 1'b0);
    send_count(0, 3, 1'b0);
    auto_counts = 1'b1;
    push_command(counted_command(192, 1'b0));
    wait_packet("picture 1", 1, 1);
    bits_hold = 1'b0;
    wait_done_count("picture 1", 1);
    wait_counts("picture 0 lagging behind its abort, then picture 1");
    expect_cause("picture 0 lagging behind its abort, then picture 1", 32'h0);
    auto_counts = 1'b0;

    // Abort picture 2 after two packets and count picture 3 before picture 2's counts arrive
    abort_after("abort of picture 2", 256, 2);
    auto_counts = 1'b1;
    push_command(counted_command(128, 1'b0));
    wait_done_count("picture 3", 2);
    wait_counts("picture 3");
    expect_cause("picture 3", 32'h0);
    auto_counts = 1'b0;
    check_stray_count(2, 0, "count of aborted picture 2 after picture 3", 32'h10);

    // Send a count of a picture index not yet started
    check_stray_count(200, 0, "count of picture 200, never started", 32'h10);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------

  bit finished = 1'b0;

  initial begin
    string scenario;
    rng = new({"ctl_", BUILD_NAME});
    wait (enable === 1'b1);
    scenario = jv_plusarg_string("scenario", "regs");
    ready_permille = jv_plusarg_int("ready", 600);
    latency_max = jv_plusarg_int("latency", 40);
    allow_ahead = 1'b0;
    $display("tb_ctl: %s build, scenario %s, seed %0d", BUILD_NAME, scenario, jv_plusarg_int("seed", 1));
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    apb.immediate();

    case (scenario)
      "regs": run_regs();
      "stream": run_stream();
      "pictures": run_pictures();
      "bits_wrap": run_bits_wrap();
      "bits_aborted": run_bits_aborted();
      "bits_lag": run_bits_lag();
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    repeat (10) @(posedge clk);
    $display("checks: %0d register and port checks, %0d geometry comparisons, %0d CTUs, %0d pictures ended",
             checks, geometry_checks, ctus_taken, pictures_ended);
    finished = 1'b1;
  end

endmodule

bind jv_ctl jv_ctl_chk u_ctl_chk (
    .*,
    .irq_status(u_regs.irq_status_reg),
    .irq_enable(u_regs.irq_enable_reg)
);

module tb_ctl
  import jv_tb_pkg::*;
;

  logic clk = 1'b0;
  always #1 clk = !clk;

  // Both builds are present, and the run drives one of them
  bit run_frame;
  bit run_stream;

  tb_ctl_bench #(
      .STREAM_BUILD(0)
  ) u_frame (
      .clk   (clk),
      .enable(run_frame)
  );

  tb_ctl_bench #(
      .STREAM_BUILD(1)
  ) u_stream (
      .clk   (clk),
      .enable(run_stream)
  );

  jv_watchdog #(
      .NAME ("watchdog"),
      .LIMIT(3_000_000)
  ) u_watchdog (
      .clk     (clk),
      .progress(1'b1)
  );

  initial begin
    string build = jv_plusarg_string("build", "frame");
    int failures;
    run_frame = build == "frame";
    run_stream = build == "stream";
    if (!run_frame && !run_stream) begin
      $display("TEST FAILED: unknown build %s", build);
      $finish;
    end
    if (run_frame) begin
      wait (u_frame.finished);
      failures = u_frame.failures;
    end else begin
      wait (u_stream.finished);
      failures = u_stream.failures;
    end
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", failures);
    $finish;
  end

endmodule
