// LOAD stage checker

`include "jv_defs.vh"

module jv_src_chk (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         ctu_valid,
    input wire                         ctu_ready,
    input wire [       `JV_DESC_W-1:0] ctu_desc,
    input wire                         out_valid,
    input wire                         out_ready,
    input wire [       `JV_DESC_W-1:0] out_desc,
    input wire [                  2:0] out_slot,
    input wire                         src_release,
    input wire                         src_cons_valid,
    input wire [                  2:0] src_cons_slot,
    input wire [                  2:0] ring_count,
    input wire                         src_ar_valid,
    input wire                         src_ar_ready,
    input wire [       `JV_ADDR_W-1:0] src_ar_addr,
    input wire [                  3:0] src_ar_len,
    input wire                         src_r_valid,
    input wire [                  9:0] outstanding_reg,
    input wire [                  3:0] rd_en,
    input wire [                 11:0] rd_slot,
    input wire [                  3:0] nb_en,
    input wire [                 11:0] nb_slot,
    input wire                         stat_valid,
    input wire [`JV_CYCLE_COUNT_W-1:0] stat_cycles,
    input wire                         aborting,
    input wire                         idle
);

  // A slot can be read while it is filled and not yet released
  function automatic bit filled(input logic [2:0] slot);
    int distance;
    distance = (int'(slot) - int'(src_cons_slot) + 6) % 6;
    return slot < 3'd6 && distance < int'(ring_count);
  endfunction

  wire [6:0] ctu_width = ctu_desc[`JV_DESC_WIDTH];
  wire [6:0] ctu_height = ctu_desc[`JV_DESC_HEIGHT];

  // Descriptor handshakes; an abort may drop a waiting descriptor
  a_ctu_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ctu_valid && !ctu_ready && !aborting
      |=> aborting || (ctu_valid && $stable(
      ctu_desc
  )))
  else $error("jv_src: CTU descriptor dropped or changed before ready");
  a_ctu_size :
  assert property (@(posedge clk) disable iff (!rst_n) ctu_valid
      |-> ctu_width >= 7'd8 && ctu_width <= 7'd64 && ctu_width[2:0] == 3'd0
          && ctu_height >= 7'd8 && ctu_height <= 7'd64 && ctu_height[2:0] == 3'd0)
  else $error("jv_src: CTU size %0dx%0d not a multiple of 8 in 8 to 64", ctu_width, ctu_height);
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready && !aborting
      |=> aborting || (out_valid && $stable(
      out_desc
  ) && $stable(
      out_slot
  )))
  else $error("jv_src: loaded CTU withdrawn before ready");
  a_out_filled :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> filled(out_slot))
  else $error("jv_src: slot %0d offered before it is committed", out_slot);

  // Source reads: legal, held until granted, data only when expected
  a_ar_legal :
  assert property (@(posedge clk) disable iff (!rst_n) src_ar_valid
      |-> src_ar_addr[4:0] == 5'd0 && int'(src_ar_addr[11:0]) + 32 * (int'(src_ar_len) + 1) <= 4096)
  else $error("jv_src: illegal burst %h len %0d", src_ar_addr, src_ar_len);
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) src_ar_valid && !src_ar_ready
      |=> src_ar_valid && $stable(
      src_ar_addr
  ) && $stable(
      src_ar_len
  ))
  else $error("jv_src: burst request dropped or changed before ready");
  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) src_r_valid |-> outstanding_reg != 10'd0)
  else $error("jv_src: read data with no beat outstanding");

  // Slot ownership at the read ports
  a_release_valid :
  assert property (@(posedge clk) disable iff (!rst_n) src_release |-> src_cons_valid)
  else $error("jv_src: release with no slot filled");

  genvar p;
  genvar q;
  generate
    for (p = 0; p < 4; p = p + 1) begin : g_port
      a_rd_filled :
      assert property (@(posedge clk) disable iff (!rst_n || aborting) rd_en[p] |-> filled(
          rd_slot[3*p+:3]
      ))
      else $error("jv_src: port %0d reads slot %0d that is not filled", p, rd_slot[3*p+:3]);
      a_nb_filled :
      assert property (@(posedge clk) disable iff (!rst_n || aborting) nb_en[p] |-> filled(
          nb_slot[3*p+:3]
      ))
      else
        $error("jv_src: neighbor port %0d reads slot %0d that is not filled", p, nb_slot[3*p+:3]);
      for (q = p + 1; q < 4; q = q + 1) begin : g_other
        a_rd_shared :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(rd_en[p] && rd_en[q] && rd_slot[3*p+:3] == rd_slot[3*q+:3]))
        else $error("jv_src: ports %0d and %0d read one slot in one cycle", p, q);
        a_nb_shared :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(nb_en[p] && nb_en[q] && nb_slot[3*p+:3] == nb_slot[3*q+:3]))
        else $error("jv_src: neighbor ports %0d and %0d read one slot in one cycle", p, q);
      end
    end
  endgenerate

  // LOAD budget
  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n) stat_valid |-> stat_cycles <= `JV_STAGE_BOUND)
  else $error("jv_src: LOAD took %0d busy cycles", stat_cycles);

  // Abort and idle
  a_abort_ready :
  assert property (@(posedge clk) disable iff (!rst_n) aborting |-> !ctu_ready)
  else $error("jv_src: CTU accepted during abort");
  a_abort_out :
  assert property (@(posedge clk) disable iff (!rst_n) aborting |=> !out_valid)
  else $error("jv_src: loaded CTU offered during abort");
  a_abort_flush :
  assert property (@(posedge clk) disable iff (!rst_n) aborting |=> ring_count == 3'd0)
  else $error("jv_src: source ring not flushed by abort");
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> outstanding_reg == 10'd0 && !src_ar_valid && !out_valid)
  else $error("jv_src: idle with reads outstanding");

endmodule

bind jv_src jv_src_chk u_jv_src_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctu_valid      (ctu_valid),
    .ctu_ready      (ctu_ready),
    .ctu_desc       (ctu_desc),
    .out_valid      (out_valid),
    .out_ready      (out_ready),
    .out_desc       (out_desc),
    .out_slot       (out_slot),
    .src_release    (src_release),
    .src_cons_valid (src_cons_valid),
    .src_cons_slot  (src_cons_slot),
    .ring_count     (ring_count),
    .src_ar_valid   (src_ar_valid),
    .src_ar_ready   (src_ar_ready),
    .src_ar_addr    (src_ar_addr),
    .src_ar_len     (src_ar_len),
    .src_r_valid    (src_r_valid),
    .outstanding_reg(outstanding_reg),
    .rd_en          (rd_en),
    .rd_slot        (rd_slot),
    .nb_en          (nb_en),
    .nb_slot        (nb_slot),
    .stat_valid     (stat_valid),
    .stat_cycles    (stat_cycles),
    .aborting       (aborting),
    .idle           (idle)
);
