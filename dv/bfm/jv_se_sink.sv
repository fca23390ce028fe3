// Entropy-engine sink model
`include "jv_defs.vh"

module jv_se_sink
  import jv_tb_pkg::*;
#(
  parameter string NAME = "se",
  parameter bit QUIET = 1'b0
) (
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        s_se_tvalid,
  output logic                        s_se_tready,
  input  logic [`JV_SE_DATA_W-1:0]    s_se_tdata,
  input  logic [`JV_SE_TYPE_W-1:0]    s_se_tuser,
  input  logic                        s_se_tlast,
  output logic                        m_bits_tvalid,
  input  logic                        m_bits_tready,
  output logic [`JV_BITS_DATA_W-1:0]  m_bits_tdata
);

  localparam int STALL_CYCLE = 0;
  localparam int STALL_RECORD = 1;
  localparam int STALL_CTU = 2;

  typedef enum int {
    OUTSIDE,
    IN_PICTURE,
    IN_CTU
  } frame_state_t;

  typedef struct {
    int kind;
    longint unsigned value;
    int index;
    int cycles;
  } stall_rule_t;

  typedef struct {
    int index;
    int address;
    int beats;
    bit complete;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    int unsigned bits;
  } ctu_entry_t;

  typedef struct {
    int index;
    int width;
    int height;
    int packets;
    bit ended;
    bit aborted;
    longint unsigned start_cycle;
    longint unsigned end_cycle;
  } picture_entry_t;

  typedef struct {
    logic [`JV_BITS_DATA_W-1:0] data;
    longint unsigned packet;
    longint unsigned pictures_ended;
    longint unsigned end_cycle;
    int lag;
    bit forced;
  } pending_bits_t;

  // Knobs
  int stall_permille;
  int bits_per_record;
  int bits_per_ctu;
  int lag_max;
  int bits_wait_max;
  int bits_gap;
  bit bits_enable;
  bit keep_records;
  bit check_framing;
  bit verbose;

  // Results
  jv_se_record_t records [$];
  ctu_entry_t ctu_log [$];
  picture_entry_t picture_log [$];
  longint unsigned record_count;
  longint unsigned type_counts [16];
  longint unsigned packets_done;
  longint unsigned pictures_ended;
  longint unsigned bits_sent;
  longint unsigned stall_cycles;
  int max_packet_beats;
  int errors;

  // State
  longint unsigned cycle;
  jv_rng rng;
  stall_rule_t stall_rules [$];
  pending_bits_t pending [$];
  longint unsigned stall_left;
  frame_state_t state;
  picture_entry_t picture;
  ctu_entry_t packet;
  int next_address;
  int log_fd;
  logic tready_reg;
  logic bits_valid_reg;

  assign s_se_tready = tready_reg & rst_n;
  assign m_bits_tvalid = bits_valid_reg & rst_n;

  initial begin
    string path;
    int stall_length;
    rng = new(NAME);
    stall_permille = jv_plusarg_int({NAME, "_stall"}, 50);
    bits_per_record = jv_plusarg_int({NAME, "_bits_per_record"}, 32);
    bits_per_ctu = jv_plusarg_int({NAME, "_bits_per_ctu"}, 0);
    lag_max = jv_plusarg_int({NAME, "_lag"}, 3);
    bits_wait_max = jv_plusarg_int({NAME, "_bits_wait"}, 20000);
    bits_gap = jv_plusarg_int({NAME, "_bits_gap"}, 100);
    bits_enable = jv_plusarg_int({NAME, "_bits"}, 1) != 0;
    keep_records = jv_plusarg_int({NAME, "_keep"}, 1) != 0;
    check_framing = jv_plusarg_int({NAME, "_check"}, 1) != 0;
    verbose = jv_plusarg_int({NAME, "_verbose"}, 0) != 0;
    stall_length = jv_plusarg_int({NAME, "_stall_len"}, 10000);
    if (jv_plusarg_int({NAME, "_stall_cycle"}, -1) >= 0) begin
      add_stall_at_cycle(jv_plusarg_int({NAME, "_stall_cycle"}, -1), stall_length);
    end
    if (jv_plusarg_int({NAME, "_stall_record"}, -1) >= 0) begin
      add_stall_at_record(jv_plusarg_int({NAME, "_stall_record"}, -1), stall_length);
    end
    if (jv_plusarg_int({NAME, "_stall_ctu"}, -1) >= 0) begin
      add_stall_at_ctu(-1, jv_plusarg_int({NAME, "_stall_ctu"}, -1), stall_length);
    end
    log_fd = 0;
    path = jv_plusarg_string({NAME, "_log"}, "");
    if (path != "") open_log(path);
    cycle = 0;
    record_count = 0;
    packets_done = 0;
    pictures_ended = 0;
    bits_sent = 0;
    stall_cycles = 0;
    max_packet_beats = 0;
    errors = 0;
    foreach (type_counts[i]) type_counts[i] = 0;
    reset_state();
  end

  // ---------------------------------------------------------------------------------------------
  // Knob and query tasks
  // ---------------------------------------------------------------------------------------------

  // Hold tready low for cycles cycles, starting in the cycle after cycle number at
  function automatic void add_stall_at_cycle(longint unsigned at, int cycles);
    stall_rule_t rule;
    rule.kind = STALL_CYCLE;
    rule.value = at;
    rule.index = -1;
    rule.cycles = cycles;
    stall_rules.push_back(rule);
  endfunction

  // Hold tready low for cycles cycles after record number at (counted from 0 since time 0) is taken
  function automatic void add_stall_at_record(longint unsigned at, int cycles);
    stall_rule_t rule;
    rule.kind = STALL_RECORD;
    rule.value = at;
    rule.index = -1;
    rule.cycles = cycles;
    stall_rules.push_back(rule);
  endfunction

  // Hold tready low for cycles cycles after the CTU_START of a CTU address (index -1: any picture)
  function automatic void add_stall_at_ctu(int index, int address, int cycles);
    stall_rule_t rule;
    rule.kind = STALL_CTU;
    rule.value = address;
    rule.index = index;
    rule.cycles = cycles;
    stall_rules.push_back(rule);
  endfunction

  // Bit count of a CTU packet: per_record bits for each of its records plus per_ctu
  function automatic void set_bits_rule(int per_record, int per_ctu);
    bits_per_record = per_record;
    bits_per_ctu = per_ctu;
  endfunction

  function automatic void set_lag(int ctus, int wait_cycles);
    lag_max = ctus;
    bits_wait_max = wait_cycles;
  endfunction

  // Queue a count that matches no packet; it leaves after every count queued before it
  function automatic void inject_bits(int index, int address, int unsigned count);
    pending_bits_t entry;
    entry.data = jv_bits_record(count, address, index);
    entry.packet = packets_done;
    entry.pictures_ended = pictures_ended;
    entry.end_cycle = cycle;
    entry.lag = 0;
    entry.forced = 1'b1;
    pending.push_back(entry);
  endfunction

  function automatic void open_log(string path);
    log_fd = $fopen(path, "w");
    if (log_fd == 0) $error("%s: cannot create %s", NAME, path);
  endfunction

  function automatic void close_log();
    if (log_fd != 0) $fclose(log_fd);
    log_fd = 0;
  endfunction

  task automatic pop_record(output jv_se_record_t record);
    while (records.size() == 0) @(posedge clk);
    record = records.pop_front();
  endtask

  task automatic wait_pictures(longint unsigned count);
    while (pictures_ended < count) @(posedge clk);
  endtask

  task automatic wait_bits_drained();
    while (pending.size() != 0) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Record parsing
  // ---------------------------------------------------------------------------------------------

  function automatic void complain(string text);
    if (!check_framing) return;
    errors++;
    if (!QUIET) $error("%s: %s", NAME, text);
    else if (verbose) $display("%s: %s", NAME, text);
  endfunction

  function automatic void reset_state();
    state = OUTSIDE;
    pending.delete();
    stall_left = 0;
    next_address = 0;
    picture = '{default: 0};
    packet = '{default: 0};
  endfunction

  function automatic void start_stall(int cycles);
    if (longint'(cycles) > stall_left) stall_left = cycles;
  endfunction

  function automatic void end_packet(bit complete);
    packet.complete = complete;
    packet.last_cycle = cycle;
    packet.bits = unsigned'(bits_per_record * packet.beats + bits_per_ctu);
    if (packet.beats > max_packet_beats) max_packet_beats = packet.beats;
    ctu_log.push_back(packet);
    picture.packets++;
    if (complete) begin
      packets_done++;
      if (bits_enable) begin
        pending_bits_t entry;
        entry.data = jv_bits_record(packet.bits, packet.address, packet.index);
        entry.packet = packets_done;
        entry.pictures_ended = pictures_ended;
        entry.end_cycle = cycle;
        entry.lag = rng.range(0, lag_max);
        entry.forced = 1'b0;
        pending.push_back(entry);
      end
    end
  endfunction

  function automatic void start_picture(logic [`JV_SE_DATA_W-1:0] data);
    picture = '{default: 0};
    picture.index = jv_pic_start_index(data);
    picture.width = jv_pic_start_width(data);
    picture.height = jv_pic_start_height(data);
    picture.start_cycle = cycle;
    next_address = 0;
    state = IN_PICTURE;
  endfunction

  function automatic void end_picture(logic [`JV_SE_DATA_W-1:0] data, bit cut);
    int index = jv_pic_end_index(data);
    bit abort = jv_pic_end_abort(data);
    int count = jv_pic_end_packets(data);
    if (index != picture.index) complain($sformatf("PIC_END of picture %0d inside picture %0d", index,
                                                   picture.index));
    if (cut && !abort) complain("PIC_END without abort flag ends a CTU packet early");
    if (!abort && count != picture.packets) begin
      complain($sformatf("PIC_END of picture %0d counts %0d CTU packets, %0d were sent", index, count,
                         picture.packets));
    end
    if (abort && count != picture.packets && count != picture.packets - int'(cut)) begin
      complain($sformatf("aborted PIC_END of picture %0d counts %0d CTU packets, %0d were sent", index, count,
                         picture.packets));
    end
    if (!abort && next_address != jv_ctu_columns(picture.width) * jv_ctu_rows(picture.height)) begin
      complain($sformatf("picture %0d ends after %0d CTUs", index, next_address));
    end
    picture.ended = 1'b1;
    picture.aborted = abort;
    picture.end_cycle = cycle;
    picture_log.push_back(picture);
    pictures_ended++;
    state = OUTSIDE;
  endfunction

  function automatic void start_packet(logic [`JV_SE_DATA_W-1:0] data);
    int address = jv_ctu_start_address(data);
    int columns = jv_ctu_columns(picture.width);
    int total = columns * jv_ctu_rows(picture.height);
    if (jv_ctu_start_index(data) != picture.index) begin
      complain($sformatf("CTU_START of picture %0d inside picture %0d", jv_ctu_start_index(data),
                         picture.index));
    end
    if (address != next_address) complain($sformatf("CTU_START address %0d, expected %0d", address, next_address));
    if (columns > 0 && (jv_ctu_start_column(data) != address % columns ||
                        jv_ctu_start_row(data) != address / columns)) begin
      complain($sformatf("CTU_START address %0d has column %0d row %0d", address, jv_ctu_start_column(data),
                         jv_ctu_start_row(data)));
    end
    if (jv_ctu_start_last(data) != (address == total - 1)) begin
      complain($sformatf("CTU_START address %0d last flag %0d in a picture of %0d CTUs", address,
                         jv_ctu_start_last(data), total));
    end
    next_address = address + 1;
    packet = '{default: 0};
    packet.index = jv_ctu_start_index(data);
    packet.address = address;
    packet.first_cycle = cycle;
    state = IN_CTU;
    foreach (stall_rules[i]) begin
      if (stall_rules[i].kind == STALL_CTU && stall_rules[i].value == longint'(address) &&
          (stall_rules[i].index < 0 || stall_rules[i].index == packet.index)) begin
        start_stall(stall_rules[i].cycles);
      end
    end
  endfunction

  function automatic void take_record();
    jv_se_record_t record;
    int kind = int'(s_se_tuser);
    record.kind = s_se_tuser;
    record.data = s_se_tdata;
    record.last = s_se_tlast;
    record.cycle = cycle;
    record.index = record_count;
    if (keep_records) records.push_back(record);
    if (log_fd != 0) $fdisplay(log_fd, "%s %0d %032h", jv_se_type_name(kind), s_se_tlast, s_se_tdata);
    type_counts[kind]++;

    // Follow the packet framing
    case (state)
      OUTSIDE: begin
        if (kind == `JV_SE_PIC_START) begin
          if (!s_se_tlast) complain("PIC_START without tlast");
          start_picture(s_se_tdata);
        end else begin
          complain($sformatf("%s record outside a picture", jv_se_type_name(kind)));
        end
      end
      IN_PICTURE: begin
        if (kind == `JV_SE_CTU_START) begin
          start_packet(s_se_tdata);
          packet.beats = 1;
          if (s_se_tlast) begin
            end_packet(1'b1);
            state = IN_PICTURE;
          end
        end else if (kind == `JV_SE_PIC_END) begin
          if (!s_se_tlast) complain("PIC_END without tlast");
          end_picture(s_se_tdata, 1'b0);
        end else begin
          complain($sformatf("%s record outside a CTU packet", jv_se_type_name(kind)));
        end
      end
      default: begin
        if (kind >= `JV_SE_CQT && kind <= `JV_SE_CG_ZERO) begin
          packet.beats++;
          if (s_se_tlast) begin
            end_packet(1'b1);
            state = IN_PICTURE;
          end
        end else if (kind == `JV_SE_PIC_END) begin
          end_packet(1'b0);
          end_picture(s_se_tdata, 1'b1);
        end else begin
          complain($sformatf("%s record inside the CTU packet of address %0d", jv_se_type_name(kind),
                             packet.address));
          if (kind == `JV_SE_CTU_START) begin
            end_packet(1'b0);
            start_packet(s_se_tdata);
            packet.beats = 1;
          end else if (kind == `JV_SE_PIC_START) begin
            end_packet(1'b0);
            start_picture(s_se_tdata);
          end
        end
      end
    endcase

    foreach (stall_rules[i]) begin
      if (stall_rules[i].kind == STALL_RECORD && stall_rules[i].value == record_count) begin
        start_stall(stall_rules[i].cycles);
      end
    end
    record_count++;
  endfunction

  function automatic bit releasable(pending_bits_t entry);
    return entry.forced || packets_done - entry.packet >= longint'(entry.lag) ||
           pictures_ended > entry.pictures_ended || cycle - entry.end_cycle >= longint'(bits_wait_max);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      reset_state();
      tready_reg <= 1'b0;
      bits_valid_reg <= 1'b0;
    end else begin
      bit bits_busy;

      // Take a record
      if (s_se_tvalid && tready_reg) take_record();
      if (s_se_tvalid && !tready_reg) stall_cycles++;

      // Send bit counts in packet order
      bits_busy = bits_valid_reg;
      if (bits_valid_reg && m_bits_tready) begin
        void'(pending.pop_front());
        bits_sent++;
        bits_busy = 1'b0;
      end
      if (!bits_busy) begin
        if (pending.size() > 0 && releasable(pending[0]) && !rng.chance(bits_gap)) begin
          bits_valid_reg <= 1'b1;
          m_bits_tdata <= pending[0].data;
        end else begin
          bits_valid_reg <= 1'b0;
        end
      end

      // Decide tready of the next cycle
      foreach (stall_rules[i]) begin
        if (stall_rules[i].kind == STALL_CYCLE && stall_rules[i].value == cycle) start_stall(stall_rules[i].cycles);
      end
      if (stall_left > 0) begin
        tready_reg <= 1'b0;
        stall_left--;
      end else begin
        tready_reg <= !rng.chance(stall_permille);
      end
    end
  end

endmodule
