// Integer-motion ring, REFINE to DECIDE

`include "jv_defs.vh"

module jv_ime_imv (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Producer: the whole slot is written in the commit cycle
    output wire                                    prod_ready,
    output wire                                    prod_slot,
    input  wire                                    prod_commit,
    input  wire [(`JV_PU_COUNT+1)*`JV_IMV_W-1:0] prod_words,

    // Read port of DECIDE, data two cycles after the request
    input  wire                 rd_en,
    input  wire                 rd_slot,
    input  wire [`JV_PU_W-1:0]  rd_pu,
    output wire [`JV_IMV_W-1:0] rd_data,
    input  wire                 release_slot,

    output wire cons_valid,
    output wire cons_slot
);

  localparam integer WORDS = `JV_PU_COUNT + 1;
  localparam integer SLOT_BITS = WORDS * `JV_IMV_W;

  wire [1:0] count;

  jv_ring #(
      .SLOTS(2)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .prod_ready  (prod_ready),
      .prod_slot   (prod_slot),
      .prod_commit (prod_commit),
      .cons_valid  (cons_valid),
      .cons_slot   (cons_slot),
      .cons_release(release_slot),
      .flush       (flush),
      .count       (count)
  );

  // Slot contents
  reg [SLOT_BITS-1:0] slot0_reg;
  reg [SLOT_BITS-1:0] slot1_reg;
  always @(posedge clk) begin
    if (prod_commit && !prod_slot) begin
      slot0_reg <= prod_words;
    end
    if (prod_commit && prod_slot) begin
      slot1_reg <= prod_words;
    end
  end

  // Request, then the selected word
  reg rd_slot_reg;
  reg [`JV_PU_W-1:0] rd_pu_reg;
  reg [`JV_IMV_W-1:0] rd_data_reg;
  always @(posedge clk) begin
    if (rd_en) begin
      rd_slot_reg <= rd_slot;
      rd_pu_reg   <= rd_pu;
    end
  end

  wire [SLOT_BITS-1:0] slot_words = rd_slot_reg ? slot1_reg : slot0_reg;
  reg [`JV_IMV_W-1:0] word;
  integer index;
  always @(*) begin
    word = {`JV_IMV_W{1'b0}};
    for (index = 0; index < WORDS; index = index + 1) begin
      if (rd_pu_reg == index[`JV_PU_W-1:0]) begin
        word = slot_words[index*`JV_IMV_W+:`JV_IMV_W];
      end
    end
  end

  always @(posedge clk) begin
    rd_data_reg <= word;
  end

  assign rd_data = rd_data_reg;

  wire unused_ok = &{1'b0, count};

endmodule
