// LOAD stage, stream build

`include "jv_defs.vh"

module jv_stream_src #(
    parameter MAX_WIDTH = `JV_MAX_WIDTH
) (
    input wire clk,
    input wire rst_n,

    // Geometry of the picture on the stream
    input wire [`JV_DIM_W-1:0] stream_width,
    input wire [`JV_DIM_W-1:0] stream_height,
    input wire                 stream_ten_bit,

    // Source lines
    input  wire                       s_axis_tvalid,
    output wire                       s_axis_tready,
    input  wire [`JV_AXIS_DATA_W-1:0] s_axis_tdata,
    input  wire [                0:0] s_axis_tuser,
    input  wire                       s_axis_tlast,

    // CTU descriptors in
    input  wire                  ctu_valid,
    output wire                  ctu_ready,
    input  wire [`JV_DESC_W-1:0] ctu_desc,

    // Loaded CTUs out to SEARCH
    output wire                  out_valid,
    input  wire                  out_ready,
    output wire [`JV_DESC_W-1:0] out_desc,
    output wire [           2:0] out_slot,

    // Slot release by RECON
    input  wire       src_release,
    output wire       src_cons_valid,
    output wire [2:0] src_cons_slot,

    // Block read ports: 0 SEARCH, 1 REFINE, 2 DECIDE, 3 RECON
    input  wire [   3:0] rd_en,
    input  wire [  11:0] rd_slot,
    input  wire [   7:0] rd_plane,
    input  wire [  11:0] rd_block_x,
    input  wire [  11:0] rd_block_y,
    output wire [2559:0] rd_data,

    // Neighbor read ports
    input  wire [  3:0] nb_en,
    input  wire [ 11:0] nb_slot,
    input  wire [ 11:0] nb_line,
    input  wire [ 19:0] nb_group,
    output wire [319:0] nb_data,

    // Busy cycles of the last CTU
    output wire                         stat_valid,
    output wire [`JV_CYCLE_COUNT_W-1:0] stat_cycles,

    // First beat of a picture taken, and the stream faults: line of wrong length, early start of frame
    output wire picture_start,
    output wire err_line,
    output wire err_sof,

    input  wire aborting,
    output wire idle
);

  localparam integer COLUMNS = MAX_WIDTH / 64;
  localparam integer ENTRIES = MAX_WIDTH / 32;
  localparam integer ROW_ADDR_W = $clog2(192 * COLUMNS);
  localparam integer RING_ADDR_W = $clog2(6 * ENTRIES);

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_LOAD = 2'd1;
  localparam [1:0] STATE_COMMIT = 2'd2;

  reg [1:0] state_reg;
  reg phase_reg;
  reg [`JV_DESC_W-1:0] desc_reg;
  reg [2:0] slot_reg;
  reg out_valid_reg;
  reg [`JV_DESC_W-1:0] out_desc_reg;
  reg [2:0] out_slot_reg;

  wire prod_ready;
  wire [2:0] prod_slot;
  wire [2:0] ring_count;
  wire load_busy;
  wire load_waiting;
  wire load_done;

  wire accept = state_reg == STATE_IDLE && ctu_valid && ctu_ready;
  wire commit = state_reg == STATE_COMMIT && !aborting && (!out_valid_reg || out_ready);

  // Alternate row store cycles: intake writes while the phase is set, LOAD reads while it is clear
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 1'b0;
    end else begin
      phase_reg <= !phase_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      state_reg <= STATE_IDLE;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (accept) begin
            state_reg <= STATE_LOAD;
          end
        end
        STATE_LOAD: begin
          if (load_done) begin
            state_reg <= STATE_COMMIT;
          end
        end
        STATE_COMMIT: begin
          if (commit) begin
            state_reg <= STATE_IDLE;
          end
        end
        default: begin
          state_reg <= STATE_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      desc_reg <= ctu_desc;
      slot_reg <= prod_slot;
    end
  end

  // Offer the loaded CTU
  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      out_valid_reg <= 1'b0;
    end else if (commit) begin
      out_valid_reg <= 1'b1;
    end else if (out_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (commit) begin
      out_desc_reg <= desc_reg;
      out_slot_reg <= slot_reg;
    end
  end

  jv_ring #(
      .SLOTS(6)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .prod_ready  (prod_ready),
      .prod_slot   (prod_slot),
      .prod_commit (commit),
      .cons_valid  (src_cons_valid),
      .cons_slot   (src_cons_slot),
      .cons_release(src_release),
      .flush       (aborting),
      .count       (ring_count)
  );

  // Row store, above-line ring and their owners
  wire [7:0] rs_we;
  wire [8*ROW_ADDR_W-1:0] rs_addr;
  wire [639:0] rs_data;
  wire [7:0] rs_half;
  wire [3:0] line_we;
  wire [5:0] line_waddr;
  wire [115:0] line_wdata;
  wire line_re;
  wire [5:0] line_raddr;
  wire [115:0] line_rdata;
  wire [13:0] half_replay;
  wire [161:0] pair_lines;
  wire fill_line_done;
  wire [1:0] fill_line_pair;
  wire fill_line_chroma;
  wire read_half;
  wire [1:0] read_pair;
  wire [7:0] rs_rd_en;
  wire [8*ROW_ADDR_W-1:0] rs_rd_addr;
  wire [639:0] rs_rd_data;

  wire intake_ring_we;
  wire [RING_ADDR_W-1:0] intake_ring_waddr;
  wire [319:0] intake_ring_wdata;
  wire fill_ring_we;
  wire [RING_ADDR_W-1:0] fill_ring_waddr;
  wire [319:0] fill_ring_wdata;
  wire fill_ring_re;
  wire [RING_ADDR_W-1:0] fill_ring_raddr;
  wire ring_we = intake_ring_we || fill_ring_we;
  wire load_ring_re;
  wire [RING_ADDR_W-1:0] load_ring_raddr;
  wire [319:0] ring_rdata;

  wire pair_ready;
  wire [1:0] pair_slot;
  wire intake_pair_commit;
  wire fill_pair_commit;
  wire pair_commit = intake_pair_commit || fill_pair_commit;
  wire pair_valid;
  wire [1:0] pair_cons_slot;
  wire load_pair_release;
  wire own_pair_release;
  wire pair_release = load_pair_release || own_pair_release;
  wire [1:0] pair_count;

  wire cut;
  wire [1:0] cut_member;
  wire [4:0] cut_pair;
  wire [5:0] cut_row;
  wire cut_row_open;
  wire cut_half;
  wire [1:0] cut_ring_pair;
  wire [5:0] cut_row_last;
  wire [4:0] cut_pair_last;
  wire [6:0] cut_entry_last;
  wire cut_ten_bit;
  wire cut_chroma_seen;
  wire [1:0] cut_luma_source;
  wire [1:0] cut_chroma_source;
  wire [2:0] cut_words;
  wire [1:0] word_pops;
  wire fill_claim;
  wire fill_grant;
  wire claim_half;
  wire fill_claim_last;
  wire fill_blocks;
  wire fill_walking;
  wire fill_row_done;
  wire fill_row_half;
  wire fill_issue;
  wire fill_issue_half;
  wire fill_finish;
  wire fill_finish_half;
  wire fill_busy;
  wire [1:0] input_count;
  wire [7:0] fill_we;
  wire [ROW_ADDR_W-1:0] fill_addr;
  wire [639:0] fill_data;

  wire row_ready;
  wire row_half;
  wire [`JV_DIM_W-1:0] row_width;
  wire row_release;
  wire [1:0] half_state0;
  wire [1:0] half_state1;
  wire [2:0] fifo_count;

  jv_stream_src_intake #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_intake (
      .clk              (clk),
      .rst_n            (rst_n),
      .aborting         (aborting),
      .write_phase      (phase_reg),
      .stream_width     (stream_width),
      .stream_height    (stream_height),
      .stream_ten_bit   (stream_ten_bit),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tuser     (s_axis_tuser),
      .s_axis_tlast     (s_axis_tlast),
      .rs_we            (rs_we),
      .rs_addr          (rs_addr),
      .rs_data          (rs_data),
      .rs_half          (rs_half),
      .line_we          (line_we),
      .line_addr        (line_waddr),
      .line_data        (line_wdata),
      .half_replay      (half_replay),
      .pair_lines       (pair_lines),
      .fill_line_done   (fill_line_done),
      .fill_line_pair   (fill_line_pair),
      .fill_line_chroma (fill_line_chroma),
      .ring_we          (intake_ring_we),
      .ring_waddr       (intake_ring_waddr),
      .ring_wdata       (intake_ring_wdata),
      .pair_ready       (pair_ready),
      .pair_slot        (pair_slot),
      .pair_commit      (intake_pair_commit),
      .pair_release     (own_pair_release),
      .cut              (cut),
      .cut_member       (cut_member),
      .cut_pair         (cut_pair),
      .cut_row          (cut_row),
      .cut_row_open     (cut_row_open),
      .cut_half         (cut_half),
      .cut_ring_pair    (cut_ring_pair),
      .cut_row_last     (cut_row_last),
      .cut_pair_last    (cut_pair_last),
      .cut_entry_last   (cut_entry_last),
      .cut_ten_bit      (cut_ten_bit),
      .cut_chroma_seen  (cut_chroma_seen),
      .cut_luma_source  (cut_luma_source),
      .cut_chroma_source(cut_chroma_source),
      .cut_words        (cut_words),
      .word_pops        (word_pops),
      .fill_claim       (fill_claim),
      .fill_grant       (fill_grant),
      .claim_half       (claim_half),
      .fill_blocks      (fill_blocks),
      .fill_walking     (fill_walking),
      .fill_row_done    (fill_row_done),
      .fill_row_half    (fill_row_half),
      .fill_row_last    (fill_claim_last),
      .fill_issue       (fill_issue),
      .fill_issue_half  (fill_issue_half),
      .fill_finish      (fill_finish),
      .fill_finish_half (fill_finish_half),
      .row_ready        (row_ready),
      .row_half         (row_half),
      .row_width        (row_width),
      .row_release      (row_release),
      .half_state0      (half_state0),
      .half_state1      (half_state1),
      .fifo_count       (fifo_count),
      .input_count      (input_count),
      .picture_start    (picture_start),
      .err_line         (err_line),
      .err_sof          (err_sof)
  );

  jv_stream_src_fill #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_fill (
      .clk              (clk),
      .rst_n            (rst_n),
      .aborting         (aborting),
      .write_phase      (phase_reg),
      .cut              (cut),
      .cut_member       (cut_member),
      .cut_pair         (cut_pair),
      .cut_row          (cut_row),
      .cut_row_open     (cut_row_open),
      .cut_half         (cut_half),
      .cut_ring_pair    (cut_ring_pair),
      .cut_row_last     (cut_row_last),
      .cut_pair_last    (cut_pair_last),
      .cut_entry_last   (cut_entry_last),
      .cut_ten_bit      (cut_ten_bit),
      .cut_chroma_seen  (cut_chroma_seen),
      .cut_luma_source  (cut_luma_source),
      .cut_chroma_source(cut_chroma_source),
      .cut_words        (cut_words),
      .word_pops        (word_pops),
      .claim            (fill_claim),
      .claim_grant      (fill_grant),
      .claim_half       (claim_half),
      .claim_last       (fill_claim_last),
      .pair_ready       (pair_ready),
      .pair_slot        (pair_slot),
      .pair_commit      (fill_pair_commit),
      .blocks           (fill_blocks),
      .row_done         (fill_row_done),
      .row_done_half    (fill_row_half),
      .issue            (fill_issue),
      .issue_half       (fill_issue_half),
      .finish           (fill_finish),
      .finish_half      (fill_finish_half),
      .rs_we            (rs_we),
      .fill_we          (fill_we),
      .fill_addr        (fill_addr),
      .fill_data        (fill_data),
      .intake_ring_we   (intake_ring_we),
      .ring_we          (fill_ring_we),
      .ring_waddr       (fill_ring_waddr),
      .ring_wdata       (fill_ring_wdata),
      .ring_re          (fill_ring_re),
      .ring_raddr       (fill_ring_raddr),
      .ring_rdata       (ring_rdata),
      .pair_lines       (pair_lines),
      .line_done        (fill_line_done),
      .line_pair        (fill_line_pair),
      .line_chroma      (fill_line_chroma),
      .walking          (fill_walking),
      .busy             (fill_busy)
  );

  jv_ring #(
      .SLOTS(3)
  ) u_pairs (
      .clk         (clk),
      .rst_n       (rst_n),
      .prod_ready  (pair_ready),
      .prod_slot   (pair_slot),
      .prod_commit (pair_commit),
      .cons_valid  (pair_valid),
      .cons_slot   (pair_cons_slot),
      .cons_release(pair_release),
      .flush       (aborting),
      .count       (pair_count)
  );

  jv_stream_src_rows #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_rows (
      .clk      (clk),
      .wr_en    (rs_we),
      .wr_addr  (rs_addr),
      .wr_data  (rs_data),
      .fill_we  (fill_we),
      .fill_addr(fill_addr),
      .fill_data(fill_data),
      .rd_en    (rs_rd_en),
      .rd_addr  (rs_rd_addr),
      .rd_data  (rs_rd_data)
  );

  // Register the ring write port, because the intake decides its write late in the cycle and every address
  // bit drives all the ring macros. A ring entry is read no earlier than two cycles after it is written, so
  // the write still lands first.
  reg ring_we_reg;
  reg [RING_ADDR_W-1:0] ring_waddr_reg;
  reg [319:0] ring_wdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_we_reg <= 1'b0;
    end else begin
      ring_we_reg <= ring_we;
    end
  end

  always @(posedge clk) begin
    if (ring_we) begin
      ring_waddr_reg <= intake_ring_we ? intake_ring_waddr : fill_ring_waddr;
      ring_wdata_reg <= intake_ring_we ? intake_ring_wdata : fill_ring_wdata;
    end
  end

  // Ring writes: the intake first, the fill engine in the cycles it leaves. Ring reads: LOAD in read-phase
  // cycles, the fill engine's line repeat in write-phase cycles
  jv_ram_1r1w #(
      .WIDTH(320),
      .DEPTH(6 * ENTRIES)
  ) u_above (
      .clk  (clk),
      .we   (ring_we_reg),
      .waddr(ring_waddr_reg),
      .wdata(ring_wdata_reg),
      .re   (fill_ring_re || load_ring_re),
      .raddr(phase_reg ? fill_ring_raddr : load_ring_raddr),
      .rdata(ring_rdata)
  );

  // Register the line table's write port for the same reason as the ring's. LOAD reads a line no earlier than
  // two cycles after its write, once the row's last word has left the word FIFO.
  reg [  3:0] line_we_reg;
  reg [  5:0] line_waddr_reg;
  reg [115:0] line_wdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_we_reg <= 4'd0;
    end else begin
      line_we_reg <= line_we;
    end
  end

  always @(posedge clk) begin
    if (line_we != 4'd0) begin
      line_waddr_reg <= line_waddr;
      line_wdata_reg <= line_wdata;
    end
  end

  // Line table: the last word and samples of every row store line, the four lines of a band at one address
  jv_ram_1r1w #(
      .WIDTH(116),
      .DEPTH(48),
      .LANES(4)
  ) u_lines (
      .clk  (clk),
      .we   (line_we_reg),
      .waddr(line_waddr_reg),
      .wdata(line_wdata_reg),
      .re   (line_re),
      .raddr(line_raddr),
      .rdata(line_rdata)
  );

  wire [  2:0] wr_slot;
  wire [  7:0] wr_main_we;
  wire [ 63:0] wr_main_addr;
  wire [639:0] wr_main_data;
  wire [  3:0] wr_nb_we;
  wire [ 15:0] wr_nb_addr;
  wire [319:0] wr_nb_data;

  jv_stream_src_load #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_load (
      .clk           (clk),
      .rst_n         (rst_n),
      .aborting      (aborting),
      .read_phase    (!phase_reg),
      .start         (accept),
      .start_col     (ctu_desc[`JV_DESC_COL]),
      .start_row     (ctu_desc[`JV_DESC_ROW]),
      .start_width   (ctu_desc[`JV_DESC_WIDTH]),
      .start_height  (ctu_desc[`JV_DESC_HEIGHT]),
      .start_row_last(ctu_desc[`JV_DESC_ROW_LAST]),
      .start_slot    (prod_slot),
      .row_ready     (row_ready),
      .row_half      (row_half),
      .row_width     (row_width),
      .row_release   (row_release),
      .pair_valid    (pair_valid),
      .pair_slot     (pair_cons_slot),
      .pair_release  (load_pair_release),
      .rs_rd_en      (rs_rd_en),
      .rs_rd_addr    (rs_rd_addr),
      .rs_rd_data    (rs_rd_data),
      .ring_re       (load_ring_re),
      .ring_raddr    (load_ring_raddr),
      .ring_rdata    (ring_rdata),
      .line_re       (line_re),
      .line_raddr    (line_raddr),
      .line_rdata    (line_rdata),
      .half_replay   (half_replay),
      .pair_lines    (pair_lines),
      .wr_slot       (wr_slot),
      .wr_main_we    (wr_main_we),
      .wr_main_addr  (wr_main_addr),
      .wr_main_data  (wr_main_data),
      .wr_nb_we      (wr_nb_we),
      .wr_nb_addr    (wr_nb_addr),
      .wr_nb_data    (wr_nb_data),
      .read_half     (read_half),
      .read_pair     (read_pair),
      .busy          (load_busy),
      .waiting       (load_waiting),
      .done          (load_done)
  );

  // A size of 64 wraps to 0 in six bits, so its last column or line is 63
  wire [6:0] accept_width = ctu_desc[`JV_DESC_WIDTH];
  wire [6:0] accept_height = ctu_desc[`JV_DESC_HEIGHT];
  wire [5:0] accept_width_last = accept_width[5:0] - 6'd1;
  wire [5:0] accept_height_last = accept_height[5:0] - 6'd1;

  // The slot keeps the CTU size, so its read ports repeat the edge into the part that is not loaded
  jv_src_store u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .geom_we         (accept),
      .geom_slot       (prod_slot),
      .geom_width_last (accept_width_last),
      .geom_height_last(accept_height_last),
      .wr_slot         (wr_slot),
      .wr_main_we      (wr_main_we),
      .wr_main_addr    (wr_main_addr),
      .wr_main_data    (wr_main_data),
      .wr_nb_we        (wr_nb_we),
      .wr_nb_addr      (wr_nb_addr),
      .wr_nb_data      (wr_nb_data),
      .rd_en           (rd_en),
      .rd_slot         (rd_slot),
      .rd_plane        (rd_plane),
      .rd_block_x      (rd_block_x),
      .rd_block_y      (rd_block_y),
      .rd_data         (rd_data),
      .nb_en           (nb_en),
      .nb_slot         (nb_slot),
      .nb_line         (nb_line),
      .nb_group        (nb_group),
      .nb_data         (nb_data)
  );

  // Busy cycles exclude waits for the row to land and for the output slot
  wire busy = accept || load_busy || commit;

  jv_busy u_busy (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (accept),
      .busy       (busy),
      .done       (commit),
      .stat_valid (stat_valid),
      .stat_cycles(stat_cycles)
  );

  // Leave the observation nets to the bound checker
  wire unused = &{1'b0, ring_count, pair_count, half_state0, half_state1, fifo_count, load_waiting, rs_half,
                  input_count, fill_busy,
                  read_half, read_pair, accept_width[6], accept_height[6]};

  assign ctu_ready = state_reg == STATE_IDLE && prod_ready && !aborting;
  assign out_valid = out_valid_reg;
  assign out_desc  = out_desc_reg;
  assign out_slot  = out_slot_reg;
  assign idle      = state_reg == STATE_IDLE && !out_valid_reg;

endmodule
