// Stream LOAD stage checker

`include "jv_defs.vh"

module jv_stream_src_chk (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         aborting,
    input wire                         s_axis_tvalid,
    input wire                         s_axis_tready,
    input wire                         s_axis_sof,
    input wire                         ctu_valid,
    input wire                         ctu_ready,
    input wire [       `JV_DESC_W-1:0] ctu_desc,
    input wire                         out_valid,
    input wire                         out_ready,
    input wire [       `JV_DESC_W-1:0] out_desc,
    input wire [                  2:0] out_slot,
    input wire                         stat_valid,
    input wire [`JV_CYCLE_COUNT_W-1:0] stat_cycles,
    input wire [                  7:0] rs_we,
    input wire [                  7:0] rs_half,
    input wire [                  7:0] rs_rd_en,
    input wire                         read_half,
    input wire [                  1:0] half_state0,
    input wire [                  1:0] half_state1,
    input wire                         row_release,
    input wire                         row_last,
    input wire [                  2:0] fifo_count,
    input wire                         ring_we,
    input wire [                  1:0] ring_write_pair,
    input wire                         pair_ready,
    input wire [                  1:0] pair_slot,
    input wire                         pair_commit,
    input wire                         pair_valid,
    input wire [                  1:0] pair_cons_slot,
    input wire [                  1:0] pair_count,
    input wire                         load_ring_re,
    input wire [                  1:0] read_pair,
    input wire [                  1:0] intake_state,
    input wire                         intake_open_ok,
    input wire                         intake_half_free,
    input wire                         intake_row_open,
    input wire                         intake_row_start,
    input wire                         intake_row_open_reg,
    input wire                         head_sof,
    input wire                         intake_take,
    input wire [                  1:0] input_count,
    input wire                         ring_count_zero,
    input wire                         write_phase,
    input wire                         intake_ring_we,
    input wire                         fill_ring_we,
    input wire                         fill_ring_re,
    input wire [                  7:0] fill_we,
    input wire                         fill_half,
    input wire                         three_writes,
    input wire                         hand_early,
    input wire [                  1:0] jobs0,
    input wire [                  1:0] jobs1,
    input wire                         job_add0,
    input wire                         job_add1,
    input wire                         job_finish0,
    input wire                         job_finish1,
    input wire                         cut,
    input wire                         fill_walking,
    input wire                         fill_blocks,
    input wire                         fill_grant,
    input wire                         own_pair_release,
    input wire                         load_from_ring
);

  localparam [1:0] HALF_FILLING = 2'd1;
  localparam [1:0] HALF_FULL = 2'd2;
  localparam [1:0] HALF_FREE = 2'd0;

  wire [7:0] filling_banks = (half_state0 == HALF_FILLING ? ~rs_half : 8'd0)
      | (half_state1 == HALF_FILLING ? rs_half : 8'd0);
  wire [1:0] read_state = read_half ? half_state1 : half_state0;

  // A pair is held from the opening of its row until LOAD releases it
  wire [1:0] pair_distance = (ring_write_pair >= pair_cons_slot) ? ring_write_pair - pair_cons_slot :
      ring_write_pair + 2'd3 - pair_cons_slot;
  wire pair_held = pair_distance < pair_count;
  wire [1:0] fill_state = fill_half ? half_state1 : half_state0;

  // Row halves: written only while the intake fills them, read only once complete, freed only by LOAD
  a_half_write :
  assert property (@(posedge clk) disable iff (!rst_n) (rs_we & ~filling_banks) == 8'd0)
  else $error("jv_stream_src: row store write into a half not being filled, banks %02x", rs_we & ~filling_banks);
  a_half_read :
  assert property (@(posedge clk) disable iff (!rst_n) rs_rd_en != 8'd0 |-> read_state == HALF_FULL)
  else $error("jv_stream_src: LOAD reads half %0d in state %0d", read_half, read_state);
  a_half0_held :
  assert property (@(posedge clk) disable iff (!rst_n) half_state0 == HALF_FULL && !aborting
      && !(row_release && !read_half) |=> half_state0 == HALF_FULL)
  else $error("jv_stream_src: half 0 freed without a release");
  a_half1_held :
  assert property (@(posedge clk) disable iff (!rst_n) half_state1 == HALF_FULL && !aborting
      && !(row_release && read_half) |=> half_state1 == HALF_FULL)
  else $error("jv_stream_src: half 1 freed without a release");
  a_release_row :
  assert property (@(posedge clk) disable iff (!rst_n) row_release |-> row_last && read_state == HALF_FULL)
  else $error("jv_stream_src: half released before the last CTU of its row");

  // Above-line pairs: written only by the row that holds them, never while LOAD reads them
  a_pair_write :
  assert property (@(posedge clk) disable iff (!rst_n) ring_we && !aborting
      |-> (pair_held || (pair_commit && pair_ready && ring_write_pair == pair_slot))
          && !(load_from_ring && ring_write_pair == read_pair))
  else $error("jv_stream_src: above-line write into pair %0d, which no open row holds", ring_write_pair);
  a_pair_read :
  assert property (@(posedge clk) disable iff (!rst_n) load_ring_re |-> pair_valid && read_pair == pair_cons_slot)
  else
    $error(
        "jv_stream_src: LOAD reads pair %0d, the oldest held pair is %0d", read_pair, pair_cons_slot
    );

  // The word FIFO never holds more than four entries, the bound of any sequence of line lengths
  a_fifo_level :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= 3'd4)
  else $error("jv_stream_src: word FIFO level %0d", fifo_count);

  // Stream ready: low in reset, otherwise only while the input FIFO is full and its head waits
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("jv_stream_src: s_axis_tready high in reset");

  // The head waits only for a row half and pair, or while the rows of a cut picture take theirs
  wire head_opens = head_sof || (intake_row_start && !intake_row_open_reg);
  wire store_full = head_opens && (!intake_half_free || !pair_ready || fill_blocks);
  a_ready_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !s_axis_tready && !aborting
      |-> input_count == 2'd3 && !intake_take && (store_full || (hand_early && fill_walking)))
  else $error("jv_stream_src: s_axis_tready low with room in the store");

  // A cut waits for the previous one only while both halves are held
  a_cut_wait :
  assert property (@(posedge clk) disable iff (!rst_n) hand_early && fill_walking && !aborting
      |-> half_state0 != HALF_FREE && half_state1 != HALF_FREE)
  else $error("jv_stream_src: start of frame waits for the fill engine with a free half");

  // Fill engine: writes in write-phase cycles, beside the intake, into a half being filled
  wire [7:0] intake_banks = rs_we;
  a_fill_phase :
  assert property (@(posedge clk) disable iff (!rst_n) fill_we != 8'd0 |-> write_phase)
  else $error("jv_stream_src: fill write in a LOAD cycle");
  a_fill_banks :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_we & intake_banks) == 8'd0)
  else $error("jv_stream_src: fill and intake write bank mask %02x in one cycle", fill_we & intake_banks);
  a_fill_half :
  assert property (@(posedge clk) disable iff (!rst_n) fill_we != 8'd0 |-> fill_state == HALF_FILLING)
  else $error("jv_stream_src: fill write into half %0d in state %0d", fill_half, fill_state);
  a_fill_ring_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_ring_we && intake_ring_we)
      && !(fill_ring_re && !write_phase))
  else $error("jv_stream_src: fill engine on a ring port that the intake or LOAD holds");
  // Replayed lines per half: no wrap, and a row completes only after its replayed lines are written
  a_jobs_bound :
  assert property (@(posedge clk) disable iff (!rst_n || aborting) !(jobs0 == 2'd3 && job_add0 && !job_finish0)
      && !(jobs1 == 2'd3 && job_add1 && !job_finish1) && !(jobs0 == 2'd0 && job_finish0)
      && !(jobs1 == 2'd0 && job_finish1))
  else $error("jv_stream_src: replayed line count of a half wraps");

  a_full_after_jobs0 :
  assert property (@(posedge clk) disable iff (!rst_n) half_state0 == HALF_FILLING && jobs0 != 2'd0 && !aborting
      |=> half_state0 != HALF_FULL)
  else $error("jv_stream_src: half 0 completed with a replayed line outstanding");

  a_full_after_jobs1 :
  assert property (@(posedge clk) disable iff (!rst_n) half_state1 == HALF_FILLING && jobs1 != 2'd0 && !aborting
      |=> half_state1 != HALF_FULL)
  else $error("jv_stream_src: half 1 completed with a replayed line outstanding");

  // Rows open in stream order: the next picture waits for every row of a cut picture, and cuts do not overlap
  a_cut_order :
  assert property (@(posedge clk) disable iff (!rst_n) !(intake_row_open && (fill_blocks || fill_grant))
      && !(cut && fill_walking))
  else $error("jv_stream_src: rows of two pictures opened out of order");

  // A row's own pair goes back only right after its half
  a_own_pair :
  assert property (@(posedge clk) disable iff (!rst_n || aborting) own_pair_release |-> $past(row_release))
  else $error("jv_stream_src: own pair released without a row release");
  a_ready_abort :
  assert property (@(posedge clk) disable iff (!rst_n) aborting |-> s_axis_tready)
  else $error("jv_stream_src: input held during an abort");

  // Descriptor and output handshakes
  a_ctu_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ctu_valid && !ctu_ready && !aborting
      |=> aborting || (ctu_valid && $stable(
      ctu_desc
  )))
  else $error("jv_stream_src: CTU descriptor dropped or changed before ready");
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready && !aborting
      |=> aborting || (out_valid && $stable(
      out_desc
  ) && $stable(
      out_slot
  )))
  else $error("jv_stream_src: loaded CTU withdrawn before ready");
  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n) stat_valid |-> stat_cycles <= `JV_STAGE_BOUND)
  else $error("jv_stream_src: LOAD took %0d busy cycles", stat_cycles);

  // Hold each CTU to the schedule figure of its 8x8 blocks, plus 64 cycles of fill and drain
  reg  [ 6:0] load_width_reg;
  reg  [ 6:0] load_height_reg;
  wire [12:0] load_blocks = {10'd0, load_width_reg[6:3]} * {10'd0, load_height_reg[6:3]};
  wire [15:0] load_figure = 16'd3 * {3'd0, load_blocks} + 16'd32;
  wire [15:0] load_limit = load_figure + 16'd64;

  always @(posedge clk) begin
    if (ctu_valid && ctu_ready) begin
      load_width_reg  <= ctu_desc[`JV_DESC_WIDTH];
      load_height_reg <= ctu_desc[`JV_DESC_HEIGHT];
    end
  end

  a_load_figure :
  assert property (@(posedge clk) disable iff (!rst_n) stat_valid |-> stat_cycles <= load_limit)
  else
    $error(
        "jv_stream_src: LOAD took %0d busy cycles on a %0dx%0d CTU, figure %0d",
        stat_cycles,
        load_width_reg,
        load_height_reg,
        load_figure
    );

  a_abort_ready :
  assert property (@(posedge clk) disable iff (!rst_n) aborting |-> !ctu_ready)
  else $error("jv_stream_src: CTU accepted during abort");
  a_abort_flush :
  assert property (@(posedge clk) disable iff (!rst_n) aborting |=> !out_valid && ring_count_zero && pair_count == 2'd0)
  else $error("jv_stream_src: slots or pairs held after an abort");

  // Cover the store filling and the padding of a cut picture
  c_store_full :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready && !intake_open_ok);
  c_cut_walk :
  cover property (@(posedge clk) disable iff (!rst_n) cut);
  c_fill_deferred :
  cover property (@(posedge clk) disable iff (!rst_n) write_phase && fill_we != 8'd0 && rs_we);
  c_direct_claim :
  cover property (@(posedge clk) disable iff (!rst_n) fill_grant && row_release);
  c_three_writes :
  cover property (@(posedge clk) disable iff (!rst_n) three_writes);

endmodule

bind jv_stream_src jv_stream_src_chk u_jv_stream_src_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .aborting        (aborting),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .s_axis_sof      (s_axis_tvalid && s_axis_tuser[0]),
    .ctu_valid       (ctu_valid),
    .ctu_ready       (ctu_ready),
    .ctu_desc        (ctu_desc),
    .out_valid       (out_valid),
    .out_ready       (out_ready),
    .out_desc        (out_desc),
    .out_slot        (out_slot),
    .stat_valid      (stat_valid),
    .stat_cycles     (stat_cycles),
    .rs_we           (rs_we),
    .rs_half         (rs_half),
    .rs_rd_en        (rs_rd_en),
    .read_half       (read_half),
    .half_state0     (half_state0),
    .half_state1     (half_state1),
    .row_release     (row_release),
    .row_last        (u_load.row_last_reg),
    .fifo_count      (fifo_count),
    .ring_we         (ring_we),
    .ring_write_pair (intake_ring_we ? u_intake.ring_pair : u_fill.exec_pair_reg),
    .pair_ready      (pair_ready),
    .pair_slot       (pair_slot),
    .pair_commit     (pair_commit),
    .pair_valid      (pair_valid),
    .pair_cons_slot  (pair_cons_slot),
    .pair_count      (pair_count),
    .load_ring_re    (load_ring_re),
    .read_pair       (read_pair),
    .intake_state    (u_intake.state_reg),
    .intake_open_ok  (u_intake.open_ok),
    .intake_half_free(u_intake.half_free),
    .intake_row_open (u_intake.row_open),
    .intake_row_start(u_intake.row_start),
    .intake_row_open_reg(u_intake.row_open_reg),
    .head_sof        (u_intake.head_sof),
    .intake_take     (u_intake.take),
    .input_count     (input_count),
    .ring_count_zero (ring_count == 3'd0),
    .write_phase     (phase_reg),
    .intake_ring_we  (intake_ring_we),
    .fill_ring_we    (fill_ring_we),
    .fill_ring_re    (fill_ring_re),
    .fill_we         (fill_we),
    .fill_half       (u_fill.exec_half_reg),
    .three_writes    (u_intake.pop2),
    .hand_early      (u_intake.hand_early),
    .jobs0           (u_intake.half_jobs_reg[0]),
    .jobs1           (u_intake.half_jobs_reg[1]),
    .job_add0        (u_intake.jobs_add0 != 2'd0),
    .job_add1        (u_intake.jobs_add1 != 2'd0),
    .job_finish0     (fill_finish && !fill_finish_half),
    .job_finish1     (fill_finish && fill_finish_half),
    .cut             (cut),
    .fill_walking    (fill_walking),
    .fill_blocks     (fill_blocks),
    .fill_grant      (fill_grant),
    .own_pair_release(own_pair_release),
    .load_from_ring  (u_load.state_reg >= 3'd2 && u_load.state_reg <= 3'd4 && u_load.row_reg != 6'd0)
);
