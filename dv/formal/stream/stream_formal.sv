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
    input wire [319:0] ring_rdata
);

  localparam integer MAX_WIDTH = 64;
  localparam integer ROW_ADDR_W = 8;
  localparam integer RING_ADDR_W = 4;

  localparam [1:0] HALF_FILLING = 2'd1;
  localparam [1:0] HALF_FULL = 2'd2;

  reg phase_reg;

  wire s_axis_tready;
  wire rs_we;
  wire [2:0] rs_bank;
  wire [ROW_ADDR_W-1:0] rs_addr;
  wire [79:0] rs_data_a;
  wire [79:0] rs_data_b;
  wire rs_two;
  wire rs_half;
  wire ring_we;
  wire [RING_ADDR_W-1:0] ring_waddr;
  wire [319:0] ring_wdata;
  wire intake_ring_re;
  wire [RING_ADDR_W-1:0] intake_ring_raddr;
  wire pair_ready;
  wire [1:0] pair_slot;
  wire pair_commit;
  wire pair_valid;
  wire [1:0] pair_cons_slot;
  wire pair_release;
  wire [1:0] pair_count;
  wire row_ready;
  wire row_half;
  wire [11:0] row_width;
  wire row_release;
  wire [1:0] half_state0;
  wire [1:0] half_state1;
  wire [2:0] fifo_count;
  wire err_line;
  wire err_sof;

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
      .clk           (clk),
      .rst_n         (rst_n),
      .aborting      (aborting),
      .write_phase   (phase_reg),
      .stream_width  (stream_width),
      .stream_height (stream_height),
      .stream_ten_bit(stream_ten_bit),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tlast  (s_axis_tlast),
      .rs_we         (rs_we),
      .rs_bank       (rs_bank),
      .rs_addr       (rs_addr),
      .rs_data_a     (rs_data_a),
      .rs_data_b     (rs_data_b),
      .rs_two        (rs_two),
      .rs_half       (rs_half),
      .ring_we       (ring_we),
      .ring_waddr    (ring_waddr),
      .ring_wdata    (ring_wdata),
      .ring_re       (intake_ring_re),
      .ring_raddr    (intake_ring_raddr),
      .ring_rdata    (ring_rdata),
      .pair_ready    (pair_ready),
      .pair_slot     (pair_slot),
      .pair_commit   (pair_commit),
      .row_ready     (row_ready),
      .row_half      (row_half),
      .row_width     (row_width),
      .row_release   (row_release),
      .half_state0   (half_state0),
      .half_state1   (half_state1),
      .fifo_count    (fifo_count),
      .err_line      (err_line),
      .err_sof       (err_sof)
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
      .pair_release  (pair_release),
      .rs_rd_en      (rs_rd_en),
      .rs_rd_addr    (rs_rd_addr),
      .rs_rd_data    (rs_rd_data),
      .ring_re       (load_ring_re),
      .ring_raddr    (load_ring_raddr),
      .ring_rdata    (ring_rdata),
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

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
    assume (stream_width[2:0] == 3'd0 && stream_width >= 12'd16 && stream_width <= 12'd64);
    assume (stream_height[2:0] == 3'd0 && stream_height >= 12'd8);
    assume (start_width[2:0] == 3'd0 && start_width >= 7'd8 && start_width <= 7'd64);
    assume (start_height[2:0] == 3'd0 && start_height >= 7'd8 && start_height <= 7'd64);
  end

  // Observe the previous cycle
  reg past_valid;
  reg past_full0;
  reg past_full1;
  always @(posedge clk) begin
    past_valid <= started && rst_n;
    past_full0 <= half_state0 == HALF_FULL && !aborting && !(row_release && !read_half);
    past_full1 <= half_state1 == HALF_FULL && !aborting && !(row_release && read_half);
  end

  wire [1:0] write_state = rs_half ? half_state1 : half_state0;
  wire [1:0] read_state = read_half ? half_state1 : half_state0;
  wire [1:0] pair_distance = (pair_slot >= pair_cons_slot) ? pair_slot - pair_cons_slot :
      pair_slot + 2'd3 - pair_cons_slot;
  wire pair_held = pair_distance < pair_count;
  wire load_reading = load.state_reg == 3'd2 || load.state_reg == 3'd3 || load.state_reg == 3'd4;

  always @(posedge clk) begin
    if (started && rst_n) begin
      // A half is written only while the intake fills it
      assert (!rs_we || write_state == HALF_FILLING);

      // LOAD reads only a complete half, and the half stays complete until LOAD frees it
      assert (rs_rd_en == 8'd0 || read_state == HALF_FULL);
      assert (!load_reading || read_state == HALF_FULL);
      assert (!row_release || read_state == HALF_FULL);
      if (past_valid) begin
        assert (!past_full0 || half_state0 == HALF_FULL);
        assert (!past_full1 || half_state1 == HALF_FULL);
      end

      // An above-line pair is written only while free, and LOAD reads the oldest held pair
      assert (!ring_we || (pair_ready && !pair_held));
      assert (!load_ring_re || (pair_valid && read_pair == pair_cons_slot));
    end
  end

  // Reach the first row store and ring writes; longer sequences are covered in simulation
  always @(posedge clk) begin
    if (started && rst_n) begin
      cover (rs_we);
      cover (ring_we && !aborting);
    end
  end

  // Inductive helpers: queued words belong to a half being filled, and the owners agree
  localparam integer ENTRY_W = 6 + ROW_ADDR_W + 160;

  function [1:0] state_of(input half);
    state_of = half ? half_state1 : half_state0;
  endfunction

  integer k;
  integer j;
  reg [1:0] slot_k;
  reg [1:0] slot_j;
  reg [ENTRY_W-1:0] entry_k;
  reg [ENTRY_W-1:0] entry_j;

  always @(posedge clk) begin
    if (started && rst_n) begin
      for (k = 0; k < 4; k = k + 1) begin
        slot_k  = intake.fifo_head_reg + k[1:0];
        entry_k = intake.fifo_reg[slot_k];
        if (k < intake.fifo_count_reg) begin
          assert (state_of(entry_k[ENTRY_W-2]) == HALF_FILLING);
          assert (intake.row_open_reg || entry_k[ENTRY_W-2] != intake.fill_half_reg);
          assert (!intake.row_open_reg || entry_k[ENTRY_W-2] != intake.fill_half_reg || !entry_k[ENTRY_W-1]);
          if (k == intake.fifo_count_reg - 1) begin
            assert (entry_k[ENTRY_W-1] || (intake.row_open_reg && entry_k[ENTRY_W-2] == intake.fill_half_reg));
          end
          for (j = 0; j < 4; j = j + 1) begin
            slot_j  = intake.fifo_head_reg + j[1:0];
            entry_j = intake.fifo_reg[slot_j];
            if (j > k && j < intake.fifo_count_reg && entry_k[ENTRY_W-1]) begin
              assert (entry_j[ENTRY_W-2] != entry_k[ENTRY_W-2]);
            end
            if (j == k + 1 && j < intake.fifo_count_reg && entry_j[ENTRY_W-2] != entry_k[ENTRY_W-2]) begin
              assert (entry_k[ENTRY_W-1]);
            end
          end
        end
      end
      assert (intake.fifo_count_reg <= 3'd4);
      assert (intake.fifo_tail_reg == intake.fifo_head_reg + intake.fifo_count_reg[1:0]);
      assert (intake.row_open_reg == !intake.row_start);
      assert (intake.state_reg <= 3'd4 && intake.member_reg <= 2'd2);
      assert (!intake.picture_end_seen_reg || (intake.row_start && intake.row_reg == 6'd0));
      if (intake.state_reg == 3'd0) begin
        assert (intake.row_start && intake.row_reg == 6'd0);
      end else begin
        assert (intake.width_reg[2:0] == 3'd0 && intake.width_reg >= 12'd16 && intake.width_reg <= 12'd64);
        assert (intake.height_reg[2:0] == 3'd0 && intake.height_reg >= 12'd8);
        assert (intake.beat_reg <= intake.beat_last && intake.pair_reg <= intake.pair_last);
        assert (intake.row_reg <= intake.row_last);
      end
      assert (!intake.row_open_reg || state_of(intake.fill_half_reg) == HALF_FILLING);
      assert (!intake.row_open_reg || pair_ready);
      assert (half_state0 != 2'd3 && half_state1 != 2'd3);
      assert (pairs.count_reg <= 2'd3 && pairs.write_slot_reg <= 2'd2 && pairs.read_slot_reg <= 2'd2);
      assert (pairs.write_slot_reg == (pairs.read_slot_reg + pairs.count_reg) % 3);
      assert (!load_reading || read_half == intake.load_half_reg);
      assert (!load_reading || load.row_reg == 6'd0 || (pair_valid && read_pair == pair_cons_slot));
    end
  end

endmodule
