// Transform units of each evaluation

`include "jv_defs.vh"

module jv_md_tugen (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              flush,
    input  wire                              start,

    // Evaluations from the pass sequencer
    input  wire                              eval_valid,
    input  wire [`JV_MD_EVAL_W-1:0]          eval_data,
    output wire                              eval_pop,

    // Loader progress
    input  wire [4:0]                        groups_loaded,
    input  wire [3*`JV_MD_LINES_PLANE_W-1:0] lines_loaded,
    input  wire [3*`JV_MD_LINES_PLANE_W-1:0] lines_last,

    // Prediction copies filled for the inter evaluations
    input  wire [8:0]                        filled,

    // Transform units
    output wire                              tu_valid,
    input  wire                              tu_ready,
    output wire [`JV_MD_TU_W-1:0]            tu_data,

    // What the results need of each evaluation
    output wire                              info_push,
    output wire [`JV_MD_INFO_W-1:0]          info_data,
    input  wire                              info_full,

    output wire                              idle
);

  localparam [1:0] PLANE_LUMA = 2'd0;
  localparam [1:0] PLANE_CR   = 2'd2;

  reg                     active_reg;
  reg [`JV_MD_EVAL_W-1:0] eval_reg;
  reg [1:0]               plane_reg;
  reg [3:0]               index_reg;

  wire [1:0]  level  = eval_reg[`JV_MD_EVAL_LEVEL];
  wire [2:0]  x8     = eval_reg[`JV_MD_EVAL_X8];
  wire [2:0]  y8     = eval_reg[`JV_MD_EVAL_Y8];
  wire        nxn    = eval_reg[`JV_MD_EVAL_NXN];
  wire        split  = eval_reg[`JV_MD_EVAL_SPLIT];
  wire        chroma = eval_reg[`JV_MD_EVAL_CHROMA];
  wire [23:0] modes  = eval_reg[`JV_MD_EVAL_MODES];
  wire        inter  = eval_reg[`JV_MD_EVAL_INTER];
  wire        luma   = (plane_reg == PLANE_LUMA);

  // Predictions sit in a ring of 128 units of 8 rows by 16 samples, in request order: 3, 4, 12 and 48 units
  // for the 8x8 to 64x64 CU. A pass 2 evaluation reads the prediction of the pass 1 evaluation just before it
  reg  [8:0]  inter_count_reg;
  reg  [6:0]  base_reg;
  reg  [6:0]  last_base_reg;
  wire        reuse  = inter && split;
  wire        keep   = eval_reg[`JV_MD_EVAL_KEEP];
  wire [6:0]  units  = (level == 2'd3) ? 7'd48 : (level == 2'd2) ? 7'd12 : (level == 2'd1) ? 7'd4 : 7'd3;
  wire        copied = !inter || reuse || (filled > inter_count_reg);

  // Size code (0 for 4x4 to 3 for 32x32) and last index of the TUs of each component
  wire [1:0] largest      = (level == 2'd3) ? 2'd3 : level + 2'd1;
  wire [1:0] luma_size    = nxn ? 2'd0 : (split ? largest - 2'd1 : largest);
  wire [3:0] luma_last    = nxn ? 4'd3 : ((level == 2'd3) ? (split ? 4'd15 : 4'd3) : (split ? 4'd3 : 4'd0));
  wire [1:0] chroma_size  = (level == 2'd3) ? 2'd2 : level;
  wire [3:0] chroma_last  = (level == 2'd3) ? 4'd3 : 4'd0;
  wire [1:0] size         = luma ? luma_size : chroma_size;
  wire [3:0] last_index   = luma ? luma_last : chroma_last;
  wire       component_end = (index_reg == last_index);

  // Position of TU k in z-order
  wire [5:0] origin_x = luma ? {x8, 3'b000} : {1'b0, x8, 2'b00};
  wire [5:0] origin_y = luma ? {y8, 3'b000} : {1'b0, y8, 2'b00};
  wire [5:0] step_x   = {4'b0000, index_reg[2], index_reg[0]} << ({1'b0, size} + 3'd2);
  wire [5:0] step_y   = {4'b0000, index_reg[3], index_reg[1]} << ({1'b0, size} + 3'd2);
  wire [5:0] tu_x     = origin_x + step_x;
  wire [5:0] tu_y     = origin_y + step_y;
  wire [5:0] mode     = inter ? 6'd0 : (luma && nxn) ? modes[6*index_reg[1:0]+:6] : modes[5:0];
  wire       pair_second = (size == 2'd0) && (luma ? index_reg[0] : (plane_reg == PLANE_CR));
  wire       eval_last = component_end && (chroma ? (plane_reg == PLANE_CR) : luma);

  // Wait for the 16x16 group holding the TU's last sample, and for the groups of the neighbor lines that
  // its top row (y = 0) or left column (x = 0) reaches inside the picture
  wire [5:0]                      span_last = (6'd4 << size) - 6'd1;
  wire [5:0]                      end_x = tu_x + span_last;
  wire [5:0]                      end_y = tu_y + span_last;
  wire [1:0]                      group_x = luma ? end_x[5:4] : end_x[4:3];
  wire [1:0]                      group_y = luma ? end_y[5:4] : end_y[4:3];
  wire [4:0]                      need = {1'b0, group_y[1], group_x[1], group_y[0], group_x[0]};
  wire [6:0]                      above_end = {1'b0, tu_x} + (7'd8 << size);
  wire [6:0]                      left_end = {1'b0, tu_y} + (7'd8 << size) - 7'd1;
  wire [`JV_MD_LINES_PLANE_W-1:0] plane_last = lines_last[`JV_MD_LINES_PLANE_W*plane_reg+:`JV_MD_LINES_PLANE_W];
  wire [`JV_MD_LINES_PLANE_W-1:0] plane_done = lines_loaded[`JV_MD_LINES_PLANE_W*plane_reg+:`JV_MD_LINES_PLANE_W];
  wire [4:0]                      above_cap = plane_last[`JV_MD_LINES_ABOVE];
  wire [4:0]                      left_cap = plane_last[`JV_MD_LINES_LEFT];
  wire [4:0]                      above_group = {1'b0, above_end[6:3]};
  wire [4:0]                      left_group = {1'b0, left_end[6:3]};
  wire [4:0]                      above_need = (above_group > above_cap) ? above_cap : above_group;
  wire [4:0]                      left_need = (left_group > left_cap) ? left_cap : left_group;
  wire [4:0]                      above_done = plane_done[`JV_MD_LINES_ABOVE];
  wire [4:0]                      left_done = plane_done[`JV_MD_LINES_LEFT];
  wire                            lines_ready = ((tu_y != 6'd0) || (above_done > above_need)) && ((tu_x != 6'd0) || (left_done > left_need));
  wire                            loaded = (inter ? copied : lines_ready) && (groups_loaded > need);

  wire emit = active_reg && loaded && tu_ready;
  wire finish = emit && eval_last;
  wire load = (!active_reg || finish) && eval_valid && !info_full;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg <= 1'b0;
      plane_reg  <= PLANE_LUMA;
      index_reg  <= 4'd0;
    end else if (load) begin
      active_reg <= 1'b1;
      plane_reg  <= PLANE_LUMA;
      index_reg  <= 4'd0;
    end else if (finish) begin
      active_reg <= 1'b0;
    end else if (emit) begin
      if (component_end) begin
        plane_reg <= plane_reg + 2'd1;
        index_reg <= 4'd0;
      end else begin
        index_reg <= index_reg + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      eval_reg <= eval_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      inter_count_reg <= 9'd0;
      base_reg        <= 7'd0;
      last_base_reg   <= 7'd0;
    end else if (finish && inter && !reuse) begin
      inter_count_reg <= inter_count_reg + 9'd1;
      base_reg        <= base_reg + units;
      last_base_reg   <= base_reg;
    end
  end

  assign eval_pop  = load;
  assign info_push = load;
  assign tu_valid  = active_reg && loaded;
  assign idle      = !active_reg;

  // Pack the result info and the TU
  assign info_data[`JV_MD_INFO_PU]     = eval_data[`JV_MD_EVAL_PU];
  assign info_data[`JV_MD_INFO_PASS]   = eval_data[`JV_MD_EVAL_PASS];
  assign info_data[`JV_MD_INFO_CAND]   = eval_data[`JV_MD_EVAL_CAND];
  assign info_data[`JV_MD_INFO_SPLIT]  = eval_data[`JV_MD_EVAL_SPLIT];
  assign info_data[`JV_MD_INFO_HEADER] = eval_data[`JV_MD_EVAL_HEADER];

  assign tu_data[`JV_MD_TU_PLANE]     = plane_reg;
  assign tu_data[`JV_MD_TU_X]         = tu_x;
  assign tu_data[`JV_MD_TU_Y]         = tu_y;
  assign tu_data[`JV_MD_TU_SIZE]      = size;
  assign tu_data[`JV_MD_TU_MODE]      = mode;
  assign tu_data[`JV_MD_TU_DST]       = luma && (size == 2'd0) && !inter;
  assign tu_data[`JV_MD_TU_SECOND]    = pair_second;
  assign tu_data[`JV_MD_TU_EVAL_LAST] = eval_last;
  assign tu_data[`JV_MD_TU_INTER]     = inter;
  assign tu_data[`JV_MD_TU_FREE]      = inter && !keep;
  assign tu_data[`JV_MD_TU_CU_LEVEL]  = level;
  assign tu_data[`JV_MD_TU_CU_X8]     = x8;
  assign tu_data[`JV_MD_TU_CU_Y8]     = y8;
  assign tu_data[`JV_MD_TU_BASE]      = reuse ? last_base_reg : base_reg;

  wire unused_ok = &{1'b0, eval_reg[`JV_MD_EVAL_PU], eval_reg[`JV_MD_EVAL_CAND], eval_reg[`JV_MD_EVAL_HEADER],
                     eval_reg[`JV_MD_EVAL_PASS], end_x[2:0], end_y[2:0], above_end[2:0], left_end[2:0]};

endmodule
