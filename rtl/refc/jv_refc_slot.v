// Slot group and place

module jv_refc_slot (
    input  wire [3:0] slot,
    output reg  [1:0] group,
    output reg  [1:0] sub
);

  // Spread consecutive slots over the three groups
  always @(*) begin
    case (slot)
      4'd0, 4'd3, 4'd6, 4'd9: group = 2'd0;
      4'd1, 4'd4, 4'd7, 4'd10: group = 2'd1;
      default: group = 2'd2;
    endcase
    if (slot < 4'd3) begin
      sub = 2'd0;
    end else if (slot < 4'd6) begin
      sub = 2'd1;
    end else if (slot < 4'd9) begin
      sub = 2'd2;
    end else begin
      sub = 2'd3;
    end
  end

endmodule
