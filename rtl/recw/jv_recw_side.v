// Side-data writes

`include "jv_defs.vh"

module jv_recw_side (
    input wire clk,
    input wire rst_n,
    // The port keeps the name of the microarchitecture, a C++ word to Verilator
    // verilator lint_off SYMRSVDWORD
    input wire abort,
    // verilator lint_on SYMRSVDWORD

    input wire [`JV_ADDR_W-1:0] side_base,

    // CTU to write
    input  wire                     start,
    input  wire                     start_slot,
    input  wire [`JV_CTU_ADDR_W-1:0] start_address,
    output wire                     ready,

    // Side RAM read port
    output wire                      rd_en,
    output wire                      rd_slot,
    output wire [               1:0] rd_beat,
    input  wire [`JV_AXI_DATA_W-1:0] rd_data,

    // side_ client
    output wire                      aw_valid,
    input  wire                      aw_ready,
    output wire [    `JV_ADDR_W-1:0] aw_addr,
    output wire [               3:0] aw_len,
    output wire                      aw_slot,
    output wire                      aw_final,
    output wire                      w_valid,
    input  wire                      w_ready,
    output wire [`JV_AXI_DATA_W-1:0] w_data,
    output wire [`JV_AXI_STRB_W-1:0] w_strb,
    output wire                      w_last,
    output wire                      busy
);

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_ORIGIN = 2'd1;
  localparam [1:0] STATE_SEND = 2'd2;

  reg [1:0] state_reg;
  reg slot_reg;
  reg [`JV_CTU_ADDR_W-1:0] address_reg;
  reg [`JV_ADDR_W-1:0] origin_reg;
  reg [2:0] first_reg;
  reg second_reg;
  reg [1:0] loaded_reg;
  reg [1:0] bursts_reg;
  reg [2:0] granted_reg;
  reg aw_valid_reg;
  reg [`JV_ADDR_W-1:0] aw_addr_reg;
  reg [1:0] aw_len_reg;
  reg aw_final_reg;
  reg [2:0] beat_reg;
  reg read_valid_reg;
  reg w_valid_reg;
  reg w_last_reg;

  // Split the 128 bytes at a 4 KB boundary
  wire [`JV_ADDR_W-1:0] origin = side_base + {17'd0, address_reg, 7'd0};
  wire [7:0] to_boundary = 8'd128 - {1'b0, origin[11:5]};
  wire split = to_boundary < 8'd4;

  wire aw_free = !aw_valid_reg || aw_ready;
  wire aw_first = state_reg == STATE_SEND && loaded_reg == 2'd0;
  wire aw_second = state_reg == STATE_SEND && loaded_reg == 2'd1 && second_reg;
  wire aw_load = aw_free && (aw_first || aw_second) && !abort;
  wire aw_take = aw_valid_reg && aw_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
    end else if (aw_load) begin
      aw_valid_reg <= 1'b1;
    end else if (aw_ready) begin
      aw_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      aw_addr_reg  <= aw_first ? origin_reg : origin_reg + {32'd0, first_reg, 5'd0};
      aw_len_reg   <= aw_first ? first_reg[1:0] - 1'b1 : 2'd3 - first_reg[1:0];
      aw_final_reg <= aw_second || !second_reg;
    end
  end

  // Send the beats of the granted bursts, one read at a time
  wire sent = w_valid_reg && w_ready;
  wire beat_free = !read_valid_reg && (!w_valid_reg || sent);
  wire read = state_reg == STATE_SEND && beat_free && beat_reg < granted_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      w_valid_reg    <= 1'b0;
    end else begin
      read_valid_reg <= read;
      if (read_valid_reg) begin
        w_valid_reg <= 1'b1;
      end else if (w_ready) begin
        w_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      w_last_reg <= 1'b0;
    end else if (read) begin
      w_last_reg <= beat_reg == {1'b0, first_reg[1:0]} - 1'b1 || beat_reg == 3'd3;
    end
  end

  // Sequence one CTU
  wire bursts_done = bursts_reg == (second_reg ? 2'd2 : 2'd1);
  wire stopped = abort && !aw_valid_reg;
  wire finished = beat_reg == granted_reg && !read_valid_reg && !w_valid_reg &&
                  (bursts_done || stopped);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (start && !abort) begin
            state_reg <= STATE_ORIGIN;
          end
        end
        STATE_ORIGIN: begin
          state_reg <= abort ? STATE_IDLE : STATE_SEND;
        end
        default: begin
          if (finished) begin
            state_reg <= STATE_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_IDLE && start) begin
      slot_reg    <= start_slot;
      address_reg <= start_address;
    end
    if (state_reg == STATE_ORIGIN) begin
      origin_reg  <= origin;
      first_reg   <= split ? to_boundary[2:0] : 3'd4;
      second_reg  <= split;
      loaded_reg  <= 2'd0;
      bursts_reg  <= 2'd0;
      granted_reg <= 3'd0;
      beat_reg    <= 3'd0;
    end
    if (aw_load) begin
      loaded_reg <= loaded_reg + 1'b1;
    end
    if (aw_take) begin
      bursts_reg  <= bursts_reg + 1'b1;
      granted_reg <= (bursts_reg == 2'd0) ? first_reg : 3'd4;
    end
    if (read) begin
      beat_reg <= beat_reg + 1'b1;
    end
  end

  assign ready    = state_reg == STATE_IDLE;
  assign rd_en    = read;
  assign rd_slot  = slot_reg;
  assign rd_beat  = beat_reg[1:0];
  assign aw_valid = aw_valid_reg;
  assign aw_addr  = aw_addr_reg;
  assign aw_len   = {2'b00, aw_len_reg};
  assign aw_slot  = slot_reg;
  assign aw_final = aw_final_reg;
  assign w_valid  = w_valid_reg;
  assign w_data   = rd_data;
  assign w_strb   = {`JV_AXI_STRB_W{1'b1}};
  assign w_last   = w_last_reg;
  assign busy     = state_reg != STATE_IDLE || aw_valid_reg;

endmodule
