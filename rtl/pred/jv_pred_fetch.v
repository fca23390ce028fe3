// Footprint fetch over the window lanes

module jv_pred_fetch #(
    parameter [5:0] LANE_SET = 6'b101010
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // Every lane may take a block, not only those of the set
    input wire all_lanes,

    // Request to fetch into the next footprint buffer
    input  wire        start_valid,
    output wire        start_ready,
    input  wire [ 1:0] start_size,
    input  wire [ 2:0] start_x,
    input  wire [ 2:0] start_y,
    input  wire [10:0] start_mvx,
    input  wire [ 8:0] start_mvy,

    // Footprint of the oldest fetching request complete
    output wire fetched,

    // Window lanes, packed by lane
    input  wire [   2:0] win_phase,
    output wire [   5:0] win_lane_rd_en,
    output wire [   5:0] win_lane_rd_plane,
    output wire [  59:0] win_lane_rd_x,
    output wire [  41:0] win_lane_rd_word,
    input  wire [8639:0] win_lane_rd_data,

    // Footprint bank writes, bank b in field b
    output wire [       7:0] bank_we,
    output wire [   8*6-1:0] bank_waddr,
    output wire [8*1440-1:0] bank_wdata
);

  localparam integer LANES = 6;
  localparam integer WORD_W = 7;
  localparam integer X_W = 10;
  localparam integer DATA_W = 1440;
  localparam integer ADDR_W = 6;
  localparam [6:0] LUMA_LAST_WORD = 7'd82;
  localparam [6:0] CHROMA_LAST_WORD = 7'd40;

  // Current request: blocks of eight words, luma first
  reg        current_reg;
  reg  [1:0] buffer_reg;
  reg  [2:0] block_reg;
  reg  [2:0] luma_blocks_reg;
  reg  [2:0] last_block_reg;
  reg  [6:0] luma_word_reg;
  reg  [6:0] chroma_word_reg;
  reg  [9:0] luma_x_reg;
  reg  [9:0] chroma_x_reg;

  wire [6:0] geom_luma_word;
  wire [6:0] geom_chroma_word;
  wire [9:0] geom_luma_x;
  wire [9:0] geom_chroma_x;
  wire       unused_luma_odd;
  wire       unused_chroma_odd;

  jv_pred_geom u_geom (
      .x          (start_x),
      .y          (start_y),
      .mvx        (start_mvx),
      .mvy        (start_mvy),
      .luma_word  (geom_luma_word),
      .luma_odd   (unused_luma_odd),
      .luma_x     (geom_luma_x),
      .chroma_word(geom_chroma_word),
      .chroma_odd (unused_chroma_odd),
      .chroma_x   (geom_chroma_x)
  );

  // Count the luma and chroma blocks of each CU size
  reg [2:0] luma_blocks;
  reg [2:0] chroma_blocks;
  always @(*) begin
    case (start_size)
      2'd0: begin
        luma_blocks   = 3'd1;
        chroma_blocks = 3'd1;
      end
      2'd1: begin
        luma_blocks   = 3'd2;
        chroma_blocks = 3'd1;
      end
      2'd2: begin
        luma_blocks   = 3'd3;
        chroma_blocks = 3'd2;
      end
      default: begin
        luma_blocks   = 3'd5;
        chroma_blocks = 3'd3;
      end
    endcase
  end

  // Pick the lowest usable lane that is free next cycle
  wire    [LANES-1:0] usable = LANE_SET | {LANES{all_lanes}};
  wire    [LANES-1:0] lane_free;
  reg     [LANES-1:0] pick;
  reg                 any_free;
  integer             k;
  always @(*) begin
    pick     = {LANES{1'b0}};
    any_free = 1'b0;
    for (k = 0; k < LANES; k = k + 1) begin
      if (usable[k] && !any_free && lane_free[k]) begin
        pick[k]  = 1'b1;
        any_free = 1'b1;
      end
    end
  end

  wire dispatch = current_reg && any_free;
  wire final_block = (block_reg == last_block_reg);
  assign start_ready = !clear && (!current_reg || (dispatch && final_block));
  wire start = start_valid && start_ready;

  // Base word, plane and bank address of the block being dispatched
  wire block_chroma = (block_reg >= luma_blocks_reg);
  wire [2:0] chroma_block = block_reg - luma_blocks_reg;
  wire [6:0] block_base = block_chroma ? chroma_word_reg + {1'b0, chroma_block, 3'd0} :
      luma_word_reg + {1'b0, block_reg, 3'd0};
  wire [3:0] block_first = block_chroma ? chroma_word_reg[6:3] : luma_word_reg[6:3];
  wire [ADDR_W-1:0] buffer_addr = {1'b0, buffer_reg, 3'd0} + {3'd0, buffer_reg, 1'b0};
  wire [ADDR_W-1:0] block_addr = buffer_addr + (block_chroma ? 6'd6 : 6'd0);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      current_reg <= 1'b0;
      buffer_reg  <= 2'd0;
      block_reg   <= 3'd0;
    end else begin
      if (start) begin
        current_reg <= 1'b1;
        block_reg   <= 3'd0;
      end else if (dispatch) begin
        block_reg <= block_reg + 3'd1;
        if (final_block) begin
          current_reg <= 1'b0;
        end
      end
      if (dispatch && final_block) begin
        buffer_reg <= buffer_reg + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      luma_blocks_reg <= luma_blocks;
      last_block_reg  <= luma_blocks + chroma_blocks - 3'd1;
      luma_word_reg   <= geom_luma_word;
      chroma_word_reg <= geom_chroma_word;
      luma_x_reg      <= geom_luma_x;
      chroma_x_reg    <= geom_chroma_x;
    end
  end

  // Lanes and their landing pipes
  wire [LANES-1:0] land_valid;
  wire [LANES-1:0] land_done;
  wire [ADDR_W*LANES-1:0] land_addr;
  wire [3*LANES-1:0] land_bank;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam [2:0] RESIDUE = lane + 2;

      reg               active_reg;
      reg  [       2:0] count_reg;
      reg  [       6:0] base_reg;
      reg               plane_reg;
      reg  [   X_W-1:0] x_reg;
      reg  [       3:0] first_reg;
      reg  [ADDR_W-1:0] addr_reg;
      reg               last_reg;
      reg               land0_valid;
      reg               land1_valid;
      reg               land0_done;
      reg               land1_done;
      reg  [ADDR_W-1:0] land0_addr;
      reg  [ADDR_W-1:0] land1_addr;
      reg  [       2:0] land0_bank;
      reg  [       2:0] land1_bank;

      // Read the word of the block that the bank phase gives this lane
      wire [       2:0] offset = win_phase + RESIDUE - base_reg[2:0];
      wire [       6:0] word = base_reg + {4'd0, offset};
      wire [       6:0] last_word = plane_reg ? CHROMA_LAST_WORD : LUMA_LAST_WORD;

      // Keep a word past the window on the same bank inside it, because only zero taps meet it
      wire [       6:0] read_word = (word > last_word) ? word - 7'd8 : word;
      wire [       3:0] group = word[6:3] - first_reg;
      wire [ADDR_W-1:0] addr = addr_reg + {3'd0, group[2:0]};
      wire              unused_group = &{1'b0, group[3]};

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          active_reg <= 1'b0;
          count_reg  <= 3'd0;
        end else if (dispatch && pick[lane]) begin
          active_reg <= 1'b1;
          count_reg  <= 3'd0;
        end else if (active_reg) begin
          count_reg <= count_reg + 3'd1;
          if (count_reg == 3'd7) begin
            active_reg <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (dispatch && pick[lane]) begin
          base_reg  <= block_base;
          plane_reg <= block_chroma;
          x_reg     <= block_chroma ? chroma_x_reg : luma_x_reg;
          first_reg <= block_first;
          addr_reg  <= block_addr;
          last_reg  <= final_block;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          land0_valid <= 1'b0;
          land1_valid <= 1'b0;
          land0_done  <= 1'b0;
          land1_done  <= 1'b0;
        end else begin
          land0_valid <= active_reg;
          land1_valid <= land0_valid;
          land0_done  <= active_reg && last_reg && count_reg == 3'd7;
          land1_done  <= land0_done;
        end
      end

      always @(posedge clk) begin
        land0_addr <= addr;
        land1_addr <= land0_addr;
        land0_bank <= word[2:0];
        land1_bank <= land0_bank;
      end

      assign lane_free[lane] = !active_reg || count_reg == 3'd7;
      assign land_valid[lane] = land1_valid;
      assign land_done[lane] = land1_done;
      assign land_addr[ADDR_W*lane+:ADDR_W] = land1_addr;
      assign land_bank[3*lane+:3] = land1_bank;
      assign win_lane_rd_en[lane] = active_reg;
      assign win_lane_rd_plane[lane] = plane_reg;
      assign win_lane_rd_x[X_W*lane+:X_W] = x_reg;
      assign win_lane_rd_word[WORD_W*lane+:WORD_W] = read_word;
    end
  endgenerate

  // Write each landing word into the bank of its word, which no other lane holds in that cycle
  reg     [         7:0] we;
  reg     [8*ADDR_W-1:0] waddr;
  reg     [8*DATA_W-1:0] wdata;
  integer                b;
  integer                m;
  always @(*) begin
    we    = 8'd0;
    waddr = {8 * ADDR_W{1'b0}};
    for (b = 0; b < 8; b = b + 1) begin
      wdata[DATA_W*b+:DATA_W] = {DATA_W{1'b0}};
      for (m = 0; m < LANES; m = m + 1) begin
        if (land_valid[m] && land_bank[3*m+:3] == b[2:0]) begin
          we[b] = 1'b1;
          waddr[ADDR_W*b+:ADDR_W] = land_addr[ADDR_W*m+:ADDR_W];
          wdata[DATA_W*b+:DATA_W] = win_lane_rd_data[DATA_W*m+:DATA_W];
        end
      end
    end
  end

  assign bank_we = we;
  assign bank_waddr = waddr;
  assign bank_wdata = wdata;
  assign fetched = |land_done;

endmodule
