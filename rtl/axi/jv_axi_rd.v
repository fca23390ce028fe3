// AXI read channels

`include "jv_defs.vh"

module jv_axi_rd #(
    parameter OUTSTANDING = 64
) (
    input wire clk,
    input wire rst_n,

    // Reference window reads, ID 0
    input  wire                      ref_ar_valid,
    output wire                      ref_ar_ready,
    input  wire [    `JV_ADDR_W-1:0] ref_ar_addr,
    input  wire [               3:0] ref_ar_len,
    output wire                      ref_r_valid,
    output wire [`JV_AXI_DATA_W-1:0] ref_r_data,
    output wire                      ref_r_last,
    output wire                      ref_r_error,

    // Source reads, ID 1
    input  wire                      src_ar_valid,
    output wire                      src_ar_ready,
    input  wire [    `JV_ADDR_W-1:0] src_ar_addr,
    input  wire [               3:0] src_ar_len,
    output wire                      src_r_valid,
    output wire [`JV_AXI_DATA_W-1:0] src_r_data,
    output wire                      src_r_last,
    output wire                      src_r_error,

    // Master read address
    output wire [ `JV_AXI_ID_W-1:0] m_axi_arid,
    output wire [   `JV_ADDR_W-1:0] m_axi_araddr,
    output wire [`JV_AXI_LEN_W-1:0] m_axi_arlen,
    output wire                     m_axi_arvalid,
    input  wire                     m_axi_arready,

    // Master read data
    input  wire [  `JV_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`JV_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [               1:0] m_axi_rresp,
    input  wire                      m_axi_rlast,
    input  wire                      m_axi_rvalid,
    output wire                      m_axi_rready,

    // Error response of the beat in the client stage
    output wire                  err_valid,
    output wire [`JV_ADDR_W-1:0] err_addr,
    output wire                  idle
);

  reg                       ar_valid_reg;
  reg  [  `JV_AXI_ID_W-1:0] ar_id_reg;
  reg  [    `JV_ADDR_W-1:0] ar_addr_reg;
  reg  [               3:0] ar_len_reg;
  reg                       last_ref_reg;
  reg                       rready_reg;
  reg                       ref_valid_reg;
  reg                       src_valid_reg;
  reg  [`JV_AXI_DATA_W-1:0] r_data_reg;
  reg                       r_last_reg;
  reg                       r_error_reg;

  wire                      ref_full;
  wire                      src_full;
  wire                      ref_empty;
  wire                      src_empty;
  wire [    `JV_ADDR_W-1:0] ref_head;
  wire [    `JV_ADDR_W-1:0] src_head;

  // Grant round-robin while the request register is free
  wire                      out_free = !ar_valid_reg || m_axi_arready;
  wire                      ref_eligible = ref_ar_valid && !ref_full;
  wire                      src_eligible = src_ar_valid && !src_full;
  wire                      pick_src = src_eligible && (!ref_eligible || last_ref_reg);
  wire                      grant_ref = out_free && ref_eligible && !pick_src;
  wire                      grant_src = out_free && pick_src;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
      last_ref_reg <= 1'b0;
    end else begin
      if (grant_ref || grant_src) begin
        ar_valid_reg <= 1'b1;
        last_ref_reg <= grant_ref;
      end else if (m_axi_arready) begin
        ar_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (grant_ref) begin
      ar_id_reg   <= `JV_AXI_ID_REF;
      ar_addr_reg <= ref_ar_addr;
      ar_len_reg  <= ref_ar_len;
    end else if (grant_src) begin
      ar_id_reg   <= `JV_AXI_ID_SRC;
      ar_addr_reg <= src_ar_addr;
      ar_len_reg  <= src_ar_len;
    end
  end

  // Keep the burst addresses for error reports
  jv_axi_fifo #(
      .WIDTH(`JV_ADDR_W),
      .DEPTH(OUTSTANDING)
  ) u_ref_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (grant_ref),
      .push_data(ref_ar_addr),
      .pop      (ref_valid_reg && r_last_reg),
      .head_data(ref_head),
      .empty    (ref_empty),
      .full     (ref_full)
  );

  jv_axi_fifo #(
      .WIDTH(`JV_ADDR_W),
      .DEPTH(OUTSTANDING)
  ) u_src_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (grant_src),
      .push_data(src_ar_addr),
      .pop      (src_valid_reg && r_last_reg),
      .head_data(src_head),
      .empty    (src_empty),
      .full     (src_full)
  );

  // Ignore the bit that only tells OKAY from EXOKAY
  wire unused_rresp0 = m_axi_rresp[0];

  // Route read data by ID into the client stage
  wire r_take = m_axi_rvalid && rready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rready_reg    <= 1'b0;
      ref_valid_reg <= 1'b0;
      src_valid_reg <= 1'b0;
    end else begin
      rready_reg    <= 1'b1;
      ref_valid_reg <= r_take && m_axi_rid == `JV_AXI_ID_REF;
      src_valid_reg <= r_take && m_axi_rid == `JV_AXI_ID_SRC;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r_last_reg  <= 1'b0;
      r_error_reg <= 1'b0;
    end else if (r_take) begin
      r_last_reg  <= m_axi_rlast;
      r_error_reg <= m_axi_rresp[1];
    end
  end

  always @(posedge clk) begin
    if (r_take) begin
      r_data_reg <= m_axi_rdata;
    end
  end

  assign ref_ar_ready = grant_ref;
  assign src_ar_ready = grant_src;
  assign m_axi_arid = ar_id_reg;
  assign m_axi_araddr = ar_addr_reg;
  assign m_axi_arlen = {{(`JV_AXI_LEN_W - 4) {1'b0}}, ar_len_reg};
  assign m_axi_arvalid = ar_valid_reg;
  assign m_axi_rready = rready_reg;

  assign ref_r_valid = ref_valid_reg;
  assign ref_r_data = r_data_reg;
  assign ref_r_last = r_last_reg;
  assign ref_r_error = r_error_reg;
  assign src_r_valid = src_valid_reg;
  assign src_r_data = r_data_reg;
  assign src_r_last = r_last_reg;
  assign src_r_error = r_error_reg;

  assign err_valid = (ref_valid_reg || src_valid_reg) && r_error_reg;
  assign err_addr = ref_valid_reg ? ref_head : src_head;
  assign idle = ref_empty && src_empty && !ar_valid_reg && !ref_valid_reg && !src_valid_reg;

endmodule
