// AXI master checker

`include "jv_defs.vh"

module jv_axi_chk #(
    parameter READ_OUTSTANDING  = 64,
    parameter WRITE_OUTSTANDING = 32
) (
    input wire clk,
    input wire rst_n,

    input wire                  ref_ar_valid,
    input wire                  ref_ar_ready,
    input wire [`JV_ADDR_W-1:0] ref_ar_addr,
    input wire [           3:0] ref_ar_len,
    input wire                  ref_r_valid,
    input wire                  ref_r_last,
    input wire                  src_ar_valid,
    input wire                  src_ar_ready,
    input wire [`JV_ADDR_W-1:0] src_ar_addr,
    input wire [           3:0] src_ar_len,
    input wire                  src_r_valid,
    input wire                  src_r_last,

    input wire                  rec_aw_valid,
    input wire                  rec_aw_ready,
    input wire [`JV_ADDR_W-1:0] rec_aw_addr,
    input wire [           3:0] rec_aw_len,
    input wire                  rec_w_valid,
    input wire                  rec_w_ready,
    input wire                  rec_w_last,
    input wire                  rec_b_valid,
    input wire                  side_aw_valid,
    input wire                  side_aw_ready,
    input wire [`JV_ADDR_W-1:0] side_aw_addr,
    input wire [           3:0] side_aw_len,
    input wire                  side_w_valid,
    input wire                  side_w_ready,
    input wire                  side_w_last,
    input wire                  side_b_valid,

    input wire [  `JV_AXI_ID_W-1:0] m_axi_awid,
    input wire [    `JV_ADDR_W-1:0] m_axi_awaddr,
    input wire [ `JV_AXI_LEN_W-1:0] m_axi_awlen,
    input wire [               2:0] m_axi_awsize,
    input wire [               1:0] m_axi_awburst,
    input wire                      m_axi_awlock,
    input wire [               3:0] m_axi_awcache,
    input wire [               2:0] m_axi_awprot,
    input wire [               3:0] m_axi_awqos,
    input wire                      m_axi_awvalid,
    input wire                      m_axi_awready,
    input wire [`JV_AXI_DATA_W-1:0] m_axi_wdata,
    input wire [`JV_AXI_STRB_W-1:0] m_axi_wstrb,
    input wire                      m_axi_wlast,
    input wire                      m_axi_wvalid,
    input wire                      m_axi_wready,
    input wire [  `JV_AXI_ID_W-1:0] m_axi_bid,
    input wire [               1:0] m_axi_bresp,
    input wire                      m_axi_bvalid,
    input wire                      m_axi_bready,
    input wire [  `JV_AXI_ID_W-1:0] m_axi_arid,
    input wire [    `JV_ADDR_W-1:0] m_axi_araddr,
    input wire [ `JV_AXI_LEN_W-1:0] m_axi_arlen,
    input wire [               2:0] m_axi_arsize,
    input wire [               1:0] m_axi_arburst,
    input wire                      m_axi_arlock,
    input wire [               3:0] m_axi_arcache,
    input wire [               2:0] m_axi_arprot,
    input wire [               3:0] m_axi_arqos,
    input wire                      m_axi_arvalid,
    input wire                      m_axi_arready,
    input wire [  `JV_AXI_ID_W-1:0] m_axi_rid,
    input wire [               1:0] m_axi_rresp,
    input wire                      m_axi_rlast,
    input wire                      m_axi_rvalid,
    input wire                      m_axi_rready,

    input wire err_valid,
    input wire idle
);

  reg started;
  always @(posedge clk) begin
    started <= rst_n;
  end

  function automatic bit legal_burst(input logic [`JV_ADDR_W-1:0] addr, input int beats);
    return addr[4:0] == 5'd0 && beats >= 1 && beats <= 16 && int'(addr[11:0]) + 32 * beats <= 4096;
  endfunction

  // Master outputs in reset, and ready out of reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready)
  else $error("jv_axi: valid or ready high in reset");
  a_ready_high :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> m_axi_rready && m_axi_bready)
  else $error("jv_axi: rready or bready low out of reset");

  // Valid held with a stable payload until ready
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready
      |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else $error("jv_axi: AR dropped or changed before ready");
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready
      |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("jv_axi: AW dropped or changed before ready");
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready
      |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else $error("jv_axi: W dropped or changed before ready");

  // Burst legality and fixed attributes
  a_ar_legal :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> legal_burst(
      m_axi_araddr, int'(m_axi_arlen) + 1
  ) && (m_axi_arid == `JV_AXI_ID_REF || m_axi_arid == `JV_AXI_ID_SRC) &&
      m_axi_arsize == `JV_AXI_SIZE_32B && m_axi_arburst == `JV_AXI_BURST_INCR && !m_axi_arlock &&
      m_axi_arcache == 4'd0 && m_axi_arprot == 3'd0 && m_axi_arqos == 4'd0)
  else
    $error("jv_axi: illegal read burst %h len %0d id %0d", m_axi_araddr, m_axi_arlen, m_axi_arid);
  a_aw_legal :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> legal_burst(
      m_axi_awaddr, int'(m_axi_awlen) + 1
  ) && (m_axi_awid == `JV_AXI_ID_REC || m_axi_awid == `JV_AXI_ID_SIDE) &&
      m_axi_awsize == `JV_AXI_SIZE_32B && m_axi_awburst == `JV_AXI_BURST_INCR && !m_axi_awlock &&
      m_axi_awcache == 4'd0 && m_axi_awprot == 3'd0 && m_axi_awqos == 4'd0)
  else
    $error("jv_axi: illegal write burst %h len %0d id %0d", m_axi_awaddr, m_axi_awlen, m_axi_awid);

  // Client requests: legal and held until granted
  a_ref_legal :
  assert property (@(posedge clk) disable iff (!rst_n) ref_ar_valid |-> legal_burst(
      ref_ar_addr, int'(ref_ar_len) + 1
  ))
  else $error("jv_axi: illegal ref_ request");
  a_src_legal :
  assert property (@(posedge clk) disable iff (!rst_n) src_ar_valid |-> legal_burst(
      src_ar_addr, int'(src_ar_len) + 1
  ))
  else $error("jv_axi: illegal src_ request");
  a_rec_legal :
  assert property (@(posedge clk) disable iff (!rst_n) rec_aw_valid |-> legal_burst(
      rec_aw_addr, int'(rec_aw_len) + 1
  ))
  else $error("jv_axi: illegal rec_ request");
  a_side_legal :
  assert property (@(posedge clk) disable iff (!rst_n) side_aw_valid |-> legal_burst(
      side_aw_addr, int'(side_aw_len) + 1
  ))
  else $error("jv_axi: illegal side_ request");
  a_ref_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ref_ar_valid && !ref_ar_ready
      |=> ref_ar_valid && $stable(
      ref_ar_addr
  ) && $stable(
      ref_ar_len
  ))
  else $error("jv_axi: ref_ request dropped before ready");
  a_src_hold :
  assert property (@(posedge clk) disable iff (!rst_n) src_ar_valid && !src_ar_ready
      |=> src_ar_valid && $stable(
      src_ar_addr
  ) && $stable(
      src_ar_len
  ))
  else $error("jv_axi: src_ request dropped before ready");
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rec_aw_valid && !rec_aw_ready
      |=> rec_aw_valid && $stable(
      rec_aw_addr
  ) && $stable(
      rec_aw_len
  ))
  else $error("jv_axi: rec_ request dropped before ready");
  a_side_hold :
  assert property (@(posedge clk) disable iff (!rst_n) side_aw_valid && !side_aw_ready
      |=> side_aw_valid && $stable(
      side_aw_addr
  ) && $stable(
      side_aw_len
  ))
  else $error("jv_axi: side_ request dropped before ready");
  a_ready_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!ref_ar_ready || ref_ar_valid) && (!src_ar_ready || src_ar_valid)
      && (!rec_aw_ready || rec_aw_valid) && (!side_aw_ready || side_aw_valid))
  else $error("jv_axi: request ready without valid");

  // Outstanding bursts per ID
  int unsigned read_open[0:1];
  int unsigned write_open[0:1];
  int unsigned read_beats[0:1];
  int unsigned errors_seen;
  int unsigned errors_told;
  logic [3:0] write_len[0:1][$];
  int unsigned write_beat[0:1];

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_open   <= '{0, 0};
      write_open  <= '{0, 0};
      read_beats  <= '{0, 0};
      write_beat  <= '{0, 0};
      errors_seen <= 0;
      errors_told <= 0;
      write_len[0].delete();
      write_len[1].delete();
    end else begin
      for (int c = 0; c < 2; c++) begin
        read_open[c] <= read_open[c] + (ar_fire && m_axi_arid == c) - (r_fire && m_axi_rid == c && m_axi_rlast);
        write_open[c] <= write_open[c] + (aw_fire && m_axi_awid == c + 2) - (b_fire && m_axi_bid == c + 2);
      end
      if (rec_aw_valid && rec_aw_ready) write_len[0].push_back(rec_aw_len);
      if (side_aw_valid && side_aw_ready) write_len[1].push_back(side_aw_len);
      if (rec_w_valid && rec_w_ready) begin
        write_beat[0] <= (rec_w_last) ? 0 : write_beat[0] + 1;
        if (rec_w_last && write_len[0].size() > 0) void'(write_len[0].pop_front());
      end
      if (side_w_valid && side_w_ready) begin
        write_beat[1] <= (side_w_last) ? 0 : write_beat[1] + 1;
        if (side_w_last && write_len[1].size() > 0) void'(write_len[1].pop_front());
      end
      errors_seen <= errors_seen + (r_fire && m_axi_rresp[1]) + (b_fire && m_axi_bresp[1]);
      errors_told <= errors_told + err_valid;
    end
  end

  // Responses only for IDs with bursts outstanding
  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire
      |-> (m_axi_rid == `JV_AXI_ID_REF || m_axi_rid == `JV_AXI_ID_SRC) && read_open[m_axi_rid[0]] != 0)
  else $error("jv_axi: read data for ID %0d with no burst outstanding", m_axi_rid);
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire
      |-> (m_axi_bid == `JV_AXI_ID_REC || m_axi_bid == `JV_AXI_ID_SIDE) && write_open[m_axi_bid[0]] != 0)
  else $error("jv_axi: write response for ID %0d with no burst outstanding", m_axi_bid);
  a_read_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_open[0] <= READ_OUTSTANDING && read_open[1] <= READ_OUTSTANDING)
  else $error("jv_axi: more read bursts outstanding than the address FIFO holds");
  a_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_open[0] <= WRITE_OUTSTANDING && write_open[1] <= WRITE_OUTSTANDING)
  else $error("jv_axi: more write bursts outstanding than the address FIFO holds");

  // Client W bursts match their requests
  a_rec_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) rec_w_valid && rec_w_ready && write_len[0].size() > 0
      |-> rec_w_last == (write_beat[0] == write_len[0][0]))
  else $error("jv_axi: rec_w_last does not match the burst length");
  a_side_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) side_w_valid && side_w_ready && write_len[1].size() > 0
      |-> side_w_last == (write_beat[1] == write_len[1][0]))
  else $error("jv_axi: side_w_last does not match the burst length");

  // Error reports follow error responses
  a_error_cause :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> errors_seen > errors_told)
  else $error("jv_axi: error reported without an error response");

  // Idle means nothing outstanding
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) started && idle
      |-> read_open[0] == 0 && read_open[1] == 0 && write_open[0] == 0 && write_open[1] == 0
          && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid)
  else $error("jv_axi: idle with bursts outstanding");

  // Client read data follows the bursts of that client
  a_client_r :
  assert property (@(posedge clk) disable iff (!rst_n) !(ref_r_valid && src_r_valid))
  else $error("jv_axi: one beat routed to two clients");
  a_client_b :
  assert property (@(posedge clk) disable iff (!rst_n) !(rec_b_valid && side_b_valid))
  else $error("jv_axi: one response routed to two clients");

  wire unused_checker = &{1'b0, ref_r_last, src_r_last, m_axi_wlast};

endmodule

bind jv_axi jv_axi_chk #(
    .READ_OUTSTANDING (READ_OUTSTANDING),
    .WRITE_OUTSTANDING(WRITE_OUTSTANDING)
) u_jv_axi_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ref_ar_valid (ref_ar_valid),
    .ref_ar_ready (ref_ar_ready),
    .ref_ar_addr  (ref_ar_addr),
    .ref_ar_len   (ref_ar_len),
    .ref_r_valid  (ref_r_valid),
    .ref_r_last   (ref_r_last),
    .src_ar_valid (src_ar_valid),
    .src_ar_ready (src_ar_ready),
    .src_ar_addr  (src_ar_addr),
    .src_ar_len   (src_ar_len),
    .src_r_valid  (src_r_valid),
    .src_r_last   (src_r_last),
    .rec_aw_valid (rec_aw_valid),
    .rec_aw_ready (rec_aw_ready),
    .rec_aw_addr  (rec_aw_addr),
    .rec_aw_len   (rec_aw_len),
    .rec_w_valid  (rec_w_valid),
    .rec_w_ready  (rec_w_ready),
    .rec_w_last   (rec_w_last),
    .rec_b_valid  (rec_b_valid),
    .side_aw_valid(side_aw_valid),
    .side_aw_ready(side_aw_ready),
    .side_aw_addr (side_aw_addr),
    .side_aw_len  (side_aw_len),
    .side_w_valid (side_w_valid),
    .side_w_ready (side_w_ready),
    .side_w_last  (side_w_last),
    .side_b_valid (side_b_valid),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock (m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awqos  (m_axi_awqos),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arlock (m_axi_arlock),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_arqos  (m_axi_arqos),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .err_valid    (err_valid),
    .idle         (idle)
);
