// Reference progress

`include "jv_defs.vh"

module jv_ctl_refp (
    input wire clk,
    input wire rst_n,

    // Filter engine reports
    input  wire                      s_ref_tvalid,
    output wire                      s_ref_tready,
    input  wire [`JV_REF_DATA_W-1:0] s_ref_tdata,

    // Picture sequence
    input wire                       pic_start,
    input wire [`JV_PIC_INDEX_W-1:0] pic_index,
    input wire                       drop,

    // Progress of the reference picture
    output wire [`JV_CTU_ROW_W:0] ref_rows,
    output wire                   ref_last
);

  localparam PW = `JV_PIC_INDEX_W;
  localparam RW = `JV_CTU_ROW_W + 1;

  reg           ready_reg;
  reg           current_valid_reg;
  reg  [PW-1:0] current_pic_reg;
  reg  [RW-1:0] current_rows_reg;
  reg           current_last_reg;
  reg           reference_valid_reg;
  reg  [PW-1:0] reference_pic_reg;
  reg  [RW-1:0] reference_rows_reg;
  reg           reference_last_reg;

  reg  [RW-1:0] current_rows_next;
  reg           current_last_next;
  reg  [RW-1:0] reference_rows_next;
  reg           reference_last_next;

  wire          record = s_ref_tvalid && ready_reg && rst_n;
  wire [PW-1:0] record_pic = s_ref_tdata[`JV_REF_PIC];
  wire [RW-1:0] record_rows = {1'b0, s_ref_tdata[`JV_REF_ROW]} + 1'b1;
  wire          record_last = s_ref_tdata[`JV_REF_LAST];

  wire          unused_record = &{1'b0, s_ref_tdata[31:17], s_ref_tdata[7:6]};

  // Count a record for either picture, drop the others
  always @(*) begin
    current_rows_next   = current_rows_reg;
    current_last_next   = current_last_reg;
    reference_rows_next = reference_rows_reg;
    reference_last_next = reference_last_reg;

    if (record && current_valid_reg && record_pic == current_pic_reg) begin
      if (record_rows > current_rows_reg) begin
        current_rows_next = record_rows;
      end
      current_last_next = current_last_reg || record_last;
    end
    if (record && reference_valid_reg && record_pic == reference_pic_reg) begin
      if (record_rows > reference_rows_reg) begin
        reference_rows_next = record_rows;
      end
      reference_last_next = reference_last_reg || record_last;
    end
  end

  // Hand the current picture over as the next reference
  always @(posedge clk) begin
    if (!rst_n || drop) begin
      ready_reg           <= rst_n;
      current_valid_reg   <= 1'b0;
      current_pic_reg     <= {PW{1'b0}};
      current_rows_reg    <= {RW{1'b0}};
      current_last_reg    <= 1'b0;
      reference_valid_reg <= 1'b0;
      reference_pic_reg   <= {PW{1'b0}};
      reference_rows_reg  <= {RW{1'b0}};
      reference_last_reg  <= 1'b0;
    end else if (pic_start) begin
      ready_reg           <= 1'b1;
      current_valid_reg   <= 1'b1;
      current_pic_reg     <= pic_index;
      current_rows_reg    <= {RW{1'b0}};
      current_last_reg    <= 1'b0;
      reference_valid_reg <= current_valid_reg;
      reference_pic_reg   <= current_pic_reg;
      reference_rows_reg  <= current_rows_next;
      reference_last_reg  <= current_last_next;
    end else begin
      ready_reg          <= 1'b1;
      current_rows_reg   <= current_rows_next;
      current_last_reg   <= current_last_next;
      reference_rows_reg <= reference_rows_next;
      reference_last_reg <= reference_last_next;
    end
  end

  assign s_ref_tready = ready_reg && rst_n;
  assign ref_rows     = reference_valid_reg ? reference_rows_reg : {RW{1'b0}};
  assign ref_last     = reference_valid_reg && reference_last_reg;

endmodule
