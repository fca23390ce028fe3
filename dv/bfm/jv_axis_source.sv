// Stream source model
`include "jv_defs.vh"

module jv_axis_source
  import jv_tb_pkg::*;
#(
  parameter string NAME = "axis"
) (
  input  logic                       clk,
  input  logic                       rst_n,
  output logic                       m_axis_tvalid,
  input  logic                       m_axis_tready,
  output logic [`JV_AXIS_DATA_W-1:0] m_axis_tdata,
  output logic [0:0]                 m_axis_tuser,
  output logic                       m_axis_tlast
);

  typedef struct {
    int picture;
    int line;
    int beats;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
  } line_entry_t;

  // Knobs
  int hblank_min;
  int hblank_max;
  int vblank_min;
  int vblank_max;
  int gap_permille;
  int line_period;
  int row_stall;
  bit junk;
  bit verbose;

  // Faults of the next picture: line numbers in stream order, -1 for none
  int short_line;
  int short_beats;
  int long_line;
  int long_beats;
  int early_sof_line;
  int fault_picture;
  int line_beats[int];

  // Results
  line_entry_t line_log [$];
  longint unsigned pictures_sent;
  longint unsigned lines_sent;
  longint unsigned beats_sent;
  longint unsigned stall_cycles;
  longint unsigned period_overruns;
  longint unsigned reset_drops;
  bit dropped;

  longint unsigned cycle;
  jv_rng rng;
  longint unsigned line_start;
  bit busy;
  logic valid_reg;

  assign m_axis_tvalid = valid_reg & rst_n;

  initial begin
    rng = new(NAME);
    hblank_min = jv_plusarg_int({NAME, "_hblank_min"}, 0);
    hblank_max = jv_plusarg_int({NAME, "_hblank_max"}, 8);
    vblank_min = jv_plusarg_int({NAME, "_vblank_min"}, 20);
    vblank_max = jv_plusarg_int({NAME, "_vblank_max"}, 100);
    gap_permille = jv_plusarg_int({NAME, "_gap"}, 50);
    line_period = jv_plusarg_int({NAME, "_line_period"}, 0);
    row_stall = jv_plusarg_int({NAME, "_row_stall"}, 0);
    junk = jv_plusarg_int({NAME, "_junk"}, 1) != 0;
    verbose = jv_plusarg_int({NAME, "_verbose"}, 0) != 0;
    fault_picture = jv_plusarg_int({NAME, "_fault_picture"}, -1);
    short_line = jv_plusarg_int({NAME, "_short_line"}, -1);
    short_beats = jv_plusarg_int({NAME, "_short_beats"}, 1);
    long_line = jv_plusarg_int({NAME, "_long_line"}, -1);
    long_beats = jv_plusarg_int({NAME, "_long_beats"}, 1);
    early_sof_line = jv_plusarg_int({NAME, "_early_sof_line"}, -1);
    pictures_sent = 0;
    lines_sent = 0;
    beats_sent = 0;
    stall_cycles = 0;
    period_overruns = 0;
    reset_drops = 0;
    dropped = 1'b0;
    cycle = 0;
    line_start = 0;
    busy = 1'b0;
    valid_reg = 1'b0;
    m_axis_tdata = '0;
    m_axis_tuser = '0;
    m_axis_tlast = 1'b0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (m_axis_tvalid && !m_axis_tready) stall_cycles++;
  end

  // ---------------------------------------------------------------------------------------------
  // Knob tasks
  // ---------------------------------------------------------------------------------------------

  function automatic void set_blanking(int hmin, int hmax, int vmin, int vmax);
    hblank_min = hmin;
    hblank_max = hmax;
    vblank_min = vmin;
    vblank_max = vmax;
  endfunction

  function automatic void set_gap(int permille);
    gap_permille = permille;
  endfunction

  // Start every line (luma or CbCr) period cycles after the previous one; 0 turns the cadence off
  function automatic void set_line_period(int cycles);
    line_period = cycles;
  endfunction

  // The next picture sent gets the faults; line numbers count every line in stream order from 0
  function automatic void inject_short_line(int line, int beats);
    short_line = line;
    short_beats = beats;
    fault_picture = int'(pictures_sent);
  endfunction

  // Send line with beats beats, for any number of lines of the next picture
  function automatic void inject_line_beats(int line, int beats);
    line_beats[line] = beats;
    fault_picture = int'(pictures_sent);
  endfunction

  function automatic void inject_long_line(int line, int beats);
    long_line = line;
    long_beats = beats;
    fault_picture = int'(pictures_sent);
  endfunction

  // Stop the next picture after line - 1, so the following picture starts early
  function automatic void inject_early_sof(int line);
    early_sof_line = line;
    fault_picture = int'(pictures_sent);
  endfunction

  function automatic void clear_faults();
    short_line = -1;
    long_line = -1;
    early_sof_line = -1;
    fault_picture = -1;
    line_beats.delete();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Sending
  // ---------------------------------------------------------------------------------------------

  // Stream line number of a luma or CbCr line: luma 2k and 2k + 1 are lines 3k and 3k + 1, CbCr k is 3k + 2
  function automatic int stream_lines(jv_picture picture);
    return picture.height + picture.chroma_height();
  endfunction

  function automatic bit [15:0] line_sample(jv_picture picture, int line, int position, int width);
    int group = line / 3;
    int member = line % 3;
    bit [15:0] value;
    bit [15:0] mask = picture.ten_bit ? 16'h03FF : 16'h00FF;
    if (position >= width) return junk ? 16'(rng.next()) : 16'h0;
    if (member < 2) value = picture.get(JV_PLANE_Y, position, 2 * group + member);
    else value = picture.get(position % 2 == 0 ? JV_PLANE_CB : JV_PLANE_CR, position / 2, group);
    value &= mask;
    if (junk) value |= 16'(rng.next()) & ~mask;
    return value;
  endfunction

  // Stream line number to the picture line it carries, or -1 past the end (odd heights)
  function automatic bit line_exists(jv_picture picture, int line);
    int group = line / 3;
    int member = line % 3;
    if (member < 2) return 2 * group + member < picture.height;
    return group < picture.chroma_height();
  endfunction

  // Move to the low half of the clock cycle. Outputs change only there, with blocking assignments,
  // because Verilator may reorder two non-blocking assignments to one signal made by a resumed task
  // in the same time step.
  task automatic to_drive_point();
    if (clk) @(negedge clk);
  endtask

  task automatic idle(int cycles);
    to_drive_point();
    valid_reg = 1'b0;
    repeat (cycles) begin
      @(posedge clk);
      @(negedge clk);
    end
  endtask

  // Drive one beat and wait for its transfer; returns on the falling edge after it, with valid low,
  // or with sent clear when a reset drops the beat
  task automatic drive_beat(logic [`JV_AXIS_DATA_W-1:0] data, bit first, bit last, output bit sent,
                            output longint unsigned transfer_cycle);
    to_drive_point();
    while (rng.chance(gap_permille)) begin
      valid_reg = 1'b0;
      @(posedge clk);
      @(negedge clk);
      if (!rst_n) begin
        sent = 1'b0;
        return;
      end
    end
    valid_reg = 1'b1;
    m_axis_tdata = data;
    m_axis_tuser = first;
    m_axis_tlast = last;
    do begin
      @(posedge clk);
      transfer_cycle = cycle;
      if (!rst_n) begin
        @(negedge clk);
        valid_reg = 1'b0;
        sent = 1'b0;
        return;
      end
    end while (!m_axis_tready);
    @(negedge clk);
    valid_reg = 1'b0;
    beats_sent++;
    sent = 1'b1;
  endtask

  // Send a picture with the knobs and faults in force. A reset while sending drops the rest of the
  // picture and sets dropped.
  task automatic send_picture(jv_picture picture);
    int lines = stream_lines(picture);
    int beats = (picture.width + 3) / 4;
    bit faulty;
    int number;
    while (busy) @(posedge clk);
    busy = 1'b1;
    dropped = 1'b0;
    faulty = fault_picture == int'(pictures_sent);
    number = int'(pictures_sent);
    if (verbose) $display("%s: picture %0d, %0dx%0d, %0d lines", NAME, number, picture.width, picture.height, lines);

    for (int line = 0; line < 3 * ((picture.height + 1) / 2) && !dropped; line++) begin
      int count = beats;
      line_entry_t entry;
      if (!line_exists(picture, line)) continue;
      if (faulty && line == early_sof_line) break;
      if (faulty && line == short_line) count = beats > short_beats ? beats - short_beats : 1;
      if (faulty && line == long_line) count = beats + long_beats;
      if (faulty && line_beats.exists(line)) count = line_beats[line];

      // Wait the blanking, then the line cadence
      if (line == 0) idle(rng.range(vblank_min, vblank_max));
      else idle(rng.range(hblank_min, hblank_max));
      if (line_period > 0 && line > 0) begin
        if (cycle < line_start + longint'(line_period)) idle(int'(line_start + longint'(line_period) - cycle));
        else period_overruns++;
      end
      // Hold the CbCr line that ends a CTU row, or the picture's last line
      if (row_stall > 0 && (line % 96 == 95 || line == 3 * ((picture.height + 1) / 2) - 1)) idle(row_stall);
      line_start = cycle;
      entry.picture = number;
      entry.line = line;
      entry.beats = count;

      // Send the beats of the line
      for (int beat = 0; beat < count; beat++) begin
        logic [`JV_AXIS_DATA_W-1:0] data;
        bit sent;
        longint unsigned transfer_cycle;
        for (int i = 0; i < 4; i++) begin
          int position = 4 * beat + i;
          data[16*i+:16] = line_sample(picture, line, position, picture.width);
        end
        drive_beat(data, line == 0 && beat == 0, beat == count - 1, sent, transfer_cycle);
        if (!sent) begin
          dropped = 1'b1;
          reset_drops++;
          break;
        end
        if (beat == 0) entry.first_cycle = transfer_cycle;
        entry.last_cycle = transfer_cycle;
      end
      if (!dropped) begin
        line_log.push_back(entry);
        lines_sent++;
      end
    end
    if (faulty) clear_faults();
    pictures_sent++;
    busy = 1'b0;
  endtask

  // Send frame number frame of a raw planar file
  task automatic send_file(string path, int frame, int width, int height, bit ten_bit);
    jv_picture picture = new(width, height, ten_bit);
    if (!picture.read_file(path, frame)) begin
      $error("%s: cannot load frame %0d of %s", NAME, frame, path);
      return;
    end
    send_picture(picture);
  endtask

endmodule
