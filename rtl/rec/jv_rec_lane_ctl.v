// Intra prediction lane control

module jv_rec_lane_ctl #(
    parameter LANE = 0
) (
    input  wire [5:0]  mode,
    input  wire [2:0]  log2,
    input  wire        luma,
    input  wire [4:0]  beat,
    output reg  [7:0]  tap_a,
    output reg  [7:0]  tap_b,
    output reg  [6:0]  weight_a,
    output reg  [6:0]  weight_b,
    output reg  [5:0]  weight_c,
    output reg  [5:0]  weight_d,
    output reg  [5:0]  round,
    output reg  [2:0]  shift
);

  // Reference set: left 0 to 63, corner 64, top 65 to 128
  localparam [7:0] CORNER = 8'd64;
  localparam [7:0] TOP = 8'd65;

  localparam [5:0] PLANAR = 6'd0;
  localparam [5:0] DC = 6'd1;
  localparam [5:0] HORIZONTAL = 6'd10;
  localparam [5:0] VERTICAL = 6'd26;

  localparam [5:0] LANE_X4 = LANE % 4;
  localparam [5:0] LANE_Y4 = (LANE / 4) % 4;
  localparam [5:0] LANE_X8 = LANE % 8;
  localparam [5:0] LANE_Y8 = LANE / 8;
  localparam [5:0] LANE_X16 = LANE % 16;
  localparam [5:0] LANE_Y16 = LANE / 16;
  localparam [5:0] LANE_X32 = LANE;
  localparam USED_4X4 = (LANE < 16);

  // intraPredAngle and invAngle of the mode
  reg signed [6:0] angle;
  reg [12:0]       inverse;

  always @(*) begin
    case (mode)
      6'd2, 6'd34: angle = 7'sd32;
      6'd3, 6'd33: angle = 7'sd26;
      6'd4, 6'd32: angle = 7'sd21;
      6'd5, 6'd31: angle = 7'sd17;
      6'd6, 6'd30: angle = 7'sd13;
      6'd7, 6'd29: angle = 7'sd9;
      6'd8, 6'd28: angle = 7'sd5;
      6'd9, 6'd27: angle = 7'sd2;
      6'd11, 6'd25: angle = -7'sd2;
      6'd12, 6'd24: angle = -7'sd5;
      6'd13, 6'd23: angle = -7'sd9;
      6'd14, 6'd22: angle = -7'sd13;
      6'd15, 6'd21: angle = -7'sd17;
      6'd16, 6'd20: angle = -7'sd21;
      6'd17, 6'd19: angle = -7'sd26;
      6'd18: angle = -7'sd32;
      default: angle = 7'sd0;
    endcase

    // Magnitude of invAngle, which is negative for every mode that uses it
    case (mode)
      6'd11, 6'd25: inverse = 13'd4096;
      6'd12, 6'd24: inverse = 13'd1638;
      6'd13, 6'd23: inverse = 13'd910;
      6'd14, 6'd22: inverse = 13'd630;
      6'd15, 6'd21: inverse = 13'd482;
      6'd16, 6'd20: inverse = 13'd390;
      6'd17, 6'd19: inverse = 13'd315;
      default: inverse = 13'd256;
    endcase
  end

  // Place the lane in the TU
  reg [5:0] x;
  reg [5:0] y;
  reg [6:0] size;
  reg       used;

  always @(*) begin
    case (log2)
      3'd2: begin
        x = LANE_X4;
        y = LANE_Y4;
      end
      3'd3: begin
        x = LANE_X8;
        y = {3'b000, beat[0], 2'b00} + LANE_Y8;
      end
      3'd4: begin
        x = LANE_X16;
        y = {2'b00, beat[2:0], 1'b0} + LANE_Y16;
      end
      default: begin
        x = LANE_X32;
        y = {1'b0, beat};
      end
    endcase
    size = 7'd1 << log2;
    used = (log2 != 3'd2) || USED_4X4;
  end

  // Step along the angle: iIdx and iFact from the side coordinate, then the main reference index t
  wire               vertical = (mode >= 6'd18);
  wire [5:0]         main_pos = vertical ? x : y;
  wire [5:0]         side_pos = vertical ? y : x;
  wire signed [12:0] position = $signed({6'd0, side_pos + 6'd1}) * angle;
  wire signed [7:0]  step = position[12:5];
  wire [4:0]         fraction = position[4:0];
  wire signed [7:0]  main_a = $signed({2'b00, main_pos}) + step + 8'sd1;
  wire signed [7:0]  main_b = main_a + 8'sd1;

  // Project the side line for t below zero: index ((-t) * |invAngle| + 128) >> 8, minus one
  wire [5:0]  negative_a = 6'd0 - main_a[5:0];
  wire [5:0]  negative_b = 6'd0 - main_b[5:0];
  wire [18:0] project_a = negative_a * inverse + 19'd128;
  wire [18:0] project_b = negative_b * inverse + 19'd128;
  wire [6:0]  side_a = project_a[14:8] - 7'd1;
  wire [6:0]  side_b = project_b[14:8] - 7'd1;

  // Only projections below 64 samples occur, so the upper product bits are never needed
  wire unused_bits = &{1'b0, project_a[18:15], project_a[7:0], project_b[18:15], project_b[7:0], side_a[6],
                       side_b[6]};

  // Reference set index of a main index t, clamped where the weight is zero
  function [7:0] main_tap;
    input signed [7:0] t;
    input [5:0] side;
    input vertical_mode;
    reg [6:0] clamped;
    begin
      clamped = (t > 8'sd64) ? 7'd64 : t[6:0];
      if (t > 8'sd0) begin
        main_tap = vertical_mode ? TOP + {1'b0, clamped} - 8'd1 : {1'b0, clamped} - 8'd1;
      end else if (t == 8'sd0) begin
        main_tap = CORNER;
      end else begin
        main_tap = vertical_mode ? {2'b00, side} : TOP + {2'b00, side};
      end
    end
  endfunction

  wire boundary = luma && (log2 != 3'd5);

  always @(*) begin
    tap_a    = 8'd0;
    tap_b    = 8'd0;
    weight_a = 7'd0;
    weight_b = 7'd0;
    weight_c = 6'd0;
    weight_d = 6'd0;
    round    = 6'd0;
    shift    = 3'd0;

    if (!used) begin
      weight_c = 6'd0;
    end else if (mode == PLANAR) begin
      tap_a    = {2'b00, y};
      tap_b    = TOP + {2'b00, x};
      weight_a = size - 7'd1 - {1'b0, x};
      weight_b = size - 7'd1 - {1'b0, y};
      weight_c = x + 6'd1;
      weight_d = y + 6'd1;
      round    = size[5:0];
      shift    = log2 + 3'd1;
    end else if (mode == DC) begin
      if (boundary && x == 6'd0 && y == 6'd0) begin
        tap_a    = 8'd0;
        tap_b    = TOP;
        weight_a = 7'd1;
        weight_b = 7'd1;
        weight_c = 6'd2;
        round    = 6'd2;
        shift    = 3'd2;
      end else if (boundary && (x == 6'd0 || y == 6'd0)) begin
        tap_a    = (y == 6'd0) ? TOP + {2'b00, x} : {2'b00, y};
        weight_a = 7'd1;
        weight_c = 6'd3;
        round    = 6'd2;
        shift    = 3'd2;
      end else begin
        weight_c = 6'd1;
      end
    end else if (boundary && mode == VERTICAL && x == 6'd0) begin
      tap_a    = {2'b00, y};
      tap_b    = CORNER;
      weight_a = 7'd1;
      weight_b = 7'h7f;
      weight_c = 6'd2;
      shift    = 3'd1;
    end else if (boundary && mode == HORIZONTAL && y == 6'd0) begin
      tap_a    = TOP + {2'b00, x};
      tap_b    = CORNER;
      weight_a = 7'd1;
      weight_b = 7'h7f;
      weight_c = 6'd2;
      shift    = 3'd1;
    end else begin
      tap_a    = main_tap(main_a, side_a[5:0], vertical);
      tap_b    = main_tap(main_b, side_b[5:0], vertical);
      weight_a = 7'd32 - {2'b00, fraction};
      weight_b = {2'b00, fraction};
      round    = 6'd16;
      shift    = 3'd5;
    end
  end

endmodule
