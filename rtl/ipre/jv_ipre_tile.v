// Prediction of one 4x4 tile of a 16x16 group

`include "jv_defs.vh"

module jv_ipre_tile (
    input wire clk,
    input wire ten_bit,

    // Tile position in the group, tied off by the parent
    input wire [1:0] tile_x,
    input wire [1:0] tile_y,

    // Job and references, six cycles after issue
    input wire [1:0] kind,
    input wire [1:0] sub,

    input wire [          98*10-1:0] big_main,
    input wire [          33*10-1:0] big_side,
    input wire [             10-1:0] big_corner,
    input wire [             10-1:0] big_dc,
    input wire [`JV_IPRE_INFO_W-1:0] big_info,
    input wire [          32*12-1:0] big_rows,

    input wire [          26*10-1:0] p8_main,
    input wire [           9*10-1:0] p8_side,
    input wire [             10-1:0] p8_corner,
    input wire [             10-1:0] p8_dc,
    input wire [`JV_IPRE_INFO_W-1:0] p8_info,
    input wire [           8*12-1:0] p8_rows,

    input wire [          14*10-1:0] p4_main,
    input wire [           5*10-1:0] p4_side,
    input wire [             10-1:0] p4_corner,
    input wire [             10-1:0] p4_dc,
    input wire [`JV_IPRE_INFO_W-1:0] p4_info,
    input wire [           4*12-1:0] p4_rows,

    // Predicted samples four cycles later, sample (y, x) at 10 * (4 * y + x)
    output wire [16*10-1:0] pred
);

  localparam integer SW = 10;
  localparam [1:0] KIND_P8 = 2'd0;
  localparam [1:0] KIND_P16 = 2'd1;
  localparam [1:0] KIND_P32 = 2'd2;
  localparam [1:0] CLASS_PLANAR = 2'd0;
  localparam [1:0] CLASS_DC = 2'd1;
  localparam [1:0] CLASS_ANGULAR = 2'd2;
  wire [2:0] tx = {1'b0, tile_x};
  wire [2:0] ty = {1'b0, tile_y};

  // ---------------------------------------------------------------------------------------------
  // Cycle 6: the PU of the tile, its position in engine coordinates and its reference window
  // ---------------------------------------------------------------------------------------------

  wire big = kind == KIND_P16 || kind == KIND_P32;
  wire p8 = kind == KIND_P8;

  wire [`JV_IPRE_INFO_W-1:0] info = big ? big_info : p8 ? p8_info : p4_info;
  wire [1:0] mode_class = info[`JV_IPRE_INFO_CLASS];
  wire signed [6:0] angle = info[`JV_IPRE_INFO_ANGLE];
  wire horizontal = info[`JV_IPRE_INFO_HORIZONTAL] && mode_class == CLASS_ANGULAR;
  wire angular = mode_class == CLASS_ANGULAR;
  wire negative = angle[6];
  wire [2:0] log2_size = (kind == KIND_P32) ? 3'd5 : big ? 3'd4 : p8 ? 3'd3 : 3'd2;
  wire short_size = kind != KIND_P32;

  // Tile position inside its PU, swapped for the horizontal modes
  wire [2:0] pu_x = big ? ((kind == KIND_P32) ? {sub[0], 2'b00} : 3'd0) + tx : p8 ? {2'b00, tx[0]} : 3'd0;
  wire [2:0] pu_y = big ? ((kind == KIND_P32) ? {sub[1], 2'b00} : 3'd0) + ty : p8 ? {2'b00, ty[0]} : 3'd0;
  wire [2:0] engine_x = horizontal ? pu_y : pu_x;
  wire [2:0] engine_y = horizontal ? pu_x : pu_y;

  // Row angles and side samples of the four rows, one of eight row positions of the PU
  reg [4*12-1:0] big_tile_rows;
  reg [4*SW-1:0] big_side_rows;
  integer row;
  always @(*) begin
    big_tile_rows = big_rows[4*12-1:0];
    big_side_rows = big_side[4*SW-1:0];
    for (row = 1; row < 8; row = row + 1) begin
      if (engine_y == row[2:0]) begin
        big_tile_rows = big_rows[4*12*row+:4*12];
        big_side_rows = big_side[4*SW*row+:4*SW];
      end
    end
  end
  wire [4*12-1:0] p8_tile_rows = engine_y[0] ? p8_rows[4*12+:4*12] : p8_rows[4*12-1:0];
  wire [4*12-1:0] tile_rows = big ? big_tile_rows : p8 ? p8_tile_rows : p4_rows;

  reg [11:0] row_angle[0:3];
  integer j;
  always @(*) begin
    for (j = 0; j < 4; j = j + 1) begin
      row_angle[j] = tile_rows[12*j+:12];
    end
  end

  wire signed [6:0] first_index = $signed(row_angle[0][11:5]);
  wire [7:0] column_start = {3'b000, engine_x, 2'b01};
  wire signed [7:0] window_start = angular ? $signed(
      column_start
  ) + {first_index[6], first_index} - (negative ? 8'sd3 : 8'sd0) : $signed(
      column_start
  );
  wire [7:0] big_index = window_start + 8'd32;
  wire [7:0] p8_index = window_start + 8'd8;
  wire [7:0] p4_index = window_start + 8'd4;

  reg [1:0] row_offset[0:3];
  reg [4:0] row_fraction[0:3];
  always @(*) begin
    for (j = 0; j < 4; j = j + 1) begin
      row_offset[j] = angular ? row_angle[j][6:5] - first_index[1:0] + (negative ? 2'd3 : 2'd0) : 2'd0;
      row_fraction[j] = row_angle[j][4:0];
    end
  end

  // Select the window in two steps, 16 samples at a multiple of 8 and then 8 of them, because a
  // part-select at any sample builds a shifter over the whole line
  localparam integer LINE_SAMPLES = 136;
  wire [7:0] window_index = big ? big_index : p8 ? p8_index : p4_index;
  wire [LINE_SAMPLES*SW-1:0] main_line = big ? {{(LINE_SAMPLES - 98) * SW{1'b0}}, big_main} :
                                         p8 ? {{(LINE_SAMPLES - 26) * SW{1'b0}}, p8_main} :
                                         {{(LINE_SAMPLES - 14) * SW{1'b0}}, p4_main};
  reg [16*SW-1:0] window_chunk;
  integer chunk;
  always @(*) begin
    window_chunk = {16 * SW{1'b0}};
    for (chunk = 0; chunk < 16; chunk = chunk + 1) begin
      if (window_index[6:3] == chunk[3:0]) begin
        window_chunk = main_line[SW*8*chunk+:16*SW];
      end
    end
  end
  reg [8*SW-1:0] window;
  integer step;
  always @(*) begin
    window = window_chunk[8*SW-1:0];
    for (step = 1; step < 8; step = step + 1) begin
      if (window_index[2:0] == step[2:0]) begin
        window = window_chunk[SW*step+:8*SW];
      end
    end
  end
  wire unused_index = &{1'b0, window_index[7]};

  // Side samples of the rows and the per-PU values
  wire [4*SW-1:0] p8_side_rows = engine_y[0] ? p8_side[4*SW+:4*SW] : p8_side[4*SW-1:0];
  wire [4*SW-1:0] side_rows = big ? big_side_rows : p8 ? p8_side_rows : p4_side[4*SW-1:0];
  wire [SW-1:0] main_first = big ? big_main[SW*33+:SW] : p8 ? p8_main[SW*9+:SW] : p4_main[SW*5+:SW];
  wire [SW-1:0] big_main_far = (kind == KIND_P32) ? big_main[SW*65+:SW] : big_main[SW*49+:SW];
  wire [SW-1:0] big_side_far = (kind == KIND_P32) ? big_side[SW*32+:SW] : big_side[SW*16+:SW];
  wire [SW-1:0] main_far = big ? big_main_far : p8 ? p8_main[SW*17+:SW] : p4_main[SW*9+:SW];
  wire [SW-1:0] side_far = big ? big_side_far : p8 ? p8_side[SW*8+:SW] : p4_side[SW*4+:SW];
  wire [SW-1:0] side_first = big ? big_side[SW-1:0] : p8 ? p8_side[SW-1:0] : p4_side[SW-1:0];
  wire [SW-1:0] corner = big ? big_corner : p8 ? p8_corner : p4_corner;
  wire [SW-1:0] dc = big ? big_dc : p8 ? p8_dc : p4_dc;

  reg [8*SW-1:0] window_7;
  reg [7:0] row_offset_7;
  reg [19:0] row_fraction_7;
  reg [4*SW-1:0] side_rows_7;
  reg [SW-1:0] main_first_7;
  reg [SW-1:0] main_far_7;
  reg [SW-1:0] side_far_7;
  reg [SW-1:0] side_first_7;
  reg [SW-1:0] corner_7;
  reg [SW-1:0] dc_7;
  reg [1:0] class_7;
  reg horizontal_7;
  reg edge_7;
  reg short_7;
  reg [2:0] log2_size_7;
  reg [2:0] engine_x_7;
  reg [2:0] engine_y_7;

  always @(posedge clk) begin
    window_7       <= window;
    row_offset_7   <= {row_offset[3], row_offset[2], row_offset[1], row_offset[0]};
    row_fraction_7 <= {row_fraction[3], row_fraction[2], row_fraction[1], row_fraction[0]};
    side_rows_7    <= side_rows;
    main_first_7   <= main_first;
    main_far_7     <= main_far;
    side_far_7     <= side_far;
    side_first_7   <= side_first;
    corner_7       <= corner;
    dc_7           <= dc;
    class_7        <= mode_class;
    horizontal_7   <= horizontal;
    edge_7         <= angular && angle == 7'sd0 && short_size;
    short_7        <= short_size;
    log2_size_7    <= log2_size;
    engine_x_7     <= engine_x;
    engine_y_7     <= engine_y;
  end

  // ---------------------------------------------------------------------------------------------
  // Cycle 7: operands of every sample, value = (base + w1 * d1 + w2 * d2) >> shift
  // ---------------------------------------------------------------------------------------------

  reg [18*16-1:0] base_8;
  reg [6*16-1:0] weight1_8;
  reg [11*16-1:0] delta1_8;
  reg [6*16-1:0] weight2_8;
  reg [11*16-1:0] delta2_8;

  reg [17:0] base;
  reg [5:0] weight1;
  reg [10:0] delta1;
  reg [5:0] weight2;
  reg [10:0] delta2;
  reg [SW-1:0] sample_a;
  reg [SW-1:0] sample_b;
  reg [SW-1:0] top_sample;
  reg [SW-1:0] left_sample;
  reg [4:0] lane_x;
  reg [4:0] lane_y;
  integer i;
  integer lane;
  reg dc_edge_x;
  reg dc_edge_y;
  reg [11:0] dc_wide;

  // Pick the five window samples of each row at its offset
  reg [4*5*SW-1:0] row_run;
  integer run_row;
  integer offset;
  always @(*) begin
    for (run_row = 0; run_row < 4; run_row = run_row + 1) begin
      row_run[5*SW*run_row+:5*SW] = window_7[5*SW-1:0];
      for (offset = 1; offset < 4; offset = offset + 1) begin
        if (row_offset_7[2*run_row+:2] == offset[1:0]) begin
          row_run[5*SW*run_row+:5*SW] = window_7[SW*offset+:5*SW];
        end
      end
    end
  end

  always @(*) begin
    dc_wide = {2'b00, dc_7};
    for (lane = 0; lane < 16; lane = lane + 1) begin
      i = lane & 3;
      j = lane >> 2;
      lane_x = {engine_x_7, 2'b00} + i[4:0];
      lane_y = {engine_y_7, 2'b00} + j[4:0];
      sample_a = row_run[SW*(5*j+i)+:SW];
      sample_b = row_run[SW*(5*j+i+1)+:SW];
      top_sample = window_7[SW*i+:SW];
      left_sample = side_rows_7[SW*j+:SW];
      dc_edge_x = short_7 && lane_x == 5'd0;
      dc_edge_y = short_7 && lane_y == 5'd0;
      weight2 = 6'd0;
      delta2 = 11'd0;
      case (class_7)
        CLASS_PLANAR: begin
          base    = ({7'd0, left_sample} + {7'd0, top_sample}) << log2_size_7;
          base    = base + ({12'd0, 6'd1} << log2_size_7);
          weight1 = {1'b0, lane_x} + 6'd1;
          delta1  = {1'b0, main_far_7} - {1'b0, left_sample};
          weight2 = {1'b0, lane_y} + 6'd1;
          delta2  = {1'b0, side_far_7} - {1'b0, top_sample};
        end
        CLASS_DC: begin
          if (dc_edge_x && dc_edge_y) begin
            base    = {6'd0, dc_wide[10:0], 1'b0} + 18'd2;
            weight1 = 6'd1;
            delta1  = {1'b0, side_first_7};
            weight2 = 6'd1;
            delta2  = {1'b0, main_first_7};
          end else if (dc_edge_x || dc_edge_y) begin
            base    = {6'd0, dc_wide} + {5'd0, dc_wide, 1'b0} + 18'd2;
            weight1 = 6'd1;
            delta1  = {1'b0, dc_edge_x ? left_sample : top_sample};
          end else begin
            base    = {8'd0, dc_7};
            weight1 = 6'd0;
            delta1  = 11'd0;
          end
        end
        default: begin
          if (edge_7 && lane_x == 5'd0) begin
            base    = {7'd0, main_first_7, 1'b0} - {8'd0, corner_7};
            weight1 = 6'd1;
            delta1  = {1'b0, left_sample};
          end else begin
            base    = {3'd0, sample_a, 5'd0} + 18'd16;
            weight1 = {1'b0, row_fraction_7[5*j+:5]};
            delta1  = {1'b0, sample_b} - {1'b0, sample_a};
          end
        end
      endcase
      base_8[18*lane+:18]   = base;
      weight1_8[6*lane+:6]  = weight1;
      delta1_8[11*lane+:11] = delta1;
      weight2_8[6*lane+:6]  = weight2;
      delta2_8[11*lane+:11] = delta2;
    end
  end

  // Shift of the class: planar log2(N) + 1, DC 2 on the filtered edge and 0 inside, edge filter 1,
  // angular 5
  reg [2:0] shift_plain;
  always @(*) begin
    case (class_7)
      CLASS_PLANAR: shift_plain = log2_size_7 + 3'd1;
      CLASS_DC: shift_plain = 3'd0;
      default: shift_plain = 3'd5;
    endcase
  end

  reg [18*16-1:0] base_r;
  reg [6*16-1:0] weight1_r;
  reg [11*16-1:0] delta1_r;
  reg [6*16-1:0] weight2_r;
  reg [11*16-1:0] delta2_r;
  reg [3*16-1:0] shift_r;
  reg horizontal_r;

  integer s;
  reg [4:0] shift_x;
  reg [4:0] shift_y;
  reg [3*16-1:0] lane_shift;
  always @(*) begin
    for (s = 0; s < 16; s = s + 1) begin
      shift_x = {engine_x_7, 2'b00} + {3'b000, s[1:0]};
      shift_y = {engine_y_7, 2'b00} + {3'b000, s[3:2]};
      if (class_7 == CLASS_DC && short_7 && (shift_x == 5'd0 || shift_y == 5'd0)) begin
        lane_shift[3*s+:3] = 3'd2;
      end else if (class_7 == CLASS_ANGULAR && edge_7 && shift_x == 5'd0) begin
        lane_shift[3*s+:3] = 3'd1;
      end else begin
        lane_shift[3*s+:3] = shift_plain;
      end
    end
  end

  always @(posedge clk) begin
    base_r       <= base_8;
    weight1_r    <= weight1_8;
    delta1_r     <= delta1_8;
    weight2_r    <= weight2_8;
    delta2_r     <= delta2_8;
    shift_r      <= lane_shift;
    horizontal_r <= horizontal_7;
  end

  // ---------------------------------------------------------------------------------------------
  // Cycle 8: products and sum
  // ---------------------------------------------------------------------------------------------

  reg [20*16-1:0] value_9;
  reg signed [19:0] product1;
  reg signed [19:0] product2;
  reg signed [19:0] total;
  always @(*) begin
    for (s = 0; s < 16; s = s + 1) begin
      product1 = $signed({14'd0, weight1_r[6*s+:6]}) *
          $signed({{9{delta1_r[11*s+10]}}, delta1_r[11*s+:11]});
      product2 = $signed({14'd0, weight2_r[6*s+:6]}) *
          $signed({{9{delta2_r[11*s+10]}}, delta2_r[11*s+:11]});
      total = $signed({{2{base_r[18*s+17]}}, base_r[18*s+:18]}) + product1 + product2;
      value_9[20*s+:20] = total;
    end
  end

  reg [20*16-1:0] value_r;
  reg [3*16-1:0] shift_rr;
  reg horizontal_rr;
  always @(posedge clk) begin
    value_r       <= value_9;
    shift_rr      <= shift_r;
    horizontal_rr <= horizontal_r;
  end

  // ---------------------------------------------------------------------------------------------
  // Cycle 9: round down, clip to the bit depth and turn horizontal modes back
  // ---------------------------------------------------------------------------------------------

  reg [16*SW-1:0] clipped;
  reg [16*SW-1:0] pred_next;
  reg signed [19:0] shifted;
  wire [SW-1:0] maximum = ten_bit ? 10'd1023 : 10'd255;
  always @(*) begin
    for (s = 0; s < 16; s = s + 1) begin
      shifted = $signed(value_r[20*s+:20]) >>> shift_rr[3*s+:3];
      if (shifted < 20'sd0) begin
        clipped[SW*s+:SW] = {SW{1'b0}};
      end else if (shifted > $signed({10'd0, maximum})) begin
        clipped[SW*s+:SW] = maximum;
      end else begin
        clipped[SW*s+:SW] = shifted[SW-1:0];
      end
    end
    for (s = 0; s < 16; s = s + 1) begin
      pred_next[SW*s+:SW] = horizontal_rr ? clipped[SW*{s[1:0], s[3:2]}+:SW] : clipped[SW*s+:SW];
    end
  end

  reg [16*SW-1:0] pred_reg;
  always @(posedge clk) begin
    pred_reg <= pred_next;
  end

  assign pred = pred_reg;

endmodule
