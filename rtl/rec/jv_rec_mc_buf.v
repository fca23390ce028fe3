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

  // Drain the banks in order, TU by TU, Cb then Cr for each chroma beat
  reg       drain_bank_reg;
  reg [1:0] drain_tu_reg;
  reg [4:0] drain_beat_reg;
  reg       drain_cr_reg;

  reg       beat_valid_reg;
  reg [1:0] beat_comp_reg;

  wire       drain_chroma = chroma_reg[drain_bank_reg];
  wire [2:0] drain_log2 = tu_log2_reg[drain_bank_reg];
  wire       drain_four = four_reg[drain_bank_reg];
  wire [1:0] drain_comp = !drain_chroma ? 2'd0 : drain_cr_reg ? 2'd2 : 2'd1;
  wire [4:0] beat_last = (drain_log2 == 3'd2) ? 5'd0 : (drain_log2 == 3'd3) ? 5'd1 :
                         (drain_log2 == 3'd4) ? 5'd7 : 5'd31;
  wire [1:0] tu_last = drain_four ? 2'd3 : 2'd0;

  // Count the beat still being formed against the room of its region
  reg  [6:0] count_reg [0:2];
  wire [6:0] capacity = (drain_comp == 2'd0) ? 7'd64 : 7'd32;
  wire       forming = beat_valid_reg && (beat_comp_reg == drain_comp);
  wire room = (count_reg[drain_comp] + {6'd0, forming} < capacity);
  wire drain_take = full_reg[drain_bank_reg] && room;
  wire beat_end = drain_take && (!drain_chroma || drain_cr_reg);
  wire tu_end = beat_end && (drain_beat_reg == beat_last);
  wire block_end = tu_end && (drain_tu_reg == tu_last);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      drain_bank_reg <= 1'b0;
      drain_tu_reg   <= 2'd0;
      drain_beat_reg <= 5'd0;
      drain_cr_reg   <= 1'b0;
    end else if (drain_take) begin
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

  // Find the first row of the beat, whose group of four rows holds all of its rows
  wire [5:0] tu_x = drain_four ? ({5'd0, drain_tu_reg[0]} << drain_log2) : 6'd0;
  wire [5:0] tu_y = drain_four ? ({5'd0, drain_tu_reg[1]} << drain_log2) : 6'd0;
  wire [4:0] lane_base = (drain_comp == 2'd2) ? 5'd16 : 5'd0;
  reg  [4:0] row_first;

  always @(*) begin
    case (drain_log2)
      3'd2: row_first = tu_y[4:0];
      3'd3: row_first = tu_y[4:0] + {drain_beat_reg[2:0], 2'b00};
      3'd4: row_first = tu_y[4:0] + {drain_beat_reg[3:0], 1'b0};
      default: row_first = drain_beat_reg;
    endcase
  end

  wire [4:0] column_first = lane_base + tu_x[4:0];

  // Read both pairs of the four rows, even pairs from one RAM and odd pairs from the other
  wire [3:0]   pair_read = {drain_bank_reg, row_first[4:2]};
  wire [3:0]   pair_write = {wr_bank, wr_pair[3:1]};
  wire [639:0] even_rows;
  wire [639:0] odd_rows;

  jv_ram_1r1w #(
      .WIDTH(640),
      .DEPTH(16)
  ) u_even (
      .clk  (clk),
      .we   (wr_valid && !wr_pair[0]),
      .waddr(pair_write),
      .wdata(wr_rows),
      .re   (drain_take),
      .raddr(pair_read),
      .rdata(even_rows)
  );

  jv_ram_1r1w #(
      .WIDTH(640),
      .DEPTH(16)
  ) u_odd (
      .clk  (clk),
      .we   (wr_valid && wr_pair[0]),
      .waddr(pair_write),
      .wdata(wr_rows),
      .re   (drain_take),
      .raddr(pair_read),
      .rdata(odd_rows)
  );

  // Carry the fields of the beat to the cycle of the read data
  reg [2:0] beat_log2_reg;
  reg [1:0] beat_row_reg;
  reg [2:0] beat_shift_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= drain_take;
    end
  end

  always @(posedge clk) begin
    if (drain_take) begin
      beat_comp_reg  <= drain_comp;
      beat_log2_reg  <= drain_log2;
      beat_row_reg   <= row_first[1:0];
      beat_shift_reg <= column_first[4:2];
    end
  end

  // Shift the four rows to the first column of the beat, four samples a step
  wire [4*320-1:0] rows = {odd_rows, even_rows};
  reg  [4*320-1:0] shifted;
  reg  [319:0]     step;
  integer r;

  always @(*) begin
    for (r = 0; r < 4; r = r + 1) begin
      step = rows[320*r+:320];
      step = beat_shift_reg[0] ? {40'd0, step[319:40]} : step;
      step = beat_shift_reg[1] ? {80'd0, step[319:80]} : step;
      step = beat_shift_reg[2] ? {160'd0, step[319:160]} : step;
      shifted[320*r+:320] = step;
    end
  end

  // Pick each lane from its row, in the lane order of the residual
  wire [319:0] beat_word;

  genvar lane;
  generate
    for (lane = 0; lane < 32; lane = lane + 1) begin : g_lane
      localparam integer ROW_4X4 = (lane / 4) % 4;
      localparam integer ROW_8X8 = lane / 8;
      localparam integer ROW_16X16 = lane / 16;
      reg [9:0] sample;

      always @(*) begin
        case (beat_log2_reg)
          3'd2: sample = (lane < 16) ? shifted[320*ROW_4X4+10*(lane%4)+:10] : 10'd0;
          3'd3: sample = shifted[320*ROW_8X8+10*(lane%8)+:10];
          3'd4: begin
            if (beat_row_reg[1]) begin
              sample = shifted[320*(2+ROW_16X16)+10*(lane%16)+:10];
            end else begin
              sample = shifted[320*ROW_16X16+10*(lane%16)+:10];
            end
          end
          default: begin
            case (beat_row_reg)
              2'd0: sample = shifted[10*lane+:10];
              2'd1: sample = shifted[320+10*lane+:10];
              2'd2: sample = shifted[640+10*lane+:10];
              default: sample = shifted[960+10*lane+:10];
            endcase
          end
        endcase
      end

      assign beat_word[10*lane+:10] = sample;
    end
  endgenerate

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
        if (beat_valid_reg && beat_comp_reg == c[1:0]) begin
          write_ptr_reg[c] <= write_ptr_reg[c] + 1'b1;
        end
        if (rd_en && rd_comp == c[1:0]) begin
          read_ptr_reg[c] <= read_ptr_reg[c] + 1'b1;
        end
        if ((beat_valid_reg && beat_comp_reg == c[1:0]) && !(rd_en && rd_comp == c[1:0])) begin
          count_reg[c] <= count_reg[c] + 1'b1;
        end else if (!(beat_valid_reg && beat_comp_reg == c[1:0]) && (rd_en && rd_comp == c[1:0])) begin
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
      .we   (beat_valid_reg),
      .waddr(region(beat_comp_reg, write_ptr_reg[beat_comp_reg])),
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

  wire unused_bits = &{1'b0, tu_x[5], tu_y[5], column_first[1:0]};

  assign bank_free = ~busy_reg;
  assign idle      = (busy_reg == 2'b00) && !beat_valid_reg;

endmodule
