// AXI4 master port checker
module jv_axi4_chk #(
  parameter int ID_W = 4,
  parameter int ADDR_W = 40,
  parameter int DATA_W = 256,
  parameter bit READY_ALWAYS = 1'b0,
  parameter bit QUIET = 1'b0
) (
  input logic                clk,
  input logic                rst_n,
  input logic [ID_W-1:0]     awid,
  input logic [ADDR_W-1:0]   awaddr,
  input logic [7:0]          awlen,
  input logic [2:0]          awsize,
  input logic [1:0]          awburst,
  input logic                awlock,
  input logic [3:0]          awcache,
  input logic [2:0]          awprot,
  input logic [3:0]          awqos,
  input logic                awvalid,
  input logic                awready,
  input logic [DATA_W-1:0]   wdata,
  input logic [DATA_W/8-1:0] wstrb,
  input logic                wlast,
  input logic                wvalid,
  input logic                wready,
  input logic [ID_W-1:0]     bid,
  input logic [1:0]          bresp,
  input logic                bvalid,
  input logic                bready,
  input logic [ID_W-1:0]     arid,
  input logic [ADDR_W-1:0]   araddr,
  input logic [7:0]          arlen,
  input logic [2:0]          arsize,
  input logic [1:0]          arburst,
  input logic                arlock,
  input logic [3:0]          arcache,
  input logic [2:0]          arprot,
  input logic [3:0]          arqos,
  input logic                arvalid,
  input logic                arready,
  input logic [ID_W-1:0]     rid,
  input logic [DATA_W-1:0]   rdata,
  input logic [1:0]          rresp,
  input logic                rlast,
  input logic                rvalid,
  input logic                rready
);

  localparam int IDS = 1 << ID_W;

  typedef struct {
    int id;
    int len;
  } request_t;

  // Failure counts, one per property
  int failures = 0;
  int fail_aw_hold = 0;
  int fail_w_hold = 0;
  int fail_b_hold = 0;
  int fail_ar_hold = 0;
  int fail_r_hold = 0;
  int fail_known = 0;
  int fail_reset = 0;
  int fail_aw_legal = 0;
  int fail_ar_legal = 0;
  int fail_w_count = 0;
  int fail_r_count = 0;
  int fail_r_orphan = 0;
  int fail_b_orphan = 0;
  int fail_ready = 0;

  // Transfers seen
  longint unsigned aw_count = 0;
  longint unsigned w_count = 0;
  longint unsigned b_count = 0;
  longint unsigned ar_count = 0;
  longint unsigned r_count = 0;

  `define JV_AXI4_CHK_FAIL(counter, text) \
    begin \
      counter++; \
      failures++; \
      if (!QUIET) $error text; \
    end

  function automatic bit burst_legal(logic [ADDR_W-1:0] addr, logic [7:0] len, logic [2:0] size,
                                     logic [1:0] burst, logic lock, logic [3:0] cache, logic [2:0] prot,
                                     logic [3:0] qos);
    return burst == 2'b01 && size == 3'b101 && len <= 8'd15 && addr[4:0] == 5'd0 &&
           ({1'b0, addr[11:0]} + ({5'd0, len} + 13'd1) * 13'd32) <= 13'd4096 &&
           lock == 1'b0 && cache == 4'd0 && prot == 3'd0 && qos == 4'd0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------------------------

  aw_hold: assert property (@(posedge clk) disable iff (!rst_n)
    awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot,
                                                awqos}))
    else `JV_AXI4_CHK_FAIL(fail_aw_hold, ("AW dropped or changed before AWREADY"))

  w_hold: assert property (@(posedge clk) disable iff (!rst_n)
    wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
    else `JV_AXI4_CHK_FAIL(fail_w_hold, ("W dropped or changed before WREADY"))

  b_hold: assert property (@(posedge clk) disable iff (!rst_n)
    bvalid && !bready |=> bvalid && $stable({bid, bresp}))
    else `JV_AXI4_CHK_FAIL(fail_b_hold, ("B dropped or changed before BREADY"))

  ar_hold: assert property (@(posedge clk) disable iff (!rst_n)
    arvalid && !arready |=> arvalid && $stable({arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot,
                                                arqos}))
    else `JV_AXI4_CHK_FAIL(fail_ar_hold, ("AR dropped or changed before ARREADY"))

  r_hold: assert property (@(posedge clk) disable iff (!rst_n)
    rvalid && !rready |=> rvalid && $stable({rid, rdata, rresp, rlast}))
    else `JV_AXI4_CHK_FAIL(fail_r_hold, ("R dropped or changed before RREADY"))

  // Two-state simulators never see X, so this property fires only in four-state simulation
  known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready}))
    else `JV_AXI4_CHK_FAIL(fail_known, ("unknown valid or ready out of reset"))

  reset_quiet: assert property (@(posedge clk)
    !rst_n |-> !(awvalid || awready || wvalid || wready || bvalid || bready || arvalid || arready || rvalid ||
                 rready))
    else `JV_AXI4_CHK_FAIL(fail_reset, ("valid or ready high during reset"))

  generate
    if (READY_ALWAYS) begin : g_ready
      r_ready: assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rready)
        else `JV_AXI4_CHK_FAIL(fail_ready, ("RREADY low while the memory presents read data"))

      b_ready: assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bready)
        else `JV_AXI4_CHK_FAIL(fail_ready, ("BREADY low while the memory presents a write response"))
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Burst legality
  // ---------------------------------------------------------------------------------------------

  aw_legal: assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> burst_legal(awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos))
    else `JV_AXI4_CHK_FAIL(fail_aw_legal, ("illegal AW: addr %h len %0d size %0d burst %0d attributes %0d %0d %0d %0d",
                                           awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos))

  ar_legal: assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> burst_legal(araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos))
    else `JV_AXI4_CHK_FAIL(fail_ar_legal, ("illegal AR: addr %h len %0d size %0d burst %0d attributes %0d %0d %0d %0d",
                                           araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos))

  // ---------------------------------------------------------------------------------------------
  // Beat counts and responses. Flags are registered, so a violation is reported one cycle after the
  // transfer that caused it.
  // ---------------------------------------------------------------------------------------------

  request_t aw_pending [$];
  int w_done [$];
  int w_beats;
  int b_allowed [IDS];
  int r_lens [IDS][$];
  int r_beats [IDS];
  logic w_count_bad;
  logic r_count_bad;
  logic r_orphan;
  logic b_orphan;
  string w_text;
  string r_text;
  string b_text;

  always @(posedge clk) begin
    w_count_bad <= 1'b0;
    r_count_bad <= 1'b0;
    r_orphan <= 1'b0;
    b_orphan <= 1'b0;
    if (!rst_n) begin
      aw_pending.delete();
      w_done.delete();
      w_beats = 0;
      for (int id = 0; id < IDS; id++) begin
        b_allowed[id] = 0;
        r_lens[id].delete();
        r_beats[id] = 0;
      end
    end else begin
      automatic bit aw_fire = awvalid && awready;
      automatic bit aw_used = 1'b0;

      // Write responses against completed bursts, taken before this cycle's completions
      if (bvalid && bready) begin
        b_count++;
        if (b_allowed[bid] == 0) begin
          b_orphan <= 1'b1;
          b_text = $sformatf("B with id %0d and no complete write burst", bid);
        end else begin
          b_allowed[bid]--;
        end
      end

      // W beats against the length of their AW, which may come before or after the data
      if (wvalid && wready) begin
        // An AW of this cycle belongs to this W burst only when no finished burst waits for its AW
        automatic bit known = aw_pending.size() > 0 || (aw_fire && w_done.size() == 0);
        automatic int expected = aw_pending.size() > 0 ? aw_pending[0].len : int'(awlen);
        automatic int id = aw_pending.size() > 0 ? aw_pending[0].id : int'(awid);
        w_count++;
        if (known && wlast != (w_beats == expected)) begin
          w_count_bad <= 1'b1;
          w_text = $sformatf("WLAST %0d on beat %0d of a %0d-beat burst", wlast, w_beats + 1, expected + 1);
        end else if (!known && !wlast && w_beats >= 15) begin
          w_count_bad <= 1'b1;
          w_text = "W burst longer than 16 beats";
        end
        if (wlast) begin
          if (known) begin
            b_allowed[id]++;
            if (aw_pending.size() > 0) void'(aw_pending.pop_front());
            else aw_used = 1'b1;
          end else begin
            w_done.push_back(w_beats + 1);
          end
          w_beats = 0;
        end else begin
          w_beats++;
        end
      end
      if (aw_fire) begin
        aw_count++;
        if (!aw_used) begin
          if (w_done.size() > 0) begin
            automatic int beats = w_done.pop_front();
            if (beats != int'(awlen) + 1) begin
              w_count_bad <= 1'b1;
              w_text = $sformatf("%0d W beats for an AW of %0d beats", beats, awlen + 1);
            end
            b_allowed[awid]++;
          end else begin
            request_t request;
            request.id = int'(awid);
            request.len = int'(awlen);
            aw_pending.push_back(request);
          end
        end
      end

      // Read beats against the outstanding bursts of their ID
      if (rvalid && rready) begin
        r_count++;
        if (r_lens[rid].size() == 0) begin
          r_orphan <= 1'b1;
          r_text = $sformatf("R with id %0d and no outstanding read", rid);
        end else begin
          automatic bit expect_last = r_beats[rid] == r_lens[rid][0];
          if (rlast != expect_last) begin
            r_count_bad <= 1'b1;
            r_text = $sformatf("RLAST %0d on beat %0d of a %0d-beat burst of id %0d", rlast, r_beats[rid] + 1,
                               r_lens[rid][0] + 1, rid);
          end
          if (rlast || expect_last) begin
            void'(r_lens[rid].pop_front());
            r_beats[rid] = 0;
          end else begin
            r_beats[rid]++;
          end
        end
      end
      if (arvalid && arready) begin
        ar_count++;
        r_lens[arid].push_back(int'(arlen));
      end
    end
  end

  w_count_ok: assert property (@(posedge clk) disable iff (!rst_n) !w_count_bad)
    else `JV_AXI4_CHK_FAIL(fail_w_count, ("%s", w_text))

  r_count_ok: assert property (@(posedge clk) disable iff (!rst_n) !r_count_bad)
    else `JV_AXI4_CHK_FAIL(fail_r_count, ("%s", r_text))

  r_orphan_ok: assert property (@(posedge clk) disable iff (!rst_n) !r_orphan)
    else `JV_AXI4_CHK_FAIL(fail_r_orphan, ("%s", r_text))

  b_orphan_ok: assert property (@(posedge clk) disable iff (!rst_n) !b_orphan)
    else `JV_AXI4_CHK_FAIL(fail_b_orphan, ("%s", b_text))

  `undef JV_AXI4_CHK_FAIL

endmodule
