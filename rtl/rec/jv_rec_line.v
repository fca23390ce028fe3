// RECON above-line store

`include "jv_defs.vh"

module jv_rec_line (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     flush,
    input  wire [`JV_CTU_COL_W-1:0] ctu_col,

    // Load the line above the CTU and its right neighbor, then set up the diagonals
    input  wire                     load,
    output wire                     ready,
    output wire                     load_en,
    output wire [1:0]               load_word,
    output wire [319:0]             luma_data,
    output wire [319:0]             chroma_data,
    output wire                     init_diag,

    // Store the CTU's bottom row
    input  wire                     store,
    output wire                     store_done,
    output wire                     store_word,
    input  wire [319:0]             luma_store,
    input  wire [319:0]             chroma_store
);

  // Words of 32 luma samples, or of 16 Cb and 16 Cr samples, for 3840 luma columns
  localparam WORDS = 120;
  localparam [6:0] LAST_WORD = WORDS - 1;

  reg [2:0] load_step_reg;
  reg       ready_reg;
  reg       return_valid_reg;
  reg [1:0] return_word_reg;
  reg       return_last_reg;
  reg [1:0] store_step_reg;

  // Four reads from each RAM, starting with the load request
  wire loading = load || (load_step_reg != 3'd0 && load_step_reg != 3'd4);
  wire [1:0] read_step = load ? 2'd0 : load_step_reg[1:0];
  wire [6:0] read_address = {ctu_col, 1'b0} + {5'd0, read_step};
  wire read_go = loading && (read_address <= LAST_WORD);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      load_step_reg    <= 3'd0;
      ready_reg        <= 1'b0;
      return_valid_reg <= 1'b0;
      return_last_reg  <= 1'b0;
    end else begin
      return_valid_reg <= read_go;
      return_last_reg  <= loading && (read_step == 2'd3);
      if (load) begin
        load_step_reg <= 3'd1;
        ready_reg     <= 1'b0;
      end else if (loading) begin
        load_step_reg <= load_step_reg + 1'b1;
      end
      if (return_last_reg) begin
        ready_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    return_word_reg <= read_step;
  end

  // Two writes to each RAM
  wire storing = store || (store_step_reg == 2'd1);
  wire store_index = !store;
  wire [6:0] store_address = {ctu_col, 1'b0} + {6'd0, store_index};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      store_step_reg <= 2'd0;
    end else if (store) begin
      store_step_reg <= 2'd1;
    end else if (store_step_reg == 2'd1) begin
      store_step_reg <= 2'd2;
    end
  end

  jv_ram_1r1w #(
      .WIDTH(320),
      .DEPTH(WORDS)
  ) u_luma (
      .clk  (clk),
      .we   (storing),
      .waddr(store_address),
      .wdata(luma_store),
      .re   (read_go),
      .raddr(read_address),
      .rdata(luma_data)
  );

  jv_ram_1r1w #(
      .WIDTH(320),
      .DEPTH(WORDS)
  ) u_chroma (
      .clk  (clk),
      .we   (storing),
      .waddr(store_address),
      .wdata(chroma_store),
      .re   (read_go),
      .raddr(read_address),
      .rdata(chroma_data)
  );

  assign ready      = ready_reg;
  assign load_en    = return_valid_reg;
  assign load_word  = return_word_reg;
  assign init_diag  = return_last_reg;
  assign store_done = (store_step_reg == 2'd1);
  assign store_word = store_index;

endmodule
