// Reference sample substitution

module jv_ipre_subst #(
    parameter integer MAXN = 32
) (
    input wire [        5:0] size,
    input wire [        9:0] fill,
    input wire               left_ok,
    input wire               top_ok,
    input wire [        5:0] below_left,
    input wire [        5:0] above_right,
    input wire [20*MAXN-1:0] raw_left,
    input wire [20*MAXN-1:0] raw_top,
    input wire [        9:0] raw_corner,

    output reg [20*MAXN-1:0] left,
    output reg [20*MAXN-1:0] top,
    output reg [        9:0] corner
);

  localparam integer SW = 10;
  localparam integer LENGTH = 2 * MAXN;

  // Samples past the available run repeat its last sample
  wire [6:0] left_end = {1'b0, size} + {1'b0, below_left};
  wire [6:0] top_end = {1'b0, size} + {1'b0, above_right};
  wire [6:0] left_last = left_end - 7'd1;
  wire [6:0] top_last = top_end - 7'd1;
  wire [SW-1:0] left_edge = raw_left[SW*left_last+:SW];
  wire [SW-1:0] top_edge = raw_top[SW*top_last+:SW];
  wire [SW-1:0] left_first = raw_left[SW-1:0];
  wire [SW-1:0] top_first = raw_top[SW-1:0];

  integer i;
  always @(*) begin
    for (i = 0; i < LENGTH; i = i + 1) begin
      if (left_ok) begin
        left[SW*i+:SW] = (i < left_end) ? raw_left[SW*i+:SW] : left_edge;
      end else begin
        left[SW*i+:SW] = top_ok ? top_first : fill;
      end
      if (top_ok) begin
        top[SW*i+:SW] = (i < top_end) ? raw_top[SW*i+:SW] : top_edge;
      end else begin
        top[SW*i+:SW] = left_ok ? left_first : fill;
      end
    end
    if (left_ok && top_ok) begin
      corner = raw_corner;
    end else if (left_ok) begin
      corner = left_first;
    end else if (top_ok) begin
      corner = top_first;
    end else begin
      corner = fill;
    end
  end

endmodule
