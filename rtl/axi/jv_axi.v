// AXI4 master

`include "jv_defs.vh"

module jv_axi #(
    parameter READ_OUTSTANDING  = 64,
    parameter WRITE_OUTSTANDING = 32,
    parameter W_ORDER_DEPTH     = 4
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

    // AXI4 master
    output wire [  `JV_AXI_ID_W-1:0] m_axi_awid,
    output wire [    `JV_ADDR_W-1:0] m_axi_awaddr,
    output wire [ `JV_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [               2:0] m_axi_awsize,
    output wire [               1:0] m_axi_awburst,
    output wire                      m_axi_awlock,
    output wire [               3:0] m_axi_awcache,
    output wire [               2:0] m_axi_awprot,
    output wire [               3:0] m_axi_awqos,
    output wire                      m_axi_awvalid,
    input  wire                      m_axi_awready,
    output wire [`JV_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`JV_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                      m_axi_wlast,
    output wire                      m_axi_wvalid,
    input  wire                      m_axi_wready,
    input  wire [  `JV_AXI_ID_W-1:0] m_axi_bid,
    input  wire [               1:0] m_axi_bresp,
    input  wire                      m_axi_bvalid,
    output wire                      m_axi_bready,
    output wire [  `JV_AXI_ID_W-1:0] m_axi_arid,
    output wire [    `JV_ADDR_W-1:0] m_axi_araddr,
    output wire [ `JV_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [               2:0] m_axi_arsize,
    output wire [               1:0] m_axi_arburst,
    output wire                      m_axi_arlock,
    output wire [               3:0] m_axi_arcache,
    output wire [               2:0] m_axi_arprot,
    output wire [               3:0] m_axi_arqos,
    output wire                      m_axi_arvalid,
    input  wire                      m_axi_arready,
    input  wire [  `JV_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`JV_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [               1:0] m_axi_rresp,
    input  wire                      m_axi_rlast,
    input  wire                      m_axi_rvalid,
    output wire                      m_axi_rready,

    // Error reports
    output wire                  err_valid,
    output wire                  err_write,
    output wire [`JV_ADDR_W-1:0] err_addr,
    output wire                  idle
);

  wire                  read_error;
  wire [`JV_ADDR_W-1:0] read_error_addr;
  wire                  read_idle;
  wire                  write_error;
  wire [`JV_ADDR_W-1:0] write_error_addr;
  wire                  write_idle;

  wire                  ar_valid;
  wire                  aw_valid;
  wire                  w_valid;
  wire                  r_ready;
  wire                  b_ready;

  reg                   err_valid_reg;
  reg                   err_write_reg;
  reg  [`JV_ADDR_W-1:0] err_addr_reg;
  reg                   held_valid_reg;
  reg  [`JV_ADDR_W-1:0] held_addr_reg;

  jv_axi_rd #(
      .OUTSTANDING(READ_OUTSTANDING)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .ref_ar_valid (ref_ar_valid),
      .ref_ar_ready (ref_ar_ready),
      .ref_ar_addr  (ref_ar_addr),
      .ref_ar_len   (ref_ar_len),
      .ref_r_valid  (ref_r_valid),
      .ref_r_data   (ref_r_data),
      .ref_r_last   (ref_r_last),
      .ref_r_error  (ref_r_error),
      .src_ar_valid (src_ar_valid),
      .src_ar_ready (src_ar_ready),
      .src_ar_addr  (src_ar_addr),
      .src_ar_len   (src_ar_len),
      .src_r_valid  (src_r_valid),
      .src_r_data   (src_r_data),
      .src_r_last   (src_r_last),
      .src_r_error  (src_r_error),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(ar_valid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (r_ready),
      .err_valid    (read_error),
      .err_addr     (read_error_addr),
      .idle         (read_idle)
  );

  jv_axi_wr #(
      .OUTSTANDING(WRITE_OUTSTANDING),
      .ORDER_DEPTH(W_ORDER_DEPTH)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_aw_valid (rec_aw_valid),
      .rec_aw_ready (rec_aw_ready),
      .rec_aw_addr  (rec_aw_addr),
      .rec_aw_len   (rec_aw_len),
      .rec_w_valid  (rec_w_valid),
      .rec_w_ready  (rec_w_ready),
      .rec_w_data   (rec_w_data),
      .rec_w_strb   (rec_w_strb),
      .rec_w_last   (rec_w_last),
      .rec_b_valid  (rec_b_valid),
      .rec_b_error  (rec_b_error),
      .side_aw_valid(side_aw_valid),
      .side_aw_ready(side_aw_ready),
      .side_aw_addr (side_aw_addr),
      .side_aw_len  (side_aw_len),
      .side_w_valid (side_w_valid),
      .side_w_ready (side_w_ready),
      .side_w_data  (side_w_data),
      .side_w_strb  (side_w_strb),
      .side_w_last  (side_w_last),
      .side_b_valid (side_b_valid),
      .side_b_error (side_b_error),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(aw_valid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (w_valid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (b_ready),
      .err_valid    (write_error),
      .err_addr     (write_error_addr),
      .idle         (write_idle)
  );

  // Report a read error first. A write error in the same cycle waits for a cycle without one
  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg  <= 1'b0;
      err_write_reg  <= 1'b0;
      held_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= read_error || held_valid_reg || write_error;
      err_write_reg <= !read_error && (held_valid_reg || write_error);
      if (read_error) begin
        if (!held_valid_reg) begin
          held_valid_reg <= write_error;
        end
      end else begin
        held_valid_reg <= held_valid_reg && write_error;
      end
    end
  end

  always @(posedge clk) begin
    if (read_error) begin
      err_addr_reg <= read_error_addr;
    end else if (held_valid_reg) begin
      err_addr_reg <= held_addr_reg;
    end else begin
      err_addr_reg <= write_error_addr;
    end
    if (read_error ? !held_valid_reg : held_valid_reg) begin
      held_addr_reg <= write_error_addr;
    end
  end

  // Hold valid and ready low for the whole reset, also before its first clock edge
  assign m_axi_arvalid = ar_valid && rst_n;
  assign m_axi_awvalid = aw_valid && rst_n;
  assign m_axi_wvalid  = w_valid && rst_n;
  assign m_axi_rready  = r_ready && rst_n;
  assign m_axi_bready  = b_ready && rst_n;

  // Fixed burst attributes
  assign m_axi_awsize  = `JV_AXI_SIZE_32B;
  assign m_axi_awburst = `JV_AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'd0;
  assign m_axi_awprot  = 3'd0;
  assign m_axi_awqos   = 4'd0;
  assign m_axi_arsize  = `JV_AXI_SIZE_32B;
  assign m_axi_arburst = `JV_AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'd0;
  assign m_axi_arprot  = 3'd0;
  assign m_axi_arqos   = 4'd0;

  assign err_valid     = err_valid_reg;
  assign err_write     = err_write_reg;
  assign err_addr      = err_addr_reg;
  assign idle          = read_idle && write_idle && !held_valid_reg && !err_valid_reg;

endmodule
