// Recon-out ring and writer

`include "jv_defs.vh"

module jv_recw (
    input  wire clk,
    input  wire rst_n,
    // The port keeps the name of the microarchitecture, a C++ word to Verilator
    // verilator lint_off SYMRSVDWORD
    input  wire abort,
    // verilator lint_on SYMRSVDWORD
    output wire idle,

    // Picture parameters
    input wire                    pic_ten_bit,
    input wire [  `JV_ADDR_W-1:0] pic_rec_luma,
    input wire [  `JV_ADDR_W-1:0] pic_rec_chroma,
    input wire [  `JV_ADDR_W-1:0] pic_side,
    input wire [`JV_STRIDE_W-1:0] pic_rec_luma_stride,
    input wire [`JV_STRIDE_W-1:0] pic_rec_chroma_stride,

    // Recon-out write port
    output wire                       ro_ready,
    output wire                       ro_slot,
    input  wire                       ro_wr_en,
    input  wire [                1:0] ro_wr_plane,
    input  wire [                5:0] ro_wr_y,
    input  wire [                1:0] ro_wr_x16,
    input  wire [               15:0] ro_wr_mask,
    input  wire [16*`JV_SAMPLE_W-1:0] ro_wr_data,
    input  wire                       ro_side_en,
    input  wire [                1:0] ro_side_beat,
    input  wire [ `JV_AXI_DATA_W-1:0] ro_side_data,
    input  wire                       ro_commit,
    input  wire [     `JV_DESC_W-1:0] ro_desc,

    // Reconstruction writes
    output wire                      rec_aw_valid,
    input  wire                      rec_aw_ready,
    output wire [    `JV_ADDR_W-1:0] rec_aw_addr,
    output wire [               3:0] rec_aw_len,
    output wire                      rec_w_valid,
    input  wire                      rec_w_ready,
    output wire [`JV_AXI_DATA_W-1:0] rec_w_data,
    output wire [`JV_AXI_STRB_W-1:0] rec_w_strb,
    output wire                      rec_w_last,
    input  wire                      rec_b_valid,
    input  wire                      rec_b_error,

    // Side-data writes
    output wire                      side_aw_valid,
    input  wire                      side_aw_ready,
    output wire [    `JV_ADDR_W-1:0] side_aw_addr,
    output wire [               3:0] side_aw_len,
    output wire                      side_w_valid,
    input  wire                      side_w_ready,
    output wire [`JV_AXI_DATA_W-1:0] side_w_data,
    output wire [`JV_AXI_STRB_W-1:0] side_w_strb,
    output wire                      side_w_last,
    input  wire                      side_b_valid,
    input  wire                      side_b_error,

    // CTU done records
    output wire                       rec_done_valid,
    input  wire                       rec_done_ready,
    output wire [`JV_DONE_DATA_W-1:0] rec_done_data
);

  localparam integer QUEUE_DEPTH = 8;
  // Burst queue entry
  localparam integer E_LEN_M1 = 0;
  localparam integer E_BEAT   = 2;
  localparam integer E_Y      = 4;
  localparam integer E_CHROMA = 10;
  localparam integer E_SLOT   = 11;
  localparam integer ENTRY_W  = 12;
  localparam integer PENDING_W = 8;

  // Slot state
  reg [`JV_DESC_W-1:0] desc_reg[0:1];
  reg [1:0] filled_reg;
  reg [1:0] rec_started_reg;
  reg [1:0] side_started_reg;
  reg [1:0] rec_issued_reg;
  reg [1:0] side_issued_reg;
  reg [1:0] drop_reg;
  reg [1:0] error_reg;
  reg [PENDING_W-1:0] rec_pending_reg[0:1];
  reg [2:0] side_pending_reg[0:1];
  reg rec_next_reg;
  reg side_next_reg;
  reg done_valid_reg;
  reg [`JV_DONE_DATA_W-1:0] done_data_reg;

  wire prod_ready;
  wire prod_slot;
  wire cons_valid;
  wire oldest;
  wire [1:0] ring_count;

  // Accept CTUs only outside an abort
  wire commit = ro_commit && prod_ready && !abort;
  wire release_slot = done_valid_reg && rec_done_ready;
  wire flush;

  jv_ring #(
      .SLOTS(`JV_RECOUT_SLOTS)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .prod_ready  (prod_ready),
      .prod_slot   (prod_slot),
      .prod_commit (commit),
      .cons_valid  (cons_valid),
      .cons_slot   (oldest),
      .cons_release(release_slot),
      .flush       (flush),
      .count       (ring_count)
  );

  // Slot RAMs
  wire                       rd_en;
  wire                       rd_slot;
  wire                       rd_chroma;
  wire [                5:0] rd_y;
  wire                       rd_pair;
  wire [16*`JV_SAMPLE_W-1:0] rd_bank_a;
  wire [16*`JV_SAMPLE_W-1:0] rd_bank_b;
  wire                       side_rd_en;
  wire                       side_rd_slot;
  wire [                1:0] side_rd_beat;
  wire [ `JV_AXI_DATA_W-1:0] side_rd_data;

  jv_recw_store u_store (
      .clk         (clk),
      .wr_en       (ro_wr_en),
      .wr_slot     (prod_slot),
      .wr_plane    (ro_wr_plane),
      .wr_y        (ro_wr_y),
      .wr_x16      (ro_wr_x16),
      .wr_mask     (ro_wr_mask),
      .wr_data     (ro_wr_data),
      .side_wr_en  (ro_side_en),
      .side_wr_slot(prod_slot),
      .side_wr_beat(ro_side_beat),
      .side_wr_data(ro_side_data),
      .rd_en       (rd_en),
      .rd_slot     (rd_slot),
      .rd_chroma   (rd_chroma),
      .rd_y        (rd_y),
      .rd_pair     (rd_pair),
      .rd_bank_a   (rd_bank_a),
      .rd_bank_b   (rd_bank_b),
      .side_rd_en  (side_rd_en),
      .side_rd_slot(side_rd_slot),
      .side_rd_beat(side_rd_beat),
      .side_rd_data(side_rd_data)
  );

  // Start the walkers on committed slots in ring order
  wire [`JV_DESC_W-1:0] rec_desc = desc_reg[rec_next_reg];
  wire [`JV_DESC_W-1:0] side_desc = desc_reg[side_next_reg];
  wire rec_ready;
  wire side_ready;
  wire rec_start = rec_ready && filled_reg[rec_next_reg] && !rec_started_reg[rec_next_reg] && !abort;
  wire side_start = side_ready && filled_reg[side_next_reg] && !side_started_reg[side_next_reg] && !abort;

  // Reconstruction bursts
  wire       burst_slot;
  wire       burst_chroma;
  wire [5:0] burst_y;
  wire [1:0] burst_beat;
  wire [1:0] burst_len_m1;
  wire       burst_final;
  wire       rec_busy;
  wire       queue_valid;
  wire [ENTRY_W-1:0] queue_head;
  wire [ENTRY_W-1:0] queue_entry;
  wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  wire queue_pop;
  localparam integer QUEUE_LIMIT = QUEUE_DEPTH - 2;
  wire queue_room = queue_count <= QUEUE_LIMIT[$clog2(QUEUE_DEPTH+1)-1:0];
  wire rec_take = rec_aw_valid && rec_aw_ready;

  jv_recw_addr u_addr (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .ten_bit      (pic_ten_bit),
      .luma_base    (pic_rec_luma),
      .chroma_base  (pic_rec_chroma),
      .luma_stride  (pic_rec_luma_stride),
      .chroma_stride(pic_rec_chroma_stride),
      .start        (rec_start),
      .start_slot   (rec_next_reg),
      .start_col    (rec_desc[`JV_DESC_COL]),
      .start_row    (rec_desc[`JV_DESC_ROW]),
      .start_width  (rec_desc[`JV_DESC_WIDTH]),
      .start_height (rec_desc[`JV_DESC_HEIGHT]),
      .ready        (rec_ready),
      .aw_valid     (rec_aw_valid),
      .aw_ready     (rec_aw_ready),
      .aw_addr      (rec_aw_addr),
      .aw_len       (rec_aw_len),
      .burst_slot   (burst_slot),
      .burst_chroma (burst_chroma),
      .burst_y      (burst_y),
      .burst_beat   (burst_beat),
      .burst_len_m1 (burst_len_m1),
      .burst_final  (burst_final),
      .queue_room   (queue_room),
      .busy         (rec_busy)
  );

  // Bursts granted and waiting for their data
  assign queue_entry[E_LEN_M1+:2] = burst_len_m1;
  assign queue_entry[E_BEAT+:2]   = burst_beat;
  assign queue_entry[E_Y+:6]      = burst_y;
  assign queue_entry[E_CHROMA]    = burst_chroma;
  assign queue_entry[E_SLOT]      = burst_slot;

  jv_recw_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push      (rec_take),
      .push_data (queue_entry),
      .pop       (queue_pop),
      .head_valid(queue_valid),
      .head_data (queue_head),
      .count     (queue_count)
  );

  wire beat_idle;
  wire [`JV_DESC_W-1:0] desc0 = desc_reg[0];
  wire [`JV_DESC_W-1:0] desc1 = desc_reg[1];

  jv_recw_beat u_beat (
      .clk         (clk),
      .rst_n       (rst_n),
      .ten_bit     (pic_ten_bit),
      .width0      (desc0[`JV_DESC_WIDTH]),
      .width1      (desc1[`JV_DESC_WIDTH]),
      .burst_valid (queue_valid),
      .burst_slot  (queue_head[E_SLOT]),
      .burst_chroma(queue_head[E_CHROMA]),
      .burst_y     (queue_head[E_Y+:6]),
      .burst_beat  (queue_head[E_BEAT+:2]),
      .burst_len_m1(queue_head[E_LEN_M1+:2]),
      .burst_pop   (queue_pop),
      .rd_en       (rd_en),
      .rd_slot     (rd_slot),
      .rd_chroma   (rd_chroma),
      .rd_y        (rd_y),
      .rd_pair     (rd_pair),
      .rd_bank_a   (rd_bank_a),
      .rd_bank_b   (rd_bank_b),
      .w_valid     (rec_w_valid),
      .w_ready     (rec_w_ready),
      .w_data      (rec_w_data),
      .w_strb      (rec_w_strb),
      .w_last      (rec_w_last),
      .idle        (beat_idle)
  );

  // Side-data bursts
  wire side_aw_slot;
  wire side_aw_final;
  wire side_busy;
  wire side_take = side_aw_valid && side_aw_ready;

  jv_recw_side u_side (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .side_base    (pic_side),
      .start        (side_start),
      .start_slot   (side_next_reg),
      .start_address(side_desc[`JV_DESC_ADDR]),
      .ready        (side_ready),
      .rd_en        (side_rd_en),
      .rd_slot      (side_rd_slot),
      .rd_beat      (side_rd_beat),
      .rd_data      (side_rd_data),
      .aw_valid     (side_aw_valid),
      .aw_ready     (side_aw_ready),
      .aw_addr      (side_aw_addr),
      .aw_len       (side_aw_len),
      .aw_slot      (side_aw_slot),
      .aw_final     (side_aw_final),
      .w_valid      (side_w_valid),
      .w_ready      (side_w_ready),
      .w_data       (side_w_data),
      .w_strb       (side_w_strb),
      .w_last       (side_w_last),
      .busy         (side_busy)
  );

  // Responses come in request order per client, so the oldest CTU with bursts in flight owns each one
  wire rec_target = (rec_pending_reg[oldest] != {PENDING_W{1'b0}}) ? oldest : !oldest;
  wire side_target = (side_pending_reg[oldest] != 3'd0) ? oldest : !oldest;

  // Find the CTUs whose writes are all acknowledged
  reg [1:0] complete;
  integer s;

  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      complete[s] = filled_reg[s] && rec_issued_reg[s] && side_issued_reg[s] && !drop_reg[s] &&
                    rec_pending_reg[s] == {PENDING_W{1'b0}} && side_pending_reg[s] == 3'd0;
    end
  end

  // Flush once an abort has drained every burst and sent the kept records
  wire engines_idle = !rec_busy && !side_busy && !queue_valid && beat_idle;
  wire counts_zero = rec_pending_reg[0] == {PENDING_W{1'b0}} && rec_pending_reg[1] == {PENDING_W{1'b0}} &&
                     side_pending_reg[0] == 3'd0 && side_pending_reg[1] == 3'd0;
  wire kept = |(filled_reg & ~drop_reg);
  assign flush = abort && engines_idle && counts_zero && !kept && !done_valid_reg;

  // Track every slot
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      filled_reg       <= 2'b00;
      rec_started_reg  <= 2'b00;
      side_started_reg <= 2'b00;
      rec_issued_reg   <= 2'b00;
      side_issued_reg  <= 2'b00;
      drop_reg         <= 2'b00;
      error_reg        <= 2'b00;
      rec_next_reg     <= 1'b0;
      side_next_reg    <= 1'b0;
    end else begin
      if (commit) begin
        filled_reg[prod_slot] <= 1'b1;
      end
      if (rec_start) begin
        rec_started_reg[rec_next_reg] <= 1'b1;
        rec_next_reg                  <= !rec_next_reg;
      end
      if (side_start) begin
        side_started_reg[side_next_reg] <= 1'b1;
        side_next_reg                   <= !side_next_reg;
      end
      if (rec_take && burst_final) begin
        rec_issued_reg[burst_slot] <= 1'b1;
      end
      if (side_take && side_aw_final) begin
        side_issued_reg[side_aw_slot] <= 1'b1;
      end
      if (rec_b_valid && rec_b_error) begin
        error_reg[rec_target] <= 1'b1;
      end
      if (side_b_valid && side_b_error) begin
        error_reg[side_target] <= 1'b1;
      end
      if (abort) begin
        drop_reg <= drop_reg | (filled_reg & ~complete);
      end
      if (release_slot) begin
        filled_reg[oldest]       <= 1'b0;
        rec_started_reg[oldest]  <= 1'b0;
        side_started_reg[oldest] <= 1'b0;
        rec_issued_reg[oldest]   <= 1'b0;
        side_issued_reg[oldest]  <= 1'b0;
        drop_reg[oldest]         <= 1'b0;
        error_reg[oldest]        <= 1'b0;
      end
    end
  end

  // Count bursts in flight per slot. The counts add a step of -1, 0 or +1 in every cycle instead of holding,
  // because the mapped hold path fed the count back around its reset, which left the counts X from reset in a
  // gate-level simulation.
  reg [PENDING_W-1:0] rec_step[0:1];
  reg [2:0] side_step[0:1];
  reg rec_up;
  reg rec_down;
  reg side_up;
  reg side_down;

  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      rec_up       = rec_take && burst_slot == s[0];
      rec_down     = rec_b_valid && rec_target == s[0];
      side_up      = side_take && side_aw_slot == s[0];
      side_down    = side_b_valid && side_target == s[0];
      rec_step[s]  = (rec_up == rec_down) ? {PENDING_W{1'b0}} : rec_up ? {{(PENDING_W - 1) {1'b0}}, 1'b1} :
          {PENDING_W{1'b1}};
      side_step[s] = (side_up == side_down) ? 3'd0 : side_up ? 3'd1 : 3'd7;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_pending_reg[0]  <= {PENDING_W{1'b0}};
      rec_pending_reg[1]  <= {PENDING_W{1'b0}};
      side_pending_reg[0] <= 3'd0;
      side_pending_reg[1] <= 3'd0;
    end else begin
      for (s = 0; s < 2; s = s + 1) begin
        rec_pending_reg[s]  <= rec_pending_reg[s] + rec_step[s];
        side_pending_reg[s] <= side_pending_reg[s] + side_step[s];
      end
    end
  end

  // Keep the descriptor of each committed CTU
  always @(posedge clk) begin
    if (commit) begin
      desc_reg[prod_slot] <= ro_desc;
    end
  end

  // Send the done record of the oldest CTU
  wire [`JV_DESC_W-1:0] oldest_desc = desc_reg[oldest];
  wire done_load = !done_valid_reg && cons_valid && complete[oldest];

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else if (done_load) begin
      done_valid_reg <= 1'b1;
    end else if (rec_done_ready) begin
      done_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (done_load) begin
      done_data_reg                 <= {`JV_DONE_DATA_W{1'b0}};
      done_data_reg[`JV_DONE_ADDR]  <= oldest_desc[`JV_DESC_ADDR];
      done_data_reg[`JV_DONE_COL]   <= oldest_desc[`JV_DESC_COL];
      done_data_reg[`JV_DONE_ROW]   <= oldest_desc[`JV_DESC_ROW];
      done_data_reg[`JV_DONE_PIC]   <= oldest_desc[`JV_DESC_PIC];
      done_data_reg[`JV_DONE_LAST]  <= oldest_desc[`JV_DESC_LAST];
      done_data_reg[`JV_DONE_ERROR] <= error_reg[oldest];
    end
  end

  // Each descriptor is read for a few fields only
  wire unused_bits = &{1'b0, ring_count, rec_desc, side_desc, desc0, desc1, oldest_desc};

  assign ro_ready       = prod_ready && !abort && rst_n;
  assign ro_slot        = prod_slot;
  assign rec_done_valid = done_valid_reg;
  assign rec_done_data  = done_data_reg;
  assign idle           = filled_reg == 2'b00 && engines_idle && counts_zero && !done_valid_reg;

endmodule
