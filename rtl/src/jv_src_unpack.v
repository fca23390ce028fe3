// Source beat sequencing and edge clamp

`include "jv_defs.vh"

module jv_src_unpack (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      start,
    input  wire                      clear,
    input  wire                      beat_valid,
    input  wire [`JV_AXI_DATA_W-1:0] beat_data,
    input  wire                      ten_bit,
    input  wire                      first_col,
    input  wire [               7:0] first_beat,
    input  wire [               7:0] last_beat,
    input  wire [               5:0] height_last,
    input  wire [               1:0] luma_pad,
    input  wire [               1:0] chroma_pad,
    output wire                      active,
    output wire                      busy,
    output wire                      s2_valid,
    output wire [               1:0] s2_region,
    output wire [               5:0] s2_line,
    output wire [               3:0] s2_step,
    output wire                      s2_line_last,
    output wire [             319:0] s2_sample
);

  localparam integer SW = `JV_SAMPLE_W;

  localparam [1:0] REGION_LUMA_ABOVE = 2'd0;
  localparam [1:0] REGION_CHROMA_ABOVE = 2'd1;
  localparam [1:0] REGION_LUMA = 2'd2;
  localparam [1:0] REGION_CHROMA = 2'd3;

  reg                       active_reg;
  reg  [               1:0] region_reg;
  reg  [               5:0] line_reg;
  reg  [               7:0] beat_reg;

  reg                       s1_valid_reg;
  reg  [`JV_AXI_DATA_W-1:0] s1_data_reg;
  reg  [               1:0] s1_region_reg;
  reg  [               5:0] s1_line_reg;
  reg  [               3:0] s1_step_reg;
  reg                       s1_full_reg;
  reg                       s1_partial_reg;
  reg                       s1_line_last_reg;

  reg                       s2_valid_reg;
  reg  [               1:0] s2_region_reg;
  reg  [               5:0] s2_line_reg;
  reg  [               3:0] s2_step_reg;
  reg                       s2_line_last_reg;
  reg  [             319:0] s2_sample_reg;

  // Beat positions of the lines, the same walk as the burst requests
  wire [               7:0] line_beats = ten_bit ? 8'd4 : 8'd2;
  wire [               7:0] above_first = first_col ? first_beat : first_beat - 8'd1;
  wire [               7:0] above_last = first_beat + {line_beats[6:0], 1'b0} - 8'd1;
  wire [               7:0] body_last = first_beat + line_beats - 8'd1;
  wire [               7:0] line_last_beat = region_reg[1] ? body_last : above_last;
  wire [               7:0] end_beat = (line_last_beat < last_beat) ? line_last_beat : last_beat;
  wire                      last_line = region_reg == REGION_CHROMA && line_reg == {1'b0, height_last[5:1]};
  wire                      take = beat_valid && active_reg;
  wire                      line_last = beat_reg == end_beat;
  wire [               7:0] step = beat_reg - first_beat + 8'd1;
  wire                      unused_step = &{1'b0, step[7:4]};

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      active_reg <= 1'b0;
    end else if (start) begin
      active_reg <= 1'b1;
    end else if (take && line_last && last_line) begin
      active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      region_reg <= REGION_LUMA_ABOVE;
      line_reg   <= 6'd0;
      beat_reg   <= above_first;
    end else if (take) begin
      if (!line_last) begin
        beat_reg <= beat_reg + 8'd1;
      end else begin
        case (region_reg)
          REGION_LUMA_ABOVE: begin
            region_reg <= REGION_CHROMA_ABOVE;
            beat_reg   <= above_first;
          end
          REGION_CHROMA_ABOVE: begin
            region_reg <= REGION_LUMA;
            beat_reg   <= first_beat;
          end
          REGION_LUMA: begin
            beat_reg <= first_beat;
            if (line_reg == height_last) begin
              region_reg <= REGION_CHROMA;
              line_reg   <= 6'd0;
            end else begin
              line_reg <= line_reg + 6'd1;
            end
          end
          default: begin
            beat_reg <= first_beat;
            line_reg <= line_reg + 6'd1;
          end
        endcase
      end
    end
  end

  // Tag the beat
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      s1_data_reg      <= beat_data;
      s1_region_reg    <= region_reg;
      s1_line_reg      <= line_reg;
      s1_step_reg      <= step[3:0];
      s1_full_reg      <= beat_reg < last_beat;
      s1_partial_reg   <= beat_reg == last_beat;
      s1_line_last_reg <= line_last;
    end
  end

  // Split the beat into samples
  reg     [SW-1:0] luma      [0:31];
  reg     [SW-1:0] cb        [0:15];
  reg     [SW-1:0] cr        [0:15];
  reg     [SW-1:0] luma_edge;
  reg     [SW-1:0] cb_edge;
  reg     [SW-1:0] cr_edge;
  reg     [ 319:0] clamped;
  reg              keep;
  integer          i;

  always @(*) begin
    for (i = 0; i < 32; i = i + 1) begin
      if (ten_bit) begin
        luma[i] = (i < 16) ? s1_data_reg[16*(i%16)+:SW] : {SW{1'b0}};
      end else begin
        luma[i] = {2'b00, s1_data_reg[8*i+:8]};
      end
    end
    for (i = 0; i < 16; i = i + 1) begin
      if (ten_bit) begin
        cb[i] = (i < 8) ? s1_data_reg[32*(i%8)+:SW] : {SW{1'b0}};
        cr[i] = (i < 8) ? s1_data_reg[32*(i%8)+16+:SW] : {SW{1'b0}};
      end else begin
        cb[i] = {2'b00, s1_data_reg[16*i+:8]};
        cr[i] = {2'b00, s1_data_reg[16*i+8+:8]};
      end
    end
  end

  // Replace samples right of the picture with its last column
  always @(*) begin
    luma_edge = luma[{luma_pad, 3'd7}];
    cb_edge   = cb[{chroma_pad, 2'd3}];
    cr_edge   = cr[{chroma_pad, 2'd3}];
    clamped   = 320'd0;
    if (!s1_region_reg[0]) begin
      for (i = 0; i < 32; i = i + 1) begin
        keep = s1_full_reg || (s1_partial_reg && (i / 8) <= luma_pad);
        clamped[SW*i+:SW] = keep ? luma[i] : luma_edge;
      end
    end else begin
      for (i = 0; i < 16; i = i + 1) begin
        keep                   = s1_full_reg || (s1_partial_reg && (i / 4) <= chroma_pad);
        clamped[SW*i+:SW]      = keep ? cb[i] : cb_edge;
        clamped[SW*(i+16)+:SW] = keep ? cr[i] : cr_edge;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_region_reg    <= s1_region_reg;
      s2_line_reg      <= s1_line_reg;
      s2_step_reg      <= s1_step_reg;
      s2_sample_reg    <= clamped;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_line_last_reg <= 1'b0;
    end else if (s1_valid_reg) begin
      s2_line_last_reg <= s1_line_last_reg;
    end
  end

  assign active       = active_reg;
  assign busy         = s1_valid_reg || s2_valid_reg;
  assign s2_valid     = s2_valid_reg;
  assign s2_region    = s2_region_reg;
  assign s2_line      = s2_line_reg;
  assign s2_step      = s2_step_reg;
  assign s2_line_last = s2_line_last_reg;
  assign s2_sample    = s2_sample_reg;

endmodule
