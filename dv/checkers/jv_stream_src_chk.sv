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
    input wire                         rs_we,
    input wire                         rs_half,
    input wire [                  7:0] rs_rd_en,
    input wire                         read_half,
    input wire [                  1:0] half_state0,
    input wire [                  1:0] half_state1,
    input wire                         row_release,
    input wire                         row_last,
    input wire [                  2:0] fifo_count,
    input wire                         ring_we,
    input wire                         pair_ready,
    input wire [                  1:0] pair_slot,
    input wire                         pair_valid,
    input wire [                  1:0] pair_cons_slot,
    input wire [                  1:0] pair_count,
    input wire                         load_ring_re,
    input wire [                  1:0] read_pair,
    input wire [                  2:0] intake_state,
    input wire                         intake_open_ok,
    input wire                         intake_half_free,
    input wire                         ring_count_zero
);

  localparam [1:0] HALF_FILLING = 2'd1;
  localparam [1:0] HALF_FULL = 2'd2;
  localparam [2:0] STATE_WAIT = 3'd0;
  localparam [2:0] STATE_RUN = 3'd1;
  localparam [2:0] STATE_DROP = 3'd2;

  wire [1:0] write_state = rs_half ? half_state1 : half_state0;
  wire [1:0] read_state = read_half ? half_state1 : half_state0;

  // A pair is held from its commit until LOAD releases it
  wire [1:0] pair_distance = (pair_slot >= pair_cons_slot) ? pair_slot - pair_cons_slot : pair_slot + 2'd3 - pair_cons_slot;
  wire pair_held = pair_distance < pair_count;

  // Row halves: written only while the intake fills them, read only once complete, freed only by LOAD
  a_half_write :
  assert property (@(posedge clk) disable iff (!rst_n) rs_we |-> write_state == HALF_FILLING)
  else $error("jv_stream_src: row store write into half %0d in state %0d", rs_half, write_state);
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

  // Above-line pairs: written only while free, read only while held
  a_pair_write :
  assert property (@(posedge clk) disable iff (!rst_n) ring_we |-> pair_ready && !pair_held)
  else $error("jv_stream_src: above-line write into held pair %0d", pair_slot);
  a_pair_read :
  assert property (@(posedge clk) disable iff (!rst_n) load_ring_re |-> pair_valid && read_pair == pair_cons_slot)
  else
    $error(
        "jv_stream_src: LOAD reads pair %0d, the oldest held pair is %0d", read_pair, pair_cons_slot
    );

  // The write FIFO never reaches the level that would hold the stream
  a_fifo_level :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= 3'd2)
  else $error("jv_stream_src: write FIFO level %0d", fifo_count);

  // Stream ready: low in reset, otherwise only while the store is full or a line or picture is padded
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("jv_stream_src: s_axis_tready high in reset");
  a_ready_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !s_axis_tready
      |-> intake_state > STATE_DROP || !intake_open_ok
          || (s_axis_sof && (intake_state != STATE_WAIT || !intake_half_free || !pair_ready)))
  else $error("jv_stream_src: s_axis_tready low with room in the store");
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
  c_repeat :
  cover property (@(posedge clk) disable iff (!rst_n) intake_state == 3'd4);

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
    .pair_ready      (pair_ready),
    .pair_slot       (pair_slot),
    .pair_valid      (pair_valid),
    .pair_cons_slot  (pair_cons_slot),
    .pair_count      (pair_count),
    .load_ring_re    (load_ring_re),
    .read_pair       (read_pair),
    .intake_state    (u_intake.state_reg),
    .intake_open_ok  (u_intake.open_ok),
    .intake_half_free(u_intake.half_free),
    .ring_count_zero (ring_count == 3'd0)
);
