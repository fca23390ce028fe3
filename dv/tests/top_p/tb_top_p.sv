// Frame build end-to-end test on P pictures
`include "jv_defs.vh"

module tb_top_p;
  import jv_tb_pkg::*;

  localparam int STAGE_FILL = 64;

  // The stream build's LOAD figure is a bound, because a full CTU loads in 223 cycles of its 224
`ifdef JV_TOP_STREAM
  localparam bit STREAM_BUILD = 1'b1;
`else
  localparam bit STREAM_BUILD = 1'b0;
`endif

  localparam int POLL_CYCLES = 400;
  localparam longint unsigned PICTURE_BASE = 64'h12_0000_0000;
  localparam longint unsigned PICTURE_STEP = 64'h100_0000;
  localparam longint unsigned PLANE_STEP = 64'h10_0000;
  localparam byte unsigned FILL = 8'hA5;

  // Set when this test is the one that runs, so that its monitors stay quiet otherwise
  bit active = 1'b0;

  function automatic void fail(string text);
    env.fail(text);
  endfunction

  function automatic void expect_equal(string what, longint seen, longint expected);
    env.checks++;
    if (seen != expected) fail($sformatf("%s is %0d (%h), expected %0d (%h)", what, seen, seen, expected, expected));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Expected outputs of each picture, from the reference model
  // ---------------------------------------------------------------------------------------------

  // A coded CU of the model's CU list: position, size, kind (CU_SKIP to CU_INTRA) and vector
  typedef struct {
    int x;
    int y;
    int size;
    int kind;
    int mvx;
    int mvy;
  } model_cu_t;

  localparam int CU_SKIP = 0;
  localparam int CU_MERGE = 1;
  localparam int CU_AMVP = 2;
  localparam int CU_INTRA = 3;

  class picture_c extends jv_picture_track;
    int frame;
    bit inter;
    bit coded_p;
    int width;
    int height;
    bit ten_bit;
    bit refresh;
    int refresh_first;
    int refresh_width;
    bit rate_control;
    int picture_bits;
    longint unsigned ref_bytes;
    longint unsigned read_bytes;
    jv_frame_cmd_t cmd;
    jv_picture recon;
    byte unsigned side [$];
    longint unsigned md_passes_last;
    int stage_last [5];
    int stage_max [5];
    int beats_max;
    int model_qps [$];
    model_cu_t model_cus [$];

    // CUs, CTU QPs and syntax cycles as they arrive
    int cu_kinds [4];
    int cu_area [4];
    int cus_seen;
    int corner_cus;
    int corner_both;
    int qps [$];
    longint unsigned start_cycle;
    longint unsigned end_cycle;
    bit status_seen;

    // What happened to it
    bit forced;
    bit interrupted;
  endclass

  picture_c pictures [$];

  int width;
  int height;
  bit ten_bit;
  int slice_qp;
  int budget;
  int columns;
  int rows;
  bit check_packet_time;
  bit check_period;
  string scenario;

  // Read "name value" lines of a summary file
  function automatic void read_summary(picture_c picture, string path);
    int fd;
    string name;
    string value;
    bit seen [string];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(fd, "%s %s\n", name, value) == 2) begin
      seen[name] = 1'b1;
      if (name == "md_passes_last") picture.md_passes_last = value.atohex();
      else if (name == "beats_max") picture.beats_max = value.atoi();
      else if (name == $sformatf("ctu_qp_%0d", picture.model_qps.size())) picture.model_qps.push_back(value.atoi());
      for (int stage = 0; stage < 5; stage++) begin
        if (name == {env.stage_name(stage), "_last"}) picture.stage_last[stage] = value.atoi();
        if (name == {env.stage_name(stage), "_max"}) picture.stage_max[stage] = value.atoi();
      end
    end
    $fclose(fd);
    if (!seen.exists("md_passes_last") || !seen.exists("recon_max") || !seen.exists("load_last")) begin
      fail($sformatf("%s lacks a figure", path));
    end
    if (picture.model_qps.size() != picture.ctus) fail($sformatf("%s gives the QP of %0d CTUs", path,
                                                                 picture.model_qps.size()));
  endfunction

  function automatic void read_cus(picture_c picture, string path);
    int fd;
    model_cu_t cu;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(fd, "%d %d %d %d %d %d\n", cu.x, cu.y, cu.size, cu.kind, cu.mvx, cu.mvy) == 6) begin
      picture.model_cus.push_back(cu);
    end
    $fclose(fd);
    if (picture.model_cus.size() == 0) fail($sformatf("%s lists no CU", path));
  endfunction

  function automatic void read_side(picture_c picture, string path);
    int fd;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(fd, "%h\n", value) == 1) picture.side.push_back(byte'(value));
    $fclose(fd);
    if (picture.side.size() != 128 * picture.ctus) fail($sformatf("%s holds %0d bytes", path, picture.side.size()));
  endfunction

  // Place each picture's buffers in their own 16 MB, with strides one burst wider than the picture. A P
  // picture refers to the reconstruction of the picture before it
  function automatic jv_frame_cmd_t command_for(picture_c picture);
    jv_frame_cmd_t cmd = '{default: 0};
    int number = picture.number;
    bit inter = picture.inter;
    longint unsigned base = PICTURE_BASE + PICTURE_STEP * longint'(number);
    longint unsigned previous = PICTURE_BASE + PICTURE_STEP * longint'(number - 1);
    int stride = jv_min_stride(picture.width, picture.ten_bit) + 32;
    cmd.width = picture.width;
    cmd.height = picture.height;
    cmd.ten_bit = picture.ten_bit;
    cmd.qp = slice_qp;
    cmd.bits = picture.picture_bits;
    cmd.refresh = picture.refresh;
    cmd.refresh_first = picture.refresh_first;
    cmd.refresh_width = picture.refresh_width;
    cmd.rate_control = picture.rate_control;
    cmd.src_luma = base;
    cmd.src_chroma = base + PLANE_STEP;
    cmd.inter = inter;
    cmd.ref_luma = inter ? previous + 4 * PLANE_STEP : base + 2 * PLANE_STEP;
    cmd.ref_chroma = inter ? previous + 5 * PLANE_STEP : base + 3 * PLANE_STEP;
    cmd.rec_luma = base + 4 * PLANE_STEP;
    cmd.rec_chroma = base + 5 * PLANE_STEP;
    cmd.side = base + 6 * PLANE_STEP;
    cmd.src_luma_stride = stride;
    cmd.src_chroma_stride = stride;
    cmd.ref_luma_stride = stride;
    cmd.ref_chroma_stride = stride;
    cmd.rec_luma_stride = stride;
    cmd.rec_chroma_stride = stride;
    return cmd;
  endfunction

  function automatic void read_plan();
    int fd;
    string word;
    int count;
    fd = $fopen("plan.txt", "r");
    if (fd == 0) begin
      fail("cannot open plan.txt, which gen.py writes");
      return;
    end
    if ($fscanf(fd, "%s %d\n", word, count) != 2 || word != "pictures") fail("plan.txt starts badly");
    for (int i = 0; i < count; i++) begin
      picture_c picture = new();
      int number;
      int p_picture;
      int refresh;
      int rate_control;
      int bitdepth;
      int coded_p;
      if ($fscanf(fd, "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n", word, number, picture.frame,
                  picture.index, picture.ctus, picture.records, p_picture, coded_p, picture.ref_bytes, refresh,
                  picture.refresh_first, picture.refresh_width, rate_control, picture.picture_bits, picture.width,
                  picture.height, bitdepth) != 17 || word != "picture" || number != i) begin
        fail($sformatf("plan.txt line %0d unreadable", i + 2));
        break;
      end
      picture.number = i;
      picture.inter = p_picture != 0;
      picture.coded_p = coded_p != 0;
      picture.refresh = refresh != 0;
      picture.rate_control = rate_control != 0;
      picture.ten_bit = bitdepth == 10;
      picture.cmd = command_for(picture);
      picture.recon = new(picture.width, picture.height, picture.ten_bit);
      if (!picture.recon.read_file($sformatf("pic%0d_recon.yuv", i), 0)) fail("expected reconstruction missing");
      env.track_picture(picture);
      env.read_records(picture, $sformatf("pic%0d_records.txt", i));
      env.read_done(picture, $sformatf("pic%0d_done.hex", i));
      read_side(picture, $sformatf("pic%0d_side.hex", i));
      read_summary(picture, $sformatf("pic%0d_summary.txt", i));
      read_cus(picture, $sformatf("pic%0d_cus.txt", i));
      read_motion(picture, i);
      if (picture.ctus != jv_ctu_columns(picture.width) * jv_ctu_rows(picture.height)) begin
        fail($sformatf("picture %0d has %0d CTUs, expected %0d", i, picture.ctus,
                       jv_ctu_columns(picture.width) * jv_ctu_rows(picture.height)));
      end
      pictures.push_back(picture);
    end
    $fclose(fd);
  endfunction

  // Put the source frame in memory and fill the output buffers with a pattern that no write leaves
  function automatic void load_picture(picture_c picture);
    jv_frame_cmd_t cmd = picture.cmd;
    int bytes = jv_bytes_per_sample(picture.ten_bit);
    string path = $sformatf("pic%0d_source.yuv", picture.number);
    if (!env.mem.load_picture_file(path, 0, picture.width, picture.height, picture.ten_bit, cmd.src_luma,
                                   cmd.src_chroma, cmd.src_luma_stride, cmd.src_chroma_stride)) begin
      fail($sformatf("cannot load %s", path));
    end
    env.mem.fill(cmd.rec_luma, longint'(cmd.rec_luma_stride) * (picture.height + 1), FILL);
    env.mem.fill(cmd.rec_chroma, longint'(cmd.rec_chroma_stride) * (picture.height / 2 + 1), FILL);
    env.mem.fill(cmd.side, 128 * (picture.ctus + 1), FILL);
    env.flt.set_picture_size_for(picture.index, picture.width, picture.height);
    if (picture.width * bytes + 32 > int'(PLANE_STEP / longint'(picture.height + 1))) begin
      fail("picture too large for the buffer plan");
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Coding of each picture as the records show it: CUs of each kind, the QP of every CTU, and inter CUs whose
  // luma footprint leaves the picture at the corner of a pan run
  // ---------------------------------------------------------------------------------------------

  string corner;
  bit corner_check;
  int inter_share_min;
  int inter_share_checked;
  longint unsigned vectors_decoded;

  function automatic string kind_name(int kind);
    case (kind)
      CU_SKIP: return "skip";
      CU_MERGE: return "merge";
      CU_AMVP: return "AMVP";
      default: return "intra";
    endcase
  endfunction

  // Count an inter CU whose footprint, widened by the 8-tap filter on a fractional component, crosses an edge
  // of the run's corner, and separately one that crosses both
  function automatic void note_footprint(picture_c picture, model_cu_t cu);
    int left = cu.x + (cu.mvx >>> 2) - ((cu.mvx & 3) != 0 ? 3 : 0);
    int right = cu.x + cu.size - 1 + (cu.mvx >>> 2) + ((cu.mvx & 3) != 0 ? 4 : 0);
    int top = cu.y + (cu.mvy >>> 2) - ((cu.mvy & 3) != 0 ? 3 : 0);
    int bottom = cu.y + cu.size - 1 + (cu.mvy >>> 2) + ((cu.mvy & 3) != 0 ? 4 : 0);
    bit across;
    bit down;
    if (corner.len() != 2) return;
    across = corner[1] == "r" ? right >= picture.width : left < 0;
    down = corner[0] == "b" ? bottom >= picture.height : top < 0;
    if (across || down) picture.corner_cus++;
    if (across && down) picture.corner_both++;
  endfunction

  always @(posedge env.clk) begin
    if (active) begin
      while (env.checked_records.size() > 0) begin
        note_record(pictures[env.checked_pictures.pop_front()], env.checked_records.pop_front());
      end
    end
  end

  function automatic void note_record(picture_c picture, jv_se_record_t got);
    case (got.kind)
      `JV_SE_PIC_START: picture.start_cycle = got.cycle;
      `JV_SE_PIC_END: picture.end_cycle = got.cycle;
      `JV_SE_CTU_START: picture.qps.push_back(int'($signed(got.data[`JV_SE_CTU_QP])));
      `JV_SE_CU: begin
        int kind;
        int x = 8 * int'(got.data[`JV_SE_CU_X0]);
        int y = 8 * int'(got.data[`JV_SE_CU_Y0]);
        int size = 1 << int'(got.data[`JV_SE_CU_LOG2]);
        model_cu_t model;
        if (!picture.coded_p || got.data[`JV_SE_CU_INTRA]) kind = CU_INTRA;
        else if (got.data[`JV_SE_CU_SKIP]) kind = CU_SKIP;
        else if (got.data[`JV_SE_CU_MERGE]) kind = CU_MERGE;
        else kind = CU_AMVP;
        picture.cu_kinds[kind]++;
        picture.cu_area[kind] += size * size;

        // Take the vector of an inter CU from the model's entry of the same CU
        if (picture.cus_seen >= picture.model_cus.size()) begin
          fail($sformatf("picture %0d has more CUs than the model's %0d", picture.number, picture.model_cus.size()));
        end else begin
          model = picture.model_cus[picture.cus_seen];
          if (model.x != x || model.y != y || model.size != size || model.kind != kind) begin
            fail($sformatf("CU %0d of picture %0d is %s %0dx%0d at (%0d, %0d), the model codes %s %0dx%0d at (%0d, %0d)",
                           picture.cus_seen, picture.number, kind_name(kind), size, size, x, y,
                           kind_name(model.kind), model.size, model.size, model.x, model.y));
          end else if (kind != CU_INTRA) begin
            note_footprint(picture, model);
          end
        end

        // The vector that a decoder derives from the record and the neighbors it holds must be the model's
        if (kind != CU_INTRA) begin
          if (env.decoded_vectors.size() == 0) begin
            fail($sformatf("inter CU %0d of picture %0d was not decoded", picture.cus_seen, picture.number));
          end else begin
            jv_decoded_cu_t decoded = env.decoded_vectors.pop_front();
            vectors_decoded++;
            env.checks++;
            if (picture.cus_seen < picture.model_cus.size() &&
                (decoded.mvx != model.mvx || decoded.mvy != model.mvy)) begin
              fail($sformatf("inter CU %0d of picture %0d at (%0d, %0d) decodes to vector (%0d, %0d) from its neighbors, the model's is (%0d, %0d)",
                             picture.cus_seen, picture.number, x, y, decoded.mvx, decoded.mvy, model.mvx, model.mvy));
            end
          end
        end
        picture.cus_seen++;
      end
      default: ;
    endcase
  endfunction

  // Bits that the sink counted for the CTU packets of a picture
  function automatic longint unsigned picture_bits_counted(picture_c picture);
    longint unsigned total = 0;
    foreach (env.se.ctu_log[i]) begin
      if (env.se.ctu_log[i].index == picture.index && env.se.ctu_log[i].complete &&
          env.se.ctu_log[i].first_cycle >= picture.start_cycle && env.se.ctu_log[i].last_cycle <= picture.end_cycle) begin
        total += env.se.ctu_log[i].bits;
      end
    end
    return total;
  endfunction

  // Print the share of inter CUs in a P picture, and fail under +inter_share_min when they are not more than that
  // percentage of its CUs
  function automatic void check_inter_share(picture_c picture);
    int inter = picture.cu_kinds[CU_SKIP] + picture.cu_kinds[CU_MERGE] + picture.cu_kinds[CU_AMVP];
    int total = inter + picture.cu_kinds[CU_INTRA];
    int inter_area = picture.cu_area[CU_SKIP] + picture.cu_area[CU_MERGE] + picture.cu_area[CU_AMVP];
    int area = inter_area + picture.cu_area[CU_INTRA];
    if (total == 0 || area == 0) begin
      fail($sformatf("picture %0d has no CU to share out", picture.number));
      return;
    end
    $display("picture %0d: %0d of %0d CUs inter (%0.1f %%), %0d of %0d luma samples (%0.1f %%)", picture.number,
             inter, total, 100.0 * inter / total, inter_area, area, 100.0 * inter_area / area);
    if (inter_share_min < 0) return;
    env.checks++;
    inter_share_checked++;
    if (100 * inter <= inter_share_min * total) begin
      fail($sformatf("picture %0d codes %0d of %0d CUs as inter, not more than %0d %%", picture.number, inter, total,
                     inter_share_min));
    end
  endfunction

  // Print the CUs of each kind against the model's, the QP path and the bits of a complete picture
  function automatic void report_coding(picture_c picture);
    int model_kinds [4] = '{default: 0};
    string path = "";
    longint unsigned bits = picture_bits_counted(picture);
    string coded_as = "I";
    string budget_text = "";
    if (picture.coded_p) coded_as = "P";
    else if (picture.inter) coded_as = "P command run as I";
    if (picture.rate_control) budget_text = $sformatf(" against a budget of %0d", picture.picture_bits);
    foreach (picture.model_cus[i]) model_kinds[picture.model_cus[i].kind]++;
    env.checks++;
    $display("picture %0d (%s): CUs skip %0d, merge %0d, AMVP %0d, intra %0d (model %0d, %0d, %0d, %0d), %0d bits counted by the sink%s",
             picture.number, coded_as, picture.cu_kinds[0],
             picture.cu_kinds[1], picture.cu_kinds[2], picture.cu_kinds[3], model_kinds[0], model_kinds[1],
             model_kinds[2], model_kinds[3], bits, budget_text);
    foreach (model_kinds[kind]) begin
      if (picture.cu_kinds[kind] != model_kinds[kind]) begin
        fail($sformatf("picture %0d has %0d %s CUs, the model %0d", picture.number, picture.cu_kinds[kind],
                       kind_name(kind), model_kinds[kind]));
      end
    end
    if (picture.coded_p && picture.number > 0) begin
      string previous = pictures[picture.number - 1].coded_p ? "P" : "I";
      $display("picture %0d (P): %0d bits, picture %0d (%s): %0d bits", picture.number, bits, picture.number - 1,
               previous, picture_bits_counted(pictures[picture.number - 1]));
    end
    foreach (picture.qps[i]) path = {path, $sformatf(" %0d", picture.qps[i])};
    $display("picture %0d QP per CTU:%s", picture.number, path);
    env.checks++;
    if (picture.qps.size() != picture.model_qps.size()) begin
      fail($sformatf("picture %0d has %0d CTU_START records, the model %0d", picture.number, picture.qps.size(),
                     picture.model_qps.size()));
    end else begin
      foreach (picture.qps[i]) begin
        if (picture.qps[i] != picture.model_qps[i]) begin
          fail($sformatf("picture %0d CTU %0d takes QP %0d, the model %0d", picture.number, i, picture.qps[i],
                         picture.model_qps[i]));
        end
      end
    end
    if (picture.coded_p) check_inter_share(picture);
    if (corner_check && picture.coded_p) begin
      $display("picture %0d: %0d inter CUs read past an edge of the %s corner, %0d past both edges", picture.number,
               picture.corner_cus, corner, picture.corner_both);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Motion words at the rings against the model: the 86 integer-motion words of every CTU as REFINE commits
  // its slot, and the fractional-motion words as jv_fme writes its store, compared when jv_fme ends the CTU
  // ---------------------------------------------------------------------------------------------

  localparam int IMV_WORDS = `JV_PU_COUNT + 1;

  logic [`JV_IMV_W-1:0] expected_imv [$];
  logic [`JV_FMV_W-1:0] expected_fmv [$];
  int motion_start [$];
  longint unsigned imv_ctus_checked;
  longint unsigned fmv_ctus_checked;
  longint unsigned imv_mismatches;
  longint unsigned fmv_mismatches;
  longint unsigned vectors_seen;

  function automatic void read_motion(picture_c picture, int number);
    int fd;
    logic [63:0] word;
    int count = 0;
    motion_start.push_back(expected_fmv.size() / `JV_PU_COUNT);
    fd = $fopen($sformatf("pic%0d_imv.hex", number), "r");
    if (fd == 0) begin
      fail($sformatf("cannot open pic%0d_imv.hex", number));
      return;
    end
    while ($fscanf(fd, "%h\n", word) == 1) begin
      expected_imv.push_back(word[`JV_IMV_W-1:0]);
      count++;
    end
    $fclose(fd);
    if (count != IMV_WORDS * picture.ctus) fail($sformatf("pic%0d_imv.hex holds %0d words", number, count));
    count = 0;
    fd = $fopen($sformatf("pic%0d_fmv.hex", number), "r");
    if (fd == 0) begin
      fail($sformatf("cannot open pic%0d_fmv.hex", number));
      return;
    end
    while ($fscanf(fd, "%h\n", word) == 1) begin
      expected_fmv.push_back(word[`JV_FMV_W-1:0]);
      count++;
    end
    $fclose(fd);
    if (count != `JV_PU_COUNT * picture.ctus) fail($sformatf("pic%0d_fmv.hex holds %0d words", number, count));
  endfunction

  // The CTU of a descriptor as a position in the expected words, -1 for a picture index outside the plan
  // Pictures before a reset are left out, because the picture index starts again at 0
  int motion_first;

  function automatic picture_c picture_of(logic [`JV_DESC_W-1:0] desc);
    int index = int'(desc[`JV_DESC_PIC]);
    for (int i = motion_first; i < pictures.size(); i++) begin
      if (pictures[i].index == index) return pictures[i];
    end
    return null;
  endfunction

  function automatic int motion_ctu(logic [`JV_DESC_W-1:0] desc);
    picture_c picture = picture_of(desc);
    if (picture == null) return -1;
    return motion_start[picture.number] + int'(desc[`JV_DESC_ADDR]);
  endfunction

  function automatic string ctu_text(logic [`JV_DESC_W-1:0] desc);
    return $sformatf("picture %0d CTU %0d (%0d, %0d)", desc[`JV_DESC_PIC], desc[`JV_DESC_ADDR], desc[`JV_DESC_COL],
                     desc[`JV_DESC_ROW]);
  endfunction

  wire                                  imv_commit = env.`JV_TOP_CORE.u_ime.imv_commit;
  wire [(`JV_PU_COUNT+1)*`JV_IMV_W-1:0] imv_words = env.`JV_TOP_CORE.u_ime.imv_words;
  wire [`JV_DESC_W-1:0]                 refine_ctu = env.`JV_TOP_CORE.u_ime.u_refine.desc_reg;
  wire                                  fme_accept = env.`JV_TOP_CORE.u_fme.accept;
  wire [`JV_DESC_W-1:0]                 fme_desc = env.`JV_TOP_CORE.u_fme.in_desc;
  wire                                  fme_writing = env.`JV_TOP_CORE.u_fme.writing;
  wire [6:0]                            fme_write_pu = env.`JV_TOP_CORE.u_fme.pu_reg;
  wire [`JV_FMV_W-1:0]                  fme_write_word = env.`JV_TOP_CORE.u_fme.words_reg[`JV_FMV_W-1:0];
  wire                                  fme_done = env.`JV_TOP_CORE.fme_done;
  wire [6:0]                            fmv_count = env.`JV_TOP_CORE.fmv_count;
  wire                                  pic_start = env.`JV_TOP_CORE.pic_start;
  wire [3:0]                            win_req = env.`JV_TOP_CORE.win_req;
  wire [3:0]                            win_grant = env.`JV_TOP_CORE.win_grant;
  wire [23:0]                           win_req_row = env.`JV_TOP_CORE.win_req_row;
  wire [23:0]                           win_req_col = env.`JV_TOP_CORE.win_req_col;

  logic [`JV_FMV_W-1:0] fmv_got [`JV_PU_COUNT];
  logic [`JV_DESC_W-1:0] fme_ctu;

  always @(posedge env.clk) begin
    if (env.rst_n && active) begin
      // Integer-motion slot
      if (imv_commit) begin
        automatic int ctu = motion_ctu(refine_ctu);
        if (ctu < 0) begin
          fail($sformatf("REFINE committed words of %s, which is not in the plan", ctu_text(refine_ctu)));
        end else begin
          imv_ctus_checked++;
          for (int pu = 0; pu < IMV_WORDS; pu++) begin
            automatic logic [`JV_IMV_W-1:0] got = imv_words[pu*`JV_IMV_W+:`JV_IMV_W];
            automatic logic [`JV_IMV_W-1:0] want = expected_imv[IMV_WORDS * ctu + pu];
            if (pu < `JV_PU_COUNT && got[`JV_IMV_VALID]) begin
              check_clean(refine_ctu, pu, 4 * int'($signed(got[`JV_IMV_X])), "integer");
            end
            env.checks++;
            if (got !== want) begin
              imv_mismatches++;
              if (imv_mismatches <= 8) begin
                fail($sformatf("%s integer-motion word %0d is %h, expected %h", ctu_text(refine_ctu), pu, got, want));
              end
            end
          end
        end
      end

      // Fractional-motion store
      if (fme_accept) begin
        fme_ctu <= fme_desc;
        foreach (fmv_got[pu]) fmv_got[pu] = '0;
      end
      if (fme_writing) begin
        if (fme_write_pu >= `JV_PU_COUNT) fail($sformatf("jv_fme wrote PU %0d", fme_write_pu));
        else fmv_got[fme_write_pu] = fme_write_word;
      end
      if (fme_done) begin
        automatic int ctu = motion_ctu(fme_ctu);
        if (fmv_count != 7'd85) fail($sformatf("%s ended with fmv_count %0d", ctu_text(fme_ctu), fmv_count));
        if (ctu < 0) begin
          fail($sformatf("jv_fme ended %s, which is not in the plan", ctu_text(fme_ctu)));
        end else begin
          fmv_ctus_checked++;
          for (int pu = 0; pu < `JV_PU_COUNT; pu++) begin
            automatic logic [`JV_FMV_W-1:0] want = expected_fmv[`JV_PU_COUNT * ctu + pu];
            env.checks++;
            if (fmv_got[pu][0]) begin
              vectors_seen++;
              check_clean(fme_ctu, pu, int'($signed(fmv_got[pu][`JV_FMV_X])), "fractional");
            end
            if (fmv_got[pu] !== want) begin
              fmv_mismatches++;
              if (fmv_mismatches <= 8) begin
                fail($sformatf("%s fractional-motion word %0d is %h, expected %h", ctu_text(fme_ctu), pu,
                               fmv_got[pu], want));
              end
            end
          end
        end
      end
    end
  end


  // ---------------------------------------------------------------------------------------------
  // Clean-area limit of the CTUs left of the refresh column, on every integer and fractional vector
  // ---------------------------------------------------------------------------------------------

  longint unsigned clean_vectors;
  longint unsigned clean_near;
  longint unsigned clean_errors;

  // Position and size of a PU in its CTU: the 64x64 PU, then the 32x32, 16x16 and 8x8 PUs, each in z-order
  function automatic void pu_place(int pu, output int x, output int y, output int size);
    int k;
    if (pu == 0) begin
      k = 0;
      size = 64;
    end else if (pu < 5) begin
      k = pu - 1;
      size = 32;
    end else if (pu < 21) begin
      k = pu - 5;
      size = 16;
    end else begin
      k = pu - 21;
      size = 8;
    end
    x = 0;
    y = 0;
    for (int level = 0; level < 3; level++) begin
      x += ((k >> (2 * level)) & 1) << level;
      y += ((k >> (2 * level + 1)) & 1) << level;
    end
    x *= size;
    y *= size;
  endfunction

  // The last column that the luma 8-tap filter (4 samples right of the integer position) and the chroma 4-tap
  // filter (2 samples right) read must lie left of the columns that the in-loop filter can change from across
  // Xc. Luma deblocking reads and changes the 4 columns left of Xc and chroma deblocking 1, and SAO spreads each
  // by one more column.
  function automatic void check_clean(logic [`JV_DESC_W-1:0] desc, int pu, int mvx, string kind);
    picture_c picture = picture_of(desc);
    int column = int'(desc[`JV_DESC_COL]);
    int clean_x;
    int x;
    int y;
    int size;
    int luma_last;
    int chroma_last;
    if (picture == null || !picture.coded_p || !picture.refresh || column >= picture.refresh_first) return;
    clean_x = 64 * picture.refresh_first;
    pu_place(pu, x, y, size);
    x += 64 * column;
    luma_last = x + size - 1 + (mvx >>> 2) + ((mvx & 3) != 0 ? 4 : 0);
    chroma_last = x / 2 + size / 2 - 1 + (mvx >>> 3) + ((mvx & 7) != 0 ? 2 : 0);
    clean_vectors++;
    env.checks++;
    if (luma_last > clean_x - 5 - 1 || chroma_last > clean_x / 2 - 2 - 1) begin
      clean_errors++;
      fail($sformatf("clean %s PU %0d (%0dx%0d at x %0d) has the %s vector x %0d quarter samples, which reads luma column %0d and chroma column %0d, clean edge %0d",
                     ctu_text(desc), pu, size, size, x, kind, mvx, luma_last, chroma_last, clean_x));
    end
    if (luma_last > clean_x - 6 - 8) clean_near++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference reads on AXI ID 0 of each picture, counted from its pic_start
  // ---------------------------------------------------------------------------------------------

  int read_picture;

  // First picture after the last reset
  int read_first;

  always @(posedge env.clk) begin
    if (!env.rst_n) begin
      read_picture <= read_first - 1;
    end else if (active) begin
      if (pic_start) read_picture <= read_picture + 1;
      if (env.m_axi_arvalid && env.m_axi_arready && env.m_axi_arid == 0) begin
        if (read_picture < 0 || read_picture >= pictures.size()) begin
          fail("a reference read outside a picture");
        end else begin
          pictures[read_picture].read_bytes += 32 * (longint'(env.m_axi_arlen) + 1);
          check_reported(pictures[read_picture], env.m_axi_araddr,
                         env.m_axi_araddr + 32 * (longint'(env.m_axi_arlen) + 1) - 1);
        end
      end
    end
  end

  // Rows reported on s_ref_* per picture index. A reset or an abort drops the reports of every picture.
  bit reported [int][int];
  longint unsigned reference_reads_checked;

  always @(posedge env.clk) begin
    if (!env.rst_n) begin
      reported.delete();
    end else if (active && env.s_ref_tvalid && env.s_ref_tready) begin
      reported[int'(env.s_ref_tdata[`JV_REF_PIC])][int'(env.s_ref_tdata[`JV_REF_ROW])] = 1'b1;
    end
  end

  // A reference read must lie in CTU rows that the filter engine has reported for the reference picture
  function automatic void check_reported(picture_c picture, longint unsigned first, longint unsigned last);
    picture_c reference;
    jv_frame_cmd_t cmd = picture.cmd;
    longint unsigned addresses [2] = '{first, last};
    if (picture.number == 0 || cmd.ref_complete) return;
    reference = pictures[picture.number - 1];
    foreach (addresses[i]) begin
      int row;
      longint unsigned address = addresses[i];
      if (address >= cmd.ref_luma && address < cmd.ref_luma + longint'(cmd.ref_luma_stride) * picture.height) begin
        row = int'((address - cmd.ref_luma) / cmd.ref_luma_stride) / 64;
      end else if (address >= cmd.ref_chroma &&
                   address < cmd.ref_chroma + longint'(cmd.ref_chroma_stride) * picture.height / 2) begin
        row = int'((address - cmd.ref_chroma) / cmd.ref_chroma_stride) / 32;
      end else begin
        fail($sformatf("picture %0d reads %h on ID 0, outside its reference planes", picture.number, address));
        return;
      end
      reference_reads_checked++;
      env.checks++;
      if (!(reported.exists(reference.index) && reported[reference.index].exists(row))) begin
        fail($sformatf("picture %0d reads %h in CTU row %0d of its reference (index %0d) before that row was reported",
                       picture.number, address, row, reference.index));
      end
    end
  endfunction

  // Count write bursts in flight
  int writes_in_flight;

  always @(posedge env.clk) begin
    if (!env.rst_n) begin
      writes_in_flight <= 0;
    end else begin
      writes_in_flight <= writes_in_flight + int'(env.m_axi_awvalid && env.m_axi_awready) -
                          int'(env.m_axi_bvalid && env.m_axi_bready);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // CTU period once the pipeline is full: the gap between the done records of a picture from its sixth CTU
  // on, and the longest wait of a window port for its grant on those CTUs
  // ---------------------------------------------------------------------------------------------

  localparam int PERIOD_FIRST_CTU = 5;

  // The CTU time of 4K60 (122,400 CTUs a second) at 384 MHz
  localparam int PERIOD_LIMIT = 3137;

  longint unsigned last_done_cycle;
  longint unsigned period_worst;
  int period_ctus;
  int grant_wait [4];
  int grant_wait_worst;

  always @(posedge env.clk) begin
    if (env.rst_n && active && env.m_done_tvalid && env.m_done_tready) begin
      if (env.m_done_tdata[`JV_DONE_ADDR] >= PERIOD_FIRST_CTU) begin
        period_ctus++;
        if (env.cycle - last_done_cycle > period_worst) period_worst = env.cycle - last_done_cycle;
      end
      last_done_cycle = env.cycle;
    end
  end

  always @(posedge env.clk) begin
    for (int port = 0; port < 4; port++) begin
      if (!env.rst_n || !active || !win_req[port] || win_grant[port]) begin
        grant_wait[port] = 0;
      end else begin
        automatic int address = columns * int'(win_req_row[6*port+:6]) + int'(win_req_col[6*port+:6]);
        grant_wait[port]++;
        if (address >= PERIOD_FIRST_CTU && grant_wait[port] > grant_wait_worst) grant_wait_worst = grant_wait[port];
      end
    end
  end

  // Count reference bursts in flight
  int reference_reads;

  always @(posedge env.clk) begin
    if (!env.rst_n) begin
      reference_reads <= 0;
    end else begin
      reference_reads <= reference_reads + int'(env.m_axi_arvalid && env.m_axi_arready && env.m_axi_arid == 0) -
                         int'(env.m_axi_rvalid && env.m_axi_rready && env.m_axi_rlast && env.m_axi_rid == 0);
    end
  end

  // Report progress, which also tells where a hang stopped
  always @(posedge env.clk) begin
    if (active && env.cycle != 0 && env.cycle % 20_000 == 0) begin
      $display("[%0d] progress: %0d of %0d records, %0d of %0d done records, %0d read and %0d write bursts, %0d reads in flight",
               env.cycle, env.record_position, env.expected_records.size(), env.done_position, env.expected_done.size(),
               env.read_bursts, env.write_bursts, env.reads_outstanding);
    end
  end

  function automatic byte unsigned mem_byte(longint unsigned addr);
    return env.mem.read_byte(addr);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register helpers
  // ---------------------------------------------------------------------------------------------

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    env.apb_do(1'b0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr) fail($sformatf("read of %h answered PSLVERR", addr));
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    bit slverr;
    logic [31:0] unused;
    env.apb_do(1'b1, addr, data, 4'hF, unused, slverr);
    if (slverr) fail($sformatf("write of %h to %h answered PSLVERR", data, addr));
  endtask

  task automatic expect_reg(input string what, input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    read_reg(addr, data);
    env.checks++;
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf("%s reads %h, expected %h under mask %h", what, data, expected, mask));
    end
  endtask

  task automatic program_block();
    write_reg(`JV_REG_IRQ_ENABLE, 32'h7);
    write_reg(`JV_REG_MD_BUDGET, budget);
    write_reg(`JV_REG_CTRL, 32'h2);
  endtask

  task automatic push_picture(picture_c picture);
    jv_frame_cmd_t cmd = picture.cmd;
    logic [11:0] addresses [$];
    logic [31:0] values [$];
    logic [31:0] unused;
    bit slverr;

    // Write the frame registers, then push
    addresses = '{`JV_REG_PIC_SIZE, `JV_REG_PIC_CTRL, `JV_REG_PIC_QP, `JV_REG_PIC_BITS, `JV_REG_SRC_LUMA_LO,
                  `JV_REG_SRC_LUMA_HI, `JV_REG_SRC_CHROMA_LO, `JV_REG_SRC_CHROMA_HI, `JV_REG_REF_LUMA_LO,
                  `JV_REG_REF_LUMA_HI, `JV_REG_REF_CHROMA_LO, `JV_REG_REF_CHROMA_HI, `JV_REG_REC_LUMA_LO,
                  `JV_REG_REC_LUMA_HI, `JV_REG_REC_CHROMA_LO, `JV_REG_REC_CHROMA_HI, `JV_REG_SIDE_LO,
                  `JV_REG_SIDE_HI, `JV_REG_SRC_STRIDE, `JV_REG_REF_STRIDE, `JV_REG_REC_STRIDE};
    values = '{jv_pic_size_word(cmd), jv_pic_ctrl_word(cmd), {25'b0, cmd.qp[6:0]}, cmd.bits, cmd.src_luma[31:0],
               {24'b0, cmd.src_luma[39:32]}, cmd.src_chroma[31:0], {24'b0, cmd.src_chroma[39:32]},
               cmd.ref_luma[31:0], {24'b0, cmd.ref_luma[39:32]}, cmd.ref_chroma[31:0],
               {24'b0, cmd.ref_chroma[39:32]}, cmd.rec_luma[31:0], {24'b0, cmd.rec_luma[39:32]},
               cmd.rec_chroma[31:0], {24'b0, cmd.rec_chroma[39:32]}, cmd.side[31:0], {24'b0, cmd.side[39:32]},
               jv_stride_word(cmd.src_luma_stride, cmd.src_chroma_stride),
               jv_stride_word(cmd.ref_luma_stride, cmd.ref_chroma_stride),
               jv_stride_word(cmd.rec_luma_stride, cmd.rec_chroma_stride)};
    foreach (addresses[i]) write_reg(addresses[i], values[i]);
    env.apb_do(1'b1, `JV_REG_CMD, 32'h1, 4'hF, unused, slverr);
    env.checks++;
    if (slverr) fail($sformatf("push of picture %0d answered PSLVERR", picture.number));
    else $display("[%0d] picture %0d pushed (frame %0d, index %0d)", env.cycle, picture.number, picture.frame,
                  picture.index);
  endtask

  // Count picture starts since the last reset
  int pic_starts;

  always @(posedge env.clk) begin
    if (!env.rst_n) pic_starts <= 0;
    else if (active && pic_start) pic_starts <= pic_starts + 1;
  end

  // STATUS.FORCED_INTRA must say whether the last started picture was commanded P and carried out as I
  task automatic check_forced_flag();
    logic [31:0] value;
    picture_c started = null;
    if (pic_starts == 0) return;
    read_reg(`JV_REG_STATUS, value);
    for (int i = motion_first; i < pictures.size() && started == null; i++) begin
      if (pictures[i].index == int'(value[15:8])) started = pictures[i];
    end
    env.checks++;
    if (started == null) begin
      fail($sformatf("STATUS names picture index %0d, which is not in the plan", value[15:8]));
    end else begin
      started.status_seen = 1'b1;
      if (value[3] != (started.inter && !started.coded_p)) begin
        fail($sformatf("STATUS.FORCED_INTRA is %0d while picture %0d (index %0d) runs, commanded %s and coded %s",
                       value[3], started.number, started.index, started.inter ? "P" : "I",
                       started.coded_p ? "P" : "I"));
      end
    end
  endtask

  // Wait until the picture's records, done records and completion count are all in
  task automatic wait_picture(picture_c picture, int pictures_done);
    logic [31:0] count;
    env.section = $sformatf("picture %0d", picture.number);
    forever begin
      repeat (POLL_CYCLES) @(posedge env.clk);
      check_forced_flag();
      if (env.record_position >= env.picture_end(picture.number) && env.done_position >= picture.done_start + picture.ctus) begin
        read_reg(`JV_REG_PIC_DONE_COUNT, count);
        if (count >= pictures_done) break;
      end
    end
    $display("[%0d] picture %0d complete: %0d records, %0d done records", env.cycle, picture.number, picture.records,
             picture.ctus);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------------------------

  // Busy cycles against the schedule table: LOAD, SEARCH and REFINE exact plus fill and drain, DECIDE as a bound.
  // RECON is held to the 3,000-env.cycle bound only, because its schedule is the intra test's subject
  task automatic check_stages(int worst [5], int last [5], bit exact_max);
    logic [31:0] value;
    string line = "stage busy cycles (last/max):";
    for (int stage = 0; stage < 5; stage++) begin
      int seen_last;
      int seen_max;
      read_reg(`JV_REG_STAGE_LAST0 + 12'(4 * stage), value);
      seen_last = int'(value[15:0]);
      read_reg(`JV_REG_STAGE_MAX0 + 12'(4 * stage), value);
      seen_max = int'(value[15:0]);
      line = {line, $sformatf(" %s %0d/%0d", env.stage_name(stage), seen_last, seen_max)};
      env.checks += 2;
      if (seen_max > `JV_STAGE_BOUND) fail($sformatf("STAGE_MAX%0d is %0d, above %0d", stage, seen_max,
                                                     `JV_STAGE_BOUND));
      if (stage == `JV_STAGE_RECON) begin
        if (seen_last == 0 || seen_max == 0) fail("RECON reported no busy cycles");
      end else if (stage == `JV_STAGE_DECIDE || (STREAM_BUILD && stage == `JV_STAGE_LOAD)) begin
        if (seen_last > last[stage] + STAGE_FILL || seen_last == 0) begin
          fail($sformatf("STAGE_LAST%0d (%s) %0d outside 1..%0d", stage, env.stage_name(stage), seen_last,
                         last[stage] + STAGE_FILL));
        end
        if (seen_max > worst[stage] + STAGE_FILL || seen_max == 0) begin
          fail($sformatf("STAGE_MAX%0d (%s) %0d outside 1..%0d", stage, env.stage_name(stage), seen_max,
                         worst[stage] + STAGE_FILL));
        end
      end else begin
        if (seen_last < last[stage] || seen_last > last[stage] + STAGE_FILL) begin
          fail($sformatf("STAGE_LAST%0d (%s) is %0d, the schedule gives %0d plus at most %0d", stage, env.stage_name(stage),
                         seen_last, last[stage], STAGE_FILL));
        end
        if (exact_max && (seen_max < worst[stage] || seen_max > worst[stage] + STAGE_FILL)) begin
          fail($sformatf("STAGE_MAX%0d (%s) is %0d, the schedule gives %0d plus at most %0d", stage, env.stage_name(stage),
                         seen_max, worst[stage], STAGE_FILL));
        end
      end
    end
    $display("%s", line);
  endtask

  task automatic check_completion(picture_c last, int pictures_done, logic [4:0] err_cause);
    logic [31:0] value;
    int worst [5];
    env.section = "registers";
    foreach (worst[stage]) worst[stage] = 0;
    foreach (pictures[i]) begin
      if (!pictures[i].aborted && !pictures[i].interrupted && i >= read_first) begin
        for (int stage = 0; stage < 5; stage++) begin
          if (pictures[i].stage_max[stage] > worst[stage]) worst[stage] = pictures[i].stage_max[stage];
        end
      end
    end
    check_stages(worst, last.stage_last, scenario != "abort");
    read_reg(`JV_REG_MD_PASSES, value);
    $display("MD_PASSES %h: pass 1 %0d, pass 2 %0d, pass 3 %0d (model %h)", value, value[9:0], value[19:10],
             value[29:20], last.md_passes_last);
    expect_equal("MD_PASSES", value, last.md_passes_last);
    expect_reg("PIC_DONE_COUNT", `JV_REG_PIC_DONE_COUNT, pictures_done);
    expect_reg("STATUS (idle, reference valid, queue empty, last index)", `JV_REG_STATUS,
               {16'h0, 8'(last.index), 4'h0, last.forced, 3'h4}, 32'hFF7F);
    expect_reg("ERR_CAUSE", `JV_REG_ERR_CAUSE, {27'h0, err_cause});
    read_reg(`JV_REG_IRQ_STATUS, value);
    env.checks++;
    if (!value[`JV_IRQ_FRAME_DONE]) fail("IRQ_STATUS.FRAME_DONE not set");
    if (value[`JV_IRQ_ERROR] != (err_cause != 0)) fail($sformatf("IRQ_STATUS.ERROR is %0d", value[`JV_IRQ_ERROR]));
    if (!env.irq) fail("irq low with FRAME_DONE enabled and set");
    read_reg(`JV_REG_CTU_DONE_COUNT, value);
    $display("CTU_DONE_COUNT %0d after the last picture (%0d CTUs)", value, last.ctus);
  endtask

  task automatic check_picture(picture_c picture);
    env.section = $sformatf("picture %0d outputs", picture.number);
    env.check_recon(picture.cmd, picture.recon, picture.number, picture.width, picture.height, picture.ten_bit, FILL,
                    0, picture.ctus - 1);
    env.check_side(picture.cmd.side, picture.side, picture.number, picture.ctus, FILL, 0, picture.ctus - 1);
    env.report_packets(picture.index, picture.number, picture.beats_max, check_packet_time);
    report_coding(picture);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------------------------

  task automatic run_normal();
    run_normal_with(5'h0);
  endtask

  task automatic run_normal_with(logic [4:0] err_cause);
    program_block();
    foreach (pictures[i]) begin
      if (i >= `JV_QUEUE_DEPTH) wait_picture(pictures[i - `JV_QUEUE_DEPTH], i - `JV_QUEUE_DEPTH + 1);
      push_picture(pictures[i]);
    end
    foreach (pictures[i]) wait_picture(pictures[i], i + 1);
    foreach (pictures[i]) check_picture(pictures[i]);
    check_completion(pictures[pictures.size() - 1], pictures.size(), err_cause);
  endtask

  task automatic wait_abort_done();
    logic [31:0] value;
    longint unsigned start = env.cycle;
    forever begin
      read_reg(`JV_REG_IRQ_STATUS, value);
      if (value[`JV_IRQ_ABORT_DONE]) break;
      if (env.cycle - start > 200_000) begin
        fail("ABORT_DONE not raised within 200000 cycles");
        break;
      end
      repeat (16) @(posedge env.clk);
    end
  endtask

  // Bit counts on s_bits_* per picture index
  int counts_sent [int];

  always @(posedge env.clk) begin
    if (!env.rst_n) begin
      counts_sent.delete();
    end else if (active && env.s_bits_tvalid && env.s_bits_tready) begin
      automatic int index = int'(env.s_bits_tdata[`JV_BITS_PIC]);
      counts_sent[index] = counts_sent.exists(index) ? counts_sent[index] + 1 : 1;
    end
  end

  // CTU packets of a picture index that the sink has taken whole and not yet counted
  function automatic int counts_lagging(int index);
    int complete = 0;
    foreach (env.se.ctu_log[i]) begin
      if (env.se.ctu_log[i].index == index && env.se.ctu_log[i].complete) complete++;
    end
    return complete - (counts_sent.exists(index) ? counts_sent[index] : 0);
  endfunction

  // Abort a P picture once a CTU is done while reference reads, write bursts and bit counts of finished CTUs
  // are all outstanding, then run a P command that the invalid reference turns into an I picture
  task automatic run_abort();
    picture_c first = pictures[0];
    picture_c second = pictures[1];
    picture_c third = pictures[2];
    int lagging;
    int counted;
    int late;
    second.abortable = 1'b1;
    third.forced = 1'b1;
    program_block();
    push_picture(first);
    push_picture(second);
    wait_picture(first, 1);
    while (env.done_position < second.done_start + 1) @(posedge env.clk);
    while ((reference_reads == 0 || writes_in_flight == 0 || counts_lagging(second.index) == 0) &&
           env.done_position < second.done_start + second.ctus - 1) begin
      @(posedge env.clk);
    end
    env.section = "abort";
    lagging = counts_lagging(second.index);
    counted = counts_sent.exists(second.index) ? counts_sent[second.index] : 0;
    $display("[%0d] abort with %0d reference reads and %0d write bursts in flight, %0d bit counts outstanding, %0d done records and %0d records in",
             env.cycle, reference_reads, writes_in_flight, lagging, env.done_position - second.done_start,
             env.record_position - second.record_start);
    env.checks += 3;
    if (reference_reads == 0) fail("no reference read in flight at the abort, the picture is too small");
    if (writes_in_flight == 0) fail("no write burst in flight at the abort, the picture is too small");
    if (lagging == 0) fail("no bit count of a finished CTU outstanding at the abort");
    write_reg(`JV_REG_CTRL, 32'h1);
    wait_abort_done();
    repeat (4) @(posedge env.clk);
    env.checks += 2;
    if (!second.aborted) fail("no PIC_END with the abort flag before ABORT_DONE");
    if (!second.done_aborted) fail("no abort done record before ABORT_DONE");
    expect_reg("STATUS after the abort", `JV_REG_STATUS, 32'h0, 32'h77);
    write_reg(`JV_REG_IRQ_STATUS, 32'h4);
    $display("[%0d] abort done: %0d CTU packets and %0d done records of picture 1 were sent", env.cycle,
             second.aborted_packets, second.done_before_abort);
    check_picture(first);
    if (second.done_before_abort > 0) begin
      env.check_recon(second.cmd, second.recon, second.number, second.width, second.height, second.ten_bit, FILL,
                      0, second.done_before_abort - 1);
      env.check_side(second.cmd.side, second.side, second.number, second.ctus, FILL, 0, second.done_before_abort - 1);
    end

    // The next P command runs as an I picture and matches the model, while the late counts are dropped without
    // an error. With rate control on, a late count booked against it would also move its QPs.
    push_picture(third);
    wait_picture(third, 2);
    late = (counts_sent.exists(second.index) ? counts_sent[second.index] : 0) - counted;
    $display("[%0d] %0d bit counts of aborted picture %0d arrived after the abort", env.cycle, late, second.index);
    env.checks++;
    if (late == 0) fail("no bit count of the aborted picture came after the abort");
    check_picture(third);
    check_completion(third, 2, 5'h0);
  endtask

  // Reset once a CTU of the P picture is done while reference reads and write bursts are in flight. The picture
  // index starts again at 0 and no reference is valid, so the next P command runs as an I picture.
  task automatic run_reset();
    picture_c first = pictures[0];
    picture_c second = pictures[1];
    picture_c third = pictures[2];
    third.forced = 1'b1;
    program_block();
    push_picture(first);
    push_picture(second);
    wait_picture(first, 1);
    while (env.done_position < second.done_start + 1) @(posedge env.clk);
    while ((reference_reads == 0 || writes_in_flight == 0) && env.done_position < second.done_start + second.ctus - 1) begin
      @(posedge env.clk);
    end
    env.section = "reset";
    $display("[%0d] reset with %0d reference reads and %0d write bursts in flight, %0d done records and %0d records in",
             env.cycle, reference_reads, writes_in_flight, env.done_position - second.done_start,
             env.record_position - second.record_start);
    env.checks += 2;
    if (reference_reads == 0) fail("no reference read in flight at the reset, the picture is too small");
    if (writes_in_flight == 0) fail("no write burst in flight at the reset, the picture is too small");
    env.drain_checkers();
    second.interrupted = 1'b1;
    motion_first = third.number;
    read_first = third.number;

    // Resume the checkers at the next picture, then access APB in the first cycle after reset
    env.reset_and_resume(third);
    expect_reg("ID in the first cycle after reset", `JV_REG_ID, `JV_ID_VALUE);
    expect_reg("STATUS after reset", `JV_REG_STATUS, 32'h0);
    expect_reg("PIC_DONE_COUNT after reset", `JV_REG_PIC_DONE_COUNT, 32'h0);
    check_picture(first);

    // The P command after the reset matches the model as an I picture with index 0
    program_block();
    push_picture(third);
    wait_picture(third, 1);
    check_picture(third);
    check_completion(third, 1, 5'h0);
  endtask

  // Answer reference reads of the P picture in luma line 8 of CTU column 1 with SLVERR and the side-data write of
  // its CTU 1 with DECERR. The data is used as returned, so every output still matches the model.
  task automatic run_axi_error();
    picture_c second = pictures[1];
    int bytes = jv_bytes_per_sample(second.ten_bit);
    longint unsigned read_low;
    longint unsigned read_high;
    longint unsigned write_low;
    logic [31:0] low_word;
    logic [31:0] high_word;
    longint unsigned error_address;
    logic [`JV_DONE_DATA_W-1:0] flagged;
    if (second.ctus < 2 || !second.coded_p) begin
      fail("the error scenario needs a P picture of at least two CTUs");
      return;
    end
    read_low = second.cmd.ref_luma + 8 * second.cmd.ref_luma_stride + 64 * bytes;
    read_high = read_low + 64 * bytes - 1;
    write_low = second.cmd.side + 128;
    env.mem.add_error_range(read_low, read_high, JV_RESP_SLVERR, 1'b1, 1'b0);
    env.mem.add_error_range(write_low, write_low + 127, JV_RESP_DECERR, 1'b0, 1'b1);
    flagged = env.expected_done[second.done_start + 1];
    flagged[`JV_DONE_ERROR] = 1'b1;
    env.expected_done[second.done_start + 1] = flagged;
    $display("errors: reads of %h..%h answer SLVERR, writes of %h..%h DECERR", read_low, read_high, write_low,
             write_low + 127);
    run_normal_with(5'b00011);

    // The reference read comes first, so ERR_ADDR holds the address of a burst that covers it
    read_reg(`JV_REG_ERR_ADDR_LO, low_word);
    read_reg(`JV_REG_ERR_ADDR_HI, high_word);
    error_address = {high_word[7:0], low_word};
    env.checks += 2;
    if (error_address > read_high || error_address + 16 * 32 <= read_low) begin
      fail($sformatf("ERR_ADDR %h is no burst over the read error at %h..%h", error_address, read_low, read_high));
    end
    if (env.mem.rd_error_bursts[0] == 0 || env.mem.wr_error_bursts[3] == 0) begin
      fail($sformatf("%0d reference reads and %0d side-data writes were answered with an error, expected some of each",
                     env.mem.rd_error_bursts[0], env.mem.wr_error_bursts[3]));
    end
    $display("ERR_ADDR %h, %0d reference read bursts and %0d side-data write bursts answered with an error",
             error_address, env.mem.rd_error_bursts[0], env.mem.wr_error_bursts[3]);
  endtask

  // Report every row of the P picture being encoded ahead of the reference rows, which the filter engine holds
  // back, so that the reference reads must wait for the reference's own reports
  task automatic report_current_first();
    picture_c second = pictures[1];
    int rows_of = jv_ctu_rows(second.height);
    int reference_rows = 0;
    while (pic_starts < 2) @(posedge env.clk);
    env.section = "reports";
    for (int row = 0; row < rows_of; row++) begin
      if (reported.exists(pictures[0].index) && reported[pictures[0].index].exists(row)) reference_rows++;
    end
    for (int row = rows_of - 1; row >= 0; row--) env.flt.inject_report_first(second.index, row, row == rows_of - 1);
    $display("[%0d] picture %0d started with %0d of %0d reference rows reported, its own %0d rows reported first",
             env.cycle, second.number, reference_rows, rows_of, rows_of);
    env.checks++;
    if (reference_rows == rows_of) fail("every reference row was reported before the P picture started");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Request mix of the prediction service under +mix_report: the score and sample requests of every DECIDE CTU
  // of a P picture, its time counter at the commit and its busy count, against the model's mix and the bound
  // t_end + T_close + 64 of the encoding specification
  // ---------------------------------------------------------------------------------------------

  // The model's mix of one CTU, from pic<n>_mix.txt
  typedef struct {
    int address;
    int cus;
    int merges;
    int rank1;
    int samples;
    int t_end;
    int decide;
  } mix_ctu_t;

  // What the service saw of one DECIDE CTU, in the order DECIDE accepted them
  class decide_ctu_c;
    int picture;
    int address;
    int scores;
    int samples;
    int t_end = -1;
    int busy = -1;
    longint unsigned accepted;
    int last_score = -1;
    int last_sample = -1;
    int committed = -1;
  endclass

  bit mix_report;
  int mix_scores_min;
  int mix_samples_min;
  mix_ctu_t mix_model [int][$];
  decide_ctu_c decide_log [$];
  int decide_committed;
  int decide_reported;

  wire                          decide_accept = env.`JV_TOP_CORE.decide_accept;
  wire [`JV_DESC_W-1:0]         decide_desc = env.`JV_TOP_CORE.u_md.in_desc;
  wire                          decide_stat_valid = env.`JV_TOP_CORE.decide_stat_valid;
  wire [`JV_CYCLE_COUNT_W-1:0]  decide_stat_cycles = env.`JV_TOP_CORE.decide_stat_cycles;
  wire                          md_commit = env.`JV_TOP_CORE.u_md.commit;
  wire [12:0]                   md_time_count = env.`JV_TOP_CORE.u_md.time_count;
  wire                          service_take = env.`JV_TOP_CORE.pred_req_valid && env.`JV_TOP_CORE.pred_req_ready;
  wire                          service_score = env.`JV_TOP_CORE.pred_req_score;

  function automatic void read_mix(int number);
    int fd;
    mix_ctu_t ctu;
    fd = $fopen($sformatf("pic%0d_mix.txt", number), "r");
    if (fd == 0) begin
      fail($sformatf("cannot open pic%0d_mix.txt", number));
      return;
    end
    mix_model[number] = {};
    while ($fscanf(fd, "%d %d %d %d %d %d %d\n", ctu.address, ctu.cus, ctu.merges, ctu.rank1, ctu.samples, ctu.t_end,
                   ctu.decide) == 7) begin
      mix_model[number].push_back(ctu);
    end
    $fclose(fd);
    if (mix_model[number].size() != pictures[number].ctus) begin
      fail($sformatf("pic%0d_mix.txt gives %0d CTUs, the picture has %0d", number, mix_model[number].size(),
                     pictures[number].ctus));
    end
  endfunction

  // Requests of a CTU arrive between its accept and its commit, and the next CTU is accepted only once the
  // service is idle, so every request belongs to the CTU accepted last
  always @(posedge env.clk) begin
    if (!env.rst_n) begin
      decide_log.delete();
      decide_committed = 0;
      decide_reported = 0;
    end else if (active && mix_report) begin
      if (service_take) begin
        if (decide_log.size() == 0) begin
          fail("service request before DECIDE accepted a CTU");
        end else if (service_score) begin
          decide_log[$].scores++;
          decide_log[$].last_score = int'(env.cycle - decide_log[$].accepted);
        end else begin
          decide_log[$].samples++;
          decide_log[$].last_sample = int'(env.cycle - decide_log[$].accepted);
        end
      end
      if (decide_accept) begin
        automatic decide_ctu_c ctu = new();
        automatic picture_c picture = picture_of(decide_desc);
        ctu.picture = picture == null ? -1 : picture.number;
        ctu.address = int'(decide_desc[`JV_DESC_ADDR]);
        ctu.accepted = env.cycle;
        decide_log.push_back(ctu);
      end
      if (md_commit && decide_committed < decide_log.size()) begin
        decide_log[decide_committed].t_end = int'(md_time_count);
        decide_log[decide_committed].committed = int'(env.cycle - decide_log[decide_committed].accepted);
        decide_committed++;
      end
      if (decide_stat_valid && decide_reported < decide_log.size()) begin
        decide_log[decide_reported].busy = int'(decide_stat_cycles);
        decide_reported++;
      end
    end
  end

  // Print every CTU of each P picture against the bound and compare its requests with the model's mix. A full
  // CTU must reach the run's minimum of score and sample requests, or the content did not make the mix
  function automatic void report_mix();
    int worst_margin = 1 << 30;
    int full_ctus = 0;
    foreach (pictures[number]) begin
      int ctus_seen = 0;
      if (!pictures[number].coded_p || !mix_model.exists(number)) continue;
      foreach (decide_log[i]) begin
        decide_ctu_c ctu = decide_log[i];
        mix_ctu_t model;
        int bound;
        if (ctu.picture != number) continue;
        ctus_seen++;
        if (ctu.address >= mix_model[number].size()) begin
          fail($sformatf("picture %0d CTU %0d is not in the model's mix", number, ctu.address));
          continue;
        end
        model = mix_model[number][ctu.address];
        bound = ctu.t_end + JV_MD_CLOSE_CYCLES + JV_STAGE_DRAIN;
        $display("picture %0d CTU %0d: DECIDE %0d busy cycles, bound %0d (t_end %0d + %0d + %0d, model t_end %0d), margin %0d; %0d score requests (model %0d merge candidates), %0d sample requests (model %0d), %0d of %0d CUs with an inter rank 1 candidate; last score request %0d, last sample request %0d and commit %0d cycles after the accept",
                 number, ctu.address, ctu.busy, bound, ctu.t_end, JV_MD_CLOSE_CYCLES, JV_STAGE_DRAIN, model.t_end,
                 bound - ctu.busy, ctu.scores, model.merges, ctu.samples, model.samples, model.rank1, model.cus,
                 ctu.last_score, ctu.last_sample, ctu.committed);
        env.checks += 5;
        if (ctu.busy < 0 || ctu.t_end < 0) begin
          fail($sformatf("picture %0d CTU %0d has no commit or no busy count", number, ctu.address));
          continue;
        end
        if (ctu.t_end != model.t_end) begin
          fail($sformatf("picture %0d CTU %0d commits at t = %0d, the model ends at %0d", number, ctu.address,
                         ctu.t_end, model.t_end));
        end
        if (ctu.busy > bound || ctu.busy > `JV_STAGE_BOUND) begin
          fail($sformatf("picture %0d CTU %0d: DECIDE took %0d busy cycles, above t_end + T_close + 64 = %0d or %0d",
                         number, ctu.address, ctu.busy, bound, `JV_STAGE_BOUND));
        end
        if (ctu.scores != model.merges) begin
          fail($sformatf("picture %0d CTU %0d sent %0d score requests for the model's %0d merge candidates", number,
                         ctu.address, ctu.scores, model.merges));
        end
        if (ctu.samples != model.samples) begin
          fail($sformatf("picture %0d CTU %0d sent %0d sample requests, the model evaluates %0d inter candidates",
                         number, ctu.address, ctu.samples, model.samples));
        end
        if (model.cus == `JV_PU_COUNT) begin
          full_ctus++;
          if (bound - ctu.busy < worst_margin) worst_margin = bound - ctu.busy;
          if (ctu.scores < mix_scores_min || ctu.samples < mix_samples_min) begin
            fail($sformatf("picture %0d CTU %0d sent %0d score and %0d sample requests, under the mix of %0d and %0d",
                           number, ctu.address, ctu.scores, ctu.samples, mix_scores_min, mix_samples_min));
          end
        end
      end
      env.checks++;
      if (ctus_seen != pictures[number].ctus) begin
        fail($sformatf("DECIDE reported %0d CTUs of picture %0d, it has %0d", ctus_seen, number,
                       pictures[number].ctus));
      end
    end
    env.checks++;
    if (full_ctus == 0) fail("no full CTU of a P picture was measured for the request mix");
    else $display("request mix: %0d full CTUs of P pictures, smallest margin to t_end + T_close + 64 %0d cycles",
                  full_ctus, worst_margin);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------

  task automatic main();
    longint unsigned limit;
    active = 1'b1;
    env.picture_checks_on = 1'b1;
    env.keep_checked = 1'b1;
    width = jv_plusarg_int("width", 128);
    height = jv_plusarg_int("height", 64);
    ten_bit = jv_plusarg_int("bitdepth", 8) == 10;
    slice_qp = jv_plusarg_int("qp", 22);
    budget = jv_plusarg_int("budget", 2900);
    check_packet_time = jv_plusarg_int("check_packet_time", 0) != 0;
    check_period = jv_plusarg_int("check_period", 0) != 0;
    scenario = jv_plusarg_string("scenario", "normal");
    corner = jv_plusarg_string("corner", "");
    corner_check = jv_plusarg_int("corner_check", 0) != 0;
    inter_share_min = jv_plusarg_int("inter_share_min", -1);
    inter_share_checked = 0;
    mix_report = jv_plusarg_int("mix_report", 0) != 0;
    mix_scores_min = jv_plusarg_int("mix_scores_min", 0);
    mix_samples_min = jv_plusarg_int("mix_samples_min", 0);
    vectors_decoded = 0;
    period_worst = 0;
    period_ctus = 0;
    grant_wait_worst = 0;
    last_done_cycle = 0;
    imv_ctus_checked = 0;
    fmv_ctus_checked = 0;
    imv_mismatches = 0;
    fmv_mismatches = 0;
    vectors_seen = 0;
    motion_first = 0;
    read_first = 0;
    clean_vectors = 0;
    clean_near = 0;
    clean_errors = 0;
    reference_reads_checked = 0;
    columns = jv_ctu_columns(width);
    rows = jv_ctu_rows(height);
    read_plan();
    if (mix_report) begin
      if (scenario != "normal") fail("+mix_report needs the normal scenario");
      foreach (pictures[i]) if (pictures[i].coded_p) read_mix(i);
    end
    env.check_recon_invariants(width, height);
    foreach (pictures[i]) begin
      env.expect_recon(pictures[i].recon, pictures[i].coded_p && pictures[i].refresh, pictures[i].coded_p);
    end

    // Size the cycle limit: ten stage times per CTU and pipeline depth, plus any sink stall
    limit = 100_000 + longint'(jv_plusarg_int("se_stall_len", 10000));
    foreach (pictures[i]) limit += longint'(pictures[i].ctus + 6) * 30_000;
    $display("tb_top_p: scenario %s, %0dx%0d, %0d bits, QP %0d, %0d pictures, budget %0d, cycle limit %0d",
             scenario, width, height, ten_bit ? 10 : 8, slice_qp, pictures.size(), budget, limit);
    if (corner_check && corner.len() != 2) fail("a corner check needs +corner=");
    env.watchdog.set_limit(limit);
    env.power_up();

    foreach (pictures[i]) load_picture(pictures[i]);

    // Hold the sink for a programmed stall inside the first P picture
    if (jv_plusarg_int("stall_p_ctu", -1) >= 0 && pictures.size() > 1) begin
      env.se.add_stall_at_ctu(pictures[1].index, jv_plusarg_int("stall_p_ctu", -1),
                              jv_plusarg_int("stall_p_len", 10000));
    end
    if (env.failures == 0) begin
      case (scenario)
        "normal", "geometry": run_normal();
        "abort": run_abort();
        "reset": run_reset();
        "axi_error": run_axi_error();
        "ref_first": begin
          fork
            report_current_first();
          join_none
          run_normal();
        end
        default: fail($sformatf("unknown scenario %s", scenario));
      endcase
    end

    repeat (10) @(posedge env.clk);
    env.section = "end";
    if (env.record_position != env.expected_records.size()) begin
      fail($sformatf("%0d of %0d expected records arrived", env.record_position, env.expected_records.size()));
    end
    env.mem.print_counts();
    begin
      string line = "busy cycles per CTU, worst of every report:";
      for (int stage = 0; stage < 5; stage++) begin
        line = {line, $sformatf(" %s %0d (%0d CTUs)", env.stage_name(stage), env.stage_worst[stage],
                                env.stage_reports[stage])};
        if (env.stage_reports[stage] == 0) begin
          fail($sformatf("no busy count of %s was reported", env.stage_name(stage)));
        end
      end
      $display("%s", line);
    end
    $display("motion words: %0d CTUs of integer words (%0d differing words), %0d CTUs of fractional words (%0d differing), %0d fractional vectors",
             imv_ctus_checked, imv_mismatches, fmv_ctus_checked, fmv_mismatches, vectors_seen);
    begin
      int ctus;
      ctus = 0;
      foreach (pictures[i]) ctus += pictures[i].ctus;
      if ((scenario == "normal" || scenario == "geometry" || scenario == "axi_error" || scenario == "ref_first") &&
          (imv_ctus_checked != ctus || fmv_ctus_checked != ctus)) begin
        fail($sformatf("motion words of %0d and %0d CTUs compared, the plan has %0d", imv_ctus_checked,
                       fmv_ctus_checked, ctus));
      end
    end

    $display("motion neighbors: %0d inter CUs decoded from %0d available neighbor positions, %0d vectors compared with the model",
             env.motion_cus, env.motion_neighbors, vectors_decoded);

    // Require coded inter CUs that read past the corner of a pan run
    if (corner_check) begin
      int corner_total = 0;
      int both_total = 0;
      foreach (pictures[i]) begin
        corner_total += pictures[i].corner_cus;
        both_total += pictures[i].corner_both;
      end
      $display("corner %s: %0d coded inter CUs read past an edge of the corner, %0d past both edges",
               corner, corner_total, both_total);
      env.checks++;
      if (corner_total == 0) fail($sformatf("no coded inter CU reads past the %s corner", corner));
    end

    if (mix_report) report_mix();

    // Require a checked P picture under +inter_share_min
    if (inter_share_min >= 0) begin
      env.checks++;
      if (inter_share_checked == 0) fail("no P picture was coded, so the share of inter CUs was not checked");
    end

    // Every picture after the first must have been seen in STATUS while it was the last started one
    if (scenario == "geometry") begin
      foreach (pictures[i]) begin
        env.checks++;
        if (!pictures[i].status_seen) fail($sformatf("STATUS never named picture %0d", i));
      end
    end

    // Clean-area limits and reported rows
    $display("clean CTUs: %0d vectors checked against the clean edge, %0d of them within 8 samples of it, %0d past it",
             clean_vectors, clean_near, clean_errors);
    $display("reference reads: %0d burst ends checked against the reported rows", reference_reads_checked);
    foreach (pictures[i]) begin
      env.checks++;
      if (pictures[i].coded_p && pictures[i].refresh && pictures[i].refresh_first > 0 && clean_vectors == 0) begin
        fail($sformatf("picture %0d has clean CTUs, but no vector of them was checked", i));
      end
      if (pictures[i].coded_p && !pictures[i].aborted && !pictures[i].interrupted &&
          reference_reads_checked == 0) begin
        fail("no reference read was checked against the reported rows");
      end
    end
    // The stalled CTU packet must span the programmed stall
    if (jv_plusarg_int("stall_p_ctu", -1) >= 0 && pictures.size() > 1) begin
      longint unsigned span = 0;
      foreach (env.se.ctu_log[i]) begin
        if (env.se.ctu_log[i].index == pictures[1].index && env.se.ctu_log[i].address == jv_plusarg_int("stall_p_ctu", -1)) begin
          span = env.se.ctu_log[i].last_cycle - env.se.ctu_log[i].first_cycle + 1;
        end
      end
      env.checks++;
      $display("sink stall: CTU %0d of picture 1 took %0d cycles, %0d cycles with tready low in the run",
               jv_plusarg_int("stall_p_ctu", -1), span, env.se.stall_cycles);
      if (span < jv_plusarg_int("stall_p_len", 10000)) fail("the programmed sink stall did not hold the CTU's packet");
    end

    // Reference reads of each picture against the reference size and the model's fetch plan
    foreach (pictures[i]) begin
      longint unsigned size;
      real ratio;
      size = longint'(pictures[i].width) * pictures[i].height * 3 / 2 * jv_bytes_per_sample(pictures[i].ten_bit);
      ratio = real'(pictures[i].read_bytes) / real'(size);
      env.checks += 2;
      $display("picture %0d (%s): %0d bytes read on ID 0, %0.3f times the reference, model %0d bytes", i,
               pictures[i].inter ? "P" : "I", pictures[i].read_bytes, ratio, pictures[i].ref_bytes);
      if (!pictures[i].aborted && !pictures[i].interrupted && pictures[i].read_bytes != pictures[i].ref_bytes) begin
        fail($sformatf("picture %0d read %0d bytes on ID 0, the model fetches %0d", i, pictures[i].read_bytes,
                       pictures[i].ref_bytes));
      end
      if (ratio >= 2.6) fail($sformatf("picture %0d read %0.3f times its reference, the limit is 2.6", i, ratio));
    end

    // CTU period
    $display("CTU period from CTU %0d of each picture on: worst gap between done records %0d cycles over %0d CTUs, longest window grant wait %0d cycles",
             PERIOD_FIRST_CTU, period_worst, period_ctus, grant_wait_worst);
    if (check_period) begin
      env.checks++;
      if (period_ctus == 0) fail("no CTU period was measured");
      if (period_worst > PERIOD_LIMIT) fail($sformatf("a CTU took %0d cycles after the one before, above %0d",
                                                     period_worst, PERIOD_LIMIT));
    end
    $display("checks: %0d, records compared %0d (%0d mismatched), cycles %0d", env.checks, env.records_checked,
             env.record_mismatches, env.cycle);
    env.finish();
  endtask

endmodule
