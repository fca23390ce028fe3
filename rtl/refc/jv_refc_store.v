// Window slot store

`include "jv_defs.vh"

module jv_refc_store (
    input wire       clk,
    input wire [1:0] phase,

    // Reads of ports 1 to 3 in bits p, and of the second lane of port 2 in bits 0
    input wire [4-1:0] rd_en,
    input wire [4*6-1:0] rd_addr,
    input wire [4*10-1:0] rd_slots,
    output wire [4*10*640-1:0] rd_data,

    // Decimated reads of port 0
    input  wire              dec_rd_en,
    input  wire [       5:0] dec_rd_row,
    input  wire [       9:0] dec_rd_slots,
    output wire [10*180-1:0] dec_rd_data,

    // Row writes of arriving data
    input wire         wr_en,
    input wire [  3:0] wr_slot,
    input wire [  1:0] wr_bank,
    input wire [  5:0] wr_addr,
    input wire [639:0] wr_data,
    input wire         dec_wr_en,
    input wire [  3:0] dec_wr_slot,
    input wire [  5:0] dec_wr_row,
    input wire [179:0] dec_wr_data,

    // Padding access
    input  wire         pad_rd_en,
    input  wire [  3:0] pad_slot,
    input  wire [  1:0] pad_bank,
    input  wire [  5:0] pad_addr,
    output wire [639:0] pad_rdata,
    input  wire         pad_wr_en,
    input  wire [  3:0] pad_wr_banks,
    input  wire [639:0] pad_wr_data,
    input  wire         pad_dec_wr_en,
    input  wire [  5:0] pad_dec_wr_row,
    input  wire [179:0] pad_dec_wr_data
);

  localparam SLOTS = `JV_WIN_SLOTS;
  localparam ROW_W = 640;
  localparam DEC_W = 180;

  wire    [SLOTS*4*ROW_W-1:0] bank_data;
  reg     [          4*2-1:0] bank_reg;

  // Register the bank that serves each reader, for the data of the next cycle
  integer                     reader_index;
  always @(posedge clk) begin
    for (reader_index = 0; reader_index < 4; reader_index = reader_index + 1) begin
      bank_reg[reader_index*2+:2] <= reader_index[1:0] + phase;
    end
  end

  genvar slot, bank, reader;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
        // Give the writers priority, then the reader that the phase assigns to this bank
        localparam [1:0] BANK = bank;
        wire [1:0] serving = BANK - phase;
        wire arrival = wr_en && (wr_slot == slot) && (wr_bank == bank);
        wire pad_write = pad_wr_en && (pad_slot == slot) && pad_wr_banks[bank];
        wire pad_read = pad_rd_en && (pad_slot == slot) && (pad_bank == bank);
        wire port_read = rd_en[serving] && rd_slots[serving*10+slot];
        wire enable = arrival || pad_write || pad_read || port_read;
        wire write = arrival || pad_write;
        wire [5:0] addr = arrival ? wr_addr : (pad_write || pad_read) ? pad_addr : rd_addr[serving*6+:6];

        jv_ram_sp #(
            .WIDTH(ROW_W),
            .DEPTH(64)
        ) u_ram (
            .clk  (clk),
            .en   (enable),
            .we   (write),
            .addr (addr),
            .wdata(arrival ? wr_data : pad_wr_data),
            .rdata(bank_data[(slot*4+bank)*ROW_W+:ROW_W])
        );
      end

      localparam [3:0] SLOT = slot;

      // Hold the decimated rows
      wire dec_arrival = dec_wr_en && (dec_wr_slot == slot);
      wire dec_pad = pad_dec_wr_en && (pad_slot == slot);
      wire dec_read = dec_rd_en && dec_rd_slots[slot];

      jv_ram_sp #(
          .WIDTH(DEC_W),
          .DEPTH(40)
      ) u_dec_ram (
          .clk  (clk),
          .en   (dec_arrival || dec_pad || dec_read),
          .we   (dec_arrival || dec_pad),
          .addr (dec_arrival ? dec_wr_row : dec_pad ? pad_dec_wr_row : dec_rd_row),
          .wdata(dec_arrival ? dec_wr_data : pad_dec_wr_data),
          .rdata(dec_rd_data[slot*DEC_W+:DEC_W])
      );

      // Show each reader the slot through its bank
      for (reader = 0; reader < 4; reader = reader + 1) begin : g_reader
        assign rd_data[(reader*SLOTS+slot)*ROW_W+:ROW_W] = bank_data[{SLOT, bank_reg[reader*2+:2]}*ROW_W+:ROW_W];
      end
    end
  endgenerate

  assign pad_rdata = bank_data[{pad_slot, pad_bank}*ROW_W+:ROW_W];

endmodule
