// APB4 master model
`include "jv_defs.vh"

module jv_apb_master
  import jv_tb_pkg::*;
#(
  parameter string NAME = "apb"
) (
  input  logic                       clk,
  input  logic                       rst_n,
  output logic                       m_apb_psel,
  output logic                       m_apb_penable,
  output logic                       m_apb_pwrite,
  output logic [`JV_APB_ADDR_W-1:0]  m_apb_paddr,
  output logic [31:0]                m_apb_pwdata,
  output logic [3:0]                 m_apb_pstrb,
  output logic [2:0]                 m_apb_pprot,
  input  logic [31:0]                m_apb_prdata,
  input  logic                       m_apb_pready,
  input  logic                       m_apb_pslverr
);

  // Knobs
  int idle_min;
  int idle_max;
  int wait_limit;
  bit junk_idle;
  bit random_prot;
  bit verbose;

  // Statistics
  longint unsigned writes;
  longint unsigned reads;
  longint unsigned slverrs;
  longint unsigned wait_states;
  longint unsigned reset_drops;
  longint unsigned cycle;

  bit busy;
  bit skip_idle;
  jv_rng rng;
  logic psel_reg;
  logic penable_reg;

  // Keep PSEL low in every reset cycle, even when a call races the reset edge
  assign m_apb_psel = psel_reg & rst_n;
  assign m_apb_penable = penable_reg & rst_n;

  initial begin
    rng = new(NAME);
    idle_min = jv_plusarg_int({NAME, "_idle_min"}, 0);
    idle_max = jv_plusarg_int({NAME, "_idle_max"}, 3);
    wait_limit = jv_plusarg_int({NAME, "_wait_limit"}, 1000);
    junk_idle = jv_plusarg_int({NAME, "_junk_idle"}, 1) != 0;
    random_prot = jv_plusarg_int({NAME, "_random_prot"}, 1) != 0;
    verbose = jv_plusarg_int({NAME, "_verbose"}, 0) != 0;
    writes = 0;
    reads = 0;
    slverrs = 0;
    wait_states = 0;
    reset_drops = 0;
    cycle = 0;
    busy = 1'b0;
    skip_idle = 1'b0;
    psel_reg = 1'b0;
    penable_reg = 1'b0;
    m_apb_pwrite = 1'b0;
    m_apb_paddr = '0;
    m_apb_pwdata = '0;
    m_apb_pstrb = '0;
    m_apb_pprot = '0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void set_idle(int low, int high);
    idle_min = low;
    idle_max = high;
  endfunction

  // Start the next access in the cycle of the call, without idle cycles
  function automatic void immediate();
    skip_idle = 1'b1;
  endfunction

  function automatic void drive_idle();
    psel_reg = 1'b0;
    penable_reg = 1'b0;
    if (junk_idle) begin
      m_apb_pwrite = 1'(rng.next());
      m_apb_paddr = `JV_APB_ADDR_W'(rng.next());
      m_apb_pwdata = rng.next();
      m_apb_pstrb = 4'(rng.next());
      m_apb_pprot = 3'(rng.next());
    end
  endfunction

  // Move to the low half of the clock cycle. Outputs change only there, with blocking assignments,
  // because Verilator may reorder two non-blocking assignments to one signal made by a resumed task
  // in the same time step.
  task automatic to_drive_point();
    if (clk) @(negedge clk);
  endtask

  // One access. The setup phase is driven in the clock cycle of the call (after the idle cycles), so
  // a call made right after the rising edge that ends reset accesses in the first cycle after reset.
  // The task returns on the falling edge after the transfer.
  task automatic access(input bit write, input logic [`JV_APB_ADDR_W-1:0] addr, input logic [31:0] wdata,
                        input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int idle;
    int waits;
    bit dropped;
    while (busy) @(posedge clk);
    busy = 1'b1;

    // Wait the idle cycles
    idle = skip_idle ? 0 : rng.range(idle_min, idle_max);
    skip_idle = 1'b0;
    to_drive_point();
    repeat (idle) begin
      drive_idle();
      @(posedge clk);
      @(negedge clk);
    end

    // Drive the setup phase
    psel_reg = 1'b1;
    penable_reg = 1'b0;
    m_apb_pwrite = write;
    m_apb_paddr = addr;
    m_apb_pwdata = write || junk_idle ? wdata : 32'h0;
    m_apb_pstrb = write ? strb : 4'b0;
    m_apb_pprot = random_prot ? 3'(rng.next()) : 3'b0;
    @(posedge clk);
    dropped = !rst_n;

    // Drive the access phase and wait for PREADY
    waits = 0;
    if (!dropped) begin
      @(negedge clk);
      penable_reg = 1'b1;
      @(posedge clk);
      while (rst_n && !m_apb_pready) begin
        waits++;
        if (waits > wait_limit) begin
          $error("%s: no PREADY within %0d cycles at address %h", NAME, wait_limit, addr);
          break;
        end
        @(posedge clk);
      end
      dropped = !rst_n;
    end
    wait_states += waits;

    // Reset drops the access, which then reports an error to the caller
    if (dropped) begin
      reset_drops++;
      rdata = '0;
      slverr = 1'b1;
      if (verbose) $display("%s: access to %h dropped by reset", NAME, addr);
    end else begin
      rdata = m_apb_prdata;
      slverr = m_apb_pslverr;
    end
    if (write) writes++;
    else reads++;
    if (slverr) slverrs++;
    if (verbose) begin
      $display("%s: %s %h data %h strb %h slverr %0d", NAME, write ? "write" : "read ", addr,
               write ? wdata : rdata, strb, slverr);
    end
    @(negedge clk);
    drive_idle();
    busy = 1'b0;
  endtask

  task automatic write(input logic [`JV_APB_ADDR_W-1:0] addr, input logic [31:0] data, output bit slverr);
    logic [31:0] unused;
    access(1'b1, addr, data, 4'hF, unused, slverr);
  endtask

  task automatic write_strb(input logic [`JV_APB_ADDR_W-1:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output bit slverr);
    logic [31:0] unused;
    access(1'b1, addr, data, strb, unused, slverr);
  endtask

  task automatic read(input logic [`JV_APB_ADDR_W-1:0] addr, output logic [31:0] data, output bit slverr);
    access(1'b0, addr, rng.next(), 4'h0, data, slverr);
  endtask

  // Write and fail the test on PSLVERR
  task automatic write_ok(input logic [`JV_APB_ADDR_W-1:0] addr, input logic [31:0] data);
    bit slverr;
    write(addr, data, slverr);
    if (slverr) $error("%s: write of %h to %h answered with PSLVERR", NAME, data, addr);
  endtask

  // Read and fail the test when the masked data or the error flag differ
  task automatic expect_read(input logic [`JV_APB_ADDR_W-1:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask = 32'hFFFF_FFFF, input bit expect_slverr = 1'b0);
    logic [31:0] data;
    bit slverr;
    read(addr, data, slverr);
    if (slverr !== expect_slverr) begin
      $error("%s: read of %h gave PSLVERR %0d, expected %0d", NAME, addr, slverr, expect_slverr);
    end else if ((data & mask) !== (expected & mask)) begin
      $error("%s: read of %h gave %h, expected %h under mask %h", NAME, addr, data, expected, mask);
    end
  endtask

  // Read until (data & mask) == value, at most tries times
  task automatic poll(input logic [`JV_APB_ADDR_W-1:0] addr, input logic [31:0] mask, input logic [31:0] value,
                      input int tries, output bit found);
    logic [31:0] data;
    bit slverr;
    found = 1'b0;
    for (int i = 0; i < tries && !found; i++) begin
      read(addr, data, slverr);
      found = !slverr && (data & mask) == (value & mask);
    end
  endtask

  // Write every frame register of a command, leaving CMD alone
  task automatic write_frame_registers(input jv_frame_cmd_t cmd);
    write_ok(`JV_REG_PIC_SIZE, jv_pic_size_word(cmd));
    write_ok(`JV_REG_PIC_CTRL, jv_pic_ctrl_word(cmd));
    write_ok(`JV_REG_PIC_QP, {25'b0, cmd.qp[6:0]});
    write_ok(`JV_REG_PIC_BITS, cmd.bits);
    write_ok(`JV_REG_SRC_LUMA_LO, cmd.src_luma[31:0]);
    write_ok(`JV_REG_SRC_LUMA_HI, {24'b0, cmd.src_luma[39:32]});
    write_ok(`JV_REG_SRC_CHROMA_LO, cmd.src_chroma[31:0]);
    write_ok(`JV_REG_SRC_CHROMA_HI, {24'b0, cmd.src_chroma[39:32]});
    write_ok(`JV_REG_REF_LUMA_LO, cmd.ref_luma[31:0]);
    write_ok(`JV_REG_REF_LUMA_HI, {24'b0, cmd.ref_luma[39:32]});
    write_ok(`JV_REG_REF_CHROMA_LO, cmd.ref_chroma[31:0]);
    write_ok(`JV_REG_REF_CHROMA_HI, {24'b0, cmd.ref_chroma[39:32]});
    write_ok(`JV_REG_REC_LUMA_LO, cmd.rec_luma[31:0]);
    write_ok(`JV_REG_REC_LUMA_HI, {24'b0, cmd.rec_luma[39:32]});
    write_ok(`JV_REG_REC_CHROMA_LO, cmd.rec_chroma[31:0]);
    write_ok(`JV_REG_REC_CHROMA_HI, {24'b0, cmd.rec_chroma[39:32]});
    write_ok(`JV_REG_SIDE_LO, cmd.side[31:0]);
    write_ok(`JV_REG_SIDE_HI, {24'b0, cmd.side[39:32]});
    write_ok(`JV_REG_SRC_STRIDE, jv_stride_word(cmd.src_luma_stride, cmd.src_chroma_stride));
    write_ok(`JV_REG_REF_STRIDE, jv_stride_word(cmd.ref_luma_stride, cmd.ref_chroma_stride));
    write_ok(`JV_REG_REC_STRIDE, jv_stride_word(cmd.rec_luma_stride, cmd.rec_chroma_stride));
  endtask

  // Write the frame registers, then CMD.PUSH; slverr is the answer to the push
  task automatic push_frame(input jv_frame_cmd_t cmd, output bit slverr);
    write_frame_registers(cmd);
    write(`JV_REG_CMD, 32'h1, slverr);
  endtask

endmodule
