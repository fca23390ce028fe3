// RECON neighbor buffers of one component

`include "jv_defs.vh"

module jv_rec_nb #(
    parameter SIZE = 64
) (
    input  wire                 clk,

    // Above line words of SIZE / 2 samples at the CTU start, then the diagonal setup
    input  wire                 load_en,
    input  wire [1:0]           load_word,
    input  wire [SIZE*5-1:0]    load_data,
    input  wire                 init_diag,

    // Bottom row for the line store
    input  wire                 store_word,
    output wire [SIZE*5-1:0]    store_data,

    // Reconstructed samples of a TU
    input  wire                 wr_en,
    input  wire [5:0]           wr_x,
    input  wire [5:0]           wr_y,
    input  wire [2:0]           wr_log2,
    input  wire [4:0]           wr_beat,
    input  wire [319:0]         wr_data,

    // Reference samples of the next TU, after substitution
    input  wire [5:0]           ref_x,
    input  wire [5:0]           ref_y,
    input  wire [15:0]          ref_avail_left,
    input  wire                 ref_avail_corner,
    input  wire [15:0]          ref_avail_top,
    input  wire                 ten_bit,
    output reg  [SIZE*10-1:0]   ref_left,
    output reg  [SIZE*10-1:0]   ref_top,
    output reg  [9:0]           ref_corner
);

  localparam QUARTER = SIZE / 4;
  localparam DIAGONALS = 2 * QUARTER - 1;
  localparam OFFSET = QUARTER - 1;
  localparam UNITS = 2 * QUARTER + 1;
  localparam HALF = SIZE / 2;
  localparam HALF_LOG2 = $clog2(HALF);
  localparam [7:0] OFFSET8 = OFFSET;
  localparam [7:0] SIZE8 = SIZE;
  localparam ABOVE_W = $clog2(2 * SIZE);
  localparam LEFT_W = $clog2(SIZE);
  localparam DIAG_W = $clog2(DIAGONALS);

  reg [9:0] above_reg [0:2*SIZE-1];
  reg [9:0] left_reg [0:SIZE-1];
  reg [9:0] diag_reg [0:DIAGONALS-1];
  reg [9:0] corner_next_reg;

  // Find the rows of the write, its bottom row and its right column
  reg [5:0]  rows;
  reg [5:0]  row_base;
  reg [5:0]  size;
  reg        last;
  reg [9:0]  bottom [0:31];
  reg [9:0]  right [0:3];

  integer k;
  integer r;

  always @(*) begin
    case (wr_log2)
      3'd2: rows = 6'd4;
      3'd3: rows = 6'd4;
      3'd4: rows = 6'd2;
      default: rows = 6'd1;
    endcase
    size = 6'd1 << wr_log2;
    row_base = {1'b0, wr_beat} * rows;
    last = (row_base + rows == size);
    for (k = 0; k < 32; k = k + 1) begin
      case (wr_log2)
        3'd2: bottom[k] = wr_data[10*(12+(k&3))+:10];
        3'd3: bottom[k] = wr_data[10*(24+(k&7))+:10];
        3'd4: bottom[k] = wr_data[10*(16+(k&15))+:10];
        default: bottom[k] = wr_data[10*k+:10];
      endcase
    end
    for (r = 0; r < 4; r = r + 1) begin
      case (wr_log2)
        3'd2: right[r] = wr_data[10*(4*r+3)+:10];
        3'd3: right[r] = wr_data[10*(8*r+7)+:10];
        3'd4: right[r] = wr_data[10*(16*(r&1)+15)+:10];
        default: right[r] = wr_data[10*31+:10];
      endcase
    end
  end

  // Next state of every buffer, so a TU can read the samples of the TU just finished
  reg [9:0] above_next [0:2*SIZE-1];
  reg [9:0] left_next [0:SIZE-1];
  reg [9:0] diag_next [0:DIAGONALS-1];
  reg [7:0] index;
  reg [7:0] offset;
  reg [7:0] row_start;
  reg [7:0] unit_y;
  reg [7:0] right_diag;
  reg [7:0] bottom_index;

  integer j;
  integer d;

  always @(*) begin
    for (j = 0; j < 2 * SIZE; j = j + 1) begin
      index = j[7:0];
      offset = index - {2'b00, wr_x};
      above_next[j] = above_reg[j];
      if (wr_en && last && index >= {2'b00, wr_x} && offset < {2'b00, size}) begin
        above_next[j] = bottom[offset[4:0]];
      end
    end
    row_start = {2'b00, wr_y} + {2'b00, row_base};
    for (j = 0; j < SIZE; j = j + 1) begin
      index = j[7:0];
      offset = index - row_start;
      left_next[j] = left_reg[j];
      if (wr_en && index >= row_start && offset < {2'b00, rows}) begin
        left_next[j] = right[offset[1:0]];
      end
    end

    // Corner samples: the bottom-right sample of every 4x4 unit on the TU's right column and bottom row
    right_diag = (({2'b00, wr_x} + {2'b00, size} - 8'd4) >> 2) - ((row_start + {2'b00, rows} - 8'd4) >> 2) + OFFSET8;
    unit_y = ({2'b00, wr_y} + {2'b00, size} - 8'd4) >> 2;
    for (d = 0; d < DIAGONALS; d = d + 1) begin
      index = d[7:0];
      diag_next[d] = diag_reg[d];
      if (wr_en && (row_base[1:0] + rows[1:0] == 2'd0) && right_diag == index) begin
        diag_next[d] = right[rows[1:0]-2'd1];
      end

      // Negative positions wrap to large values and fail the bound
      bottom_index = index - OFFSET8 - {4'd0, wr_x[5:2]} + unit_y;
      if (wr_en && last && bottom_index < {4'd0, size[5:2]}) begin
        diag_next[d] = bottom[{bottom_index[2:0], 2'b11}];
      end
    end
  end

  // Update the buffers
  integer i;
  reg [2*SIZE-1:0] load_hit;

  always @(*) begin
    for (i = 0; i < 2 * SIZE; i = i + 1) begin
      load_hit[i] = load_en && (load_word == i[HALF_LOG2+1:HALF_LOG2]);
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < 2 * SIZE; i = i + 1) begin
      if (load_hit[i]) begin
        above_reg[i] <= load_data[10*(i%HALF)+:10];
      end else begin
        above_reg[i] <= above_next[i];
      end
    end
    for (i = 0; i < SIZE; i = i + 1) begin
      left_reg[i] <= left_next[i];
    end
    for (i = 0; i < DIAGONALS; i = i + 1) begin
      if (init_diag) begin
        if (i > OFFSET) begin
          diag_reg[i] <= above_reg[4*(i-OFFSET)-1];
        end else if (i == OFFSET) begin
          diag_reg[i] <= corner_next_reg;
        end else begin
          diag_reg[i] <= left_reg[4*(OFFSET-i)-1];
        end
      end else begin
        diag_reg[i] <= diag_next[i];
      end
    end
    if (init_diag) begin
      corner_next_reg <= above_reg[SIZE-1];
    end
  end

  genvar w;
  generate
    for (w = 0; w < HALF; w = w + 1) begin : g_store
      assign store_data[10*w+:10] = store_word ? above_reg[HALF+w] : above_reg[w];
    end
  endgenerate

  // Gather the neighbors of the next TU
  reg [9:0] top_sample [0:SIZE-1];
  reg [9:0] left_sample [0:SIZE-1];
  reg [9:0] corner_sample;
  reg [7:0] tap;
  reg [7:0] corner_index;

  always @(*) begin
    for (k = 0; k < SIZE; k = k + 1) begin
      tap = {2'b00, ref_x} + k[7:0];
      top_sample[k] = above_next[tap[ABOVE_W-1:0]];
      tap = {2'b00, ref_y} + k[7:0];
      if (tap < SIZE8) begin
        left_sample[k] = left_next[tap[LEFT_W-1:0]];
      end else begin
        left_sample[k] = 10'd0;
      end
    end
    corner_index = {4'd0, ref_x[5:2]} - {4'd0, ref_y[5:2]} + OFFSET8;
    corner_sample = diag_next[corner_index[DIAG_W-1:0]];
  end

  // Substitute missing units in search order: left from the bottom up, the corner, the top from the left
  reg       unit_avail [0:UNITS-1];
  reg [9:0] unit_last [0:UNITS-1];
  reg [9:0] unit_first [0:UNITS-1];
  reg       before_valid [0:UNITS-1];
  reg [9:0] before_value [0:UNITS-1];
  reg       after_valid [0:UNITS-1];
  reg [9:0] after_value [0:UNITS-1];
  reg [9:0] unit_fill [0:UNITS-1];
  reg [9:0] fallback;

  integer s;
  integer step;

  always @(*) begin
    for (s = 0; s < QUARTER; s = s + 1) begin
      unit_avail[QUARTER-1-s] = ref_avail_left[s];
      unit_last[QUARTER-1-s]  = left_sample[4*s];
      unit_first[QUARTER-1-s] = left_sample[4*s+3];
      unit_avail[QUARTER+1+s] = ref_avail_top[s];
      unit_last[QUARTER+1+s]  = top_sample[4*s+3];
      unit_first[QUARTER+1+s] = top_sample[4*s];
    end
    unit_avail[QUARTER] = ref_avail_corner;
    unit_last[QUARTER]  = corner_sample;
    unit_first[QUARTER] = corner_sample;

    // Nearest available unit at or before each position, by doubling steps
    for (s = 0; s < UNITS; s = s + 1) begin
      before_valid[s] = unit_avail[s];
      before_value[s] = unit_last[s];
      after_valid[s]  = unit_avail[s];
      after_value[s]  = unit_first[s];
    end
    for (step = 1; step < UNITS; step = step * 2) begin
      for (s = UNITS - 1; s >= step; s = s - 1) begin
        if (!before_valid[s]) begin
          before_valid[s] = before_valid[s-step];
          before_value[s] = before_value[s-step];
        end
      end
      for (s = 0; s < UNITS - step; s = s + 1) begin
        if (!after_valid[s]) begin
          after_valid[s] = after_valid[s+step];
          after_value[s] = after_value[s+step];
        end
      end
    end

    fallback = ten_bit ? 10'd512 : 10'd128;
    for (s = 0; s < UNITS; s = s + 1) begin
      if (s > 0 && before_valid[s-1]) begin
        unit_fill[s] = before_value[s-1];
      end else if (after_valid[s]) begin
        unit_fill[s] = after_value[s];
      end else begin
        unit_fill[s] = fallback;
      end
    end

    for (k = 0; k < SIZE; k = k + 1) begin
      ref_left[10*k+:10] = ref_avail_left[k/4] ? left_sample[k] : unit_fill[QUARTER-1-k/4];
      ref_top[10*k+:10]  = ref_avail_top[k/4] ? top_sample[k] : unit_fill[QUARTER+1+k/4];
    end
    ref_corner = ref_avail_corner ? corner_sample : unit_fill[QUARTER];
  end

  wire unused_ok = &{1'b0, ref_avail_left, ref_avail_top, corner_index[7:DIAG_W]};

endmodule
