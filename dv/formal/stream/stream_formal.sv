// Row store and above-line ownership proof harness

`include "jv_defs.vh"

module stream_formal (
    input wire         clk,
    input wire         rst_n,
    input wire         aborting,
    input wire [ 11:0] stream_width,
    input wire [ 11:0] stream_height,
    input wire         stream_ten_bit,
    input wire         s_axis_tvalid,
    input wire [ 63:0] s_axis_tdata,
    input wire [  0:0] s_axis_tuser,
    input wire         s_axis_tlast,
    input wire         start,
    input wire [  5:0] start_col,
    input wire [  5:0] start_row,
    input wire [  6:0] start_width,
    input wire [  6:0] start_height,
    input wire         start_row_last,
    input wire [639:0] rs_rd_data,
    input wire [319:0] ring_rdata,
    input wire [115:0] line_rdata
);

  localparam integer MAX_WIDTH = 64;
  localparam integer ROW_ADDR_W = 8;
  localparam integer RING_ADDR_W = 4;

  localparam [1:0] HALF_FILLING = 2'd1;
  localparam [1:0] HALF_FULL = 2'd2;

  reg phase_reg;

  wire s_axis_tready;
  wire [7:0] rs_we;
  wire [8*ROW_ADDR_W-1:0] rs_addr;
  wire [639:0] rs_data;
  wire [7:0] rs_half;
  wire [3:0] line_we;
  wire [5:0] line_waddr;
  wire [115:0] line_wdata;
  wire line_re;
  wire [5:0] line_raddr;
  wire [13:0] half_replay;
  wire [161:0] pair_lines;
  wire fill_line_done;
  wire [1:0] fill_line_pair;
  wire fill_line_chroma;
  wire intake_ring_we;
  wire [RING_ADDR_W-1:0] intake_ring_waddr;
  wire [319:0] intake_ring_wdata;
  wire fill_ring_we;
  wire [RING_ADDR_W-1:0] fill_ring_waddr;
  wire [319:0] fill_ring_wdata;
  wire fill_ring_re;
  wire [RING_ADDR_W-1:0] fill_ring_raddr;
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
  wire row_ready;
  wire row_half;
  wire [11:0] row_width;
  wire row_release;
  wire [1:0] half_state0;
  wire [1:0] half_state1;
  wire [2:0] fifo_count;
  wire [1:0] input_count;
  wire picture_start;
  wire err_line;
  wire err_sof;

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
  wire [7:0] fill_we;
  wire [ROW_ADDR_W-1:0] fill_addr;
  wire [639:0] fill_data;

  wire [7:0] rs_rd_en;
  wire [8*ROW_ADDR_W-1:0] rs_rd_addr;
  wire load_ring_re;
  wire [RING_ADDR_W-1:0] load_ring_raddr;
  wire [2:0] wr_slot;
  wire [7:0] wr_main_we;
  wire [63:0] wr_main_addr;
  wire [639:0] wr_main_data;
  wire [3:0] wr_nb_we;
  wire [15:0] wr_nb_addr;
  wire [319:0] wr_nb_data;
  wire read_half;
  wire [1:0] read_pair;
  wire load_busy;
  wire load_waiting;
  wire load_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 1'b0;
    end else begin
      phase_reg <= !phase_reg;
    end
  end

  jv_stream_src_intake #(
      .MAX_WIDTH(MAX_WIDTH)
  ) intake (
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
  ) fill (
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
  ) pairs (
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

  jv_stream_src_load #(
      .MAX_WIDTH(MAX_WIDTH)
  ) load (
      .clk           (clk),
      .rst_n         (rst_n),
      .aborting      (aborting),
      .read_phase    (!phase_reg),
      .start         (start),
      .start_col     (start_col),
      .start_row     (start_row),
      .start_width   (start_width),
      .start_height  (start_height),
      .start_row_last(start_row_last),
      .start_slot    (3'd0),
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

  // Start in reset, with legal picture sizes and CTUs
  reg started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
  end

  // Give LOAD row numbers as the descriptors of jv_ctl do: row 0 after the last row of a picture, another row
  // number otherwise
  reg env_above_reg;
  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      env_above_reg <= 1'b0;
    end else if (row_release && intake.half_state_reg[intake.load_half_reg] == HALF_FULL) begin
      env_above_reg <= !intake.half_last_reg[intake.load_half_reg];
    end
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (stream_width[2:0] == 3'd0 && stream_width >= 12'd16 && stream_width <= 12'd64);
    assume (stream_height[2:0] == 3'd0 && stream_height >= 12'd8);
    assume (start_width[2:0] == 3'd0 && start_width >= 7'd8 && start_width <= 7'd64);
    assume (start_height[2:0] == 3'd0 && start_height >= 7'd8 && start_height <= 7'd64);
    assume ((start_row != 6'd0) == env_above_reg);

    // The word FIFO bound rests on the line timing, which the free stream here does not keep
    assume (intake.fifo_count_next <= 3'd4);
  end

  // Follow each pair: the half of the row that took it, and whether that row is complete
  reg pair_half_reg[0:2];
  reg pair_done_reg[0:2];
  wire fill_take_current = fill.take_current;
  wire commit_half = intake_pair_commit ? intake.open_half_reg :
      fill_take_current ? fill.current_half_next : fill.next_half_next;

  integer p;
  always @(posedge clk) begin
    for (p = 0; p < 3; p = p + 1) begin
      if (pair_half_reg[p] == 1'b0 && half_state0 == HALF_FILLING && intake.half_done_reg[0]
          && intake.half_jobs_reg[0] == 2'd0 && rst_n && !aborting) begin
        pair_done_reg[p] <= 1'b1;
      end
      if (pair_half_reg[p] == 1'b1 && half_state1 == HALF_FILLING && intake.half_done_reg[1]
          && intake.half_jobs_reg[1] == 2'd0 && rst_n && !aborting) begin
        pair_done_reg[p] <= 1'b1;
      end
    end
    if (pair_commit && pair_ready) begin
      pair_half_reg[pair_slot] <= commit_half;
      pair_done_reg[pair_slot] <= 1'b0;
    end
  end

  // Observe the previous cycle
  reg past_valid;
  reg past_full0;
  reg past_full1;
  reg past_row_release;
  always @(posedge clk) begin
    past_valid <= started && rst_n;
    past_full0 <= half_state0 == HALF_FULL && !aborting && !(row_release && !read_half);
    past_full1 <= half_state1 == HALF_FULL && !aborting && !(row_release && read_half);
    past_row_release <= row_release && !aborting;
  end

  function [1:0] state_of(input half);
    state_of = half ? half_state1 : half_state0;
  endfunction

  function held(input [1:0] slot);
    reg [1:0] distance;
    begin
      distance = (slot >= pair_cons_slot) ? slot - pair_cons_slot : slot + 2'd3 - pair_cons_slot;
      held = slot <= 2'd2 && distance < pair_count;
    end
  endfunction

  wire [7:0] filling_banks = (half_state0 == HALF_FILLING ? ~rs_half : 8'd0)
      | (half_state1 == HALF_FILLING ? rs_half : 8'd0);
  wire [1:0] read_state = read_half ? half_state1 : half_state0;
  wire [1:0] fill_state = state_of(fill.exec_half_reg);
  wire load_reading = load.state_reg == 3'd2 || load.state_reg == 3'd3 || load.state_reg == 3'd4;
  wire [7:0] intake_banks = rs_we;
  wire [1:0] intake_pair = intake.ring_pair;
  wire [1:0] fill_pair = fill.exec_pair_reg;

  always @(posedge clk) begin
    if (started && rst_n) begin
      // A half is written only while it is being filled, by the intake or the fill engine, never both on a bank
      assert ((rs_we & ~filling_banks) == 8'd0);
      assert (line_we == 4'd0 || state_of(intake.write_half) == HALF_FILLING || intake.row_open);
      assert (fill_we == 8'd0 || fill_state == HALF_FILLING);
      assert ((fill_we & intake_banks) == 8'd0);

      // LOAD reads only a complete half, and the half stays complete until LOAD frees it
      assert (rs_rd_en == 8'd0 || read_state == HALF_FULL);
      assert (!load_reading || read_state == HALF_FULL);
      assert (!row_release || read_state == HALF_FULL);
      if (past_valid) begin
        assert (!past_full0 || half_state0 == HALF_FULL);
        assert (!past_full1 || half_state1 == HALF_FULL);
      end

      // An above-line pair is written only by the incomplete row that holds it, and LOAD reads the oldest held
      // pair once its row is complete
      assert (!intake_ring_we || (held(intake_pair) && !pair_done_reg[intake_pair])
              || (intake_pair_commit && pair_ready && intake_pair == pair_slot));
      assert (!fill_ring_we || (held(fill_pair) && !pair_done_reg[fill_pair]));
      assert (!load_ring_re || (pair_valid && read_pair == pair_cons_slot && pair_done_reg[read_pair]));
    end
  end

  // Reach the first row store and ring writes of both writers; longer sequences are covered in simulation
  always @(posedge clk) begin
    if (started && rst_n) begin
      cover (rs_we);
      cover (intake_ring_we && !aborting);
      cover (fill_we != 8'd0 && !aborting);
    end
  end

  // Inductive helpers
  localparam integer ENTRY_W = 18 + ROW_ADDR_W + 160;

  integer k;
  integer j;
  integer h;
  reg [1:0] slot_k;
  reg [1:0] slot_j;
  reg [ENTRY_W-1:0] entry_k;
  reg [ENTRY_W-1:0] entry_j;
  reg [2:0] jobs_count[0:1];
  reg has_pair[0:1];
  wire above_pair = env_above_reg || intake.own_release_reg;
  reg waiting_pair[0:1];

  always @(posedge clk) begin
    if (started && rst_n) begin
      // Write FIFO: queued words belong to halves being filled, a row's last word comes last, and a complete
      // row has none left
      for (k = 0; k < 4; k = k + 1) begin
        slot_k  = intake.fifo_head_reg + k[1:0];
        entry_k = intake.fifo_reg[slot_k];
        if (k < intake.fifo_count_reg) begin
          assert (state_of(entry_k[ENTRY_W-2]) == HALF_FILLING);
          assert (!intake.half_done_reg[entry_k[ENTRY_W-2]]);
          assert (!intake.row_open_reg || entry_k[ENTRY_W-2] != intake.row_half_reg || !entry_k[ENTRY_W-1]);
          assert (!fill.walk_reg || !fill.current_open_reg || k < fill.drain_reg
                  || entry_k[ENTRY_W-2] != fill.current_half_reg);
          assert (!fill.walk_reg || !fill.current_open_reg || !entry_k[ENTRY_W-1]
                  || entry_k[ENTRY_W-2] != fill.current_half_reg);
          for (j = 0; j < 4; j = j + 1) begin
            slot_j  = intake.fifo_head_reg + j[1:0];
            entry_j = intake.fifo_reg[slot_j];
            if (j > k && j < intake.fifo_count_reg && entry_k[ENTRY_W-1]) begin
              assert (entry_j[ENTRY_W-2] != entry_k[ENTRY_W-2]);
            end
          end
        end
      end
      assert (intake.fifo_count_reg <= 3'd4);
      assert (intake.fifo_tail_reg == intake.fifo_head_reg + intake.fifo_count_reg[1:0]);
      assert (fill.drain_reg <= intake.fifo_count_reg);
      assert (intake.input_count_reg <= 2'd3 && intake.input_head_reg <= 2'd2 && intake.input_tail_reg <= 2'd2);

      // Line position of the intake
      assert (intake.row_open_reg == !intake.row_start);
      assert (intake.state_reg <= 2'd2 && intake.member_reg <= 2'd2);
      if (intake.state_reg == 2'd0) begin
        assert (intake.row_start && intake.row_reg == 6'd0);
      end else begin
        assert (intake.width_reg[2:0] == 3'd0 && intake.width_reg >= 12'd16 && intake.width_reg <= 12'd64);
        assert (intake.height_reg[2:0] == 3'd0 && intake.height_reg >= 12'd8);
        assert (intake.beat_reg <= intake.beat_last && intake.pair_reg <= intake.pair_last);
        assert (intake.row_reg <= intake.row_last);
      end

      // Halves: their states, the half to open next and LOAD's half agree, and a half with padding outstanding
      // is being filled
      assert (half_state0 != 2'd3 && half_state1 != 2'd3);
      if (state_of(intake.load_half_reg) == 2'd0) begin
        assert (state_of(!intake.load_half_reg) == 2'd0 && intake.open_half_reg == intake.load_half_reg);
      end else if (state_of(!intake.load_half_reg) == 2'd0) begin
        assert (intake.open_half_reg != intake.load_half_reg);
      end else begin
        assert (intake.open_half_reg == intake.load_half_reg);
      end
      for (h = 0; h < 2; h = h + 1) begin
        assert (intake.half_jobs_reg[h] == 2'd0 || state_of(h[0]) == HALF_FILLING);
        assert (!intake.half_done_reg[h] || state_of(h[0]) == HALF_FILLING);
        jobs_count[h] = {2'b00, fill.exec_valid_reg && fill.exec_half_reg == h[0]};
      end
      assert ({1'b0, intake.half_jobs_reg[0]} == jobs_count[0]);
      assert ({1'b0, intake.half_jobs_reg[1]} == jobs_count[1]);
      assert (!fill.exec_valid_reg || (held(fill_pair) && !pair_done_reg[fill_pair]
              && pair_half_reg[fill_pair] == fill.exec_half_reg));

      // The intake's open row holds its half and its pair
      if (intake.row_open_reg) begin
        assert (state_of(intake.row_half_reg) == HALF_FILLING && !intake.half_done_reg[intake.row_half_reg]);
        assert (held(intake.row_pair_reg) && !pair_done_reg[intake.row_pair_reg]
                && pair_half_reg[intake.row_pair_reg] == intake.row_half_reg);
        assert (intake.open_half_reg != intake.row_half_reg || intake.half_state_reg[intake.open_half_reg] != 2'd0);
        assert (!fill.walk_reg || !fill.blocks);
      end

      // The walker's rows hold their halves and pairs, in row order, ahead of the intake's
      if (fill.walk_reg) begin
        assert (fill.member_reg <= 2'd2 && fill.row_reg <= fill.row_last_reg && fill.pair_reg <= fill.walk_pair_last);
        assert (!fill.next_open_reg || fill.current_open_reg);
        assert (!fill.current_taken_reg || fill.current_open_reg);
        assert (!fill.next_taken_reg || (fill.next_open_reg && fill.current_taken_reg));
        assert (!fill.next_open_reg || fill.next_half_reg != fill.current_half_reg);
        assert (!fill.next_open_reg || !fill.walk_last_row);
        if (fill.current_open_reg) begin
          assert (state_of(fill.current_half_reg) == HALF_FILLING && !intake.half_done_reg[fill.current_half_reg]);
          assert (!intake.row_open_reg || intake.row_half_reg != fill.current_half_reg);
        end
        if (fill.next_open_reg) begin
          assert (state_of(fill.next_half_reg) == HALF_FILLING && !intake.half_done_reg[fill.next_half_reg]);
          assert (!intake.row_open_reg);
        end
        if (fill.current_taken_reg) begin
          assert (held(fill.current_pair_reg) && !pair_done_reg[fill.current_pair_reg]
                  && pair_half_reg[fill.current_pair_reg] == fill.current_half_reg);
        end
        if (fill.next_taken_reg) begin
          assert (held(fill.next_pair_reg) && !pair_done_reg[fill.next_pair_reg]
                  && pair_half_reg[fill.next_pair_reg] == fill.next_half_reg);
          assert (fill.next_pair_reg != fill.current_pair_reg);
        end
        if (fill.current_open_reg && !fill.current_taken_reg) begin
          assert (!intake.row_open_reg);
        end
      end else begin
        assert (fill.drain_reg == 3'd0);
      end

      // Pairs: the ring agrees with itself, and the oldest held pair of an incomplete row is the row LOAD takes
      // next
      assert (pairs.count_reg <= 2'd3 && pairs.write_slot_reg <= 2'd2 && pairs.read_slot_reg <= 2'd2);
      assert (pairs.write_slot_reg == (pairs.read_slot_reg + pairs.count_reg) % 3);
      for (k = 0; k < 3; k = k + 1) begin
        if (held(k[1:0]) && !pair_done_reg[k]) begin
          assert (state_of(pair_half_reg[k]) == HALF_FILLING);
          for (j = 0; j < 3; j = j + 1) begin
            if (j != k && held(j[1:0]) && !pair_done_reg[j]) begin
              assert (pair_half_reg[j] != pair_half_reg[k]);
            end
          end
        end
      end
      if (pair_valid && !pair_done_reg[pair_cons_slot]) begin
        assert (pair_half_reg[pair_cons_slot] == intake.load_half_reg);
        assert (state_of(intake.load_half_reg) == HALF_FILLING);
      end
      assert (!load_reading || read_half == intake.load_half_reg);
      assert (!load_reading || load.row_reg == 6'd0 || (pair_valid && read_pair == pair_cons_slot));
      assert (!intake.own_release_reg || past_row_release);

      // Every held half's row holds its own pair, unless the walker has yet to take it
      for (h = 0; h < 2; h = h + 1) begin
        has_pair[h] = 1'b0;
        for (k = 0; k < 3; k = k + 1) begin
          if (held(k[1:0]) && pair_half_reg[k] == h[0] && pair_done_reg[k] == (state_of(h[0]) == HALF_FULL)
              && !(above_pair && k[1:0] == pair_cons_slot)) begin
            has_pair[h] = 1'b1;
          end
        end
        waiting_pair[h] = fill.walk_reg && ((fill.current_open_reg && !fill.current_taken_reg
            && fill.current_half_reg == h[0]) || (fill.next_open_reg && !fill.next_taken_reg
            && fill.next_half_reg == h[0]));
        if (state_of(h[0]) != 2'd0) begin
          assert (has_pair[h] || (waiting_pair[h] && state_of(h[0]) == HALF_FILLING));
        end
        assert (!(has_pair[h] && waiting_pair[h]));
      end

      assert ({1'b0, pairs.count_reg} == {2'b00, above_pair}
              + {2'b00, has_pair[0]} + {2'b00, has_pair[1]});

      // LOAD's row number follows the environment's, and the oldest held pairs are those of the row above LOAD's
      // row and of LOAD's row itself
      assert (load.state_reg == 3'd0 || (load.row_reg != 6'd0) == env_above_reg);
      if (intake.own_release_reg) begin
        assert (!env_above_reg && pair_valid && pair_done_reg[pair_cons_slot]
                && pair_half_reg[pair_cons_slot] != intake.load_half_reg);
      end else if (env_above_reg) begin
        assert (pair_valid && pair_done_reg[pair_cons_slot] && pair_half_reg[pair_cons_slot] != intake.load_half_reg);
        if (pairs.count_reg >= 2'd2) begin
          assert (pair_half_reg[(pair_cons_slot+2'd1)%3] == intake.load_half_reg);
        end
      end else begin
        assert (!pair_valid || pair_half_reg[pair_cons_slot] == intake.load_half_reg);
      end
    end
  end

endmodule
