// Testbench shared types and helpers
`include "jv_defs.vh"

package jv_tb_pkg;

  // AXI response codes
  localparam logic [1:0] JV_RESP_OKAY = 2'b00;
  localparam logic [1:0] JV_RESP_SLVERR = 2'b10;
  localparam logic [1:0] JV_RESP_DECERR = 2'b11;

  // Picture planes
  localparam int JV_PLANE_Y = 0;
  localparam int JV_PLANE_CB = 1;
  localparam int JV_PLANE_CR = 2;

  // Mode decision closing reserve T_close and the fill and drain a stage may add to its CTU
  localparam int JV_MD_CLOSE_CYCLES = 96;
  localparam int JV_STAGE_DRAIN = 64;

  // ---------------------------------------------------------------------------------------------
  // Random streams
  // ---------------------------------------------------------------------------------------------

  // Hash a name so that every model gets its own stream from one +seed
  function automatic int unsigned jv_hash(string text);
    int unsigned value = 32'h811c_9dc5;
    for (int i = 0; i < text.len(); i++) begin
      value = (value ^ int'(text[i])) * 32'h0100_0193;
    end
    return value;
  endfunction

  function automatic longint unsigned jv_seed_state(string name);
    int seed = 1;
    longint unsigned state;
    void'($value$plusargs("seed=%d", seed));
    state = {jv_hash(name), jv_hash({name, "#"})} ^ (64'(unsigned'(seed)) * 64'h9E37_79B9_7F4A_7C15);
    state ^= state >> 31;
    state *= 64'hBF58_476D_1CE4_E5B9;
    state ^= state >> 27;
    if (state == 0) state = 64'h1;
    return state;
  endfunction

  // One random stream (xorshift64*). The state lives in an object because Verilator's optimizer can
  // lose updates that a package function makes to a module variable through an inout argument.
  class jv_rng;
    longint unsigned state;

    function new(string name);
      state = jv_seed_state(name);
    endfunction

    function int unsigned next();
      longint unsigned product;
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      product = state * 64'h2545_F491_4F6C_DD1D;
      return product[63:32];
    endfunction

    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next() % unsigned'(high - low + 1));
    endfunction

    function bit chance(int permille);
      if (permille <= 0) return 1'b0;
      if (permille >= 1000) return 1'b1;
      return (next() % 1000) < unsigned'(permille);
    endfunction
  endclass

  // ---------------------------------------------------------------------------------------------
  // Plusargs
  // ---------------------------------------------------------------------------------------------

  function automatic int jv_plusarg_int(string name, int value);
    void'($value$plusargs({name, "=%d"}, value));
    return value;
  endfunction

  function automatic longint unsigned jv_plusarg_hex(string name, longint unsigned value);
    void'($value$plusargs({name, "=%h"}, value));
    return value;
  endfunction

  function automatic string jv_plusarg_string(string name, string value);
    void'($value$plusargs({name, "=%s"}, value));
    return value;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Frame commands
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    int width;
    int height;
    bit inter;
    bit ten_bit;
    bit ref_complete;
    bit refresh;
    bit rate_control;
    int refresh_first;
    int refresh_width;
    int qp;
    int unsigned bits;
    longint unsigned src_luma;
    longint unsigned src_chroma;
    longint unsigned ref_luma;
    longint unsigned ref_chroma;
    longint unsigned rec_luma;
    longint unsigned rec_chroma;
    longint unsigned side;
    int src_luma_stride;
    int src_chroma_stride;
    int ref_luma_stride;
    int ref_chroma_stride;
    int rec_luma_stride;
    int rec_chroma_stride;
  } jv_frame_cmd_t;

  function automatic int jv_bytes_per_sample(bit ten_bit);
    return ten_bit ? 2 : 1;
  endfunction

  // Round a line of width samples up to a 32-byte stride
  function automatic int jv_min_stride(int width, bit ten_bit);
    return ((width * jv_bytes_per_sample(ten_bit) + 31) / 32) * 32;
  endfunction

  function automatic int jv_ctu_columns(int width);
    return (width + `JV_CTU_SIZE - 1) / `JV_CTU_SIZE;
  endfunction

  function automatic int jv_ctu_rows(int height);
    return (height + `JV_CTU_SIZE - 1) / `JV_CTU_SIZE;
  endfunction

  // Bytes of one plane pair at the given strides, rounded up to 4 KB
  function automatic longint unsigned jv_picture_footprint(int height, int luma_stride, int chroma_stride);
    longint unsigned bytes;
    bytes = longint'(height) * luma_stride + longint'((height + 1) / 2) * chroma_stride;
    return (bytes + 4095) & ~64'hFFF;
  endfunction

  // Build a legal command with the five buffers placed one after another from base
  function automatic jv_frame_cmd_t jv_frame_cmd_layout(int width, int height, bit ten_bit, bit inter, int qp,
                                                        longint unsigned base);
    jv_frame_cmd_t cmd;
    longint unsigned next;
    longint unsigned plane;
    int stride;
    cmd = '{default: 0};
    cmd.width = width;
    cmd.height = height;
    cmd.ten_bit = ten_bit;
    cmd.inter = inter;
    cmd.qp = qp;
    stride = jv_min_stride(width, ten_bit);
    cmd.src_luma_stride = stride;
    cmd.src_chroma_stride = stride;
    cmd.ref_luma_stride = stride;
    cmd.ref_chroma_stride = stride;
    cmd.rec_luma_stride = stride;
    cmd.rec_chroma_stride = stride;
    plane = (longint'(height) * stride + 4095) & ~64'hFFF;
    next = base;
    cmd.src_luma = next;
    next += plane;
    cmd.src_chroma = next;
    next += plane;
    cmd.ref_luma = next;
    next += plane;
    cmd.ref_chroma = next;
    next += plane;
    cmd.rec_luma = next;
    next += plane;
    cmd.rec_chroma = next;
    next += plane;
    cmd.side = next;
    return cmd;
  endfunction

  // Register words of a frame command
  function automatic logic [31:0] jv_pic_size_word(jv_frame_cmd_t cmd);
    logic [31:0] word = '0;
    word[11:0] = cmd.width[11:0];
    word[27:16] = cmd.height[11:0];
    return word;
  endfunction

  function automatic logic [31:0] jv_pic_ctrl_word(jv_frame_cmd_t cmd);
    logic [31:0] word = '0;
    word[0] = cmd.inter;
    word[1] = cmd.ten_bit;
    word[2] = cmd.ref_complete;
    word[3] = cmd.refresh;
    word[4] = cmd.rate_control;
    word[21:16] = cmd.refresh_first[5:0];
    word[27:24] = cmd.refresh_width[3:0];
    return word;
  endfunction

  function automatic logic [31:0] jv_stride_word(int luma_stride, int chroma_stride);
    return {chroma_stride[15:0], luma_stride[15:0]};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    logic [`JV_SE_TYPE_W-1:0] kind;
    logic [`JV_SE_DATA_W-1:0] data;
    bit last;
    longint unsigned cycle;
    longint unsigned index;
  } jv_se_record_t;

  // A record that a picture test expects, with the number of its picture in the test's plan
  typedef struct {
    logic [`JV_SE_TYPE_W-1:0] kind;
    logic [`JV_SE_DATA_W-1:0] data;
    bit last;
    int picture;
  } jv_expected_record_t;

  // An inter CU and the vector that a decoder derives for it
  typedef struct {
    int x;
    int y;
    int size;
    int mvx;
    int mvy;
  } jv_decoded_cu_t;

  // What the record and done checkers of the top-level environment know of a picture, and what happened to it
  class jv_picture_track;
    int number;
    int index;
    int ctus;
    int records;
    int record_start;
    int done_start;
    bit abortable;
    bit aborted;
    int aborted_packets;
    bit done_aborted;
    int done_before_abort;
    int packets_started;
    bit in_packet;
  endclass

  function automatic string jv_se_type_name(int kind);
    case (kind)
      0: return "PIC_START";
      1: return "CTU_START";
      2: return "CQT";
      3: return "CU";
      4: return "TT";
      5: return "RESIDUAL";
      6: return "CG_LOW";
      7: return "CG_HIGH";
      8: return "CG_ZERO";
      9: return "PIC_END";
      default: return $sformatf("TYPE%0d", kind);
    endcase
  endfunction

  // PIC_START fields
  function automatic int jv_pic_start_width(logic [127:0] data);
    return int'(data[11:0]);
  endfunction

  function automatic int jv_pic_start_height(logic [127:0] data);
    return int'(data[23:12]);
  endfunction

  function automatic int jv_pic_start_index(logic [127:0] data);
    return int'(data[35:28]);
  endfunction

  function automatic logic [127:0] jv_pic_start_record(int width, int height, int index, bit ten_bit, bit inter);
    logic [127:0] data = '0;
    data[11:0] = width[11:0];
    data[23:12] = height[11:0];
    data[24] = ten_bit;
    data[25] = inter;
    data[35:28] = index[7:0];
    return data;
  endfunction

  // CTU_START fields
  function automatic int jv_ctu_start_address(logic [127:0] data);
    return int'(data[15:0]);
  endfunction

  function automatic int jv_ctu_start_column(logic [127:0] data);
    return int'(data[21:16]);
  endfunction

  function automatic int jv_ctu_start_row(logic [127:0] data);
    return int'(data[27:22]);
  endfunction

  function automatic bit jv_ctu_start_last(logic [127:0] data);
    return data[43];
  endfunction

  function automatic int jv_ctu_start_index(logic [127:0] data);
    return int'(data[51:44]);
  endfunction

  function automatic logic [127:0] jv_ctu_start_record(int address, int column, int row, bit last, int index);
    logic [127:0] data = '0;
    data[15:0] = address[15:0];
    data[21:16] = column[5:0];
    data[27:22] = row[5:0];
    data[43] = last;
    data[51:44] = index[7:0];
    return data;
  endfunction

  // PIC_END fields
  function automatic int jv_pic_end_index(logic [127:0] data);
    return int'(data[7:0]);
  endfunction

  function automatic bit jv_pic_end_abort(logic [127:0] data);
    return data[8];
  endfunction

  function automatic int jv_pic_end_packets(logic [127:0] data);
    return int'(data[24:9]);
  endfunction

  function automatic logic [127:0] jv_pic_end_record(int index, bit abort, int packets);
    logic [127:0] data = '0;
    data[7:0] = index[7:0];
    data[8] = abort;
    data[24:9] = packets[15:0];
    return data;
  endfunction

  // Bit count, done and reference-progress records
  function automatic logic [`JV_BITS_DATA_W-1:0] jv_bits_record(int unsigned count, int address, int index);
    logic [`JV_BITS_DATA_W-1:0] data = '0;
    data[`JV_BITS_COUNT] = count;
    data[`JV_BITS_ADDR] = address[15:0];
    data[`JV_BITS_PIC] = index[7:0];
    return data;
  endfunction

  function automatic logic [`JV_DONE_DATA_W-1:0] jv_done_record(int address, int column, int row, int index,
                                                                bit last, bit abort, bit error);
    logic [`JV_DONE_DATA_W-1:0] data = '0;
    data[`JV_DONE_ADDR] = address[15:0];
    data[`JV_DONE_COL] = column[5:0];
    data[`JV_DONE_ROW] = row[5:0];
    data[`JV_DONE_PIC] = index[7:0];
    data[`JV_DONE_LAST] = last;
    data[`JV_DONE_ABORT] = abort;
    data[`JV_DONE_ERROR] = error;
    return data;
  endfunction

  function automatic logic [`JV_REF_DATA_W-1:0] jv_ref_record(int index, int row, bit last);
    logic [`JV_REF_DATA_W-1:0] data = '0;
    data[`JV_REF_ROW] = row[5:0];
    data[`JV_REF_PIC] = index[7:0];
    data[`JV_REF_LAST] = last;
    return data;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Pictures
  // ---------------------------------------------------------------------------------------------

  // A 4:2:0 picture held as raw 16-bit samples. Files are planar Y, Cb, Cr frames back to back,
  // one byte a sample at 8 bits and a little-endian 16-bit word at 10 bits.
  class jv_picture;
    int width;
    int height;
    bit ten_bit;
    bit [15:0] luma[];
    bit [15:0] cb[];
    bit [15:0] cr[];

    function new(int width, int height, bit ten_bit);
      this.width = width;
      this.height = height;
      this.ten_bit = ten_bit;
      luma = new[width * height];
      cb = new[chroma_width() * chroma_height()];
      cr = new[chroma_width() * chroma_height()];
    endfunction

    function int chroma_width();
      return (width + 1) / 2;
    endfunction

    function int chroma_height();
      return (height + 1) / 2;
    endfunction

    function int plane_width(int plane);
      return plane == JV_PLANE_Y ? width : chroma_width();
    endfunction

    function int plane_height(int plane);
      return plane == JV_PLANE_Y ? height : chroma_height();
    endfunction

    function int max_value();
      return ten_bit ? 1023 : 255;
    endfunction

    function bit [15:0] get(int plane, int x, int y);
      case (plane)
        JV_PLANE_Y: return luma[y * width + x];
        JV_PLANE_CB: return cb[y * chroma_width() + x];
        default: return cr[y * chroma_width() + x];
      endcase
    endfunction

    function void set(int plane, int x, int y, bit [15:0] value);
      case (plane)
        JV_PLANE_Y: luma[y * width + x] = value;
        JV_PLANE_CB: cb[y * chroma_width() + x] = value;
        default: cr[y * chroma_width() + x] = value;
      endcase
    endfunction

    function void fill_random(jv_rng rng);
      foreach (luma[i]) luma[i] = 16'(rng.range(0, max_value()));
      foreach (cb[i]) cb[i] = 16'(rng.range(0, max_value()));
      foreach (cr[i]) cr[i] = 16'(rng.range(0, max_value()));
    endfunction

    function int frame_bytes();
      return (width * height + 2 * chroma_width() * chroma_height()) * (ten_bit ? 2 : 1);
    endfunction

    // Read frame number frame of a raw file, returning 0 when the file is missing or short
    function bit read_file(string path, int frame);
      int fd;
      int planes [3];
      fd = $fopen(path, "rb");
      if (fd == 0) begin
        $display("jv_picture: cannot open %s", path);
        return 1'b0;
      end
      if ($fseek(fd, frame * frame_bytes(), 0) != 0) begin
        $display("jv_picture: cannot seek to frame %0d of %s", frame, path);
        $fclose(fd);
        return 1'b0;
      end
      for (int plane = 0; plane < 3; plane++) begin
        for (int y = 0; y < plane_height(plane); y++) begin
          for (int x = 0; x < plane_width(plane); x++) begin
            int low;
            int high;
            low = $fgetc(fd);
            high = ten_bit ? $fgetc(fd) : 0;
            if (low < 0 || high < 0) begin
              $display("jv_picture: %s ends inside frame %0d", path, frame);
              $fclose(fd);
              return 1'b0;
            end
            set(plane, x, y, 16'(high * 256 + low));
          end
        end
      end
      $fclose(fd);
      return 1'b1;
    endfunction

    function bit write_file(string path, bit append);
      int fd;
      fd = $fopen(path, append ? "ab" : "wb");
      if (fd == 0) begin
        $display("jv_picture: cannot create %s", path);
        return 1'b0;
      end
      for (int plane = 0; plane < 3; plane++) begin
        for (int y = 0; y < plane_height(plane); y++) begin
          for (int x = 0; x < plane_width(plane); x++) begin
            bit [15:0] value = get(plane, x, y);
            $fwrite(fd, "%c", value[7:0]);
            if (ten_bit) $fwrite(fd, "%c", value[15:8]);
          end
        end
      end
      $fclose(fd);
      return 1'b1;
    endfunction

    // Count samples that differ from other over a luma region and its chroma, printing the first few
    function int compare(jv_picture other, int x0, int y0, int region_width, int region_height,
                         int report_limit, string label);
      int mismatches = 0;
      for (int plane = 0; plane < 3; plane++) begin
        int shift = plane == JV_PLANE_Y ? 0 : 1;
        for (int y = y0 >> shift; y < (y0 + region_height + shift) >> shift; y++) begin
          for (int x = x0 >> shift; x < (x0 + region_width + shift) >> shift; x++) begin
            if (get(plane, x, y) !== other.get(plane, x, y)) begin
              if (mismatches < report_limit) begin
                $display("%s: plane %0d (%0d, %0d) is %0d, expected %0d", label, plane, x, y,
                         other.get(plane, x, y), get(plane, x, y));
              end
              mismatches++;
            end
          end
        end
      end
      return mismatches;
    endfunction
  endclass

endpackage
