// Intra-candidate ring

`include "jv_defs.vh"

module jv_ipre_cand (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Producer side: the slot that SEARCH fills next
    output wire       prod_ready,
    output wire [1:0] prod_slot,
    input  wire       prod_commit,
    input  wire       clear,
    input  wire [1:0] fill_slot,

    // Word parts of the slot being filled
    input wire [                  3:0] best_we,
    input wire [              4*7-1:0] best_pu,
    input wire [4*`JV_IPRE_BEST_W-1:0] best_data,
    input wire [                  3:0] nxn_we,
    input wire [                  3:0] nxn_group,
    input wire [ 4*`JV_IPRE_NXN_W-1:0] nxn_data,

    // Read port and release of DECIDE
    input  wire                  cand_rd_en,
    input  wire [           1:0] cand_rd_slot,
    input  wire [  `JV_PU_W-1:0] cand_rd_pu,
    output wire [`JV_CAND_W-1:0] cand_rd_data,
    input  wire                  cand_release
);

  localparam integer SLOTS = `JV_CAND_SLOTS;
  localparam integer ENTRY_W = `JV_IPRE_ENTRY_W;
  localparam integer BEST_W = `JV_IPRE_BEST_W;
  localparam integer NXN_W = `JV_IPRE_NXN_W;

  wire cons_valid;
  wire [1:0] cons_slot;
  wire [1:0] count;

  jv_ring #(
      .SLOTS(SLOTS)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .prod_ready  (prod_ready),
      .prod_slot   (prod_slot),
      .prod_commit (prod_commit),
      .cons_valid  (cons_valid),
      .cons_slot   (cons_slot),
      .cons_release(cand_release),
      .flush       (flush),
      .count       (count)
  );

  // Slot base addresses: 22 best-three words and 16 NxN words per slot and bank
  function automatic [6:0] best_base(input [1:0] slot);
    begin
      best_base = (slot == 2'd0) ? 7'd0 : (slot == 2'd1) ? 7'd22 : 7'd44;
    end
  endfunction

  // Written PUs of every slot; a word that was not written reads as zero
  reg [`JV_PU_COUNT-1:0] written[0:SLOTS-1];
  integer slot;
  integer bank_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        written[slot] <= {`JV_PU_COUNT{1'b0}};
      end
    end else begin
      if (clear) begin
        written[fill_slot] <= {`JV_PU_COUNT{1'b0}};
      end else begin
        for (bank_index = 0; bank_index < 4; bank_index = bank_index + 1) begin
          if (best_we[bank_index]) begin
            written[fill_slot][best_pu[7*bank_index+:7]] <= 1'b1;
          end
        end
      end
    end
  end

  // Read addresses, two cycles to the word
  wire [6:0] read_best = best_base(cand_rd_slot) + {2'b00, cand_rd_pu[6:2]};
  wire [6:0] read_nxn_pu = cand_rd_pu - 7'd21;
  wire [5:0] read_nxn = {cand_rd_slot, 4'd0} + {2'b00, read_nxn_pu[5:2]};

  reg [1:0] read_bank_reg;
  reg [1:0] read_quadrant_reg;
  reg read_small_reg;
  reg read_written_reg;
  reg [`JV_CAND_W-1:0] read_data_reg;

  always @(posedge clk) begin
    if (cand_rd_en) begin
      read_bank_reg     <= cand_rd_pu[1:0];
      read_quadrant_reg <= read_nxn_pu[1:0];
      read_small_reg    <= cand_rd_pu >= `JV_PU_8_BASE;
      read_written_reg  <= written[cand_rd_slot][cand_rd_pu];
    end
  end

  wire [4*BEST_W-1:0] best_words;
  wire [ 4*NXN_W-1:0] nxn_words;

  genvar b;
  generate
    for (b = 0; b < 4; b = b + 1) begin : g_bank
      jv_ram_1r1w #(
          .WIDTH(BEST_W),
          .DEPTH(66)
      ) u_best (
          .clk  (clk),
          .we   (best_we[b]),
          .waddr(best_base(fill_slot) + {2'b00, best_pu[7*b+2+:5]}),
          .wdata(best_data[BEST_W*b+:BEST_W]),
          .re   (cand_rd_en),
          .raddr(read_best),
          .rdata(best_words[BEST_W*b+:BEST_W])
      );
    end
  endgenerate

  // NxN parts of the four quadrants share the address, so they sit in one RAM with a lane each
  jv_ram_1r1w #(
      .WIDTH(4 * NXN_W),
      .DEPTH(48),
      .LANES(4)
  ) u_nxn (
      .clk  (clk),
      .we   (nxn_we),
      .waddr({fill_slot, nxn_group}),
      .wdata(nxn_data),
      .re   (cand_rd_en),
      .raddr(read_nxn),
      .rdata(nxn_words)
  );

  // Assemble the candidate word from the bank's list and the quadrant's NxN part
  wire [ BEST_W-1:0] read_list = best_words[BEST_W*read_bank_reg+:BEST_W];
  wire [ENTRY_W-1:0] read_first = read_list[0+:ENTRY_W];
  wire [ENTRY_W-1:0] read_second = read_list[ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] read_third = read_list[2*ENTRY_W+:ENTRY_W];
  wire [  NXN_W-1:0] read_nxn_word = read_small_reg ? nxn_words[NXN_W*read_quadrant_reg+:NXN_W] : {NXN_W{1'b0}};
  wire [ 23:0] read_nxn_modes = read_nxn_word[`JV_IPRE_NXN_MODES];
  wire [`JV_CAND_W-1:0] cand_word;

  assign cand_word[`JV_CAND_MODE1] = read_first[`JV_IPRE_ENTRY_MODE];
  assign cand_word[`JV_CAND_COST1] = read_first[`JV_IPRE_ENTRY_COST];
  assign cand_word[`JV_CAND_MODE2] = read_second[`JV_IPRE_ENTRY_MODE];
  assign cand_word[`JV_CAND_COST2] = read_second[`JV_IPRE_ENTRY_COST];
  assign cand_word[`JV_CAND_MODE3] = read_third[`JV_IPRE_ENTRY_MODE];
  assign cand_word[`JV_CAND_COST3] = read_third[`JV_IPRE_ENTRY_COST];
  assign cand_word[`JV_CAND_NXN_MODE0] = read_nxn_modes[0+:`JV_MODE_W];
  assign cand_word[`JV_CAND_NXN_MODE1] = read_nxn_modes[`JV_MODE_W+:`JV_MODE_W];
  assign cand_word[`JV_CAND_NXN_MODE2] = read_nxn_modes[2*`JV_MODE_W+:`JV_MODE_W];
  assign cand_word[`JV_CAND_NXN_MODE3] = read_nxn_modes[3*`JV_MODE_W+:`JV_MODE_W];
  assign cand_word[`JV_CAND_NXN_SATD] = read_nxn_word[`JV_IPRE_NXN_SATD];
  assign cand_word[`JV_CAND_VALID] = 1'b1;

  reg cand_rd_en_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      cand_rd_en_reg <= 1'b0;
    end else begin
      cand_rd_en_reg <= cand_rd_en;
    end
  end

  always @(posedge clk) begin
    if (cand_rd_en_reg) begin
      if (!read_written_reg) begin
        read_data_reg <= {`JV_CAND_W{1'b0}};
      end else begin
        read_data_reg <= cand_word;
      end
    end
  end

  assign cand_rd_data = read_data_reg;

  // DECIDE releases the oldest slot without naming it
  wire unused_ok = &{1'b0, cons_valid, cons_slot, count, read_nxn_pu[6]};

endmodule
