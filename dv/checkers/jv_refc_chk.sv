// Reference window checker
`include "jv_defs.vh"

module jv_refc_chk (
    input wire clk,
    input wire rst_n,
    input wire aborting,
    input wire pic_start,
    input wire pic_inter,
    input wire [`JV_CTU_COL_W-1:0] last_col,
    input wire [1:0] win_phase,
    input wire [3:0] win_req,
    input wire [4*`JV_CTU_COL_W-1:0] win_req_col,
    input wire [4*`JV_CTU_ROW_W-1:0] win_req_row,
    input wire [3:0] win_grant,
    input wire [3:0] win_free,
    input wire [3:0] win_rd_en,
    input wire [4*`JV_WIN_COL_W-1:0] win_rd_col,
    input wire [4*`JV_WIN_ROW_W-1:0] win_rd_row,
    input wire [`JV_WIN_ROW_W-1:0] win_rd_row_b,
    input wire [3:0] held,
    input wire [4*`JV_CTU_COL_W-1:0] port_col,
    input wire [4*`JV_CTU_ROW_W-1:0] port_row,
    input wire [4*4-1:0] port_slot,
    input wire wr_en,
    input wire [3:0] wr_slot,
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
  logic [9:0] owned;
  always_comb begin
    owned = '0;
    for (int port = 0; port < 4; port++) begin
      if (held[port]) begin
        for (int step = -reach(port); step <= reach(port); step++) begin
          int column;
          int slot;
          column = int'(port_col[port*CW+:CW]) + step;
          slot = (int'(port_slot[port*4+:4]) + step + 10) % 10;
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

    // Bank phase rule of ports 1 to 3
    if (port != 0) begin : g_phase
      assert property (@(posedge clk) disable iff (!rst_n) win_rd_en[port] |-> 2'(row - win_phase) == port)
      else $error("jv_refc: port %0d reads row %0d in phase %0d", port, row, win_phase);
    end
  end

  // Bank phase rule of the second lane of DECIDE
  assert property (@(posedge clk) disable iff (!rst_n)
      win_rd_en[`JV_WIN_PORT_DECIDE] |-> 2'(win_rd_row_b - win_phase) == 2'd0)
  else $error("jv_refc: DECIDE reads row %0d on its second lane in phase %0d", win_rd_row_b, win_phase);

  // Bank phase counts up from zero after reset
  assert property (@(posedge clk) !rst_n |=> win_phase == 2'd0);
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> win_phase == $past(win_phase) + 2'd1);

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
    .win_req      (win_req),
    .win_req_col  (win_req_col),
    .win_req_row  (win_req_row),
    .win_grant    (win_grant),
    .win_free     (win_free),
    .win_rd_en    (win_rd_en),
    .win_rd_col   (win_rd_col),
    .win_rd_row   (win_rd_row),
    .win_rd_row_b (win_rd_row_b),
    .held         (held),
    .port_col     (port_col),
    .port_row     (port_row),
    .port_slot    (port_slot),
    .wr_en        (wr_en),
    .wr_slot      (wr_slot),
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
