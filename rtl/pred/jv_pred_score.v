// Scores of score requests

module jv_pred_score #(
    parameter integer DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // Predictions of a step and the source blocks of its two banks
    input wire         in_valid,
    input wire         in_chroma,
    input wire         in_small,
    input wire         in_first,
    input wire         in_last,
    input wire         in_score,
    input wire         in_swap,
    input wire [  1:0] in_quadrant,
    input wire [639:0] in_pred_a,
    input wire [639:0] in_pred_b,
    input wire [639:0] src_bank0,
    input wire [639:0] src_bank1,

    // Score port
    output wire        score_valid,
    input  wire        score_ready,
    output wire [27:0] score_satd,
    output wire [33:0] score_sse_y,
    output wire [33:0] score_sse_cb,
    output wire [33:0] score_sse_cr,
    output wire        score_empty
);

  localparam integer SW = 10;
  localparam integer LATENCY = 6;
  localparam integer SCORE_W = 28 + 3 * 34;
  localparam integer PTR_W = $clog2(DEPTH);

  // Move the 4x4 quadrant of an 8x8 CU's chroma to the top-left corner
  function [639:0] quadrant_corner;
    input [639:0] block;
    input [1:0] quadrant;
    reg [639:0] shifted;
    integer yy;
    integer xx;
    begin
      case (quadrant)
        2'd0: shifted = block;
        2'd1: shifted = {{4 * SW{1'b0}}, block[639:4*SW]};
        2'd2: shifted = {{32 * SW{1'b0}}, block[639:32*SW]};
        default: shifted = {{36 * SW{1'b0}}, block[639:36*SW]};
      endcase
      quadrant_corner = {640{1'b0}};
      for (yy = 0; yy < 4; yy = yy + 1) begin
        for (xx = 0; xx < 4; xx = xx + 1) begin
          quadrant_corner[SW*(8*yy+xx)+:SW] = shifted[SW*(8*yy+xx)+:SW];
        end
      end
    end
  endfunction

  localparam [63:0] MASK_ALL = {64{1'b1}};
  localparam [63:0] MASK_CORNER = 64'h0000_0000_0f0f_0f0f;

  // Register the step with its source blocks
  reg         step_reg;
  reg         chroma_reg;
  reg         small_reg;
  reg         first_reg;
  reg         last_reg;
  reg [639:0] source_a_reg;
  reg [639:0] source_b_reg;
  reg [639:0] pred_a_reg;
  reg [639:0] pred_b_reg;
  reg [ 63:0] mask_a_reg;
  reg [ 63:0] mask_b_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      step_reg <= 1'b0;
    end else begin
      step_reg <= in_valid && in_score;
    end
  end

  always @(posedge clk) begin
    chroma_reg <= in_chroma;
    small_reg  <= in_small;
    first_reg  <= in_first;
    last_reg   <= in_last;
    pred_a_reg <= in_pred_a;
    pred_b_reg <= in_pred_b;
    if (in_chroma && in_small) begin
      source_a_reg <= quadrant_corner(src_bank0, in_quadrant);
      source_b_reg <= quadrant_corner(src_bank1, in_quadrant);
      mask_a_reg   <= MASK_CORNER;
      mask_b_reg   <= MASK_CORNER;
    end else begin
      source_a_reg <= in_swap ? src_bank1 : src_bank0;
      source_b_reg <= src_bank1;
      mask_a_reg   <= MASK_ALL;
      mask_b_reg   <= (in_small && !in_chroma) ? 64'd0 : MASK_ALL;
    end
  end

  // SATD of the luma blocks and SSE of both blocks
  wire [20:0] satd_a;
  wire [20:0] satd_b;
  wire [25:0] sse_a;
  wire [25:0] sse_b;

  jv_fme_satd u_satd_a (
      .clk   (clk),
      .source(source_a_reg),
      .pred  (pred_a_reg),
      .satd  (satd_a)
  );

  jv_fme_satd u_satd_b (
      .clk   (clk),
      .source(source_b_reg),
      .pred  (pred_b_reg),
      .satd  (satd_b)
  );

  jv_pred_sse u_sse_a (
      .clk   (clk),
      .source(source_a_reg),
      .pred  (pred_a_reg),
      .mask  (mask_a_reg),
      .sse   (sse_a)
  );

  jv_pred_sse u_sse_b (
      .clk   (clk),
      .source(source_b_reg),
      .pred  (pred_b_reg),
      .mask  (mask_b_reg),
      .sse   (sse_b)
  );

  // Step flags beside the datapath
  reg [LATENCY-1:0] step_pipe;
  reg [LATENCY-1:0] chroma_pipe;
  reg [LATENCY-1:0] small_pipe;
  reg [LATENCY-1:0] first_pipe;
  reg [LATENCY-1:0] last_pipe;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      step_pipe <= {LATENCY{1'b0}};
    end else begin
      step_pipe <= {step_pipe[LATENCY-2:0], step_reg};
    end
  end

  always @(posedge clk) begin
    chroma_pipe <= {chroma_pipe[LATENCY-2:0], chroma_reg};
    small_pipe  <= {small_pipe[LATENCY-2:0], small_reg};
    first_pipe  <= {first_pipe[LATENCY-2:0], first_reg};
    last_pipe   <= {last_pipe[LATENCY-2:0], last_reg};
  end

  wire done_step = step_pipe[LATENCY-1];
  wire done_chroma = chroma_pipe[LATENCY-1];
  wire done_small = small_pipe[LATENCY-1];
  wire done_first = first_pipe[LATENCY-1];
  wire done_last = last_pipe[LATENCY-1];

  // Accumulate the request, starting at its first step
  reg [27:0] satd_reg;
  reg [33:0] sse_y_reg;
  reg [33:0] sse_cb_reg;
  reg [33:0] sse_cr_reg;
  reg        push_reg;

  wire [21:0] luma_satd = {1'b0, satd_a} + (done_small ? 22'd0 : {1'b0, satd_b});
  wire [26:0] luma_sse = {1'b0, sse_a} + {1'b0, sse_b};
  wire [27:0] satd_base = done_first ? 28'd0 : satd_reg;
  wire [33:0] sse_y_base = done_first ? 34'd0 : sse_y_reg;
  wire [33:0] sse_cb_base = done_first ? 34'd0 : sse_cb_reg;
  wire [33:0] sse_cr_base = done_first ? 34'd0 : sse_cr_reg;

  always @(posedge clk) begin
    if (done_step) begin
      if (!done_chroma) begin
        satd_reg   <= satd_base + {6'd0, luma_satd};
        sse_y_reg  <= sse_y_base + {7'd0, luma_sse};
        sse_cb_reg <= sse_cb_base;
        sse_cr_reg <= sse_cr_base;
      end else begin
        sse_cb_reg <= sse_cb_base + {8'd0, sse_a};
        sse_cr_reg <= sse_cr_base + {8'd0, sse_b};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      push_reg <= 1'b0;
    end else begin
      push_reg <= done_step && done_last;
    end
  end

  // Score queue
  reg [SCORE_W-1:0] queue[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [PTR_W:0] count_reg;

  wire pop = score_valid && score_ready;

  always @(posedge clk) begin
    if (push_reg) begin
      queue[write_ptr_reg] <= {sse_cr_reg, sse_cb_reg, sse_y_reg, satd_reg};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      count_reg     <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push_reg) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (pop) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {{PTR_W{1'b0}}, push_reg} - {{PTR_W{1'b0}}, pop};
    end
  end

  wire [SCORE_W-1:0] head = queue[read_ptr_reg];
  assign score_valid = (count_reg != {(PTR_W + 1) {1'b0}}) && !clear;
  assign score_satd = head[27:0];
  assign score_sse_y = head[61:28];
  assign score_sse_cb = head[95:62];
  assign score_sse_cr = head[129:96];
  assign score_empty = (count_reg == {(PTR_W + 1) {1'b0}}) && !push_reg;

endmodule
