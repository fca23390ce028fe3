// Reference window checker
`include "jv_defs.vh"

module jv_refc_chk (
    input wire clk,
    input wire rst_n,
    input wire aborting,
    input wire pic_start,
    input wire pic_inter,
    input wire [`JV_CTU_COL_W-1:0] last_col,
    input wire [`JV_WIN_PHASE_W-1:0] win_phase,
    input wire win_frame,
    input wire [3:0] win_req,
    input wire [4*`JV_CTU_COL_W-1:0] win_req_col,
    input wire [4*`JV_CTU_ROW_W-1:0] win_req_row,
    input wire [3:0] win_grant,
    input wire [3:0] win_free,
    input wire [3:0] win_rd_en,
    input wire [4*`JV_WIN_COL_W-1:0] win_rd_col,
    input wire [4*`JV_WIN_ROW_W-1:0] win_rd_row,
    input wire [`JV_WIN_LANES-1:0] win_lane_rd_en,
    input wire [`JV_WIN_LANES*`JV_WIN_LANE_X_W-1:0] win_lane_rd_x,
    input wire [`JV_WIN_LANES*`JV_WIN_WORD_W-1:0] win_lane_rd_word,
    input wire [`JV_WIN_LANES-1:0] win_lane_rd_plane,
    input wire [3:0] win_rd_plane,
    input wire [3:0] held,
    input wire [4*`JV_CTU_COL_W-1:0] port_col,
    input wire [4*`JV_CTU_ROW_W-1:0] port_row,
    input wire [4*4-1:0] port_slot,
    input wire wr_en,
    input wire [3:0] wr_slot,
    input wire [`JV_WIN_WORD_W-1:0] wr_word,
    input wire pad_rd_en,
    input wire [`JV_WIN_WORD_W-1:0] pad_word,
    input wire fill_full,
    input wire row_en,
    input wire dec_wr_en,
    input wire [3:0] dec_wr_slot,
    input wire pad_wr_en,
    input wire pad_dec_wr_en,
    input wire [3:0] pad_slot,
    input wire column_filled,
    input wire ref_ar_valid,
    input wire ref_ar_ready,
    input wire [`JV_ADDR_W-1:0] ref_ar_addr,
    input wire [3:0] ref_ar_len
);

  localparam int CW = `JV_CTU_COL_W;
  localparam int RW = `JV_CTU_ROW_W;

  function automatic int reach(int port);
    return (port >= `JV_WIN_PORT_DECIDE) ? 3 : 2;
  endfunction

  // Filled columns counted from the padding pulses
  int filled_row;
  int filled_col;
  always @(posedge clk) begin
    if (!rst_n || aborting || pic_start) begin
      filled_row <= 0;
      filled_col <= 0;
    end else if (column_filled) begin
      if (filled_col == int'(last_col)) begin
        filled_col <= 0;
        filled_row <= filled_row + 1;
      end else begin
        filled_col <= filled_col + 1;
      end
    end
  end

  // Picture kind, taken at pic_start
  logic inter_reg;
  always @(posedge clk) begin
    if (!rst_n) inter_reg <= 1'b0;
    else if (pic_start) inter_reg <= pic_inter;
  end
  wire inter_picture = pic_start ? pic_inter : inter_reg;

  assert property (@(posedge clk) disable iff (!rst_n || aborting) win_req != 4'd0 |-> inter_picture)
  else $error("jv_refc: window requested outside a P picture");

  // Slots that the held CTUs cover
  logic [`JV_WIN_SLOTS-1:0] owned;
  always_comb begin
    owned = '0;
    for (int port = 0; port < 4; port++) begin
      if (held[port]) begin
        for (int step = -reach(port); step <= reach(port); step++) begin
          int column;
          int slot;
          column = int'(port_col[port*CW+:CW]) + step;
          slot = (int'(port_slot[port*4+:4]) + step + `JV_WIN_SLOTS) % `JV_WIN_SLOTS;
          if (column >= 0 && column <= int'(last_col)) owned[slot] = 1'b1;
        end
      end
    end
  end

  // Ownership: no write into a slot that a port holds
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !owned[wr_slot])
  else $error("jv_refc: row write into held slot %0d", wr_slot);
  assert property (@(posedge clk) disable iff (!rst_n) dec_wr_en |-> !owned[dec_wr_slot])
  else $error("jv_refc: decimated write into held slot %0d", dec_wr_slot);
  assert property (@(posedge clk) disable iff (!rst_n) (pad_wr_en || pad_dec_wr_en) |-> !owned[pad_slot])
  else $error("jv_refc: padding write into held slot %0d", pad_slot);

  for (genvar port = 0; port < 4; port++) begin : g_port
    wire [CW-1:0] ctu_col = port_col[port*CW+:CW];
    wire [RW-1:0] ctu_row = port_row[port*RW+:RW];
    wire signed [`JV_WIN_COL_W-1:0] middle = win_rd_col[port*`JV_WIN_COL_W+:`JV_WIN_COL_W];
    wire [`JV_WIN_ROW_W-1:0] row = win_rd_row[port*`JV_WIN_ROW_W+:`JV_WIN_ROW_W];

    // Every column of the read inside the range, counted past the picture edges too
    function automatic bit columns_allowed();
      int half;
      half = (port == 0) ? 2 : 1;
      return int'(middle) >= int'(ctu_col) - reach(port) + half && int'(middle) <= int'(ctu_col) + reach(port) - half;
    endfunction

    // Requests name the next CTU in raster order
    assert property (@(posedge clk) disable iff (!rst_n || aborting)
        win_req[port] && !held[port] |-> win_req_col[port*CW+:CW] == ctu_col && win_req_row[port*RW+:RW] == ctu_row)
    else $error("jv_refc: port %0d requests a CTU out of order", port);

    // A grant only when every column of the range inside the picture is filled
    assert property (@(posedge clk) disable iff (!rst_n || aborting) win_grant[port] |->
        (filled_row > int'(ctu_row)) || (filled_row == int'(ctu_row) &&
         filled_col > ((int'(ctu_col) + reach(port) > int'(last_col)) ? int'(last_col) : int'(ctu_col) + reach(port))))
    else $error("jv_refc: port %0d granted before its columns were filled", port);

    // Reads while the CTU is held, within its range or outside the picture
    assert property (@(posedge clk) disable iff (!rst_n || aborting) win_rd_en[port] |-> held[port])
    else $error("jv_refc: port %0d reads without a grant", port);
    assert property (@(posedge clk) disable iff (!rst_n || aborting) win_rd_en[port] |-> columns_allowed())
    else $error("jv_refc: port %0d reads column %0d outside its range", port, middle);
    assert property (@(posedge clk) disable iff (!rst_n) win_free[port] |-> held[port])
    else $error("jv_refc: port %0d frees a CTU that it does not hold", port);

    // Phase rule of REFINE on reader 0 in frame 1 and of RECON on reader 1, words inside the plane
    if (port == `JV_WIN_PORT_REFINE || port == `JV_WIN_PORT_RECON) begin : g_phase
      localparam int READER = (port == `JV_WIN_PORT_REFINE) ? 0 : 1;
      wire [`JV_WIN_WORD_W-1:0] word = row[`JV_WIN_WORD_W-1:0];
      assert property (@(posedge clk) disable iff (!rst_n) win_rd_en[port] |->
          3'(word - win_phase) == READER && (port != `JV_WIN_PORT_REFINE || win_frame))
      else $error("jv_refc: port %0d reads word %0d in phase %0d, frame %0d", port, word, win_phase, win_frame);
      assert property (@(posedge clk) disable iff (!rst_n) win_rd_en[port] |->
          row[`JV_WIN_ROW_W-1] == 1'b0 && word < (win_rd_plane[port] ? `JV_WIN_CHROMA_WORDS : `JV_WIN_LUMA_WORDS))
      else $error("jv_refc: port %0d reads word %0d outside the window", port, word);
    end

    // Port 2 reads only on the lanes
    if (port == `JV_WIN_PORT_DECIDE) begin : g_lanes_only
      assert property (@(posedge clk) disable iff (!rst_n) !win_rd_en[port])
      else $error("jv_refc: port 2 reads on its port fields");
    end
  end

  // Lanes: phase rule of readers 2 to 7, grant, and 72 samples inside -192 to 255
  for (genvar lane = 0; lane < `JV_WIN_LANES; lane++) begin : g_lane
    wire [`JV_WIN_WORD_W-1:0] word = win_lane_rd_word[lane*`JV_WIN_WORD_W+:`JV_WIN_WORD_W];
    wire signed [`JV_WIN_LANE_X_W-1:0] x = win_lane_rd_x[lane*`JV_WIN_LANE_X_W+:`JV_WIN_LANE_X_W];
    assert property (@(posedge clk) disable iff (!rst_n) win_lane_rd_en[lane] |-> 3'(word - win_phase) == lane + 2)
    else $error("jv_refc: lane %0d reads word %0d in phase %0d", lane, word, win_phase);
    assert property (@(posedge clk) disable iff (!rst_n || aborting) win_lane_rd_en[lane] |->
        held[`JV_WIN_PORT_DECIDE])
    else $error("jv_refc: lane %0d reads without a grant of port 2", lane);
    assert property (@(posedge clk) disable iff (!rst_n) win_lane_rd_en[lane] |->
        int'(x) >= -192 && int'(x) + 71 <= 255 &&
        word < (win_lane_rd_plane[lane] ? `JV_WIN_CHROMA_WORDS : `JV_WIN_LUMA_WORDS))
    else $error("jv_refc: lane %0d reads x %0d word %0d outside the window", lane, x, word);
  end

  // Phase rule of the fill and padding on reader 0, in frame 0 only
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> 3'(wr_word - win_phase) == 3'd0 && !win_frame)
  else $error("jv_refc: fill writes word %0d in phase %0d, frame %0d", wr_word, win_phase, win_frame);
  assert property (@(posedge clk) disable iff (!rst_n) pad_rd_en |-> 3'(pad_word - win_phase) == 3'd0 && !win_frame)
  else $error("jv_refc: padding reads word %0d in phase %0d, frame %0d", pad_word, win_phase, win_frame);
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_en && pad_rd_en) && !(pad_rd_en && win_rd_en[1]))
  else $error("jv_refc: two users of reader 0 in one cycle");

  // The word queue of the fill never overflows, because the data cannot be held back
  assert property (@(posedge clk) disable iff (!rst_n || aborting || pic_start) fill_full |-> !row_en)
  else $error("jv_refc: row arrives with the word queue of the fill full");

  // Bank phase and frame count up from zero after reset
  assert property (@(posedge clk) !rst_n |=> win_phase == '0 && !win_frame);
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> {win_frame, win_phase} == $past({win_frame, win_phase}) + 1'b1);

  // Legal bursts, held until accepted, none started while aborting
  assert property (@(posedge clk) disable iff (!rst_n) ref_ar_valid |->
      ref_ar_addr[4:0] == 5'd0 && {1'b0, ref_ar_addr[11:5]} + {4'd0, ref_ar_len} < 8'd128)
  else $error("jv_refc: illegal burst at %h, %0d beats", ref_ar_addr, ref_ar_len + 1);
  assert property (@(posedge clk) disable iff (!rst_n) ref_ar_valid && !ref_ar_ready |=>
      ref_ar_valid && $stable(ref_ar_addr) && $stable(ref_ar_len));
  assert property (@(posedge clk) disable iff (!rst_n) aborting && !ref_ar_valid |=> !ref_ar_valid)
  else $error("jv_refc: burst started while aborting");

endmodule

bind jv_refc jv_refc_chk u_jv_refc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .aborting     (aborting),
    .pic_start    (pic_start),
    .pic_inter    (pic_inter),
    .last_col     (last_col),
    .win_phase    (win_phase),
    .win_frame    (win_frame),
    .win_req      (win_req),
    .win_req_col  (win_req_col),
    .win_req_row  (win_req_row),
    .win_grant    (win_grant),
    .win_free     (win_free),
    .win_rd_en    (win_rd_en),
    .win_rd_col   (win_rd_col),
    .win_rd_row   (win_rd_row),
    .win_lane_rd_en(win_lane_rd_en),
    .win_lane_rd_x(win_lane_rd_x),
    .win_lane_rd_word(win_lane_rd_word),
    .win_lane_rd_plane(win_lane_rd_plane),
    .win_rd_plane (win_rd_plane),
    .held         (held),
    .port_col     (port_col),
    .port_row     (port_row),
    .port_slot    (port_slot),
    .wr_en        (store_wr_en),
    .wr_slot      (store_wr_slot),
    .wr_word      (store_wr_word),
    .pad_rd_en    (pad_rd_en),
    .pad_word     (pad_word),
    .fill_full    (fill_full),
    .row_en       (row_en),
    .dec_wr_en    (dec_wr_en),
    .dec_wr_slot  (dec_wr_slot),
    .pad_wr_en    (pad_wr_en),
    .pad_dec_wr_en(pad_dec_wr_en),
    .pad_slot     (pad_slot),
    .column_filled(column_filled),
    .ref_ar_valid (ref_ar_valid),
    .ref_ar_ready (ref_ar_ready),
    .ref_ar_addr  (ref_ar_addr),
    .ref_ar_len   (ref_ar_len)
);
