// Source slots and read ports

`include "jv_defs.vh"

module jv_src_store #(
    parameter SLOTS = 6,
    parameter PORTS = 4
) (
    input wire clk,
    input wire rst_n,

    // Write port of the slot being loaded
    input wire [  2:0] wr_slot,
    input wire [  7:0] wr_main_we,
    input wire [ 63:0] wr_main_addr,
    input wire [639:0] wr_main_data,
    input wire [  3:0] wr_nb_we,
    input wire [ 15:0] wr_nb_addr,
    input wire [319:0] wr_nb_data,

    // Last column and line of the CTU inside the picture, set when a slot starts to load
    input wire       geom_we,
    input wire [2:0] geom_slot,
    input wire [5:0] geom_width_last,
    input wire [5:0] geom_height_last,

    // Block read ports
    input  wire [    PORTS-1:0] rd_en,
    input  wire [  3*PORTS-1:0] rd_slot,
    input  wire [  2*PORTS-1:0] rd_plane,
    input  wire [  3*PORTS-1:0] rd_block_x,
    input  wire [  3*PORTS-1:0] rd_block_y,
    output wire [640*PORTS-1:0] rd_data,

    // Neighbor read ports
    input  wire [   PORTS-1:0] nb_en,
    input  wire [ 3*PORTS-1:0] nb_slot,
    input  wire [ 3*PORTS-1:0] nb_line,
    input  wire [ 5*PORTS-1:0] nb_group,
    output wire [80*PORTS-1:0] nb_data
);

  localparam integer GW = 8 * `JV_SAMPLE_W;

  localparam [1:0] PLANE_LUMA = 2'd0;
  localparam [1:0] PLANE_CB = 2'd1;
  localparam [1:0] PLANE_CR = 2'd2;

  integer p;
  integer s;
  integer b;

  // Keep the size of each slot's CTU inside the picture
  reg [5:0] width_last_reg [0:SLOTS-1];
  reg [5:0] height_last_reg[0:SLOTS-1];

  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (!rst_n) begin
        width_last_reg[s]  <= 6'd63;
        height_last_reg[s] <= 6'd63;
      end else if (geom_we && geom_slot == s[2:0]) begin
        width_last_reg[s]  <= geom_width_last;
        height_last_reg[s] <= geom_height_last;
      end
    end
  end

  // Clamp a block outside the picture to the last block inside it, and note the last column and line
  // of that block that lie inside. The slot holds only samples inside the picture, so the read port
  // repeats the last column and line into the rest of the block.
  reg [2:0]  col_limit  [0:PORTS-1];
  reg [2:0]  row_limit  [0:PORTS-1];
  reg        col_fixed  [0:PORTS-1];
  reg        row_fixed  [0:PORTS-1];
  reg [5:0]  plane_width_last;
  reg [5:0]  plane_height_last;
  reg [2:0]  raw_x;
  reg [2:0]  raw_y;

  // Compute the bank addresses of each block request. Cr words sit four banks after Cb
  reg [63:0] port_addr   [0:PORTS-1];
  reg [2:0]  port_rotate [0:PORTS-1];
  reg [2:0]  plane_row;
  reg [1:0]  plane;
  reg [2:0]  block_x;
  reg [2:0]  block_y;

  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      plane = rd_plane[2*p+:2];
      raw_x = rd_block_x[3*p+:3];
      raw_y = rd_block_y[3*p+:3];
      plane_width_last = 6'd63;
      plane_height_last = 6'd63;
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (rd_slot[3*p+:3] == s[2:0]) begin
          case (plane)
            PLANE_LUMA: begin
              plane_width_last  = width_last_reg[s];
              plane_height_last = height_last_reg[s];
            end
            PLANE_CB, PLANE_CR: begin
              plane_width_last  = {1'b0, width_last_reg[s][5:1]};
              plane_height_last = {1'b0, height_last_reg[s][5:1]};
            end
            default: begin
              plane_width_last  = 6'd63;
              plane_height_last = 6'd63;
            end
          endcase
        end
      end
      col_fixed[p]   = raw_x > plane_width_last[5:3];
      row_fixed[p]   = raw_y > plane_height_last[5:3];
      col_limit[p]   = (raw_x >= plane_width_last[5:3]) ? plane_width_last[2:0] : 3'd7;
      row_limit[p]   = (raw_y >= plane_height_last[5:3]) ? plane_height_last[2:0] : 3'd7;
      block_x        = col_fixed[p] ? plane_width_last[5:3] : raw_x;
      block_y        = row_fixed[p] ? plane_height_last[5:3] : raw_y;
      port_rotate[p] = block_x + ((plane == PLANE_CR) ? 3'd4 : 3'd0);
      for (b = 0; b < 8; b = b + 1) begin
        plane_row = b[2:0] - port_rotate[p];
        case (plane)
          PLANE_LUMA: port_addr[p][8*b+:8] = {2'b00, block_y, plane_row};
          PLANE_CB:   port_addr[p][8*b+:8] = {3'b010, block_y[1:0], plane_row};
          PLANE_CR:   port_addr[p][8*b+:8] = {3'b011, block_y[1:0], plane_row};
          default:    port_addr[p][8*b+:8] = {6'b100000, block_y[0], block_x[0]};
        endcase
      end
    end
  end

  // Compute the neighbor group addresses
  reg [3:0] group_addr[0:PORTS-1];
  reg [1:0] group_bank[0:PORTS-1];
  reg [2:0] line;
  reg [4:0] group;

  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      line  = nb_line[3*p+:3];
      group = nb_group[5*p+:5];
      case (line)
        3'd1:    group_addr[p] = 4'd5 + {1'b0, group[4:2]};
        3'd2:    group_addr[p] = 4'd7 + {1'b0, group[4:2]};
        3'd3:    group_addr[p] = 4'd10 + {1'b0, group[4:2]};
        3'd4:    group_addr[p] = 4'd11 + {1'b0, group[4:2]};
        3'd5:    group_addr[p] = 4'd14 + {1'b0, group[4:2]};
        default: group_addr[p] = {1'b0, group[4:2]};
      endcase
      group_bank[p] = group[1:0] + ((line == 3'd4 || line == 3'd5) ? 2'd2 : 2'd0);
    end
  end

  // Give each slot to the lowest port that reads it
  reg [SLOTS-1:0] main_re;
  reg [     63:0] main_raddr[0:SLOTS-1];
  reg [SLOTS-1:0] nb_re;
  reg [      3:0] nb_raddr  [0:SLOTS-1];

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      main_re[s]    = 1'b0;
      main_raddr[s] = 64'd0;
      nb_re[s]      = 1'b0;
      nb_raddr[s]   = 4'd0;
      for (p = PORTS - 1; p >= 0; p = p - 1) begin
        if (rd_en[p] && rd_slot[3*p+:3] == s[2:0]) begin
          main_re[s]    = 1'b1;
          main_raddr[s] = port_addr[p];
        end
        if (nb_en[p] && nb_slot[3*p+:3] == s[2:0]) begin
          nb_re[s]    = 1'b1;
          nb_raddr[s] = group_addr[p];
        end
      end
    end
  end

  // Slot banks
  wire [639:0] main_rdata[0:SLOTS-1];
  wire [319:0] nb_rdata  [0:SLOTS-1];

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire selected = wr_slot == slot;

      jv_src_slot u_slot (
          .clk       (clk),
          .main_we   (selected ? wr_main_we : 8'd0),
          .main_waddr(wr_main_addr),
          .main_wdata(wr_main_data),
          .main_re   (main_re[slot]),
          .main_raddr(main_raddr[slot]),
          .main_rdata(main_rdata[slot]),
          .nb_we     (selected ? wr_nb_we : 4'd0),
          .nb_waddr  (wr_nb_addr),
          .nb_wdata  (wr_nb_data),
          .nb_re     (nb_re[slot]),
          .nb_raddr  (nb_raddr[slot]),
          .nb_rdata  (nb_rdata[slot])
      );
    end
  endgenerate

  // Pick the slot in the second cycle and turn banks back into block rows
  reg [    PORTS-1:0] rd_en_reg;
  reg [          2:0] rd_slot_reg  [0:PORTS-1];
  reg [          2:0] rd_rotate_reg[0:PORTS-1];
  reg [          2:0] col_limit_reg[0:PORTS-1];
  reg [          2:0] row_limit_reg[0:PORTS-1];
  reg                 col_fixed_reg[0:PORTS-1];
  reg                 row_fixed_reg[0:PORTS-1];
  reg [    PORTS-1:0] nb_en_reg;
  reg [          2:0] nb_slot_reg  [0:PORTS-1];
  reg [          1:0] nb_bank_reg  [0:PORTS-1];
  reg [640*PORTS-1:0] rd_data_reg;
  reg [ 80*PORTS-1:0] nb_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_en_reg <= {PORTS{1'b0}};
      nb_en_reg <= {PORTS{1'b0}};
    end else begin
      rd_en_reg <= rd_en;
      nb_en_reg <= nb_en;
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      rd_slot_reg[p]   <= rd_slot[3*p+:3];
      rd_rotate_reg[p] <= port_rotate[p];
      col_limit_reg[p] <= col_limit[p];
      row_limit_reg[p] <= row_limit[p];
      col_fixed_reg[p] <= col_fixed[p];
      row_fixed_reg[p] <= row_fixed[p];
      nb_slot_reg[p]   <= nb_slot[3*p+:3];
      nb_bank_reg[p]   <= group_bank[p];
    end
  end

  reg [639:0] slot_words  [0:PORTS-1];
  reg [319:0] slot_groups [0:PORTS-1];
  reg [639:0] block_rows  [0:PORTS-1];
  reg [639:0] clamped_rows[0:PORTS-1];
  reg [639:0] block_out   [0:PORTS-1];
  reg [ GW-1:0] last_row;
  reg [ GW-1:0] row_words;
  reg [`JV_SAMPLE_W-1:0] last_sample;
  reg [  2:0] bank_select;
  integer r;
  integer c;

  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      slot_words[p]  = 640'd0;
      slot_groups[p] = 320'd0;
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (rd_slot_reg[p] == s[2:0]) begin
          slot_words[p] = main_rdata[s];
        end
        if (nb_slot_reg[p] == s[2:0]) begin
          slot_groups[p] = nb_rdata[s];
        end
      end
      for (b = 0; b < 8; b = b + 1) begin
        bank_select             = b[2:0] + rd_rotate_reg[p];
        block_rows[p][GW*b+:GW] = slot_words[p][GW*bank_select+:GW];
      end

      // Repeat the last line and column inside the picture
      last_row = block_rows[p][GW*row_limit_reg[p]+:GW];
      for (r = 0; r < 8; r = r + 1) begin
        if (row_fixed_reg[p] || r[2:0] > row_limit_reg[p]) begin
          clamped_rows[p][GW*r+:GW] = last_row;
        end else begin
          clamped_rows[p][GW*r+:GW] = block_rows[p][GW*r+:GW];
        end
      end
      for (r = 0; r < 8; r = r + 1) begin
        row_words   = clamped_rows[p][GW*r+:GW];
        last_sample = row_words[`JV_SAMPLE_W*col_limit_reg[p]+:`JV_SAMPLE_W];
        for (c = 0; c < 8; c = c + 1) begin
          if (col_fixed_reg[p] || c[2:0] > col_limit_reg[p]) begin
            block_out[p][GW*r+`JV_SAMPLE_W*c+:`JV_SAMPLE_W] = last_sample;
          end else begin
            block_out[p][GW*r+`JV_SAMPLE_W*c+:`JV_SAMPLE_W] = row_words[`JV_SAMPLE_W*c+:`JV_SAMPLE_W];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      if (rd_en_reg[p]) begin
        rd_data_reg[640*p+:640] <= block_out[p];
      end
      if (nb_en_reg[p]) begin
        nb_data_reg[80*p+:80] <= slot_groups[p][GW*nb_bank_reg[p]+:GW];
      end
    end
  end

  assign rd_data = rd_data_reg;
  assign nb_data = nb_data_reg;

endmodule
