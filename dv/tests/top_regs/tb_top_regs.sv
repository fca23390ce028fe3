// Frame build registers, commands, reset and abort testbench
`include "jv_defs.vh"

package tb_top_regs_pkg;
  time pop_times [$];
endpackage

// Pop times of the command queue, for timing pushes against pops
module tb_top_regs_pop_probe (
  input logic clk,
  input logic rst_n,
  input logic queue_pop
);
  always @(posedge clk) begin
    if (rst_n && queue_pop) tb_top_regs_pkg::pop_times.push_back($time);
  end
endmodule

module tb_top_regs;
  import jv_tb_pkg::*;

  localparam int REPORT_LIMIT = 60;
  localparam longint unsigned PICTURE_BASE = 64'h21_0000_0000;

  // Set when this test is the one that runs, so that its monitors stay quiet otherwise
  bit active = 1'b0;

  function automatic void fail(string text);
    env.fail(text);
  endfunction

  function automatic void expect_equal(string what, longint unsigned seen, longint unsigned expected);
    env.checks++;
    if (seen != expected) fail($sformatf("%s is %h, expected %h", what, seen, expected));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // APB helpers
  // ---------------------------------------------------------------------------------------------

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data, output bit slverr);
    env.apb_do(1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data, output bit slverr);
    logic [31:0] unused;
    env.apb_do(1'b1, addr, data, 4'hF, unused, slverr);
  endtask

  task automatic write_reg_strb(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                                output bit slverr);
    logic [31:0] unused;
    env.apb_do(1'b1, addr, data, strb, unused, slverr);
  endtask

  // Read and compare under a mask, with the expected error flag
  task automatic check_reg(input string what, input logic [11:0] addr, input logic [31:0] expected,
                           input logic [31:0] mask = '1, input bit expect_slverr = 1'b0);
    logic [31:0] data;
    bit slverr;
    read_reg(addr, data, slverr);
    env.checks++;
    if (slverr !== expect_slverr) begin
      fail($sformatf("%s: read of %h answered PSLVERR %0d, expected %0d", what, addr, slverr, expect_slverr));
    end else if ((data & mask) !== (expected & mask)) begin
      fail($sformatf("%s: read of %h gave %h, expected %h (mask %h)", what, addr, data, expected, mask));
    end
  endtask

  task automatic check_write(input string what, input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb, input bit expect_slverr);
    bit slverr;
    write_reg_strb(addr, data, strb, slverr);
    env.checks++;
    if (slverr !== expect_slverr) begin
      fail($sformatf("%s: write of %h to %h with strobes %b answered PSLVERR %0d, expected %0d", what, data, addr,
                     strb, slverr, expect_slverr));
    end
  endtask

  task automatic status(output logic [31:0] value);
    bit slverr;
    read_reg(`JV_REG_STATUS, value, slverr);
    if (slverr) fail("STATUS read answered PSLVERR");
  endtask

  function automatic int queue_level(logic [31:0] value);
    return int'(value[6:4]);
  endfunction

  // Wait until (register & mask) == value, polling over at most cycles
  task automatic wait_reg(input string what, input logic [11:0] addr, input logic [31:0] mask,
                          input logic [31:0] value, input int cycles, output bit found);
    longint unsigned start = env.cycle;
    logic [31:0] data;
    bit slverr;
    found = 1'b0;
    while (env.cycle - start < longint'(cycles)) begin
      read_reg(addr, data, slverr);
      if (!slverr && (data & mask) == (value & mask)) begin
        found = 1'b1;
        return;
      end
      repeat (8) @(posedge env.clk);
    end
    fail($sformatf("%s: register %h stayed %h, waited for %h under mask %h for %0d cycles", what, addr, data, value,
                   mask, cycles));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Register map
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

  register_t registers [$];

  function automatic void add_register(logic [11:0] addr, string name, access_t access, logic [31:0] reset,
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
    string names [7] = '{"SRC_LUMA", "SRC_CHROMA", "REF_LUMA", "REF_CHROMA", "REC_LUMA", "REC_CHROMA", "SIDE"};
    registers.delete();
    add_register(`JV_REG_ID, "ID", RO, `JV_ID_VALUE, '1);
    add_register(`JV_REG_BUILD, "BUILD", RO, 32'h0000_0400, '1);
    add_register(`JV_REG_CTRL, "CTRL", SPECIAL, 32'h0, 32'h3);
    add_register(`JV_REG_STATUS, "STATUS", RO, 32'h0, '1);
    add_register(`JV_REG_IRQ_STATUS, "IRQ_STATUS", W1C, 32'h0, 32'h7);
    add_register(`JV_REG_IRQ_ENABLE, "IRQ_ENABLE", RW, 32'h0, 32'h7);
    add_register(`JV_REG_ERR_CAUSE, "ERR_CAUSE", W1C, 32'h0, 32'h1F);
    add_register(`JV_REG_ERR_ADDR_LO, "ERR_ADDR_LO", RO, 32'h0, '1);
    add_register(`JV_REG_ERR_ADDR_HI, "ERR_ADDR_HI", RO, 32'h0, '1);
    add_register(`JV_REG_MD_BUDGET, "MD_BUDGET", SPECIAL, 32'd2900, 32'hFFF);
    add_register(`JV_REG_RC_LIMITS, "RC_LIMITS", RW, 32'h0002_3374, 32'h000F_7F7F);
    add_register(`JV_REG_PIC_SIZE, "PIC_SIZE", RW, 32'h0, 32'h0FFF_0FFF);
    add_register(`JV_REG_PIC_CTRL, "PIC_CTRL", RW, 32'h0, 32'h0F3F_001F);
    add_register(`JV_REG_PIC_QP, "PIC_QP", RW, 32'h0, 32'h7F);
    add_register(`JV_REG_PIC_BITS, "PIC_BITS", RW, 32'h0, '1);
    for (int i = 0; i < 7; i++) begin
      add_register(12'h050 + 12'(8 * i), {names[i], "_LO"}, RW, 32'h0, '1);
      add_register(12'h054 + 12'(8 * i), {names[i], "_HI"}, RW, 32'h0, 32'hFF);
    end
    add_register(`JV_REG_SRC_STRIDE, "SRC_STRIDE", RW, 32'h0, '1);
    add_register(`JV_REG_REF_STRIDE, "REF_STRIDE", RW, 32'h0, '1);
    add_register(`JV_REG_REC_STRIDE, "REC_STRIDE", RW, 32'h0, '1);
    add_register(`JV_REG_CMD, "CMD", WO, 32'h0, 32'h0);
    for (int i = 0; i < 5; i++) begin
      add_register(`JV_REG_STAGE_LAST0 + 12'(4 * i), $sformatf("STAGE_LAST%0d", i), RO, 32'h0, '1);
      add_register(`JV_REG_STAGE_MAX0 + 12'(4 * i), $sformatf("STAGE_MAX%0d", i), RO, 32'h0, '1);
    end
    add_register(`JV_REG_MD_PASSES, "MD_PASSES", RO, 32'h0, '1);
    add_register(`JV_REG_PIC_DONE_COUNT, "PIC_DONE_COUNT", RO, 32'h0, '1);
    add_register(`JV_REG_CTU_DONE_COUNT, "CTU_DONE_COUNT", RO, 32'h0, '1);
  endfunction

  function automatic int find_register(logic [11:0] addr);
    foreach (registers[i]) if (registers[i].addr == addr) return i;
    return -1;
  endfunction

  // Every register at its reset value; reserved bits read zero
  task automatic check_reset_values(string label);
    env.section = label;
    foreach (registers[i]) begin
      check_reg($sformatf("%s reset value", registers[i].name), registers[i].addr, registers[i].reset);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Frame commands
  // ---------------------------------------------------------------------------------------------

  longint unsigned next_base;

  function automatic jv_frame_cmd_t legal_command(int width, int height, bit ten_bit, bit inter);
    jv_frame_cmd_t cmd = jv_frame_cmd_layout(width, height, ten_bit, inter, ten_bit ? 30 : 26, next_base);
    next_base = (cmd.side + 64'(jv_ctu_columns(width) * jv_ctu_rows(height)) * 128 + 64'h1_0000) & ~64'hFFFF;
    cmd.bits = 32'd100000;
    return cmd;
  endfunction

  function automatic jv_picture source_picture(jv_frame_cmd_t cmd);
    jv_picture picture = new(cmd.width, cmd.height, cmd.ten_bit);
    picture.fill_random(env.rng);
    return picture;
  endfunction

  // Put a source picture for the command in memory
  function automatic void load_source(jv_frame_cmd_t cmd);
    jv_picture picture = source_picture(cmd);
    env.mem.load_picture(picture, cmd.src_luma, cmd.src_chroma, cmd.src_luma_stride, cmd.src_chroma_stride);
  endfunction

  // Frame registers of a command, in register order
  function automatic void frame_words(jv_frame_cmd_t cmd, output logic [11:0] addrs [21],
                                      output logic [31:0] words [21]);
    longint unsigned bases [7] = '{cmd.src_luma, cmd.src_chroma, cmd.ref_luma, cmd.ref_chroma, cmd.rec_luma,
                                   cmd.rec_chroma, cmd.side};
    addrs[0] = `JV_REG_PIC_SIZE;
    words[0] = jv_pic_size_word(cmd);
    addrs[1] = `JV_REG_PIC_CTRL;
    words[1] = jv_pic_ctrl_word(cmd);
    addrs[2] = `JV_REG_PIC_QP;
    words[2] = {25'b0, cmd.qp[6:0]};
    addrs[3] = `JV_REG_PIC_BITS;
    words[3] = cmd.bits;
    for (int i = 0; i < 7; i++) begin
      addrs[4 + 2 * i] = `JV_REG_SRC_LUMA_LO + 12'(8 * i);
      words[4 + 2 * i] = bases[i][31:0];
      addrs[5 + 2 * i] = `JV_REG_SRC_LUMA_HI + 12'(8 * i);
      words[5 + 2 * i] = {24'b0, bases[i][39:32]};
    end
    addrs[18] = `JV_REG_SRC_STRIDE;
    words[18] = jv_stride_word(cmd.src_luma_stride, cmd.src_chroma_stride);
    addrs[19] = `JV_REG_REF_STRIDE;
    words[19] = jv_stride_word(cmd.ref_luma_stride, cmd.ref_chroma_stride);
    addrs[20] = `JV_REG_REC_STRIDE;
    words[20] = jv_stride_word(cmd.rec_luma_stride, cmd.rec_chroma_stride);
  endfunction

  // Write the frame registers, then CMD.PUSH; slverr is the answer to the push
  task automatic push(input jv_frame_cmd_t cmd, output bit slverr);
    logic [11:0] addrs [21];
    logic [31:0] words [21];
    frame_words(cmd, addrs, words);
    for (int i = 0; i < 21; i++) begin
      write_reg(addrs[i], words[i], slverr);
      if (slverr) fail($sformatf("frame register %h write answered PSLVERR", addrs[i]));
    end
    write_reg(`JV_REG_CMD, 32'h1, slverr);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Registers: reset values, RW fields, W1C, RO, unmapped offsets and strobes
  // ---------------------------------------------------------------------------------------------

  // Walking ones and zeros through every RW register; reserved bits must read zero
  task automatic walk_rw();
    env.section = "rw fields";
    foreach (registers[i]) begin
      if (registers[i].access != RW) continue;
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        logic [31:0] one = 32'h1 << bit_index;
        check_write({registers[i].name, " walking one"}, registers[i].addr, one, 4'hF, 1'b0);
        check_reg({registers[i].name, " walking one"}, registers[i].addr, one & registers[i].mask);
        check_write({registers[i].name, " walking zero"}, registers[i].addr, ~one, 4'hF, 1'b0);
        check_reg({registers[i].name, " walking zero"}, registers[i].addr, ~one & registers[i].mask);
      end
      check_write({registers[i].name, " restore"}, registers[i].addr, registers[i].reset, 4'hF, 1'b0);
    end
  endtask

  // MD_BUDGET takes 1872 to 2900 and refuses the rest
  task automatic check_md_budget();
    int accepted [6] = '{1872, 2900, 2048, 1873, 2899, 2345};
    int refused [9] = '{1871, 2901, 0, 4095, 3000, 1, 1024, 2902, 1728};
    env.section = "md budget";
    foreach (accepted[i]) begin
      check_write("MD_BUDGET in range", `JV_REG_MD_BUDGET, 32'(accepted[i]), 4'hF, 1'b0);
      check_reg("MD_BUDGET in range", `JV_REG_MD_BUDGET, 32'(accepted[i]));
    end
    check_write("MD_BUDGET", `JV_REG_MD_BUDGET, 32'd2100, 4'hF, 1'b0);
    foreach (refused[i]) begin
      check_write("MD_BUDGET out of range", `JV_REG_MD_BUDGET, 32'(refused[i]), 4'hF, 1'b1);
      check_reg("MD_BUDGET after a refused write", `JV_REG_MD_BUDGET, 32'd2100);
    end
    check_write("MD_BUDGET restore", `JV_REG_MD_BUDGET, 32'd2900, 4'hF, 1'b0);
  endtask

  // CTRL: STATS_CLEAR and reserved bits read zero; ABORT is covered by the abort runs
  task automatic check_ctrl();
    env.section = "ctrl";
    check_write("CTRL.STATS_CLEAR", `JV_REG_CTRL, 32'h2, 4'hF, 1'b0);
    check_reg("CTRL after STATS_CLEAR", `JV_REG_CTRL, 32'h0);
    check_write("CTRL reserved bits", `JV_REG_CTRL, 32'hFFFF_FFFC, 4'hF, 1'b0);
    check_reg("CTRL after reserved bits", `JV_REG_CTRL, 32'h0);
    check_reg("STATUS after CTRL writes", `JV_REG_STATUS, 32'h0);
  endtask

  // Raise ABORT_DONE (abort with nothing running) and ERR_CAUSE[4] (bit count with no CTU)
  task automatic raise_status_bits(output bit ok);
    bit done;
    logic [31:0] value;
    bit slverr;
    ok = 1'b0;
    abort_idle("raise ABORT_DONE", done);
    env.se.inject_bits(7, 3, 32'd1234);
    wait_reg("bit count error", `JV_REG_ERR_CAUSE, 32'h10, 32'h10, 2000, ok);
    read_reg(`JV_REG_IRQ_STATUS, value, slverr);
    ok = ok && done && value[2:1] == 2'b11;
  endtask

  task automatic check_w1c();
    bit ok;
    env.section = "w1c";
    raise_status_bits(ok);
    if (!ok) begin
      fail("ABORT_DONE and ERR_CAUSE[4] could not be raised, W1C behavior not checked");
      return;
    end
    check_reg("IRQ_STATUS raised", `JV_REG_IRQ_STATUS, 32'h6);
    check_reg("ERR_CAUSE raised", `JV_REG_ERR_CAUSE, 32'h10);

    // Interrupt follows the enables
    foreach (irq_cases[i]) begin
      check_write("IRQ_ENABLE", `JV_REG_IRQ_ENABLE, 32'(irq_cases[i]), 4'hF, 1'b0);
      @(posedge env.clk);
      @(posedge env.clk);
      expect_equal($sformatf("irq with IRQ_STATUS 110 and IRQ_ENABLE %03b", irq_cases[i]), 64'(env.irq),
                   64'((irq_cases[i] & 6) != 0));
      check_reg("IRQ_STATUS", `JV_REG_IRQ_STATUS, 32'h6);
    end

    // Writes of zero, of ones to clear bits and with partial strobes change nothing
    check_write("IRQ_STATUS write 0", `JV_REG_IRQ_STATUS, 32'h0, 4'hF, 1'b0);
    check_reg("IRQ_STATUS after writing 0", `JV_REG_IRQ_STATUS, 32'h6);
    check_write("IRQ_STATUS write 1 to a clear bit", `JV_REG_IRQ_STATUS, 32'h1, 4'hF, 1'b0);
    check_reg("IRQ_STATUS after writing 1 to a clear bit", `JV_REG_IRQ_STATUS, 32'h6);
    check_write("IRQ_STATUS partial strobe", `JV_REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'h1, 1'b1);
    check_reg("IRQ_STATUS after a partial strobe", `JV_REG_IRQ_STATUS, 32'h6);
    check_write("ERR_CAUSE write 0", `JV_REG_ERR_CAUSE, 32'h0, 4'hF, 1'b0);
    check_write("ERR_CAUSE write other bits", `JV_REG_ERR_CAUSE, 32'hFFFF_FFEF, 4'hF, 1'b0);
    check_reg("ERR_CAUSE after writes of other bits", `JV_REG_ERR_CAUSE, 32'h10);
    check_write("ERR_CAUSE partial strobe", `JV_REG_ERR_CAUSE, 32'h10, 4'h1, 1'b1);
    check_reg("ERR_CAUSE after a partial strobe", `JV_REG_ERR_CAUSE, 32'h10);

    // One bit at a time
    check_write("IRQ_STATUS clear ABORT_DONE", `JV_REG_IRQ_STATUS, 32'h4, 4'hF, 1'b0);
    check_reg("IRQ_STATUS after clearing ABORT_DONE", `JV_REG_IRQ_STATUS, 32'h2);
    check_write("ERR_CAUSE clear bit 4", `JV_REG_ERR_CAUSE, 32'h10, 4'hF, 1'b0);
    check_reg("ERR_CAUSE after clearing bit 4", `JV_REG_ERR_CAUSE, 32'h0);
    check_reg("IRQ_STATUS after clearing ERR_CAUSE", `JV_REG_IRQ_STATUS, 32'h2);
    check_write("IRQ_STATUS clear ERROR", `JV_REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b0);
    check_reg("IRQ_STATUS after clearing all", `JV_REG_IRQ_STATUS, 32'h0);
    @(posedge env.clk);
    @(posedge env.clk);
    expect_equal("irq after clearing every status bit", 64'(env.irq), 0);
    check_write("IRQ_ENABLE off", `JV_REG_IRQ_ENABLE, 32'h0, 4'hF, 1'b0);
  endtask

  int irq_cases [7] = '{0, 1, 2, 4, 3, 5, 7};

  // RO registers ignore writes without an error; CMD reads zero
  task automatic check_ro();
    env.section = "ro";
    foreach (registers[i]) begin
      logic [31:0] earlier;
      bit slverr;
      if (registers[i].access != RO) continue;
      read_reg(registers[i].addr, earlier, slverr);
      check_write({registers[i].name, " write"}, registers[i].addr, ~earlier, 4'hF, 1'b0);
      check_reg({registers[i].name, " after a write"}, registers[i].addr, earlier);
      check_write({registers[i].name, " write"}, registers[i].addr, env.rng.next(), 4'hF, 1'b0);
      check_reg({registers[i].name, " after a write"}, registers[i].addr, earlier);
    end
    check_reg("CMD reads zero", `JV_REG_CMD, 32'h0);
    check_write("CMD write 0", `JV_REG_CMD, 32'h0, 4'hF, 1'b0);
    check_reg("STATUS after CMD write 0", `JV_REG_STATUS, 32'h0);
  endtask

  // Fill every RW register with a random legal value and return the values
  task automatic fill_rw(output logic [31:0] values [int]);
    foreach (registers[i]) begin
      logic [31:0] value;
      if (registers[i].access != RW) continue;
      value = env.rng.next() & registers[i].mask;
      check_write({registers[i].name, " fill"}, registers[i].addr, value, 4'hF, 1'b0);
      values[i] = value;
    end
    check_write("MD_BUDGET fill", `JV_REG_MD_BUDGET, 32'd2222, 4'hF, 1'b0);
  endtask

  task automatic check_rw_kept(string label, logic [31:0] values [int]);
    foreach (values[i]) check_reg({registers[i].name, " ", label}, registers[i].addr, values[i]);
    check_reg({"MD_BUDGET ", label}, `JV_REG_MD_BUDGET, 32'd2222);
    check_reg({"STATUS ", label}, `JV_REG_STATUS, 32'h0);
    check_reg({"IRQ_STATUS ", label}, `JV_REG_IRQ_STATUS, 32'h0);
  endtask

  // Every unmapped word offset of the 4 KB space: PSLVERR, zero data, writes without effect
  task automatic sweep_unmapped();
    logic [31:0] values [int];
    int unmapped = 0;
    env.section = "unmapped";
    fill_rw(values);
    for (int offset = 0; offset < 4096; offset += 4) begin
      if (find_register(12'(offset)) >= 0) continue;
      unmapped++;
      check_reg($sformatf("unmapped %03h", offset), 12'(offset), 32'h0, '1, 1'b1);
      check_write($sformatf("unmapped %03h", offset), 12'(offset), env.rng.next() | 32'h1, 4'hF, 1'b1);
    end
    $display("unmapped: %0d word offsets read and written", unmapped);
    check_rw_kept("after writes to unmapped offsets", values);
  endtask

  // Offsets that are not word-aligned are not in the register table either
  task automatic sweep_unaligned();
    logic [31:0] values [int];
    env.section = "unaligned";
    fill_rw(values);
    foreach (registers[i]) begin
      for (int low = 1; low < 4; low++) begin
        logic [11:0] addr = registers[i].addr | 12'(low);
        check_reg($sformatf("unaligned %03h", addr), addr, 32'h0, '1, 1'b1);
        check_write($sformatf("unaligned %03h", addr), addr, 32'h1, 4'hF, 1'b1);
      end
    end
    check_rw_kept("after writes to unaligned offsets", values);
  endtask

  // A write with any strobe pattern but 4'b1111 is refused and changes nothing
  task automatic check_strobes();
    logic [31:0] values [int];
    logic [3:0] patterns [9] = '{4'h0, 4'h1, 4'h2, 4'h4, 4'h8, 4'h3, 4'hC, 4'h7, 4'hE};
    env.section = "strobes";
    fill_rw(values);
    foreach (registers[i]) begin
      foreach (patterns[p]) begin
        automatic logic [31:0] data = registers[i].addr == `JV_REG_CTRL ? 32'h1 :
                                      (registers[i].addr == `JV_REG_CMD ? 32'h1 : ~values[i]);
        if (registers[i].access == W1C) data = '1;
        check_write($sformatf("%s strobes %b", registers[i].name, patterns[p]), registers[i].addr, data, patterns[p],
                    1'b1);
      end
    end
    check_rw_kept("after partial-strobe writes", values);
    check_reg("CTRL after partial-strobe ABORT writes", `JV_REG_CTRL, 32'h0);
  endtask

  task automatic run_regs();
    check_reset_values("reset values");
    walk_rw();
    check_md_budget();
    check_ctrl();
    check_ro();
    check_w1c();
    sweep_unmapped();
    check_strobes();
    sweep_unaligned();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Abort helpers
  // ---------------------------------------------------------------------------------------------

  // Abort with nothing running: only the abort record on m_done and ABORT_DONE
  task automatic abort_idle(input string what, output bit done);
    longint unsigned records_before = env.se.record_count;
    longint unsigned aborts_before = env.flt.abort_count;
    longint unsigned done_before = env.flt.done_count;
    bit slverr;
    check_write({what, ": CTRL.ABORT"}, `JV_REG_CTRL, 32'h1, 4'hF, 1'b0);
    wait_reg(what, `JV_REG_IRQ_STATUS, 32'h4, 32'h4, 20000, done);
    repeat (20) @(posedge env.clk);
    expect_equal({what, ": abort records on m_done"}, env.flt.abort_count - aborts_before, 1);
    expect_equal({what, ": CTU done records on m_done"}, env.flt.done_count - done_before, 0);
    expect_equal({what, ": syntax records"}, env.se.record_count - records_before, 0);
    check_reg({what, ": CTRL after the abort"}, `JV_REG_CTRL, 32'h0);
    check_reg({what, ": STATUS after the abort"}, `JV_REG_STATUS, 32'h0, 32'h0000_007F);
  endtask

  // Abort a running picture and wait for ABORT_DONE
  task automatic abort_and_wait(input string what, output bit done);
    bit slverr;
    write_reg(`JV_REG_CTRL, 32'h1, slverr);
    if (slverr) fail($sformatf("%s: CTRL.ABORT write answered PSLVERR", what));
    wait_reg(what, `JV_REG_IRQ_STATUS, 32'h4, 32'h4, 200000, done);
    write_reg(`JV_REG_IRQ_STATUS, 32'h4, slverr);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Command queue
  // ---------------------------------------------------------------------------------------------

  // Wait until a pushed command has started: BUSY and the expected picture index
  task automatic wait_started(input string what, input int index, output bit started);
    wait_reg(what, `JV_REG_STATUS, 32'h0000_FF01, {16'h0, 8'(index), 8'h01}, 20000, started);
  endtask

  task automatic run_queue();
    jv_frame_cmd_t cmd = legal_command(128, 128, 1'b0, 1'b0);
    logic [31:0] value;
    bit slverr;
    bit started;
    env.section = "queue";
    load_source(cmd);
    env.flt.set_picture_size(128, 128);

    // The first command starts a picture; the next four fill the queue and the fifth is refused
    push(cmd, slverr);
    expect_equal("first push refused", 64'(slverr), 0);
    wait_started("first picture", 0, started);
    status(value);
    expect_equal("queue level with one picture running", 64'(queue_level(value)), 0);
    for (int i = 1; i <= 4; i++) begin
      write_reg(`JV_REG_CMD, 32'h1, slverr);
      expect_equal($sformatf("push %0d refused", i + 1), 64'(slverr), 0);
      status(value);
      expect_equal($sformatf("queue level after push %0d", i + 1), 64'(queue_level(value)), 64'(i));
      expect_equal("picture index while queued", 64'(value[15:8]), 0);
    end
    write_reg(`JV_REG_CMD, 32'h1, slverr);
    expect_equal("push into a full queue refused", 64'(slverr), 1);
    status(value);
    expect_equal("queue level after a refused push", 64'(queue_level(value)), 4);
    write_reg(`JV_REG_CMD, 32'h0, slverr);
    expect_equal("CMD write of 0 refused", 64'(slverr), 0);
    status(value);
    expect_equal("queue level after CMD write of 0", 64'(queue_level(value)), 4);

    // The abort clears the queue
    abort_and_wait("queue abort", started);
    status(value);
    expect_equal("queue level after the abort", 64'(queue_level(value)), 0);
    expect_equal("BUSY after the abort", 64'(value[0]), 0);
  endtask

  // Pushes back to back into a full queue while the running picture ends: the push in the cycle of a
  // pop is refused, because fullness is taken before the pop
  task automatic run_push_pop();
    jv_frame_cmd_t cmd = legal_command(64, 64, 1'b0, 1'b0);
    bit slverr;
    bit started;
    int pops_wanted = jv_plusarg_int("pops", 3);
    longint unsigned start;
    env.section = "push during pop";
    load_source(cmd);
    env.flt.set_picture_size(64, 64);
    push(cmd, slverr);
    wait_started("push-pop picture", 0, started);
    for (int i = 0; i < 4; i++) write_reg(`JV_REG_CMD, 32'h1, slverr);
    push_log.delete();
    tb_top_regs_pkg::pop_times.delete();
    env.apb.set_idle(0, 0);
    start = env.cycle;
    while (tb_top_regs_pkg::pop_times.size() < pops_wanted && env.cycle - start < 400000) begin
      write_reg(`JV_REG_CMD, 32'h1, slverr);
    end
    // Refill the entry of the last pop, which the loop may leave before its push is accepted
    for (int tries = 0; tries < 16 && tb_top_regs_pkg::pop_times.size() >= pops_wanted; tries++) begin
      if (pushes_accepted_after(tb_top_regs_pkg::pop_times[$]) != 0) break;
      write_reg(`JV_REG_CMD, 32'h1, slverr);
    end
    env.apb.set_idle(0, 3);
    if (tb_top_regs_pkg::pop_times.size() < pops_wanted) begin
      fail($sformatf("%0d pops in %0d cycles of pushes into a full queue: no picture completed, so no push could be timed against a pop",
                     tb_top_regs_pkg::pop_times.size(), env.cycle - start));
      return;
    end
    check_push_log();
  endtask

  function automatic int pushes_accepted_after(time pop);
    int accepted = 0;
    foreach (push_log[i]) begin
      if (push_log[i].at > pop && push_log[i].accepted) accepted++;
    end
    return accepted;
  endfunction

  // Each pop is followed by exactly one accepted push, which comes after the pop's cycle
  function automatic void check_push_log();
    int same_cycle = 0;
    foreach (tb_top_regs_pkg::pop_times[p]) begin
      time pop = tb_top_regs_pkg::pop_times[p];
      time next_pop = p + 1 < tb_top_regs_pkg::pop_times.size() ? tb_top_regs_pkg::pop_times[p + 1] : '1;
      int accepted = 0;
      foreach (push_log[i]) begin
        if (push_log[i].at == pop) begin
          same_cycle++;
          if (push_log[i].accepted) fail($sformatf("push in the cycle of the pop at %0t accepted", pop));
        end
        if (push_log[i].at > pop && push_log[i].at <= next_pop && push_log[i].accepted) accepted++;
      end
      env.checks++;
      if (accepted != 1) fail($sformatf("%0d pushes accepted after the pop at %0t", accepted, pop));
    end
    $display("push during pop: %0d pops, %0d pushes in the cycle of a pop", tb_top_regs_pkg::pop_times.size(),
             same_cycle);
    env.checks++;
    if (same_cycle == 0) fail("no push landed in the cycle of a pop");
  endfunction

  typedef struct {
    time at;
    bit accepted;
  } push_t;

  push_t push_log [$];

  always @(posedge env.clk) begin
    if (active && env.rst_n && env.s_apb_psel && env.s_apb_penable && env.s_apb_pready && env.s_apb_pwrite && env.s_apb_paddr == `JV_REG_CMD &&
        env.s_apb_pwdata[0] && env.s_apb_pstrb == 4'hF) begin
      push_log.push_back('{$time, !env.s_apb_pslverr});
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Command validation
  // ---------------------------------------------------------------------------------------------

  int accepted_since_abort;

  // Push a command and compare the answer; refused commands leave the queue as it was
  task automatic try_command(input string what, input jv_frame_cmd_t cmd, input bit expect_refused);
    logic [31:0] earlier;
    logic [31:0] later;
    bit slverr;
    bit done;
    if (!expect_refused && accepted_since_abort == 4) begin
      abort_and_wait("clear the queue", done);
      accepted_since_abort = 0;
    end
    status(earlier);
    push(cmd, slverr);
    status(later);
    env.checks++;
    if (slverr !== expect_refused) begin
      fail($sformatf("%s: push answered PSLVERR %0d, expected %0d", what, slverr, expect_refused));
    end
    if (expect_refused && queue_level(later) != queue_level(earlier)) begin
      fail($sformatf("%s: refused push moved the queue level from %0d to %0d", what, queue_level(earlier),
                     queue_level(later)));
    end
    if (!slverr) accepted_since_abort++;
  endtask

  typedef struct {
    string name;
    jv_frame_cmd_t cmd;
    bit refused;
  } command_case_t;

  command_case_t cases [$];

  function automatic void add_case(string name, jv_frame_cmd_t cmd, bit refused);
    command_case_t entry;
    entry.name = name;
    entry.cmd = cmd;
    entry.refused = refused;
    cases.push_back(entry);
  endfunction

  task automatic run_commands();
    jv_frame_cmd_t base8 = legal_command(128, 128, 1'b0, 1'b0);
    jv_frame_cmd_t base10 = legal_command(200, 64, 1'b1, 1'b0);
    jv_frame_cmd_t cmd;
    bit done;
    env.section = "commands";
    accepted_since_abort = 0;
    cases.delete();
    env.flt.set_picture_size(128, 128);

    // Size
    cmd = base8; cmd.width = 8; add_case("width 8", cmd, 1'b1);
    cmd = base8; cmd.width = 0; add_case("width 0", cmd, 1'b1);
    cmd = base8; cmd.width = 3848; cmd.src_luma_stride = 3872; cmd.src_chroma_stride = 3872;
    cmd.rec_luma_stride = 3872; cmd.rec_chroma_stride = 3872; add_case("width 3848", cmd, 1'b1);
    cmd = base8; cmd.width = 124; add_case("width 124 (not a multiple of 8)", cmd, 1'b1);
    cmd = base8; cmd.width = 17; add_case("width 17", cmd, 1'b1);
    cmd = base8; cmd.height = 8; add_case("height 8", cmd, 1'b1);
    cmd = base8; cmd.height = 2168; add_case("height 2168", cmd, 1'b1);
    cmd = base8; cmd.height = 0; add_case("height 0", cmd, 1'b1);
    cmd = base8; cmd.height = 100; add_case("height 100 (not a multiple of 8)", cmd, 1'b1);

    // QP by bit depth
    cmd = base10; cmd.qp = -13; add_case("QP -13 at 10 bits", cmd, 1'b1);
    cmd = base10; cmd.qp = 52; add_case("QP 52 at 10 bits", cmd, 1'b1);
    cmd = base8; cmd.qp = -1; add_case("QP -1 at 8 bits", cmd, 1'b1);
    cmd = base8; cmd.qp = -12; add_case("QP -12 at 8 bits", cmd, 1'b1);
    cmd = base8; cmd.qp = 52; add_case("QP 52 at 8 bits", cmd, 1'b1);

    // Base addresses and strides
    cmd = base8; cmd.src_luma += 16; add_case("source luma base + 16", cmd, 1'b1);
    cmd = base8; cmd.src_chroma += 8; add_case("source CbCr base + 8", cmd, 1'b1);
    cmd = base8; cmd.rec_luma += 1; add_case("reconstruction luma base + 1", cmd, 1'b1);
    cmd = base8; cmd.rec_chroma += 4; add_case("reconstruction CbCr base + 4", cmd, 1'b1);
    cmd = base8; cmd.side += 16; add_case("side-data base + 16", cmd, 1'b1);
    cmd = base8; cmd.src_luma_stride = 144; add_case("source luma stride 144", cmd, 1'b1);
    cmd = base8; cmd.src_luma_stride = 96; add_case("source luma stride 96 < 128", cmd, 1'b1);
    cmd = base8; cmd.src_chroma_stride = 96; add_case("source CbCr stride 96 < 128", cmd, 1'b1);
    cmd = base8; cmd.src_chroma_stride = 136; add_case("source CbCr stride 136", cmd, 1'b1);
    cmd = base8; cmd.rec_luma_stride = 96; add_case("reconstruction luma stride 96", cmd, 1'b1);
    cmd = base8; cmd.rec_chroma_stride = 112; add_case("reconstruction CbCr stride 112", cmd, 1'b1);
    cmd = base10; cmd.src_luma_stride = 384; add_case("10-bit width 200, luma stride 384 < 400", cmd, 1'b1);
    cmd = base10; cmd.src_chroma_stride = 400; add_case("10-bit CbCr stride 400", cmd, 1'b1);
    cmd = base10; cmd.rec_chroma_stride = 384; add_case("10-bit reconstruction CbCr stride 384", cmd, 1'b1);

    // Reference of a P command
    cmd = base8; cmd.inter = 1'b1; cmd.ref_luma += 16; add_case("P, reference luma base + 16", cmd, 1'b1);
    cmd = base8; cmd.inter = 1'b1; cmd.ref_chroma += 2; add_case("P, reference CbCr base + 2", cmd, 1'b1);
    cmd = base8; cmd.inter = 1'b1; cmd.ref_luma_stride = 96; add_case("P, reference luma stride 96", cmd, 1'b1);
    cmd = base8; cmd.inter = 1'b1; cmd.ref_chroma_stride = 130; add_case("P, reference CbCr stride 130", cmd, 1'b1);

    // Refresh column
    cmd = base8; cmd.refresh = 1'b1; cmd.refresh_first = 2; cmd.refresh_width = 1;
    add_case("refresh column 2 of 2", cmd, 1'b1);
    cmd = base8; cmd.refresh = 1'b1; cmd.refresh_first = 63; cmd.refresh_width = 1;
    add_case("refresh column 63 of 2", cmd, 1'b1);
    cmd = base8; cmd.refresh = 1'b1; cmd.refresh_first = 0; cmd.refresh_width = 0;
    add_case("refresh width 0", cmd, 1'b1);

    // Boundaries that pass
    cmd = base8; cmd.width = 16; add_case("width 16", cmd, 1'b0);
    cmd = base8; cmd.height = 16; add_case("height 16", cmd, 1'b0);
    cmd = legal_command(3840, 2160, 1'b1, 1'b0); add_case("3840x2160 at 10 bits", cmd, 1'b0);
    cmd = legal_command(3840, 16, 1'b0, 1'b0); add_case("3840x16 at 8 bits", cmd, 1'b0);
    cmd = base10; cmd.qp = -12; add_case("QP -12 at 10 bits", cmd, 1'b0);
    cmd = base10; cmd.qp = 51; add_case("QP 51 at 10 bits", cmd, 1'b0);
    cmd = base8; cmd.qp = 0; add_case("QP 0 at 8 bits", cmd, 1'b0);
    cmd = base8; cmd.qp = 51; add_case("QP 51 at 8 bits", cmd, 1'b0);
    cmd = base10; add_case("10-bit width 200, strides 416", cmd, 1'b0);
    cmd = base8; cmd.src_luma_stride = 160; cmd.rec_chroma_stride = 4096; add_case("wider strides", cmd, 1'b0);
    cmd = base8; cmd.ref_luma += 16; cmd.ref_chroma_stride = 96; add_case("I, bad reference ignored", cmd, 1'b0);
    cmd = base8; cmd.inter = 1'b1; add_case("P with a legal reference", cmd, 1'b0);
    cmd = base8; cmd.refresh = 1'b1; cmd.refresh_first = 1; cmd.refresh_width = 1;
    add_case("refresh column 1 of 2", cmd, 1'b0);
    cmd = base8; cmd.refresh = 1'b1; cmd.refresh_first = 0; cmd.refresh_width = 15;
    add_case("refresh width 15 from column 0", cmd, 1'b0);
    foreach (cases[i]) try_command(cases[i].name, cases[i].cmd, cases[i].refused);
    abort_and_wait("end of command checks", done);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Picture start
  // ---------------------------------------------------------------------------------------------

  // A source read belongs to one of the planes of cmd
  function automatic bit in_source(jv_frame_cmd_t cmd, longint unsigned addr);
    return (addr >= cmd.src_luma && addr < cmd.src_luma + 64'(cmd.height) * 64'(cmd.src_luma_stride)) ||
           (addr >= cmd.src_chroma && addr < cmd.src_chroma + 64'(cmd.height / 2) * 64'(cmd.src_chroma_stride));
  endfunction

  jv_frame_cmd_t watched;
  bit watch_reads;
  longint unsigned reads_outside;
  always @(posedge env.clk) begin
    if (active && env.rst_n && env.m_axi_arvalid && env.m_axi_arready) begin
      if (watch_reads && (env.m_axi_arid != `JV_AXI_ID_SRC || !in_source(watched, 64'(env.m_axi_araddr)))) begin
        reads_outside++;
        if (reads_outside <= 3) begin
          $display("note: read id %0d at %h outside the source planes of the running picture", env.m_axi_arid,
                   env.m_axi_araddr);
        end
      end
    end
  end

  function automatic int find_record(int kind, longint unsigned from);
    foreach (env.se.records[i]) begin
      if (env.se.records[i].index >= from && int'(env.se.records[i].kind) == kind) return i;
    end
    return -1;
  endfunction

  // Compare a PIC_START record with the command, when the syntax port sent one
  function automatic void check_pic_start(jv_frame_cmd_t cmd, int index, bit forced, longint unsigned from,
                                          bit required);
    int position = find_record(`JV_SE_PIC_START, from);
    logic [127:0] data;
    if (position < 0) begin
      if (required) fail($sformatf("no PIC_START record for picture %0d", index));
      else $display("note: PIC_START of picture %0d not checked, the syntax port sent no record", index);
      return;
    end
    data = env.se.records[position].data;
    expect_equal("PIC_START width", 64'(data[11:0]), 64'(cmd.width));
    expect_equal("PIC_START height", 64'(data[23:12]), 64'(cmd.height));
    expect_equal("PIC_START bit depth", 64'(data[24]), 64'(cmd.ten_bit));
    expect_equal("PIC_START slice type", 64'(data[25]), 64'(cmd.inter && !forced));
    expect_equal("PIC_START forced intra", 64'(data[26]), 64'(forced));
    expect_equal("PIC_START picture index", 64'(data[35:28]), 64'(index));
    expect_equal("PIC_START slice QP", 64'(data[42:36]), 64'(7'(cmd.qp)));
    expect_equal("PIC_START pictures since I", 64'(data[61:54]), 0);
  endfunction

  task automatic run_picture();
    jv_frame_cmd_t cmd = legal_command(128, 128, 1'b0, 1'b1);
    jv_frame_cmd_t second = legal_command(192, 64, 1'b1, 1'b0);
    logic [31:0] value;
    bit slverr;
    bit started;
    bit done;
    longint unsigned from = env.se.record_count;
    bit require_record = jv_plusarg_int("require_syntax", 0) != 0;
    env.section = "picture start";
    load_source(cmd);
    env.flt.set_picture_size(128, 128);
    watched = cmd;
    watch_reads = 1'b1;

    // A P command right after reset is carried out as I
    push(cmd, slverr);
    expect_equal("P push refused", 64'(slverr), 0);
    wait_started("P after reset", 0, started);
    status(value);
    expect_equal("STATUS.BUSY", 64'(value[0]), 1);
    expect_equal("STATUS.ABORTING", 64'(value[1]), 0);
    expect_equal("STATUS.REF_VALID", 64'(value[2]), 0);
    expect_equal("STATUS.FORCED_INTRA for P after reset", 64'(value[3]), 1);
    expect_equal("STATUS queue level", 64'(queue_level(value)), 0);
    expect_equal("STATUS picture index", 64'(value[15:8]), 0);
    repeat (3000) @(posedge env.clk);
    if (env.reads_by_id[`JV_AXI_ID_SRC] == 0) fail("no source read after the picture started");
    expect_equal("reference reads of a forced I picture", env.reads_by_id[`JV_AXI_ID_REF], 0);
    check_pic_start(cmd, 0, 1'b1, from, require_record);

    // LOAD statistics of the loaded CTUs
    check_stage_stats();

    // An I command after an abort
    abort_and_wait("picture abort", done);
    watch_reads = 1'b0;
    load_source(second);
    watched = second;
    watch_reads = 1'b1;
    from = env.se.record_count;
    push(second, slverr);
    wait_started("I after abort", 1, started);
    status(value);
    expect_equal("STATUS.FORCED_INTRA for I", 64'(value[3]), 0);
    expect_equal("STATUS.REF_VALID after abort", 64'(value[2]), 0);
    expect_equal("STATUS picture index", 64'(value[15:8]), 1);
    repeat (2000) @(posedge env.clk);
    check_pic_start(second, 1, 1'b0, from, require_record);
    abort_and_wait("second picture abort", done);
    watch_reads = 1'b0;
    expect_equal("reads outside the source planes", reads_outside, 0);
  endtask

  // STAGE_LAST0 and STAGE_MAX0 hold LOAD's busy cycles, and STATS_CLEAR clears the maxima
  task automatic check_stage_stats();
    logic [31:0] last;
    logic [31:0] most;
    bit slverr;
    read_reg(`JV_REG_STAGE_LAST0, last, slverr);
    read_reg(`JV_REG_STAGE_MAX0, most, slverr);
    $display("LOAD busy cycles: last %0d, max %0d", last, most);
    if (last == 0 || last > `JV_STAGE_BOUND) fail($sformatf("STAGE_LAST0 %0d after CTUs were loaded", last));
    if (most < last || most > `JV_STAGE_BOUND) fail($sformatf("STAGE_MAX0 %0d with STAGE_LAST0 %0d", most, last));
    if (last[31:16] != 0 || most[31:16] != 0) fail("STAGE registers with bits above 15 set");
    check_write("CTRL.STATS_CLEAR", `JV_REG_CTRL, 32'h2, 4'hF, 1'b0);
    for (int i = 0; i < 5; i++) check_reg($sformatf("STAGE_MAX%0d after STATS_CLEAR", i),
                                          `JV_REG_STAGE_MAX0 + 12'(4 * i), 32'h0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reset in mid-traffic
  // ---------------------------------------------------------------------------------------------

  task automatic run_reset();
    jv_frame_cmd_t cmd = legal_command(256, 128, 1'b1, 1'b0);
    logic [31:0] value;
    bit slverr;
    bit started;
    bit dropped_done;
    int cycles = jv_plusarg_int("reset_cycles", 3);
    env.section = "reset";
    load_source(cmd);
    env.flt.set_picture_size(256, 128);
    env.mem.set_read_latency(100, 400);

    // Traffic and register state before the reset
    write_reg(`JV_REG_IRQ_ENABLE, 32'h7, slverr);
    write_reg(`JV_REG_RC_LIMITS, 32'h000A_2805, slverr);
    write_reg(`JV_REG_MD_BUDGET, 32'd2000, slverr);
    push(cmd, slverr);
    wait_started("picture before reset", 0, started);
    write_reg(`JV_REG_CMD, 32'h1, slverr);
    write_reg(`JV_REG_CMD, 32'h1, slverr);
    env.se.inject_bits(9, 9, 32'd99);
    while (env.reads_outstanding < 2) @(posedge env.clk);

    // Reset in the access phase of an APB write, with reads outstanding
    dropped_done = 1'b0;
    fork
      begin
        env.apb_immediate();
        write_reg(`JV_REG_PIC_BITS, 32'h1234_5678, slverr);
        dropped_done = 1'b1;
      end
    join_none
    @(posedge env.clk);
    $display("reset: asserted at cycle %0d with %0d reads outstanding, APB psel %0d penable %0d", env.cycle,
             env.reads_outstanding, env.s_apb_psel, env.s_apb_penable);
    if (env.reads_outstanding == 0) fail("no read outstanding at the reset");
    env.reset_pulse(cycles);
    if (!dropped_done) fail("the APB access in flight at the reset never returned");

    // An access in the first cycle after reset
    env.apb_immediate();
    read_reg(`JV_REG_ID, value, slverr);
    expect_equal("ID read in the first cycle after reset, PSLVERR", 64'(slverr), 0);
    expect_equal("ID read in the first cycle after reset", 64'(value), `JV_ID_VALUE);
    $display("reset: first access after reset completed at cycle %0d", env.cycle);
    check_reset_values("after reset");
    expect_equal("irq after reset", 64'(env.irq), 0);

    // A command after the reset starts picture 0 again
    env.mem.set_read_latency(8, 60);
    cmd = legal_command(128, 64, 1'b0, 1'b1);
    load_source(cmd);
    push(cmd, slverr);
    expect_equal("push after reset refused", 64'(slverr), 0);
    wait_started("picture after reset", 0, started);
    status(value);
    expect_equal("FORCED_INTRA of a P command after reset", 64'(value[3]), 1);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------------------------

  task automatic run_abort();
    jv_frame_cmd_t cmd = legal_command(256, 128, 1'b0, 1'b0);
    jv_frame_cmd_t next = legal_command(128, 64, 1'b1, 1'b0);
    logic [31:0] value;
    bit slverr;
    bit started;
    bit done;
    bit aborting_seen;
    longint unsigned aborts_before;
    longint unsigned records_before;
    int index;
    int held;
    env.section = "abort";

    // Abort with nothing running
    abort_idle("abort with nothing running", done);
    check_reg("IRQ_STATUS after an idle abort", `JV_REG_IRQ_STATUS, 32'h4);
    write_reg(`JV_REG_IRQ_STATUS, 32'h4, slverr);

    // A running picture with reads outstanding, a queued command and the syntax sink stalled
    load_source(cmd);
    env.flt.set_picture_size(256, 128);
    env.mem.set_read_latency(300, 600);
    write_reg(`JV_REG_IRQ_ENABLE, 32'h4, slverr);
    push(cmd, slverr);
    wait_started("picture to abort", 0, started);
    write_reg(`JV_REG_CMD, 32'h1, slverr);
    write_reg(`JV_REG_CMD, 32'h1, slverr);
    status(value);
    expect_equal("queue level before the abort", 64'(queue_level(value)), 2);
    env.se.add_stall_at_cycle(env.se.cycle + 2, 6000);
    while (env.reads_outstanding < 2) @(posedge env.clk);
    aborts_before = env.flt.abort_count;
    records_before = env.se.record_count;
    $display("abort: CTRL.ABORT at cycle %0d with %0d reads outstanding and the syntax sink stalled", env.cycle,
             env.reads_outstanding);
    write_reg(`JV_REG_CTRL, 32'h1, slverr);
    expect_equal("CTRL.ABORT write refused", 64'(slverr), 0);

    // During the abort
    status(value);
    aborting_seen = value[1];
    expect_equal("STATUS.ABORTING during the abort", 64'(value[1]), 1);
    check_reg("CTRL.ABORT reads 1 during the abort", `JV_REG_CTRL, 32'h1, 32'h1);
    write_reg(`JV_REG_CMD, 32'h1, slverr);
    expect_equal("push during the abort refused", 64'(slverr), 1);
    check_write("IRQ_ENABLE during the abort", `JV_REG_IRQ_ENABLE, 32'h4, 4'hF, 1'b0);

    // Completion
    wait_reg("abort done", `JV_REG_IRQ_STATUS, 32'h4, 32'h4, 200000, done);
    $display("abort: ABORT_DONE seen at cycle %0d, %0d reads outstanding", env.cycle, env.reads_outstanding);
    expect_equal("reads outstanding at ABORT_DONE", env.reads_outstanding, 0);
    expect_equal("irq with ABORT_DONE enabled", 64'(env.irq), 1);
    status(value);
    expect_equal("STATUS.ABORTING after the abort", 64'(value[1]), 0);
    expect_equal("STATUS.BUSY after the abort", 64'(value[0]), 0);
    expect_equal("STATUS.REF_VALID after the abort", 64'(value[2]), 0);
    expect_equal("queue level after the abort", 64'(queue_level(value)), 0);
    check_reg("CTRL.ABORT after the abort", `JV_REG_CTRL, 32'h0);
    repeat (50) @(posedge env.clk);
    expect_equal("abort records on m_done", env.flt.abort_count - aborts_before, 1);
    check_abort_record(0);
    check_pic_end_abort(0, records_before);

    // A count for the aborted picture is dropped without error only while a CTU packet of it whose count was not
    // returned is held. The sink returns a count for every complete packet, ahead of the injected one.
    held = 0;
    foreach (env.se.ctu_log[i]) begin
      if (env.se.ctu_log[i].index == 0 && (!env.se.ctu_log[i].complete || !env.se.bits_enable)) held++;
    end
    $display("abort: %0d CTU packets of the aborted picture sent without a count", held);
    env.se.inject_bits(0, 1, 32'd500);
    repeat (200) @(posedge env.clk);
    check_reg("ERR_CAUSE after a count of the aborted picture", `JV_REG_ERR_CAUSE, held != 0 ? 32'h0 : 32'h10);
    check_reg("IRQ_STATUS.ERROR after a count of the aborted picture", `JV_REG_IRQ_STATUS, held != 0 ? 32'h0 : 32'h2,
              32'h2);
    write_reg(`JV_REG_ERR_CAUSE, 32'h10, slverr);
    write_reg(`JV_REG_IRQ_STATUS, 32'h2, slverr);

    // A new command starts a picture
    write_reg(`JV_REG_IRQ_STATUS, 32'h4, slverr);
    @(posedge env.clk);
    expect_equal("irq after clearing ABORT_DONE", 64'(env.irq), 0);
    env.mem.set_read_latency(8, 60);
    load_source(next);
    index = 1;
    push(next, slverr);
    expect_equal("push after the abort refused", 64'(slverr), 0);
    wait_started("picture after the abort", index, started);
    repeat (2000) @(posedge env.clk);
    if (!started) fail("no picture started after the abort");
  endtask

  // The last abort record on m_done carries the aborted picture and zero address fields
  function automatic void check_abort_record(int index);
    for (int i = env.flt.done_log.size() - 1; i >= 0; i--) begin
      logic [`JV_DONE_DATA_W-1:0] data = env.flt.done_log[i].data;
      if (data[`JV_DONE_ABORT]) begin
        expect_equal("abort record picture index", 64'(data[`JV_DONE_PIC]), 64'(index));
        expect_equal("abort record address", 64'(data[`JV_DONE_ADDR]), 0);
        expect_equal("abort record column and row", 64'({data[`JV_DONE_COL], data[`JV_DONE_ROW]}), 0);
        expect_equal("abort record last flag", 64'(data[`JV_DONE_LAST]), 0);
        return;
      end
    end
    fail("no abort record on m_done");
  endfunction

  // The syntax port ends an aborted picture with a PIC_END record that carries the abort flag
  function automatic void check_pic_end_abort(int index, longint unsigned from);
    int position = find_record(`JV_SE_PIC_END, from);
    if (position < 0) begin
      if (find_record(`JV_SE_PIC_START, 0) < 0 && jv_plusarg_int("require_syntax", 0) == 0) begin
        $display("note: PIC_END after the abort not checked, the syntax port sent no record");
      end else begin
        fail("no PIC_END record after aborting a running picture");
      end
      return;
    end
    expect_equal("PIC_END picture index", 64'(env.se.records[position].data[7:0]), 64'(index));
    expect_equal("PIC_END abort flag", 64'(env.se.records[position].data[8]), 1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // AXI read error
  // ---------------------------------------------------------------------------------------------

  // An error response on a source read sets ERR_CAUSE[0] and ERR_ADDR, and the picture goes on
  task automatic run_read_error();
    jv_frame_cmd_t cmd = legal_command(128, 128, 1'b1, 1'b0);
    longint unsigned low;
    logic [31:0] value;
    bit slverr;
    bit found;
    bit started;
    env.section = "read error";
    load_source(cmd);
    env.flt.set_picture_size(128, 128);
    low = cmd.src_luma + 64'(cmd.src_luma_stride) * 70;
    env.mem.add_error_range(low, low + 255, JV_RESP_SLVERR, 1'b1, 1'b0);
    env.mem.add_error_range(cmd.src_chroma + 64'(cmd.src_chroma_stride) * 40, cmd.src_chroma +
                        64'(cmd.src_chroma_stride) * 40 + 31, JV_RESP_DECERR, 1'b1, 1'b0);
    write_reg(`JV_REG_IRQ_ENABLE, 32'h2, slverr);
    push(cmd, slverr);
    wait_started("picture with read errors", 0, started);
    wait_reg("read error", `JV_REG_ERR_CAUSE, 32'h1F, 32'h01, 100000, found);
    if (env.mem.error_log.size() == 0) begin
      fail("the memory answered no read with an error");
      return;
    end
    $display("read error: %0d bursts answered with an error, the first at %h", env.mem.error_log.size(),
             env.mem.error_log[0].addr);
    check_reg("ERR_ADDR_LO", `JV_REG_ERR_ADDR_LO, env.mem.error_log[0].addr[31:0]);
    check_reg("ERR_ADDR_HI", `JV_REG_ERR_ADDR_HI, {24'h0, env.mem.error_log[0].addr[39:32]});
    check_reg("IRQ_STATUS.ERROR", `JV_REG_IRQ_STATUS, 32'h2);
    expect_equal("irq with ERROR enabled", 64'(env.irq), 1);
    status(value);
    expect_equal("BUSY after a read error", 64'(value[0]), 1);

    // ERR_ADDR holds while ERR_CAUSE stays set
    repeat (5000) @(posedge env.clk);
    check_reg("ERR_ADDR_LO after later errors", `JV_REG_ERR_ADDR_LO, env.mem.error_log[0].addr[31:0]);
    check_write("ERR_CAUSE clear", `JV_REG_ERR_CAUSE, 32'h1F, 4'hF, 1'b0);
    check_reg("ERR_CAUSE after clearing", `JV_REG_ERR_CAUSE, 32'h0);
    check_write("IRQ_STATUS clear", `JV_REG_IRQ_STATUS, 32'h7, 4'hF, 1'b0);
    check_reg("IRQ_STATUS after clearing", `JV_REG_IRQ_STATUS, 32'h0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Bit counts
  // ---------------------------------------------------------------------------------------------

  task automatic run_bits();
    jv_frame_cmd_t cmd = legal_command(128, 64, 1'b0, 1'b0);
    bit slverr;
    bit found;
    bit started;
    env.section = "bit counts";
    write_reg(`JV_REG_IRQ_ENABLE, 32'h2, slverr);

    // A count with no picture at all
    env.se.inject_bits(0, 0, 32'd777);
    wait_reg("bit count with nothing running", `JV_REG_ERR_CAUSE, 32'h1F, 32'h10, 2000, found);
    check_reg("IRQ_STATUS.ERROR", `JV_REG_IRQ_STATUS, 32'h2);
    expect_equal("irq with ERROR enabled", 64'(env.irq), 1);
    check_write("ERR_CAUSE clear", `JV_REG_ERR_CAUSE, 32'h10, 4'hF, 1'b0);
    check_write("IRQ_STATUS clear", `JV_REG_IRQ_STATUS, 32'h2, 4'hF, 1'b0);
    @(posedge env.clk);
    expect_equal("irq after clearing", 64'(env.irq), 0);

    // A count while a picture is loading but no CTU packet has been sent
    load_source(cmd);
    env.flt.set_picture_size(128, 64);
    push(cmd, slverr);
    wait_started("picture for bit counts", 0, started);
    env.se.inject_bits(0, 0, 32'd888);
    wait_reg("bit count before any CTU packet", `JV_REG_ERR_CAUSE, 32'h1F, 32'h10, 2000, found);
    check_reg("IRQ_STATUS.ERROR", `JV_REG_IRQ_STATUS, 32'h2);
    expect_equal("irq with ERROR enabled", 64'(env.irq), 1);
    if (env.se.packets_done != 0) $display("note: %0d CTU packets were sent before the count", env.se.packets_done);
    check_write("ERR_CAUSE clear", `JV_REG_ERR_CAUSE, 32'h1F, 4'hF, 1'b0);
    check_write("IRQ_STATUS clear", `JV_REG_IRQ_STATUS, 32'h7, 4'hF, 1'b0);
    check_reg("ERR_CAUSE cleared", `JV_REG_ERR_CAUSE, 32'h0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------

  task automatic main();
    string scenario;
    active = 1'b1;
    env.report_limit = REPORT_LIMIT;
    env.apb_progress = 1'b1;
    env.watchdog.set_limit(3_000_000);
    env.watchdog.set_idle_limit(100_000);
    env.section = "start";
    next_base = PICTURE_BASE;
    scenario = jv_plusarg_string("scenario", "regs");
    reads_outside = 0;
    watch_reads = 1'b0;
    build_map();
    env.power_up();
    $display("tb_top_regs: scenario %s, seed %0d", scenario, jv_plusarg_int("seed", 1));

    case (scenario)
      "regs": run_regs();
      "queue": run_queue();
      "push_pop": run_push_pop();
      "commands": run_commands();
      "picture": run_picture();
      "reset": run_reset();
      "abort": run_abort();
      "bits": run_bits();
      "read_error": run_read_error();
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase

    repeat (10) @(posedge env.clk);
    $display("checks: %0d register and port checks, %0d IRQ_STATUS reads compared with irq", env.checks,
             env.irq_reads);
    env.finish();
  endtask

endmodule


bind jv_ctl tb_top_regs_pop_probe pop_probe (
  .clk      (clk),
  .rst_n    (rst_n),
  .queue_pop(queue_pop)
);
