// Reference rows of the refinement from window port 1

`include "jv_defs.vh"

module jv_ime_rows (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Regions of the two centers, set at the start of a CTU
    input wire                     start,
    input wire [`JV_WIN_ROW_W-1:0] base_row0,
    input wire [`JV_WIN_ROW_W-1:0] base_row1,
    input wire [`JV_WIN_COL_W-1:0] middle0,
    input wire [`JV_WIN_COL_W-1:0] middle1,
    input wire [              6:0] offset0,
    input wire [              6:0] offset1,

    // Window port 1 reads, the grant already given
    input  wire                           granted,
    input  wire [    `JV_WIN_PHASE_W-1:0] win_phase,
    input  wire                           win_frame,
    output wire                           win_rd_en,
    output wire [      `JV_WIN_COL_W-1:0] win_rd_col,
    output wire [      `JV_WIN_ROW_W-1:0] win_rd_row,
    input  wire [`JV_WIN_PAIR_DATA_W-1:0] win_rd_data,

    // Rows of each center for the difference array
    input  wire              advance0,
    input  wire              advance1,
    output wire              ready0,
    output wire              ready1,
    output wire              spare0,
    output wire              spare1,
    output wire              done,
    output wire [64*800-1:0] strip0_rows,
    output wire [64*800-1:0] strip1_rows
);

  localparam integer SAMPLE_W = 10;
  localparam integer ROW_BITS = 80 * SAMPLE_W;
  localparam [6:0] REGION_ROWS = 7'd80;
  localparam [6:0] STRIP_ROWS = 7'd64;
  localparam integer DATA_W = `JV_WIN_DATA_W;

  reg active_reg;
  reg [6:0] issued_reg[0:1];
  reg [6:0] landed_reg[0:1];
  reg [6:0] count_reg[0:1];
  reg [1:0] spare_valid_reg;
  reg [1:0] second_valid_reg;
  reg [ROW_BITS-1:0] spare_reg[0:1];
  reg [ROW_BITS-1:0] second_reg[0:1];

  // Reads in flight: request, two cycles of latency, two selection stages
  reg [4:0] pipe_valid_reg;
  reg [4:0] pipe_strip_reg;
  reg [4:0] pipe_two_reg;
  reg [2:0] pipe_odd_reg;
  reg [`JV_WIN_ROW_W-1:0] rd_row_reg;
  reg [`JV_WIN_COL_W-1:0] rd_col_reg;

  wire [1:0] in_flight;
  assign in_flight[0] = |(pipe_valid_reg & ~pipe_strip_reg);
  assign in_flight[1] = |(pipe_valid_reg & pipe_strip_reg);

  // ---------------------------------------------------------------------------------------------
  // Pick a row: center 1 first, then center 2 once center 1 has its first 65 rows
  // ---------------------------------------------------------------------------------------------

  wire [1:0] eligible;
  wire [1:0] phase_ok;
  wire [`JV_WIN_ROW_W-1:0] row0 = base_row0 + {1'b0, issued_reg[0]};
  wire [`JV_WIN_ROW_W-1:0] row1 = base_row1 + {1'b0, issued_reg[1]};
  wire [`JV_WIN_PHASE_W:0] turn_next = {win_frame, win_phase} + 1'b1;

  // Take both rows of a word unless the word starts before the next row, or the strip or region ends after it
  wire two0 = !row0[0] && issued_reg[0] != STRIP_ROWS - 7'd1 && issued_reg[0] != REGION_ROWS - 7'd1;
  wire two1 = !row1[0] && issued_reg[1] != STRIP_ROWS - 7'd1 && issued_reg[1] != REGION_ROWS - 7'd1;

  assign eligible[0] = active_reg && granted && issued_reg[0] != REGION_ROWS &&
      (issued_reg[0] < STRIP_ROWS || count_reg[0] == STRIP_ROWS && !spare_valid_reg[0] && !in_flight[0]);
  assign eligible[1] = active_reg && granted && issued_reg[1] != REGION_ROWS && issued_reg[0] > STRIP_ROWS &&
      (issued_reg[1] < STRIP_ROWS || count_reg[1] == STRIP_ROWS && !spare_valid_reg[1] && !in_flight[1]);
  // Read on reader 0 in frame 1 only
  assign phase_ok[0] = turn_next[`JV_WIN_PHASE_W] && (row0[3:1] == turn_next[`JV_WIN_PHASE_W-1:0]);
  assign phase_ok[1] = turn_next[`JV_WIN_PHASE_W] && (row1[3:1] == turn_next[`JV_WIN_PHASE_W-1:0]);

  wire pick0 = eligible[0] && phase_ok[0];
  wire pick1 = !pick0 && eligible[1] && phase_ok[1];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg <= 1'b0;
      pipe_valid_reg <= 5'd0;
    end else begin
      if (start) begin
        active_reg <= 1'b1;
      end else if (done) begin
        active_reg <= 1'b0;
      end
      pipe_valid_reg <= {pipe_valid_reg[3:0], pick0 || pick1};
    end
  end

  always @(posedge clk) begin
    pipe_strip_reg <= {pipe_strip_reg[3:0], pick1};
    pipe_two_reg <= {pipe_two_reg[3:0], pick1 ? two1 : two0};
    pipe_odd_reg <= {pipe_odd_reg[1:0], pick1 ? row1[0] : row0[0]};
    if (pick0 || pick1) begin
      rd_row_reg <= {1'b0, pick1 ? row1[7:1] : row0[7:1]};
      rd_col_reg <= pick1 ? middle1 : middle0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Select the 80 samples of the region from the three columns
  // ---------------------------------------------------------------------------------------------

  reg [2*96*SAMPLE_W-1:0] coarse_reg;
  reg [2*ROW_BITS-1:0] fine_reg;
  reg [3:0] fine_offset_reg;

  // The first row of a word read from an odd row is the word's second row
  wire [6:0] land_offset = pipe_strip_reg[2] ? offset1 : offset0;
  wire [DATA_W-1:0] first_row = pipe_odd_reg[2] ? win_rd_data[DATA_W+:DATA_W] : win_rd_data[0+:DATA_W];
  wire [2*(192+32)*SAMPLE_W-1:0] padded = {{32 * SAMPLE_W{1'b0}}, win_rd_data[DATA_W+:DATA_W],
                                           {32 * SAMPLE_W{1'b0}}, first_row};

  reg [2*96*SAMPLE_W-1:0] coarse_next;
  reg [2*ROW_BITS-1:0] fine_next;
  integer step;
  integer half;
  always @(*) begin
    for (half = 0; half < 2; half = half + 1) begin
      coarse_next[half*96*SAMPLE_W+:96*SAMPLE_W] = padded[half*224*SAMPLE_W+:96*SAMPLE_W];
      for (step = 1; step < 8; step = step + 1) begin
        if (land_offset[6:4] == step[2:0]) begin
          coarse_next[half*96*SAMPLE_W+:96*SAMPLE_W] = padded[(half*224+16*step)*SAMPLE_W+:96*SAMPLE_W];
        end
      end
      fine_next[half*ROW_BITS+:ROW_BITS] = coarse_reg[half*96*SAMPLE_W+:ROW_BITS];
      for (step = 1; step < 16; step = step + 1) begin
        if (fine_offset_reg == step[3:0]) begin
          fine_next[half*ROW_BITS+:ROW_BITS] = coarse_reg[(half*96+step)*SAMPLE_W+:ROW_BITS];
        end
      end
    end
  end

  always @(posedge clk) begin
    coarse_reg <= coarse_next;
    fine_offset_reg <= land_offset[3:0];
    fine_reg <= fine_next;
  end

  // ---------------------------------------------------------------------------------------------
  // Landing: the first 64 rows fill the strip, later rows wait in the spare register
  // ---------------------------------------------------------------------------------------------

  wire landing = pipe_valid_reg[4];
  wire landing_strip = pipe_strip_reg[4];
  wire landing_two = pipe_two_reg[4];
  wire [1:0] to_strip;
  wire [1:0] to_spare;
  assign to_strip[0] = landing && !landing_strip && count_reg[0] != STRIP_ROWS;
  assign to_strip[1] = landing && landing_strip && count_reg[1] != STRIP_ROWS;
  assign to_spare[0] = landing && !landing_strip && count_reg[0] == STRIP_ROWS;
  assign to_spare[1] = landing && landing_strip && count_reg[1] == STRIP_ROWS;

  wire [1:0] advance = {advance1, advance0};
  integer strip;
  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      for (strip = 0; strip < 2; strip = strip + 1) begin
        issued_reg[strip] <= 7'd0;
        landed_reg[strip] <= 7'd0;
        count_reg[strip]  <= 7'd0;
      end
      spare_valid_reg <= 2'b00;
      second_valid_reg <= 2'b00;
    end else begin
      if (pick0) begin
        issued_reg[0] <= issued_reg[0] + (two0 ? 7'd2 : 7'd1);
      end
      if (pick1) begin
        issued_reg[1] <= issued_reg[1] + (two1 ? 7'd2 : 7'd1);
      end
      for (strip = 0; strip < 2; strip = strip + 1) begin
        if (to_strip[strip]) begin
          count_reg[strip] <= count_reg[strip] + (landing_two ? 7'd2 : 7'd1);
        end
        if (to_strip[strip] || to_spare[strip]) begin
          landed_reg[strip] <= landed_reg[strip] + (landing_two ? 7'd2 : 7'd1);
        end
        // A word's second row waits behind the first for the next advance
        if (to_spare[strip]) begin
          spare_valid_reg[strip]  <= 1'b1;
          second_valid_reg[strip] <= landing_two;
        end else if (advance[strip]) begin
          spare_valid_reg[strip]  <= second_valid_reg[strip];
          second_valid_reg[strip] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (strip = 0; strip < 2; strip = strip + 1) begin
      if (to_spare[strip]) begin
        spare_reg[strip]  <= fine_reg[0+:ROW_BITS];
        second_reg[strip] <= fine_reg[ROW_BITS+:ROW_BITS];
      end else if (advance[strip]) begin
        spare_reg[strip] <= second_reg[strip];
      end
    end
  end

  jv_ime_strip u_strip0 (
      .clk       (clk),
      .shift      (to_strip[0] || advance0),
      .shift_data (to_strip[0] ? fine_reg[0+:ROW_BITS] : spare_reg[0]),
      .shift_two  (to_strip[0] && landing_two),
      .second_data(fine_reg[ROW_BITS+:ROW_BITS]),
      .rows      (strip0_rows)
  );

  jv_ime_strip u_strip1 (
      .clk       (clk),
      .shift      (to_strip[1] || advance1),
      .shift_data (to_strip[1] ? fine_reg[0+:ROW_BITS] : spare_reg[1]),
      .shift_two  (to_strip[1] && landing_two),
      .second_data(fine_reg[ROW_BITS+:ROW_BITS]),
      .rows      (strip1_rows)
  );

  assign ready0 = count_reg[0] == STRIP_ROWS;
  assign ready1 = count_reg[1] == STRIP_ROWS;
  assign spare0 = spare_valid_reg[0];
  assign spare1 = spare_valid_reg[1];
  assign done = landed_reg[0] == REGION_ROWS && landed_reg[1] == REGION_ROWS;

  assign win_rd_en = pipe_valid_reg[0];
  assign win_rd_col = rd_col_reg;
  assign win_rd_row = rd_row_reg;

endmodule
