// Rate control checker

`include "jv_defs.vh"

module jv_rc_qp_chk (
    input logic clk,
    input logic rst_n,
    input logic abort,

    input logic                       pic_start,
    input logic [`JV_PIC_INDEX_W-1:0] pic_index,
    input logic [       `JV_QP_W-1:0] pic_qp_min,
    input logic [       `JV_QP_W-1:0] pic_qp_max,
    input logic [                3:0] pic_qp_step,

    input logic                  in_valid,
    input logic                  in_ready,
    input logic [`JV_DESC_W-1:0] in_desc,
    input logic                  out_valid,
    input logic                  out_ready,
    input logic [`JV_DESC_W-1:0] out_desc,

    input logic                       count_take,
    input logic [ `JV_CTU_ADDR_W-1:0] count_addr,
    input logic                       rate_take,

    input logic                      rate_on,
    input logic                      qp_valid,
    input logic [      `JV_QP_W-1:0] qp,
    input logic [`JV_CTU_ADDR_W-1:0] ctu,
    input logic [`JV_CTU_ADDR_W-1:0] counts,
    input logic [`JV_CTU_ADDR_W-1:0] rates
);

  // QP of the previous CTU of the picture
  logic signed [`JV_QP_W-1:0] last_qp;
  logic has_last;

  always @(posedge clk) begin
    if (!rst_n || pic_start) begin
      has_last <= 1'b0;
    end else if (out_valid && out_ready && rate_on) begin
      has_last <= 1'b1;
      last_qp  <= out_desc[`JV_DESC_QP];
    end
  end

  wire signed [8:0] step = {5'd0, pic_qp_step};
  wire signed [8:0] moved = $signed(out_desc[`JV_DESC_QP]) - $signed(last_qp);

  a_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) (in_valid && in_ready) == (out_valid && out_ready))
  else $error("jv_rc_qp: the two sides of the gate disagree");
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort) out_valid && !out_ready |=> out_valid &&
      $stable(out_desc))
  else $error("jv_rc_qp: descriptor changed before SEARCH took it");
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_ready && rate_on |->
      in_desc[`JV_DESC_ADDR] == ctu && in_desc[`JV_DESC_PIC] == pic_index)
  else $error("jv_rc_qp: CTU %0d at the gate, rate control expects %0d", in_desc[`JV_DESC_ADDR], ctu);
  a_same_fields :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |->
      out_desc[63:35] == in_desc[63:35] && out_desc[27:0] == in_desc[27:0])
  else $error("jv_rc_qp: descriptor fields other than the QP changed");
  a_qp_ready :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && rate_on |-> qp_valid &&
      out_desc[`JV_DESC_QP] == qp)
  else $error("jv_rc_qp: CTU passed without its QP");
  a_limits :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && rate_on &&
      $signed(pic_qp_min) <= $signed(pic_qp_max) |->
      $signed(out_desc[`JV_DESC_QP]) >= $signed(pic_qp_min) && $signed(out_desc[`JV_DESC_QP]) <= $signed(pic_qp_max))
  else $error("jv_rc_qp: QP %0d outside the limits", $signed(out_desc[`JV_DESC_QP]));
  a_step :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_ready && rate_on && has_last &&
      $signed(pic_qp_min) <= $signed(pic_qp_max) && $signed(last_qp) >= $signed(pic_qp_min) &&
      $signed(last_qp) <= $signed(pic_qp_max) |-> moved <= step && moved >= -step)
  else $error("jv_rc_qp: QP moved by %0d, step %0d", moved, pic_qp_step);
  a_count_order :
  assert property (@(posedge clk) disable iff (!rst_n) count_take |-> count_addr == counts)
  else $error("jv_rc_qp: count of CTU %0d, %0d expected", count_addr, counts);

  // A count or estimate may only overwrite a history slot once the value eight CTUs older is used
  a_count_history :
  assert property (@(posedge clk) disable iff (!rst_n) count_take |-> counts < ctu)
  else $error("jv_rc_qp: count of CTU %0d before the CTU passed SEARCH's gate", counts);
  a_rate_history :
  assert property (@(posedge clk) disable iff (!rst_n) rate_take |-> rates < ctu)
  else $error("jv_rc_qp: estimate of CTU %0d before the CTU passed SEARCH's gate", rates);

endmodule

bind jv_rc_qp jv_rc_qp_chk u_rc_qp_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .abort     (abort),
    .pic_start (pic_start),
    .pic_index (pic_index),
    .pic_qp_min(pic_qp_min),
    .pic_qp_max(pic_qp_max),
    .pic_qp_step(pic_qp_step),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_desc   (in_desc),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_desc  (out_desc),
    .count_take(count_take),
    .count_addr(count_addr),
    .rate_take (rate_take),
    .rate_on   (rate_on_reg),
    .qp_valid  (qp_valid_reg),
    .qp        (qp_reg),
    .ctu       (ctu_reg),
    .counts    (counts_reg),
    .rates     (rates_reg)
);
