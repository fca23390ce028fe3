// Top-level test environment
`include "jv_defs.vh"

// Hierarchy of the shared stages under the design instance, for the stage statistics and the RECON taps.
// Both builds place them in jv_core, instance u_core.
`ifndef JV_TOP_CORE
`define JV_TOP_CORE dut.u_core
`endif

module jv_top_env;
  import jv_tb_pkg::*;

  localparam int RESET_CYCLES = 6;
  localparam int UNIT_COLUMNS = `JV_MAX_WIDTH / 4;
  localparam int UNIT_ROWS = `JV_MAX_HEIGHT / 4;

  logic clk;
  logic rst_n;
  logic irq;

  // APB4
  logic                        s_apb_psel;
  logic                        s_apb_penable;
  logic                        s_apb_pwrite;
  logic [`JV_APB_ADDR_W-1:0]   s_apb_paddr;
  logic [31:0]                 s_apb_pwdata;
  logic [3:0]                  s_apb_pstrb;
  logic [2:0]                  s_apb_pprot;
  logic [31:0]                 s_apb_prdata;
  logic                        s_apb_pready;
  logic                        s_apb_pslverr;

  // AXI4 master
  logic [`JV_AXI_ID_W-1:0]     m_axi_awid;
  logic [`JV_ADDR_W-1:0]       m_axi_awaddr;
  logic [`JV_AXI_LEN_W-1:0]    m_axi_awlen;
  logic [2:0]                  m_axi_awsize;
  logic [1:0]                  m_axi_awburst;
  logic                        m_axi_awlock;
  logic [3:0]                  m_axi_awcache;
  logic [2:0]                  m_axi_awprot;
  logic [3:0]                  m_axi_awqos;
  logic                        m_axi_awvalid;
  logic                        m_axi_awready;
  logic [`JV_AXI_DATA_W-1:0]   m_axi_wdata;
  logic [`JV_AXI_STRB_W-1:0]   m_axi_wstrb;
  logic                        m_axi_wlast;
  logic                        m_axi_wvalid;
  logic                        m_axi_wready;
  logic [`JV_AXI_ID_W-1:0]     m_axi_bid;
  logic [1:0]                  m_axi_bresp;
  logic                        m_axi_bvalid;
  logic                        m_axi_bready;
  logic [`JV_AXI_ID_W-1:0]     m_axi_arid;
  logic [`JV_ADDR_W-1:0]       m_axi_araddr;
  logic [`JV_AXI_LEN_W-1:0]    m_axi_arlen;
  logic [2:0]                  m_axi_arsize;
  logic [1:0]                  m_axi_arburst;
  logic                        m_axi_arlock;
  logic [3:0]                  m_axi_arcache;
  logic [2:0]                  m_axi_arprot;
  logic [3:0]                  m_axi_arqos;
  logic                        m_axi_arvalid;
  logic                        m_axi_arready;
  logic [`JV_AXI_ID_W-1:0]     m_axi_rid;
  logic [`JV_AXI_DATA_W-1:0]   m_axi_rdata;
  logic [1:0]                  m_axi_rresp;
  logic                        m_axi_rlast;
  logic                        m_axi_rvalid;
  logic                        m_axi_rready;

  // AXI4-Stream ports
  logic                        m_se_tvalid;
  logic                        m_se_tready;
  logic [`JV_SE_DATA_W-1:0]    m_se_tdata;
  logic [`JV_SE_TYPE_W-1:0]    m_se_tuser;
  logic                        m_se_tlast;
  logic                        s_bits_tvalid;
  logic                        s_bits_tready;
  logic [`JV_BITS_DATA_W-1:0]  s_bits_tdata;
  logic                        m_done_tvalid;
  logic                        m_done_tready;
  logic [`JV_DONE_DATA_W-1:0]  m_done_tdata;
  logic                        s_ref_tvalid;
  logic                        s_ref_tready;
  logic [`JV_REF_DATA_W-1:0]   s_ref_tdata;

  // ---------------------------------------------------------------------------------------------
  // Design under test. JV_TOP_STREAM selects the stream build, which adds the source port.
  // ---------------------------------------------------------------------------------------------

`ifdef JV_TOP_STREAM
  logic                        s_axis_tvalid;
  logic                        s_axis_tready;
  logic [`JV_AXIS_DATA_W-1:0]  s_axis_tdata;
  logic [0:0]                  s_axis_tuser;
  logic                        s_axis_tlast;

  jv_stream dut (
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tuser (s_axis_tuser),
    .s_axis_tlast (s_axis_tlast),
`else
  jv_frame dut (
`endif
    .clk          (clk),
    .rst_n        (rst_n),
    .irq          (irq),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_pprot  (s_apb_pprot),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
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
    .m_se_tvalid  (m_se_tvalid),
    .m_se_tready  (m_se_tready),
    .m_se_tdata   (m_se_tdata),
    .m_se_tuser   (m_se_tuser),
    .m_se_tlast   (m_se_tlast),
    .s_bits_tvalid(s_bits_tvalid),
    .s_bits_tready(s_bits_tready),
    .s_bits_tdata (s_bits_tdata),
    .m_done_tvalid(m_done_tvalid),
    .m_done_tready(m_done_tready),
    .m_done_tdata (m_done_tdata),
    .s_ref_tvalid (s_ref_tvalid),
    .s_ref_tready (s_ref_tready),
    .s_ref_tdata  (s_ref_tdata)
  );

  // ---------------------------------------------------------------------------------------------
  // Bus-functional models
  // ---------------------------------------------------------------------------------------------

`ifdef JV_TOP_STREAM
  jv_axis_source #(
    .NAME("axis")
  ) source (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axis_tvalid(s_axis_tvalid),
    .m_axis_tready(s_axis_tready),
    .m_axis_tdata (s_axis_tdata),
    .m_axis_tuser (s_axis_tuser),
    .m_axis_tlast (s_axis_tlast)
  );
`endif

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

  jv_se_sink #(
    .NAME("se")
  ) se (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_se_tvalid  (m_se_tvalid),
    .s_se_tready  (m_se_tready),
    .s_se_tdata   (m_se_tdata),
    .s_se_tuser   (m_se_tuser),
    .s_se_tlast   (m_se_tlast),
    .m_bits_tvalid(s_bits_tvalid),
    .m_bits_tready(s_bits_tready),
    .m_bits_tdata (s_bits_tdata)
  );

  jv_filter_model #(
    .NAME("flt")
  ) flt (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_done_tvalid(m_done_tvalid),
    .s_done_tready(m_done_tready),
    .s_done_tdata (m_done_tdata),
    .m_ref_tvalid (s_ref_tvalid),
    .m_ref_tready (s_ref_tready),
    .m_ref_tdata  (s_ref_tdata)
  );

  // ---------------------------------------------------------------------------------------------
  // Port checkers, clocked from the second cycle on so that power-up values are not checked
  // ---------------------------------------------------------------------------------------------

  logic check_on;
  logic check_clk;
  assign check_clk = clk & check_on;

  jv_apb_chk #(
    .ADDR_W      (`JV_APB_ADDR_W),
    .ALWAYS_READY(1'b1)
  ) apb_check (
    .clk    (check_clk),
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

  jv_axi4_chk #(
    .READY_ALWAYS(1'b1)
  ) axi_check (
    .clk    (check_clk),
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

  jv_axis_chk #(
    .DATA_W(`JV_SE_DATA_W),
    .USER_W(`JV_SE_TYPE_W)
  ) se_check (
    .clk   (check_clk),
    .rst_n (rst_n),
    .tvalid(m_se_tvalid),
    .tready(m_se_tready),
    .tdata (m_se_tdata),
    .tuser (m_se_tuser),
    .tlast (m_se_tlast)
  );

  jv_axis_chk #(
    .DATA_W      (`JV_BITS_DATA_W),
    .USER_W      (1),
    .READY_ALWAYS(1'b1)
  ) bits_check (
    .clk   (check_clk),
    .rst_n (rst_n),
    .tvalid(s_bits_tvalid),
    .tready(s_bits_tready),
    .tdata (s_bits_tdata),
    .tuser (1'b0),
    .tlast (1'b0)
  );

  jv_axis_chk #(
    .DATA_W(`JV_DONE_DATA_W),
    .USER_W(1)
  ) done_check (
    .clk   (check_clk),
    .rst_n (rst_n),
    .tvalid(m_done_tvalid),
    .tready(m_done_tready),
    .tdata (m_done_tdata),
    .tuser (1'b0),
    .tlast (1'b0)
  );

  jv_axis_chk #(
    .DATA_W      (`JV_REF_DATA_W),
    .USER_W      (1),
    .READY_ALWAYS(1'b1)
  ) ref_check (
    .clk   (check_clk),
    .rst_n (rst_n),
    .tvalid(s_ref_tvalid),
    .tready(s_ref_tready),
    .tdata (s_ref_tdata),
    .tuser (1'b0),
    .tlast (1'b0)
  );

`ifdef JV_TOP_STREAM
  jv_axis_chk #(
    .DATA_W(`JV_AXIS_DATA_W),
    .USER_W(1)
  ) axis_check (
    .clk   (check_clk),
    .rst_n (rst_n),
    .tvalid(s_axis_tvalid),
    .tready(s_axis_tready),
    .tdata (s_axis_tdata),
    .tuser (s_axis_tuser),
    .tlast (s_axis_tlast)
  );
`endif

  function automatic int port_checker_failures();
    int total = se_check.failures + bits_check.failures + done_check.failures + ref_check.failures;
`ifdef JV_TOP_STREAM
    total += axis_check.failures;
`endif
    return total;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Clock, watchdog and failures
  // ---------------------------------------------------------------------------------------------

  // Count data transfers as progress. A test that polls registers for long may count APB accesses too.
  logic progress;
  bit apb_progress = 1'b0;

  jv_watchdog #(
    .NAME      ("watchdog"),
    .LIMIT     (4_000_000),
    .IDLE_LIMIT(60_000)
  ) watchdog (
    .clk     (clk),
    .progress(progress)
  );

`ifdef JV_TOP_STREAM
  // A slow source delivers a whole CTU row before the first output of a picture
  wire source_progress = s_axis_tvalid && s_axis_tready;
`else
  wire source_progress = 1'b0;
`endif

  assign progress = !rst_n || (apb_progress && s_apb_psel && s_apb_penable) || (m_axi_rvalid && m_axi_rready) ||
                    (m_axi_bvalid && m_axi_bready) || (m_se_tvalid && m_se_tready) ||
                    (m_done_tvalid && m_done_tready) || source_progress;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Set at declaration, because a test may fail before any initial block of this module has run
  int failures = 0;
  int checks = 0;
  int report_limit = 40;
  longint unsigned cycle = 0;
  string section = "setup";
  jv_rng rng = new("tb");

  always @(posedge clk) cycle++;

  function automatic void fail(string text);
    failures++;
    if (failures <= report_limit) $display("ERROR at cycle %0d [%s]: %s", cycle, section, text);
    if (failures == report_limit) $display("(further errors are counted, not printed)");
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------------------------

  // Hold reset for the first cycles and start the port checkers after the first edge
  task automatic power_up();
    rst_n = 1'b0;
    check_on = 1'b0;
    @(posedge clk);
    @(negedge clk);
    check_on = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic assert_reset();
    rst_n <= 1'b0;
  endtask

  task automatic release_reset();
    rst_n <= 1'b1;
  endtask

  // Hold rst_n low for cycles cycles and release it right after a rising edge
  task automatic reset_pulse(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Every valid and ready output and irq low in every cycle of a reset
  always @(posedge clk) begin
    if (!rst_n && check_on) begin
      automatic string high = "";
      if (s_apb_pready) high = {high, " s_apb_pready"};
      if (m_axi_awvalid) high = {high, " m_axi_awvalid"};
      if (m_axi_wvalid) high = {high, " m_axi_wvalid"};
      if (m_axi_arvalid) high = {high, " m_axi_arvalid"};
      if (m_axi_rready) high = {high, " m_axi_rready"};
      if (m_axi_bready) high = {high, " m_axi_bready"};
      if (m_se_tvalid) high = {high, " m_se_tvalid"};
      if (s_bits_tready) high = {high, " s_bits_tready"};
      if (m_done_tvalid) high = {high, " m_done_tvalid"};
      if (s_ref_tready) high = {high, " s_ref_tready"};
`ifdef JV_TOP_STREAM
      if (s_axis_tready) high = {high, " s_axis_tready"};
`endif
      if (irq) high = {high, " irq"};
      if (high != "") fail($sformatf("high during reset:%s", high));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Interrupt monitors
  // ---------------------------------------------------------------------------------------------

  // Compare irq with every IRQ_STATUS read in the access cycle of the read, following the enables
  // from the writes
  longint unsigned irq_reads = 0;
  logic [2:0] irq_enable_model;

  always @(posedge clk) begin
    if (rst_n && s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite &&
        s_apb_paddr == `JV_REG_IRQ_STATUS && !s_apb_pslverr) begin
      irq_reads++;
      if (irq !== ((s_apb_prdata[2:0] & irq_enable_model) != 3'b0)) begin
        fail($sformatf("irq %0d with IRQ_STATUS %b and IRQ_ENABLE %b", irq, s_apb_prdata[2:0], irq_enable_model));
      end
    end
    if (rst_n && s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite &&
        s_apb_paddr == `JV_REG_IRQ_ENABLE && s_apb_pstrb == 4'hF && !s_apb_pslverr) begin
      irq_enable_model <= s_apb_pwdata[2:0];
    end
    if (!rst_n) irq_enable_model <= 3'b0;
  end

  // Between reads, irq may fall only after a write of IRQ_STATUS or IRQ_ENABLE or a reset
  logic irq_last;
  int since_irq_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_irq_write <= 0;
    end else begin
      if (irq_last && !irq && since_irq_write > 2) begin
        fail($sformatf("irq fell %0d cycles after the last write of IRQ_STATUS or IRQ_ENABLE", since_irq_write));
      end
      if (s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite &&
          (s_apb_paddr == `JV_REG_IRQ_STATUS || s_apb_paddr == `JV_REG_IRQ_ENABLE)) begin
        since_irq_write <= 0;
      end else if (since_irq_write < 1000) begin
        since_irq_write <= since_irq_write + 1;
      end
    end
    irq_last <= rst_n ? irq : 1'b0;
  end

  // ---------------------------------------------------------------------------------------------
  // Port activity
  // ---------------------------------------------------------------------------------------------

  longint unsigned read_bursts = 0;
  longint unsigned reads_outstanding = 0;
  longint unsigned read_beats = 0;
  longint unsigned write_bursts = 0;
  longint unsigned se_count = 0;
  longint unsigned done_count = 0;
  longint unsigned reads_by_id [16] = '{default: 0};

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_outstanding = 0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        read_bursts++;
        reads_outstanding++;
        reads_by_id[m_axi_arid]++;
      end
      if (m_axi_rvalid && m_axi_rready) begin
        read_beats++;
        if (m_axi_rlast) reads_outstanding--;
      end
      if (m_axi_awvalid && m_axi_awready) write_bursts++;
      if (m_se_tvalid && m_se_tready) se_count++;
      if (m_done_tvalid && m_done_tready) done_count++;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Budget bound of every stage, on each CTU's count as the stage reports it
  // ---------------------------------------------------------------------------------------------

  int stage_reports [5] = '{default: 0};
  int stage_worst [5] = '{default: 0};

  function automatic string stage_name(int stage);
    case (stage)
      0: return "load";
      1: return "search";
      2: return "refine";
      3: return "decide";
      default: return "recon";
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int stage = 0; stage < 5; stage++) begin
        if (`JV_TOP_CORE.stat_valid[stage]) begin
          automatic int count = int'(`JV_TOP_CORE.stat_cycles[16 * stage +: 16]);
          stage_reports[stage]++;
          if (count > stage_worst[stage]) stage_worst[stage] = count;
          if (count > `JV_STAGE_BOUND) begin
            fail($sformatf("%s took %0d busy cycles on one CTU, above %0d", stage_name(stage), count,
                           `JV_STAGE_BOUND));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Invariants inside RECON: z-order availability of every TU's neighbors, and every TU's
  // reconstruction against the model at the moment it is written into the neighbor store. A test
  // turns them on and gives the expected reconstruction of each picture in the order RECON takes them.
  // ---------------------------------------------------------------------------------------------

  bit recon_check_on = 1'b0;
  jv_picture recon_expected [$];
  bit recon_constrained [$];
  bit recon_inter [$];
  bit constrained_intra = 1'b0;
  bit inter_allowed = 1'b0;
  bit decoded [3][];
  bit intra_unit [3][];
  int recon_picture = -1;
  int picture_width = 0;
  int picture_height = 0;
  longint unsigned tus_checked = 0;
  longint unsigned tu_samples_checked = 0;
  longint unsigned tu_mismatches = 0;
  longint unsigned neighbor_units_checked = 0;
  longint unsigned availability_errors = 0;
  longint unsigned inter_jobs = 0;

  wire         rec_in_take = `JV_TOP_CORE.decide_valid && `JV_TOP_CORE.decide_ready;
  wire         rec_in_first = `JV_TOP_CORE.decide_desc[`JV_DESC_FIRST];
  wire [2:0]   rec_job_pop = `JV_TOP_CORE.u_rec.u_core.job_pop;
  wire [3*`JV_REC_JOB_W-1:0] rec_job_data = `JV_TOP_CORE.u_rec.u_core.job_data;
  wire [2:0]   rec_nb_wr_en = `JV_TOP_CORE.u_rec.u_core.nb_wr_en;
  wire [5:0]   rec_ctu_col = `JV_TOP_CORE.u_rec.u_core.ctu_col;
  wire [5:0]   rec_ctu_row = `JV_TOP_CORE.u_rec.u_core.ctu_row;
  wire [5:0]   rec_wr_x [3];
  wire [5:0]   rec_wr_y [3];
  wire [2:0]   rec_wr_log2 [3];
  wire [4:0]   rec_wr_beat [3];
  wire [319:0] rec_wr_data [3];

  for (genvar comp = 0; comp < 3; comp++) begin : g_tap
    assign rec_wr_x[comp] = `JV_TOP_CORE.u_rec.u_core.nb_wr_x[comp];
    assign rec_wr_y[comp] = `JV_TOP_CORE.u_rec.u_core.nb_wr_y[comp];
    assign rec_wr_log2[comp] = `JV_TOP_CORE.u_rec.u_core.nb_wr_log2[comp];
    assign rec_wr_beat[comp] = `JV_TOP_CORE.u_rec.u_core.nb_wr_beat[comp];
    assign rec_wr_data[comp] = `JV_TOP_CORE.u_rec.u_core.nb_wr_data[comp];
  end

  initial begin
    for (int comp = 0; comp < 3; comp++) begin
      decoded[comp] = new[UNIT_COLUMNS * UNIT_ROWS];
      intra_unit[comp] = new[UNIT_COLUMNS * UNIT_ROWS];
    end
  end

  // Turn the RECON invariants on for pictures of one size
  function automatic void check_recon_invariants(int width, int height);
    recon_check_on = 1'b1;
    picture_width = width;
    picture_height = height;
  endfunction

  // Give the reconstruction of the next picture that RECON will take, whether it has constrained intra
  // prediction (a P picture with refresh on), and whether it may hold inter CUs (a picture coded as P)
  function automatic void expect_recon(jv_picture picture, bit constrained = 1'b0, bit inter = 1'b0);
    recon_expected.push_back(picture);
    recon_constrained.push_back(constrained);
    recon_inter.push_back(inter);
  endfunction

  // A unit that a decoder holds and may predict intra blocks from: reconstructed, and with constrained intra
  // prediction also intra
  function automatic bit unit_decoded(int comp, int x, int y);
    int plane_w = comp == 0 ? picture_width : picture_width / 2;
    int plane_h = comp == 0 ? picture_height : picture_height / 2;
    int unit;
    if (x < 0 || y < 0 || x >= plane_w || y >= plane_h) return 1'b0;
    unit = (y / 4) * UNIT_COLUMNS + x / 4;
    return decoded[comp][unit] && (!constrained_intra || intra_unit[comp][unit]);
  endfunction

  // Compare the availability that RECON gives an intra TU with the units a decoder holds at that point. An
  // inter TU is predicted from the reference, so only its kind is recorded.
  function automatic void check_neighbors(int comp, logic [`JV_REC_JOB_W-1:0] job);
    int scale = comp == 0 ? 0 : 1;
    int x = int'(job[5:0]) + (int'(rec_ctu_col) * 64 >> scale);
    int y = int'(job[11:6]) + (int'(rec_ctu_row) * 64 >> scale);
    int units = 1 << (int'(job[14:12]) - 1);
    int size = 1 << int'(job[14:12]);
    bit [15:0] left = job[37:22];
    bit corner = job[38];
    bit [15:0] top = job[54:39];
    bit intra = job[`JV_REC_JOB_INTRA];
    int plane_w = comp == 0 ? picture_width : picture_width / 2;
    int plane_h = comp == 0 ? picture_height : picture_height / 2;

    // Mark the kind of the TU's units
    for (int uy = y / 4; uy < (y + size) / 4 && uy < (plane_h + 3) / 4; uy++) begin
      for (int ux = x / 4; ux < (x + size) / 4 && ux < (plane_w + 3) / 4; ux++) begin
        intra_unit[comp][uy * UNIT_COLUMNS + ux] = intra;
      end
    end
    if (!intra) begin
      inter_jobs++;
      if (!inter_allowed) begin
        availability_errors++;
        fail($sformatf("component %0d TU at (%0d, %0d) issued as inter in a picture coded as I", comp, x, y));
      end
      return;
    end
    for (int k = 0; k < 16; k++) begin
      bit want_left = k < units && unit_decoded(comp, x - 1, y + 4 * k);
      bit want_top = k < units && unit_decoded(comp, x + 4 * k, y - 1);
      neighbor_units_checked += 2;
      if (left[k] != want_left || top[k] != want_top) begin
        availability_errors++;
        fail($sformatf("component %0d TU at (%0d, %0d) size %0d: %s unit %0d %s", comp, x, y, 1 << job[14:12],
                       left[k] != want_left ? "left" : "above", k,
                       (left[k] && !want_left) || (top[k] && !want_top) ? "used before a decoder holds it"
                                                                        : "held by a decoder but unused"));
      end
    end
    neighbor_units_checked++;
    if (corner != unit_decoded(comp, x - 1, y - 1)) begin
      availability_errors++;
      fail($sformatf("component %0d TU at (%0d, %0d): corner availability %0d, a decoder holds it: %0d", comp, x,
                     y, corner, !corner));
    end
  endfunction

  // Compare one beat of a TU's reconstruction with the model, and mark its units decoded on the last beat
  function automatic void check_tu_beat(int comp, int x0, int y0, int log2, int beat, logic [319:0] data);
    int size = 1 << log2;
    int rows = log2 == 2 ? 4 : 32 / size;
    int scale = comp == 0 ? 0 : 1;
    int x = x0 + (int'(rec_ctu_col) * 64 >> scale);
    int y = y0 + (int'(rec_ctu_row) * 64 >> scale);
    jv_picture expected;
    if (recon_picture < 0 || recon_picture >= recon_expected.size()) begin
      fail("a TU was reconstructed outside a known picture");
      return;
    end
    expected = recon_expected[recon_picture];
    for (int r = 0; r < rows; r++) begin
      for (int c = 0; c < size; c++) begin
        int sample_y = y + beat * rows + r;
        int want = int'(expected.get(comp, x + c, sample_y));
        int got = int'(data[10 * (size * r + c) +: 10]);
        tu_samples_checked++;
        if (got != want) begin
          tu_mismatches++;
          if (tu_mismatches <= 8) begin
            fail($sformatf("picture %0d component %0d TU at (%0d, %0d) size %0d: sample (%0d, %0d) is %0d, expected %0d",
                           recon_picture, comp, x, y, size, x + c, sample_y, got, want));
          end
        end
      end
    end
    if ((beat + 1) * rows >= size) begin
      tus_checked++;
      for (int uy = y / 4; uy < (y + size) / 4; uy++) begin
        for (int ux = x / 4; ux < (x + size) / 4; ux++) decoded[comp][uy * UNIT_COLUMNS + ux] = 1'b1;
      end
    end
  endfunction

  // Take the writes of a cycle before the TUs issued in it, because the neighbor store forwards them
  always @(posedge clk) begin
    if (rst_n && recon_check_on) begin
      if (rec_in_take && rec_in_first) begin
        recon_picture++;

        // Follow the size and kind of each picture, which may change from one command to the next
        if (recon_picture < recon_expected.size()) begin
          picture_width = recon_expected[recon_picture].width;
          picture_height = recon_expected[recon_picture].height;
          constrained_intra = recon_constrained[recon_picture];
          inter_allowed = recon_inter[recon_picture];
        end
        for (int comp = 0; comp < 3; comp++) begin
          foreach (decoded[comp][i]) decoded[comp][i] = 1'b0;
        end
      end
      for (int comp = 0; comp < 3; comp++) begin
        if (rec_nb_wr_en[comp]) begin
          check_tu_beat(comp, int'(rec_wr_x[comp]), int'(rec_wr_y[comp]), int'(rec_wr_log2[comp]),
                        int'(rec_wr_beat[comp]), rec_wr_data[comp]);
        end
      end
      for (int comp = 0; comp < 3; comp++) begin
        if (rec_job_pop[comp]) check_neighbors(comp, rec_job_data[`JV_REC_JOB_W * comp +: `JV_REC_JOB_W]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // APB server. Every register access goes through this one process, because Verilator copies a
  // model task into each of its callers, and the bus model copied into hundreds of calls takes many
  // minutes to build.
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    bit immediate;
  } apb_request_t;

  apb_request_t apb_requests [$];
  logic [31:0] apb_rdata [longint unsigned];
  bit apb_slverr [longint unsigned];
  longint unsigned apb_posted = 0;
  longint unsigned apb_taken = 0;
  longint unsigned apb_completed = 0;
  bit apb_next_immediate = 1'b0;

  initial begin : apb_server
    apb_request_t request;
    logic [31:0] rdata;
    bit slverr;
    forever begin
      wait (apb_posted != apb_taken);
      request = apb_requests.pop_front();
      apb_taken++;
      if (request.immediate) apb.immediate();
      apb.access(request.write, request.addr, request.data, request.strb, rdata, slverr);
      apb_rdata[apb_taken] = rdata;
      apb_slverr[apb_taken] = slverr;
      apb_completed = apb_taken;
    end
  end

  // Queue one access and wait for its answer. Reads drive random write data.
  task automatic apb_do(input bit write, input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                        output logic [31:0] rdata, output bit slverr);
    apb_request_t request;
    longint unsigned ticket;
    request.write = write;
    request.addr = addr;
    request.data = write ? data : rng.next();
    request.strb = write ? strb : 4'h0;
    request.immediate = apb_next_immediate;
    apb_next_immediate = 1'b0;
    apb_requests.push_back(request);
    ticket = ++apb_posted;
    wait (apb_completed >= ticket);
    rdata = apb_rdata[ticket];
    slverr = apb_slverr[ticket];
    apb_rdata.delete(ticket);
    apb_slverr.delete(ticket);
  endtask

  // Start the next access in the cycle of the call
  function automatic void apb_immediate();
    apb_next_immediate = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Output checks shared by the picture tests
  // ---------------------------------------------------------------------------------------------

  // Compare the reconstruction of a region of CTUs and the padding right of the picture
  task automatic check_recon(jv_frame_cmd_t cmd, jv_picture expected, int number, int width, int height, bit ten_bit,
                             byte unsigned fill, int first_ctu, int last_ctu);
    int columns = jv_ctu_columns(width);
    jv_picture got;
    int bytes = jv_bytes_per_sample(ten_bit);
    int mismatches = 0;
    got = mem.read_picture(0, 0, width, height, ten_bit, cmd.rec_luma, cmd.rec_chroma, cmd.rec_luma_stride,
                           cmd.rec_chroma_stride);
    for (int address = first_ctu; address <= last_ctu; address++) begin
      int x0 = 64 * (address % columns);
      int y0 = 64 * (address / columns);
      int w = width - x0 < 64 ? width - x0 : 64;
      int h = height - y0 < 64 ? height - y0 : 64;
      mismatches += expected.compare(got, x0, y0, w, h, 8, $sformatf("reconstruction of picture %0d CTU %0d",
                                                                    number, address));
    end
    checks++;
    if (mismatches != 0) fail($sformatf("%0d reconstructed samples of picture %0d differ", mismatches,
                                        number));

    // Only samples inside the picture are written
    for (int y = 0; y <= height; y++) begin
      for (int x = width * bytes; x < cmd.rec_luma_stride; x++) begin
        if (y < height || x < width * bytes) begin
          if (mem.read_byte(cmd.rec_luma + longint'(y) * cmd.rec_luma_stride + x) != fill) begin
            fail($sformatf("luma padding byte %0d of line %0d of picture %0d written", x, y, number));
            return;
          end
        end
      end
    end
    for (int x = 0; x < cmd.rec_luma_stride; x++) begin
      if (mem.read_byte(cmd.rec_luma + longint'(height) * cmd.rec_luma_stride + x) != fill) begin
        fail($sformatf("luma line below picture %0d written", number));
        return;
      end
    end
    for (int y = 0; y <= height / 2; y++) begin
      for (int x = (y < height / 2) ? width * bytes : 0; x < cmd.rec_chroma_stride; x++) begin
        if (mem.read_byte(cmd.rec_chroma + longint'(y) * cmd.rec_chroma_stride + x) != fill) begin
          fail($sformatf("CbCr byte %0d of line %0d outside picture %0d written", x, y, number));
          return;
        end
      end
    end
  endtask

  task automatic check_side(longint unsigned base, byte unsigned side [$], int number, int ctus, byte unsigned fill,
                            int first_ctu, int last_ctu);
    int mismatches = 0;
    for (int address = first_ctu; address <= last_ctu; address++) begin
      for (int i = 0; i < 128; i++) begin
        byte unsigned got = mem.read_byte(base + 128 * address + i);
        byte unsigned want = side[128 * address + i];
        if (got != want) begin
          if (mismatches < 8) begin
            $display("side data of picture %0d CTU %0d byte %0d is %h, expected %h", number, address, i, got,
                     want);
          end
          mismatches++;
        end
      end
    end
    checks++;
    if (mismatches != 0) fail($sformatf("%0d side-data bytes of picture %0d differ", mismatches, number));
    if (last_ctu == ctus - 1) begin
      for (int i = 0; i < 128; i++) begin
        if (mem.read_byte(base + 128 * ctus + i) != fill) begin
          fail($sformatf("side data written past the last CTU of picture %0d", number));
          break;
        end
      end
    end
  endtask

  // Print the beats and duration of every CTU packet of a picture index
  function automatic void report_packets(int index, int number, int beats_max, bit check_packet_time);
    int most = 0;
    longint unsigned longest = 0;
    foreach (se.ctu_log[i]) begin
      if (se.ctu_log[i].index == index && se.ctu_log[i].complete) begin
        longint unsigned span = se.ctu_log[i].last_cycle - se.ctu_log[i].first_cycle + 1;
        $display("  picture %0d CTU %0d: %0d beats over %0d cycles", number, se.ctu_log[i].address,
                 se.ctu_log[i].beats, span);
        if (se.ctu_log[i].beats > most) most = se.ctu_log[i].beats;
        if (span > longest) longest = span;
        if (check_packet_time && span > `JV_STAGE_BOUND) begin
          fail($sformatf("CTU %0d packet took %0d cycles with a ready sink", se.ctu_log[i].address, span));
        end
      end
    end
    $display("syntax beats: picture %0d at most %0d beats a CTU (model %0d), longest packet %0d cycles",
             number, most, beats_max, longest);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Record and done checkers of the picture tests: every syntax record and done record in order against
  // the model's. A test adds its pictures in plan order and turns the checkers on.
  // ---------------------------------------------------------------------------------------------

  localparam int MISMATCH_STOP = 50;

  bit picture_checks_on = 1'b0;
  bit checker_pause = 1'b0;
  bit keep_checked = 1'b0;
  jv_picture_track tracked [$];
  jv_expected_record_t expected_records [$];
  logic [`JV_DONE_DATA_W-1:0] expected_done [$];
  int done_picture [$];
  int record_position = 0;
  int record_mismatches = 0;
  longint unsigned records_checked = 0;
  int current_ctu = 0;
  int done_seen = 0;
  int done_position = 0;

  bit stop_requested = 1'b0;

  initial begin
    wait (stop_requested);
    finish();
  end

  // Records as they were checked, with the number of their picture, for a test that looks into them
  jv_se_record_t checked_records [$];
  int checked_pictures [$];

  function automatic void track_picture(jv_picture_track picture);
    tracked.push_back(picture);
  endfunction

  function automatic int picture_end(int number);
    return tracked[number].record_start + tracked[number].records;
  endfunction

  function automatic void read_records(jv_picture_track picture, string path);
    int fd;
    int count = 0;
    jv_expected_record_t entry;
    logic [3:0] kind;
    int last;
    logic [127:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    picture.record_start = expected_records.size();
    while ($fscanf(fd, "%h %d %h\n", kind, last, data) == 3) begin
      entry.kind = kind;
      entry.data = data;
      entry.last = last[0];
      entry.picture = picture.number;
      expected_records.push_back(entry);
      count++;
    end
    $fclose(fd);
    if (count != picture.records) fail($sformatf("%s holds %0d records, the plan says %0d", path, count, picture.records));
  endfunction

  function automatic void read_done(jv_picture_track picture, string path);
    int fd;
    logic [63:0] word;
    int count = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    picture.done_start = expected_done.size();
    while ($fscanf(fd, "%h\n", word) == 1) begin
      expected_done.push_back(word);
      done_picture.push_back(picture.number);
      count++;
    end
    $fclose(fd);
    if (count != picture.ctus) fail($sformatf("%s holds %0d done records for %0d CTUs", path, count, picture.ctus));
  endfunction

  function automatic string record_text(logic [3:0] kind, logic [127:0] data, bit last);
    return $sformatf("%s%s %032h", jv_se_type_name(int'(kind)), last ? " last" : "", data);
  endfunction

  function automatic void check_record(jv_se_record_t got);
    jv_expected_record_t want;
    jv_picture_track picture;
    records_checked++;
    if (record_position >= expected_records.size()) begin
      fail($sformatf("unexpected record %s after the last expected one", record_text(got.kind, got.data, got.last)));
      return;
    end
    want = expected_records[record_position];
    picture = tracked[want.picture];

    // Accept an abort's PIC_END anywhere in a picture that the scenario aborts
    if (got.kind == `JV_SE_PIC_END && got.data[8] && picture.abortable) begin
      int packets = int'(got.data[24:9]);
      checks++;
      if (int'(got.data[7:0]) != picture.index) fail($sformatf("abort PIC_END of picture %0d, expected %0d",
                                                                got.data[7:0], picture.index));
      if (packets != picture.packets_started && !(picture.in_packet && packets == picture.packets_started - 1)) begin
        fail($sformatf("abort PIC_END counts %0d CTU packets, %0d were started", packets, picture.packets_started));
      end
      if (!got.last) fail("abort PIC_END without tlast");
      picture.aborted = 1'b1;
      picture.aborted_packets = packets;
      $display("[%0d] picture %0d aborted after %0d CTU packets (%0d records)", cycle, picture.number, packets,
               record_position - picture.record_start);
      record_position = picture_end(picture.number);
      return;
    end

    follow_motion(got);
    if (keep_checked) begin
      checked_records.push_back(got);
      checked_pictures.push_back(picture.number);
    end
    checks++;
    if (got.kind !== want.kind || got.data !== want.data || got.last !== want.last) begin
      record_mismatches++;
      fail($sformatf("record %0d of picture %0d (CTU %0d) is %s, expected %s", record_position - picture.record_start,
                     picture.number, current_ctu, record_text(got.kind, got.data, got.last),
                     record_text(want.kind, want.data, want.last)));

      // Stop once the stream has clearly gone its own way, because a picture whose record count differs would
      // otherwise wait for the watchdog
      if (record_mismatches == MISMATCH_STOP) begin
        $display("%0d records differ, stopping", MISMATCH_STOP);
        stop_requested = 1'b1;
      end
    end
    if (want.kind == `JV_SE_CTU_START) begin
      current_ctu = int'(want.data[15:0]);
      picture.packets_started++;
      picture.in_packet = 1'b1;
    end
    if (want.last) picture.in_packet = 1'b0;
    record_position++;
  endfunction

  function automatic void check_done(logic [`JV_DONE_DATA_W-1:0] got);
    jv_picture_track picture;
    checks++;
    if (done_position >= expected_done.size()) begin
      fail($sformatf("unexpected done record %h", got));
      return;
    end
    picture = tracked[done_picture[done_position]];
    if (got[`JV_DONE_ABORT] && picture.abortable) begin
      logic [`JV_DONE_DATA_W-1:0] want = jv_done_record(0, 0, 0, picture.index, 1'b0, 1'b1, 1'b0);
      if (got !== want) fail($sformatf("abort done record %h, expected %h", got, want));
      picture.done_aborted = 1'b1;
      picture.done_before_abort = done_position - picture.done_start;
      done_position = picture.done_start + picture.ctus;
      return;
    end
    if (got !== expected_done[done_position]) begin
      fail($sformatf("done record %0d of picture %0d is %h, expected %h", done_position - picture.done_start,
                     picture.number, got, expected_done[done_position]));
    end
    done_position++;
  endfunction

  function automatic void check_pending();
    while (se.records.size() > 0) check_record(se.records.pop_front());
    while (done_seen < flt.done_log.size()) begin
      check_done(flt.done_log[done_seen].data);
      done_seen++;
    end
  endfunction

  always @(posedge clk) begin
    if (picture_checks_on && !checker_pause) check_pending();
  end

  // Hold the checkers after checking what has arrived, ahead of a reset in mid-picture
  task automatic drain_checkers();
    @(negedge clk);
    checker_pause = 1'b1;
    check_pending();
  endtask

  // Reset, drop what the design sent during it, resume the checkers at the given picture, and access APB in
  // the first cycle after the reset
  task automatic reset_and_resume(jv_picture_track next);
    assert_reset();
    repeat (RESET_CYCLES) @(posedge clk);
    se.records.delete();
    done_seen = flt.done_log.size();
    record_position = next.record_start;
    done_position = next.done_start;
    release_reset();
    checker_pause = 1'b0;
    apb_immediate();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Motion neighbors: the vector of every inter CU decoded from its CU record, as a decoder derives it, from
  // the merge or AMVP candidates of the neighbors that it holds at that point in z-order (H.265 clauses 6.4.1,
  // 6.4.2 and 8.5.3.2). Motion is kept on the 8x8 grid, because every CU is at least 8x8 and every inter PU
  // is 2Nx2N with reference index 0.
  // ---------------------------------------------------------------------------------------------

  localparam int BLOCK_COLUMNS = `JV_MAX_WIDTH / 8;
  localparam int BLOCK_ROWS = `JV_MAX_HEIGHT / 8;

  bit motion_decoded [];
  bit motion_inter [];
  int motion_x [];
  int motion_y [];
  int motion_width = 0;
  int motion_height = 0;
  bit motion_p = 1'b0;
  jv_decoded_cu_t decoded_vectors [$];
  longint unsigned motion_cus = 0;
  longint unsigned motion_neighbors = 0;

  initial begin
    motion_decoded = new[BLOCK_COLUMNS * BLOCK_ROWS];
    motion_inter = new[BLOCK_COLUMNS * BLOCK_ROWS];
    motion_x = new[BLOCK_COLUMNS * BLOCK_ROWS];
    motion_y = new[BLOCK_COLUMNS * BLOCK_ROWS];
  end

  // A neighbor that a decoder holds, with an inter PU: inside the picture and decoded before the CU
  function automatic bit motion_available(int x, int y);
    int block;
    if (x < 0 || y < 0 || x >= motion_width || y >= motion_height) return 1'b0;
    block = (y / 8) * BLOCK_COLUMNS + x / 8;
    return motion_decoded[block] && motion_inter[block];
  endfunction

  function automatic int motion_block(int x, int y);
    return (y / 8) * BLOCK_COLUMNS + x / 8;
  endfunction

  function automatic bit same_motion(int first, int second);
    return motion_x[first] == motion_x[second] && motion_y[first] == motion_y[second];
  endfunction

  // Decode one CU record of a P picture and keep its motion for the CUs after it
  function automatic void decode_motion(logic [`JV_SE_DATA_W-1:0] data);
    int x = 8 * int'(data[`JV_SE_CU_X0]);
    int y = 8 * int'(data[`JV_SE_CU_Y0]);
    int size = 1 << int'(data[`JV_SE_CU_LOG2]);
    bit inter = motion_p && (data[`JV_SE_CU_SKIP] || !data[`JV_SE_CU_INTRA]);
    int mvx = 0;
    int mvy = 0;

    if (inter) begin
      // Neighbors A1, B1, B0, A0 and B2 of the PU
      int positions [5][2] = '{'{x - 1, y + size - 1}, '{x + size - 1, y - 1}, '{x + size, y - 1},
                               '{x - 1, y + size}, '{x - 1, y - 1}};
      bit available [5];
      int block [5];
      for (int n = 0; n < 5; n++) begin
        available[n] = motion_available(positions[n][0], positions[n][1]);
        block[n] = available[n] ? motion_block(positions[n][0], positions[n][1]) : 0;
        motion_neighbors += available[n];
      end
      motion_cus++;

      if (data[`JV_SE_CU_SKIP] || data[`JV_SE_CU_MERGE]) begin
        // Merge list: pruned spatial candidates, then zero candidates
        bit flag [5];
        int list_x [8];
        int list_y [8];
        int count = 0;
        int index = int'(data[`JV_SE_CU_MERGE_IDX]);
        flag[0] = available[0];
        flag[1] = available[1] && !(available[0] && same_motion(block[0], block[1]));
        flag[2] = available[2] && !(available[1] && same_motion(block[1], block[2]));
        flag[3] = available[3] && !(available[0] && same_motion(block[0], block[3]));
        flag[4] = available[4] && !(available[0] && same_motion(block[0], block[4])) &&
                  !(available[1] && same_motion(block[1], block[4])) &&
                  (int'(flag[0]) + int'(flag[1]) + int'(flag[2]) + int'(flag[3])) != 4;
        foreach (list_x[k]) begin
          list_x[k] = 0;
          list_y[k] = 0;
        end
        for (int n = 0; n < 5; n++) begin
          if (flag[n]) begin
            list_x[count] = motion_x[block[n]];
            list_y[count] = motion_y[block[n]];
            count++;
          end
        end
        mvx = list_x[index];
        mvy = list_y[index];
      end else begin
        // AMVP list: A from A0 then A1, B from B0, B1 then B2, B in the place of a missing A, duplicates
        // removed and zero vectors added
        bit flag_a = 1'b0;
        bit flag_b = 1'b0;
        int a_x = 0;
        int a_y = 0;
        int b_x = 0;
        int b_y = 0;
        int list_x [2];
        int list_y [2];
        int count = 0;
        int choice = int'(data[`JV_SE_CU_MVP]);
        int order_a [2] = '{3, 0};
        int order_b [3] = '{2, 1, 4};
        foreach (order_a[k]) begin
          if (!flag_a && available[order_a[k]]) begin
            flag_a = 1'b1;
            a_x = motion_x[block[order_a[k]]];
            a_y = motion_y[block[order_a[k]]];
          end
        end
        foreach (order_b[k]) begin
          if (!flag_b && available[order_b[k]]) begin
            flag_b = 1'b1;
            b_x = motion_x[block[order_b[k]]];
            b_y = motion_y[block[order_b[k]]];
          end
        end
        if (!available[3] && !available[0] && flag_b) begin
          flag_a = 1'b1;
          a_x = b_x;
          a_y = b_y;
        end
        list_x = '{0, 0};
        list_y = '{0, 0};
        if (flag_a) begin
          list_x[count] = a_x;
          list_y[count] = a_y;
          count++;
        end
        if (flag_b && !(flag_a && a_x == b_x && a_y == b_y)) begin
          list_x[count] = b_x;
          list_y[count] = b_y;
          count++;
        end
        mvx = list_x[choice];
        mvy = list_y[choice];
        mvx += int'($signed(data[`JV_SE_CU_MVD_X]));
        mvy += int'($signed(data[`JV_SE_CU_MVD_Y]));
      end
      decoded_vectors.push_back('{x, y, size, mvx, mvy});
    end

    // Keep the CU's motion on every 8x8 block it covers
    for (int by = y / 8; by < (y + size) / 8 && by < (motion_height + 7) / 8; by++) begin
      for (int bx = x / 8; bx < (x + size) / 8 && bx < (motion_width + 7) / 8; bx++) begin
        motion_decoded[by * BLOCK_COLUMNS + bx] = 1'b1;
        motion_inter[by * BLOCK_COLUMNS + bx] = inter;
        motion_x[by * BLOCK_COLUMNS + bx] = mvx;
        motion_y[by * BLOCK_COLUMNS + bx] = mvy;
      end
    end
  endfunction

  // Follow the records of the syntax port as they are checked
  function automatic void follow_motion(jv_se_record_t got);
    if (got.kind == `JV_SE_PIC_START) begin
      motion_width = int'(got.data[`JV_SE_START_WIDTH]);
      motion_height = int'(got.data[`JV_SE_START_HEIGHT]);
      motion_p = got.data[`JV_SE_START_INTER];
      foreach (motion_decoded[i]) motion_decoded[i] = 1'b0;
    end else if (got.kind == `JV_SE_CU) begin
      decode_motion(got.data);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // End of a test
  // ---------------------------------------------------------------------------------------------

  // Collect the checkers' and models' counts, give the verdict and stop
  task automatic finish();
    repeat (10) @(posedge clk);
    section = "end";
    if (apb_check.failures != 0) fail($sformatf("%0d APB checker failures", apb_check.failures));
    if (axi_check.failures != 0) fail($sformatf("%0d AXI checker failures", axi_check.failures));
    if (port_checker_failures() != 0) fail("AXI4-Stream checker failures");
    if (mem.legal_errors != 0) fail($sformatf("%0d illegal bursts seen by the memory", mem.legal_errors));
    if (se.errors != 0) fail($sformatf("%0d framing errors seen by the syntax sink", se.errors));
    if (flt.errors != 0) fail($sformatf("%0d order errors seen by the filter model", flt.errors));
    if (recon_check_on) begin
      $display("TU check: %0d TUs, %0d samples, %0d differing; availability of %0d neighbor units, %0d wrong; %0d inter TUs",
               tus_checked, tu_samples_checked, tu_mismatches, neighbor_units_checked, availability_errors,
               inter_jobs);
      if (tus_checked == 0 || neighbor_units_checked == 0) fail("the TU and availability monitors saw no TU");
    end
    $display("ports: %0d AXI reads, %0d read beats, %0d AXI writes, %0d syntax records, %0d done records, %0d IRQ_STATUS reads compared with irq",
             read_bursts, read_beats, write_bursts, se_count, done_count, irq_reads);
    if (checks == 0) fail("no check ran");
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", failures);
    $finish;
  endtask

endmodule
