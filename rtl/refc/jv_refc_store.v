// Window word store

`include "jv_defs.vh"

module jv_refc_store (
    input wire                       clk,
    input wire [`JV_WIN_PHASE_W-1:0] phase,

    // Word reads of the eight readers
    input  wire [                             8-1:0] rd_en,
    input  wire [                             8-1:0] rd_chroma,
    input  wire [            8*`JV_WIN_WORD_W-1:0] rd_word,
    input  wire [                           8*3-1:0] rd_groups,
    input  wire [                           8*6-1:0] rd_subs,
    output wire [8*`JV_WIN_GROUPS*`JV_WIN_PAIR_W-1:0] rd_data,

    // Word writes of the fill and the padding, on reader 0
    input wire                      wr_en,
    input wire [               3:0] wr_slot,
    input wire                      wr_chroma,
    input wire [`JV_WIN_WORD_W-1:0] wr_word,
    input wire [`JV_WIN_PAIR_W-1:0] wr_data,

    // Decimated rows of port 0
    input  wire                              dec_rd_en,
    input  wire [                       5:0] dec_rd_row,
    input  wire [          `JV_WIN_SLOTS-1:0] dec_rd_slots,
    output wire [`JV_WIN_SLOTS*180-1:0] dec_rd_data,
    input  wire                              dec_wr_en,
    input  wire [                       3:0] dec_wr_slot,
    input  wire [                       5:0] dec_wr_row,
    input  wire [                     179:0] dec_wr_data,
    input  wire                              pad_dec_wr_en,
    input  wire [                       3:0] pad_dec_wr_slot,
    input  wire [                       5:0] pad_dec_wr_row,
    input  wire [                     179:0] pad_dec_wr_data
);

  localparam SLOTS = `JV_WIN_SLOTS;
  localparam GROUPS = `JV_WIN_GROUPS;
  localparam BANKS = `JV_WIN_BANKS;
  localparam PW = `JV_WIN_PAIR_W;
  localparam WW = `JV_WIN_WORD_W;
  localparam DEC_W = 180;

  wire [GROUPS*BANKS*PW-1:0] bank_data;
  reg  [`JV_WIN_PHASE_W-1:0] phase_reg;

  // Split the write slot into its group and its place in the group
  wire [1:0] wr_group;
  wire [1:0] wr_sub;

  jv_refc_slot u_wr_slot (
      .slot (wr_slot),
      .group(wr_group),
      .sub  (wr_sub)
  );

  // Register the phase of the reads, for the data of the next cycle
  always @(posedge clk) begin
    phase_reg <= phase;
  end

  genvar group, bank, reader, slot;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        // Serve the writer or the one reader that the phase gives this bank
        localparam [2:0] BANK = bank;
        wire [2:0] serving = BANK - phase;
        wire write = wr_en && (wr_group == group) && (wr_word[2:0] == BANK);
        wire read = rd_en[serving] && rd_groups[serving*3+group];
        wire chroma = write ? wr_chroma : rd_chroma[serving];
        wire [WW-1:0] word = write ? wr_word : rd_word[serving*WW+:WW];
        wire [1:0] sub = write ? wr_sub : rd_subs[serving*6+group*2+:2];
        wire [4:0] index = {1'b0, word[6:3]} + (chroma ? 5'd11 : 5'd0);
        wire unused_word = &{1'b0, word[2:0]};
        wire overflow = index[4];
        reg overflow_reg;
        wire [PW-1:0] main_data;

        jv_ram_sp #(
            .WIDTH(PW),
            .DEPTH(64)
        ) u_ram (
            .clk  (clk),
            .en   ((write || read) && !overflow),
            .we   (write),
            .addr ({sub, index[3:0]}),
            .wdata(wr_data),
            .rdata(main_data)
        );

        always @(posedge clk) begin
          if (write || read) begin
            overflow_reg <= overflow;
          end
        end

        if (bank == 0) begin : g_overflow
          // Keep chroma word 40, the seventeenth word of bank 0, in a store of its own
          wire [PW-1:0] overflow_data;

          jv_ram_sp #(
              .WIDTH(PW),
              .DEPTH(4)
          ) u_overflow (
              .clk  (clk),
              .en   ((write || read) && overflow),
              .we   (write),
              .addr (sub),
              .wdata(wr_data),
              .rdata(overflow_data)
          );

          assign bank_data[(group*BANKS+bank)*PW+:PW] = overflow_reg ? overflow_data : main_data;
        end else begin : g_main
          wire unused_overflow = &{1'b0, overflow_reg};
          assign bank_data[(group*BANKS+bank)*PW+:PW] = main_data;
        end
      end

      // Rotate the group's banks by the phase, so that reader r sees bank r + phase. The readers share the
      // rotation, three multiplexers per output bit, where a bank select for each reader would take seven.
      reg     [BANKS*PW-1:0] rotated;
      reg     [BANKS*PW-1:0] previous;
      integer                stage;
      integer                word;
      always @(*) begin
        rotated = bank_data[group*BANKS*PW+:BANKS*PW];
        for (stage = 0; stage < 3; stage = stage + 1) begin
          previous = rotated;
          if (phase_reg[stage]) begin
            for (word = 0; word < BANKS; word = word + 1) begin
              rotated[word*PW+:PW] = previous[((word+(1<<stage))%BANKS)*PW+:PW];
            end
          end
        end
      end

      for (reader = 0; reader < 8; reader = reader + 1) begin : g_reader
        assign rd_data[(reader*GROUPS+group)*PW+:PW] = rotated[reader*PW+:PW];
      end
    end

    // Hold the decimated rows, one store a slot
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_dec
      wire dec_write = dec_wr_en && (dec_wr_slot == slot);
      wire dec_pad = pad_dec_wr_en && (pad_dec_wr_slot == slot);
      wire dec_read = dec_rd_en && dec_rd_slots[slot];

      jv_ram_sp #(
          .WIDTH(DEC_W),
          .DEPTH(40)
      ) u_dec_ram (
          .clk  (clk),
          .en   (dec_write || dec_pad || dec_read),
          .we   (dec_write || dec_pad),
          .addr (dec_write ? dec_wr_row : dec_pad ? pad_dec_wr_row : dec_rd_row),
          .wdata(dec_write ? dec_wr_data : pad_dec_wr_data),
          .rdata(dec_rd_data[slot*DEC_W+:DEC_W])
      );
    end
  endgenerate

endmodule
