// RECON source prefetch

`include "jv_defs.vh"

module jv_rec_src (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                flush,
    input  wire [2:0]          src_slot,

    // TUs to fetch, per component in decoding order
    input  wire [2:0]          fetch_valid,
    input  wire [3*`JV_REC_FETCH_W-1:0] fetch_data,
    output wire [2:0]          fetch_pop,

    // Source read port
    output wire                rd_en,
    output wire [2:0]          rd_slot,
    output wire [1:0]          rd_plane,
    output wire [2:0]          rd_block_x,
    output wire [2:0]          rd_block_y,
    input  wire [639:0]        rd_data,

    // Beats for the residual, one read a cycle, data the next cycle
    input  wire                beat_read,
    input  wire [1:0]          beat_comp,
    output wire [319:0]        beat_data,
    output wire [3*6-1:0]      beat_count
);

  localparam [2:0] STATE_IDLE  = 3'd0;
  localparam [2:0] STATE_READ  = 3'd1;
  localparam [2:0] STATE_WAIT  = 3'd2;
  localparam [2:0] STATE_WRITE = 3'd3;
  localparam [2:0] STATE_NEXT  = 3'd4;

  reg [2:0] state_reg;
  reg [1:0] comp_reg;
  reg [5:0] tu_x_reg;
  reg [5:0] tu_y_reg;
  reg [2:0] tu_log2_reg;
  reg [1:0] band_reg;
  reg [1:0] read_reg;
  reg [2:0] beat_reg;

  // Region of each component in the beat RAM
  reg [4:0] write_ptr_reg [0:2];
  reg [4:0] read_ptr_reg [0:2];
  reg [5:0] count_reg [0:2];

  function [5:0] region_base;
    input [1:0] comp;
    begin
      region_base = (comp == 2'd0) ? 6'd0 : (comp == 2'd1) ? 6'd32 : 6'd48;
    end
  endfunction

  function [4:0] region_mask;
    input [1:0] comp;
    begin
      region_mask = (comp == 2'd0) ? 5'd31 : 5'd15;
    end
  endfunction

  function [3:0] band_beats;
    input [2:0] log2;
    begin
      case (log2)
        3'd2: band_beats = 4'd1;
        3'd3: band_beats = 4'd2;
        3'd4: band_beats = 4'd4;
        default: band_beats = 4'd8;
      endcase
    end
  endfunction

  // Pick the next component with a TU and room for its band, luma first because its chain is the longest
  wire [3*3-1:0] fetch_log2;

  genvar comp;
  generate
    for (comp = 0; comp < 3; comp = comp + 1) begin : g_fetch
      wire [`JV_REC_FETCH_W-1:0] fetch = fetch_data[`JV_REC_FETCH_W*comp+:`JV_REC_FETCH_W];
      assign fetch_log2[3*comp+:3] = fetch[`JV_REC_FETCH_LOG2];
      wire unused_fetch = &{1'b0, fetch};
    end
  endgenerate

  reg [2:0] ready_comp;
  integer c;

  always @(*) begin
    for (c = 0; c < 3; c = c + 1) begin
      ready_comp[c] = fetch_valid[c]
          && ({1'b0, region_mask(c[1:0])} + 6'd1 - count_reg[c] >= {2'b00, band_beats(fetch_log2[3*c+:3])});
    end
  end

  wire [1:0] pick = ready_comp[0] ? 2'd0 : ready_comp[1] ? 2'd1 : 2'd2;
  wire pick_valid = |ready_comp;

  wire [`JV_REC_FETCH_W-1:0] picked = fetch_data[`JV_REC_FETCH_W*pick+:`JV_REC_FETCH_W];
  wire [1:0] reads_last = (tu_log2_reg == 3'd5) ? 2'd3 : (tu_log2_reg == 3'd4) ? 2'd1 : 2'd0;
  wire [1:0] bands_last = (tu_log2_reg == 3'd5) ? 2'd3 : (tu_log2_reg == 3'd4) ? 2'd1 : 2'd0;
  wire [3:0] beats_here = band_beats(tu_log2_reg);
  wire room = ({1'b0, region_mask(comp_reg)} + 6'd1 - count_reg[comp_reg] >= {2'b00, beats_here});

  // Return of read data two cycles later
  reg [1:0] return_valid_reg;
  reg [1:0] return_column_reg [0:1];

  wire issue = (state_reg == STATE_READ);
  wire write = (state_reg == STATE_WRITE);
  wire band_end = write && (beat_reg == beats_here[2:0] - 3'd1);
  wire tu_end = band_end && (band_reg == bands_last);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg        <= STATE_IDLE;
      return_valid_reg <= 2'b00;
    end else begin
      return_valid_reg <= {return_valid_reg[0], issue};
      case (state_reg)
        STATE_IDLE: begin
          if (pick_valid) begin
            state_reg <= STATE_READ;
          end
        end
        STATE_READ: begin
          if (read_reg == reads_last) begin
            state_reg <= STATE_WAIT;
          end
        end
        STATE_WAIT: begin
          if (return_valid_reg == 2'b00) begin
            state_reg <= STATE_WRITE;
          end
        end
        STATE_WRITE: begin
          if (tu_end) begin
            state_reg <= STATE_IDLE;
          end else if (band_end) begin
            state_reg <= STATE_NEXT;
          end
        end
        default: begin
          if (room) begin
            state_reg <= STATE_READ;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_IDLE && pick_valid) begin
      comp_reg    <= pick;
      tu_x_reg    <= picked[`JV_REC_FETCH_X];
      tu_y_reg    <= picked[`JV_REC_FETCH_Y];
      tu_log2_reg <= picked[`JV_REC_FETCH_LOG2];
      band_reg    <= 2'd0;
      read_reg    <= 2'd0;
      beat_reg    <= 3'd0;
    end else if (issue) begin
      read_reg <= read_reg + 1'b1;
      beat_reg <= 3'd0;
    end else if (write) begin
      beat_reg <= beat_reg + 1'b1;
    end else if (state_reg == STATE_NEXT && room) begin
      band_reg <= band_reg + 1'b1;
      read_reg <= 2'd0;
      beat_reg <= 3'd0;
    end
  end

  always @(posedge clk) begin
    return_column_reg[0] <= read_reg;
    return_column_reg[1] <= return_column_reg[0];
  end

  // Band assembly: eight rows of up to four 8x8 blocks
  reg [9:0] band_sample [0:7][0:31];
  integer y;
  integer x;

  always @(posedge clk) begin
    if (return_valid_reg[1]) begin
      for (y = 0; y < 8; y = y + 1) begin
        for (x = 0; x < 8; x = x + 1) begin
          band_sample[y][8*return_column_reg[1]+x] <= rd_data[10*(8*y+x)+:10];
        end
      end
    end
  end

  // Beat of the band in the lane order of the residual
  reg [319:0] beat_word;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < 32; lane = lane + 1) begin
      case (tu_log2_reg)
        3'd2: begin
          if (lane < 16) begin
            beat_word[10*lane+:10] = band_sample[{tu_y_reg[2], lane[3:2]}][{2'b00, tu_x_reg[2], lane[1:0]}];
          end else begin
            beat_word[10*lane+:10] = 10'd0;
          end
        end
        3'd3: beat_word[10*lane+:10] = band_sample[{beat_reg[0], lane[4:3]}][{2'b00, lane[2:0]}];
        3'd4: beat_word[10*lane+:10] = band_sample[{beat_reg[1:0], lane[4]}][{1'b0, lane[3:0]}];
        default: beat_word[10*lane+:10] = band_sample[beat_reg][lane[4:0]];
      endcase
    end
  end

  // Beat RAM with a region per component
  wire [5:0] write_address = region_base(comp_reg) + {1'b0, write_ptr_reg[comp_reg] & region_mask(comp_reg)};
  wire [5:0] read_address = region_base(beat_comp) + {1'b0, read_ptr_reg[beat_comp] & region_mask(beat_comp)};

  always @(posedge clk) begin
    for (c = 0; c < 3; c = c + 1) begin
      if (!rst_n || flush) begin
        write_ptr_reg[c] <= 5'd0;
        read_ptr_reg[c]  <= 5'd0;
        count_reg[c]     <= 6'd0;
      end else begin
        if (write && comp_reg == c[1:0]) begin
          write_ptr_reg[c] <= (write_ptr_reg[c] + 1'b1) & region_mask(c[1:0]);
        end
        if (beat_read && beat_comp == c[1:0]) begin
          read_ptr_reg[c] <= (read_ptr_reg[c] + 1'b1) & region_mask(c[1:0]);
        end
        if ((write && comp_reg == c[1:0]) && !(beat_read && beat_comp == c[1:0])) begin
          count_reg[c] <= count_reg[c] + 1'b1;
        end else if (!(write && comp_reg == c[1:0]) && (beat_read && beat_comp == c[1:0])) begin
          count_reg[c] <= count_reg[c] - 1'b1;
        end
      end
    end
  end

  jv_ram_1r1w #(
      .WIDTH(320),
      .DEPTH(64)
  ) u_ram (
      .clk  (clk),
      .we   (write),
      .waddr(write_address),
      .wdata(beat_word),
      .re   (beat_read),
      .raddr(read_address),
      .rdata(beat_data)
  );

  // Outputs
  assign fetch_pop  = {3{tu_end}} & {comp_reg == 2'd2, comp_reg == 2'd1, comp_reg == 2'd0};
  assign rd_en      = issue;
  assign rd_slot    = src_slot;
  assign rd_plane   = comp_reg;
  assign rd_block_x = tu_x_reg[5:3] + {1'b0, read_reg};
  assign rd_block_y = tu_y_reg[5:3] + {1'b0, band_reg};
  assign beat_count = {count_reg[2], count_reg[1], count_reg[0]};

  wire unused_bits = &{1'b0, tu_x_reg[1:0], tu_y_reg[1:0]};

endmodule
