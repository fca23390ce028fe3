// AXI write channels

`include "jv_defs.vh"

module jv_axi_wr #(
    parameter OUTSTANDING = 32,
    parameter ORDER_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    // Reconstruction writes, ID 2
    input  wire                      rec_aw_valid,
    output wire                      rec_aw_ready,
    input  wire [    `JV_ADDR_W-1:0] rec_aw_addr,
    input  wire [               3:0] rec_aw_len,
    input  wire                      rec_w_valid,
    output wire                      rec_w_ready,
    input  wire [`JV_AXI_DATA_W-1:0] rec_w_data,
    input  wire [`JV_AXI_STRB_W-1:0] rec_w_strb,
    input  wire                      rec_w_last,
    output wire                      rec_b_valid,
    output wire                      rec_b_error,

    // Side-data writes, ID 3
    input  wire                      side_aw_valid,
    output wire                      side_aw_ready,
    input  wire [    `JV_ADDR_W-1:0] side_aw_addr,
    input  wire [               3:0] side_aw_len,
    input  wire                      side_w_valid,
    output wire                      side_w_ready,
    input  wire [`JV_AXI_DATA_W-1:0] side_w_data,
    input  wire [`JV_AXI_STRB_W-1:0] side_w_strb,
    input  wire                      side_w_last,
    output wire                      side_b_valid,
    output wire                      side_b_error,

    // Master write address
    output wire [ `JV_AXI_ID_W-1:0] m_axi_awid,
    output wire [   `JV_ADDR_W-1:0] m_axi_awaddr,
    output wire [`JV_AXI_LEN_W-1:0] m_axi_awlen,
    output wire                     m_axi_awvalid,
    input  wire                     m_axi_awready,

    // Master write data
    output wire [`JV_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`JV_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                      m_axi_wlast,
    output wire                      m_axi_wvalid,
    input  wire                      m_axi_wready,

    // Master write response
    input  wire [`JV_AXI_ID_W-1:0] m_axi_bid,
    input  wire [             1:0] m_axi_bresp,
    input  wire                    m_axi_bvalid,
    output wire                    m_axi_bready,

    // Error response of the burst in the client stage
    output wire                  err_valid,
    output wire [`JV_ADDR_W-1:0] err_addr,
    output wire                  idle
);

  localparam integer ORDER_W = $clog2(ORDER_DEPTH);
  localparam integer BEAT_W = `JV_AXI_DATA_W + `JV_AXI_STRB_W;

  reg aw_valid_reg;
  reg [`JV_AXI_ID_W-1:0] aw_id_reg;
  reg [`JV_ADDR_W-1:0] aw_addr_reg;
  reg [3:0] aw_len_reg;
  reg last_rec_reg;

  reg order_side_reg[0:ORDER_DEPTH-1];
  reg [ORDER_W-1:0] order_write_reg;
  reg [ORDER_W-1:0] order_read_reg;
  reg [ORDER_W:0] order_level_reg;

  reg [BEAT_W-1:0] beat_reg[0:1];
  reg [1:0] beat_last_reg;
  reg beat_write_reg;
  reg beat_read_reg;
  reg [1:0] beat_level_reg;

  reg bready_reg;
  reg rec_b_valid_reg;
  reg side_b_valid_reg;
  reg b_error_reg;

  wire rec_full;
  wire side_full;
  wire rec_empty;
  wire side_empty;
  wire [`JV_ADDR_W-1:0] rec_head;
  wire [`JV_ADDR_W-1:0] side_head;

  wire order_full = order_level_reg[ORDER_W];
  wire order_empty = order_level_reg == {(ORDER_W + 1) {1'b0}};

  // Grant AW round-robin and book the W order
  wire out_free = !aw_valid_reg || m_axi_awready;
  wire rec_eligible = rec_aw_valid && !rec_full && !order_full;
  wire side_eligible = side_aw_valid && !side_full && !order_full;
  wire pick_side = side_eligible && (!rec_eligible || last_rec_reg);
  wire grant_rec = out_free && rec_eligible && !pick_side;
  wire grant_side = out_free && pick_side;
  wire grant = grant_rec || grant_side;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
      last_rec_reg <= 1'b0;
    end else begin
      if (grant) begin
        aw_valid_reg <= 1'b1;
        last_rec_reg <= grant_rec;
      end else if (m_axi_awready) begin
        aw_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (grant_rec) begin
      aw_id_reg   <= `JV_AXI_ID_REC;
      aw_addr_reg <= rec_aw_addr;
      aw_len_reg  <= rec_aw_len;
    end else if (grant_side) begin
      aw_id_reg   <= `JV_AXI_ID_SIDE;
      aw_addr_reg <= side_aw_addr;
      aw_len_reg  <= side_aw_len;
    end
  end

  // Pass W beats of the oldest granted burst
  wire beat_room = beat_level_reg != 2'd2;
  wire head_side = order_side_reg[order_read_reg];
  wire rec_turn = !order_empty && !head_side && beat_room;
  wire side_turn = !order_empty && head_side && beat_room;
  wire rec_beat = rec_turn && rec_w_valid;
  wire side_beat = side_turn && side_w_valid;
  wire beat_push = rec_beat || side_beat;
  wire beat_last = head_side ? side_w_last : rec_w_last;
  wire order_pop = beat_push && beat_last;
  wire beat_pop = m_axi_wvalid && m_axi_wready;

  always @(posedge clk) begin
    if (grant) begin
      order_side_reg[order_write_reg] <= grant_side;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      order_write_reg <= {ORDER_W{1'b0}};
      order_read_reg  <= {ORDER_W{1'b0}};
      order_level_reg <= {(ORDER_W + 1) {1'b0}};
    end else begin
      if (grant) begin
        order_write_reg <= order_write_reg + 1'b1;
      end
      if (order_pop) begin
        order_read_reg <= order_read_reg + 1'b1;
      end
      if (grant && !order_pop) begin
        order_level_reg <= order_level_reg + 1'b1;
      end else if (order_pop && !grant) begin
        order_level_reg <= order_level_reg - 1'b1;
      end
    end
  end

  // Hold two beats so the W outputs come from registers at full rate
  always @(posedge clk) begin
    if (beat_push) begin
      beat_reg[beat_write_reg] <= head_side ? {side_w_data, side_w_strb} : {rec_w_data, rec_w_strb};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_last_reg <= 2'b00;
    end else if (beat_push) begin
      beat_last_reg[beat_write_reg] <= beat_last;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_write_reg <= 1'b0;
      beat_read_reg  <= 1'b0;
      beat_level_reg <= 2'd0;
    end else begin
      if (beat_push) begin
        beat_write_reg <= !beat_write_reg;
      end
      if (beat_pop) begin
        beat_read_reg <= !beat_read_reg;
      end
      if (beat_push && !beat_pop) begin
        beat_level_reg <= beat_level_reg + 1'b1;
      end else if (beat_pop && !beat_push) begin
        beat_level_reg <= beat_level_reg - 1'b1;
      end
    end
  end

  // Keep the burst addresses for error reports
  jv_axi_fifo #(
      .WIDTH(`JV_ADDR_W),
      .DEPTH(OUTSTANDING)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (grant_rec),
      .push_data(rec_aw_addr),
      .pop      (rec_b_valid_reg),
      .head_data(rec_head),
      .empty    (rec_empty),
      .full     (rec_full)
  );

  jv_axi_fifo #(
      .WIDTH(`JV_ADDR_W),
      .DEPTH(OUTSTANDING)
  ) u_side_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (grant_side),
      .push_data(side_aw_addr),
      .pop      (side_b_valid_reg),
      .head_data(side_head),
      .empty    (side_empty),
      .full     (side_full)
  );

  // Ignore the bit that only tells OKAY from EXOKAY
  wire unused_bresp0 = m_axi_bresp[0];

  // Route responses by ID into the client stage
  wire b_take = m_axi_bvalid && bready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bready_reg       <= 1'b0;
      rec_b_valid_reg  <= 1'b0;
      side_b_valid_reg <= 1'b0;
    end else begin
      bready_reg       <= 1'b1;
      rec_b_valid_reg  <= b_take && m_axi_bid == `JV_AXI_ID_REC;
      side_b_valid_reg <= b_take && m_axi_bid == `JV_AXI_ID_SIDE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      b_error_reg <= 1'b0;
    end else if (b_take) begin
      b_error_reg <= m_axi_bresp[1];
    end
  end

  wire [BEAT_W-1:0] beat_head = beat_reg[beat_read_reg];

  assign rec_aw_ready = grant_rec;
  assign side_aw_ready = grant_side;
  assign rec_w_ready = rec_turn;
  assign side_w_ready = side_turn;
  assign rec_b_valid = rec_b_valid_reg;
  assign rec_b_error = b_error_reg;
  assign side_b_valid = side_b_valid_reg;
  assign side_b_error = b_error_reg;

  assign m_axi_awid = aw_id_reg;
  assign m_axi_awaddr = aw_addr_reg;
  assign m_axi_awlen = {{(`JV_AXI_LEN_W - 4) {1'b0}}, aw_len_reg};
  assign m_axi_awvalid = aw_valid_reg;
  assign m_axi_wdata = beat_head[BEAT_W-1:`JV_AXI_STRB_W];
  assign m_axi_wstrb = beat_head[`JV_AXI_STRB_W-1:0];
  assign m_axi_wlast = beat_last_reg[beat_read_reg];
  assign m_axi_wvalid = beat_level_reg != 2'd0;
  assign m_axi_bready = bready_reg;

  assign err_valid = (rec_b_valid_reg || side_b_valid_reg) && b_error_reg;
  assign err_addr = rec_b_valid_reg ? rec_head : side_head;
  assign idle          = rec_empty && side_empty && order_empty && !aw_valid_reg
                         && beat_level_reg == 2'd0 && !rec_b_valid_reg && !side_b_valid_reg;

endmodule
