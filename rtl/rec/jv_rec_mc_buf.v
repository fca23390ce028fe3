// RECON motion prediction blocks and beat queue

`include "jv_defs.vh"

module jv_rec_mc_buf (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 flush,

    // Block taken by the read sequencer
    input  wire                 block_start,
    input  wire                 block_bank,
    input  wire                 block_chroma,
    input  wire [2:0]           block_tu_log2,
    input  wire                 block_four,
    output wire [1:0]           bank_free,

    // Predicted row pairs
    input  wire                 wr_valid,
    input  wire [3:0]           wr_pair,
    input  wire                 wr_bank,
    input  wire                 wr_last,
    input  wire [2*32*10-1:0]   wr_rows,

    // Beats in the lane order of the residual, one read a cycle, data the next cycle
    input  wire                 rd_en,
    input  wire [1:0]           rd_comp,
    output wire [319:0]         rd_data,
    output wire [3*6-1:0]       rd_count,

    output wire                 idle
);

  reg [319:0] row_reg [0:1][0:31];
  reg [1:0]   busy_reg;
  reg [1:0]   full_reg;
  reg [1:0]   chroma_reg;
  reg [2:0]   tu_log2_reg [0:1];
  reg [1:0]   four_reg;

  // Keep the block fields per bank
  always @(posedge clk) begin
    if (block_start) begin
      chroma_reg[block_bank]  <= block_chroma;
      tu_log2_reg[block_bank] <= block_tu_log2;
      four_reg[block_bank]    <= block_four;
    end
  end

  // Write two rows a cycle
  always @(posedge clk) begin
    if (wr_valid) begin
      row_reg[wr_bank][{wr_pair, 1'b0}] <= wr_rows[319:0];
      row_reg[wr_bank][{wr_pair, 1'b1}] <= wr_rows[639:320];
    end
  end

  // Drain the banks in order, TU by TU, Cb then Cr for each chroma beat
  reg       drain_bank_reg;
  reg [1:0] drain_tu_reg;
  reg [4:0] drain_beat_reg;
  reg       drain_cr_reg;

  wire       drain_chroma = chroma_reg[drain_bank_reg];
  wire [2:0] drain_log2 = tu_log2_reg[drain_bank_reg];
  wire       drain_four = four_reg[drain_bank_reg];
  wire [1:0] drain_comp = !drain_chroma ? 2'd0 : drain_cr_reg ? 2'd2 : 2'd1;
  wire [4:0] beat_last = (drain_log2 == 3'd2) ? 5'd0 : (drain_log2 == 3'd3) ? 5'd1 :
                         (drain_log2 == 3'd4) ? 5'd7 : 5'd31;
  wire [1:0] tu_last = drain_four ? 2'd3 : 2'd0;

  reg  [6:0] count_reg [0:2];
  wire [6:0] capacity = (drain_comp == 2'd0) ? 7'd64 : 7'd32;
  wire room = (count_reg[drain_comp] < capacity);
  wire drain_write = full_reg[drain_bank_reg] && room;
  wire beat_end = drain_write && (!drain_chroma || drain_cr_reg);
  wire tu_end = beat_end && (drain_beat_reg == beat_last);
  wire block_end = tu_end && (drain_tu_reg == tu_last);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      drain_bank_reg <= 1'b0;
      drain_tu_reg   <= 2'd0;
      drain_beat_reg <= 5'd0;
      drain_cr_reg   <= 1'b0;
    end else if (drain_write) begin
      drain_cr_reg <= drain_chroma && !drain_cr_reg;
      if (block_end) begin
        drain_bank_reg <= !drain_bank_reg;
        drain_tu_reg   <= 2'd0;
        drain_beat_reg <= 5'd0;
      end else if (tu_end) begin
        drain_tu_reg   <= drain_tu_reg + 1'b1;
        drain_beat_reg <= 5'd0;
      end else if (beat_end) begin
        drain_beat_reg <= drain_beat_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      busy_reg <= 2'b00;
      full_reg <= 2'b00;
    end else begin
      if (block_start) begin
        busy_reg[block_bank] <= 1'b1;
      end
      if (wr_valid && wr_last) begin
        full_reg[wr_bank] <= 1'b1;
      end
      if (block_end) begin
        busy_reg[drain_bank_reg] <= 1'b0;
        full_reg[drain_bank_reg] <= 1'b0;
      end
    end
  end

  // Form the beat of the TU from the bank rows
  wire [5:0] tu_x = drain_four ? ({5'd0, drain_tu_reg[0]} << drain_log2) : 6'd0;
  wire [5:0] tu_y = drain_four ? ({5'd0, drain_tu_reg[1]} << drain_log2) : 6'd0;
  wire [4:0] lane_base = (drain_comp == 2'd2) ? 5'd16 : 5'd0;

  reg [319:0] beat_word;
  reg [5:0]   row;
  reg [5:0]   column;
  reg [319:0] row_word;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < 32; lane = lane + 1) begin
      case (drain_log2)
        3'd2: begin
          row    = tu_y + {4'd0, lane[3:2]};
          column = tu_x + {4'd0, lane[1:0]};
        end
        3'd3: begin
          row    = tu_y + {1'b0, drain_beat_reg[2:0], 2'b00} + {4'd0, lane[4:3]};
          column = tu_x + {3'd0, lane[2:0]};
        end
        3'd4: begin
          row    = tu_y + {1'b0, drain_beat_reg[3:0], 1'b0} + {5'd0, lane[4]};
          column = tu_x + {2'd0, lane[3:0]};
        end
        default: begin
          row    = {1'b0, drain_beat_reg};
          column = {1'b0, lane[4:0]};
        end
      endcase
      row_word = row_reg[drain_bank_reg][row[4:0]];
      if (drain_log2 == 3'd2 && lane >= 16) begin
        beat_word[10*lane+:10] = 10'd0;
      end else begin
        beat_word[10*lane+:10] = row_word[10*({1'b0, lane_base}+column[4:0])+:10];
      end
    end
  end

  // Queue the beats in a region per component, 64 for luma and 32 each for Cb and Cr
  reg [5:0] write_ptr_reg [0:2];
  reg [5:0] read_ptr_reg [0:2];

  function [6:0] region;
    input [1:0] comp;
    input [5:0] pointer;
    begin
      case (comp)
        2'd0: region = {1'b0, pointer};
        2'd1: region = {2'b10, pointer[4:0]};
        default: region = {2'b11, pointer[4:0]};
      endcase
    end
  endfunction

  integer c;

  always @(posedge clk) begin
    for (c = 0; c < 3; c = c + 1) begin
      if (!rst_n || flush) begin
        write_ptr_reg[c] <= 6'd0;
        read_ptr_reg[c]  <= 6'd0;
        count_reg[c]     <= 7'd0;
      end else begin
        if (drain_write && drain_comp == c[1:0]) begin
          write_ptr_reg[c] <= write_ptr_reg[c] + 1'b1;
        end
        if (rd_en && rd_comp == c[1:0]) begin
          read_ptr_reg[c] <= read_ptr_reg[c] + 1'b1;
        end
        if ((drain_write && drain_comp == c[1:0]) && !(rd_en && rd_comp == c[1:0])) begin
          count_reg[c] <= count_reg[c] + 1'b1;
        end else if (!(drain_write && drain_comp == c[1:0]) && (rd_en && rd_comp == c[1:0])) begin
          count_reg[c] <= count_reg[c] - 1'b1;
        end
      end
    end
  end

  jv_ram_1r1w #(
      .WIDTH(320),
      .DEPTH(128)
  ) u_ram (
      .clk  (clk),
      .we   (drain_write),
      .waddr(region(drain_comp, write_ptr_reg[drain_comp])),
      .wdata(beat_word),
      .re   (rd_en),
      .raddr(region(rd_comp, read_ptr_reg[rd_comp])),
      .rdata(rd_data)
  );

  // Saturate the counts at 63 beats
  genvar comp;
  generate
    for (comp = 0; comp < 3; comp = comp + 1) begin : g_count
      assign rd_count[6*comp+:6] = count_reg[comp][6] ? 6'd63 : count_reg[comp][5:0];
    end
  endgenerate

  wire unused_bits = &{1'b0, row[5], column[5]};

  assign bank_free = ~busy_reg;
  assign idle      = (busy_reg == 2'b00);

endmodule
