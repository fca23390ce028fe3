// Lambda table of mode decision

`include "jv_defs.vh"

module jv_md_lambda (
    input  wire [`JV_QP_W-1:0] qp,
    output reg  [        28:0] lambda_sse,
    output reg  [        22:0] lambda_satd
);

  // Index the table by QP + 12, so QP -12 is entry 0
  wire [`JV_QP_W-1:0] index = qp + 7'd12;

  always @(*) begin
    case (index[5:0])
      6'd0: {lambda_sse, lambda_satd} = {29'd146, 23'd3092};
      6'd1: {lambda_sse, lambda_satd} = {29'd184, 23'd3471};
      6'd2: {lambda_sse, lambda_satd} = {29'd232, 23'd3896};
      6'd3: {lambda_sse, lambda_satd} = {29'd292, 23'd4373};
      6'd4: {lambda_sse, lambda_satd} = {29'd368, 23'd4909};
      6'd5: {lambda_sse, lambda_satd} = {29'd463, 23'd5510};
      6'd6: {lambda_sse, lambda_satd} = {29'd584, 23'd6185};
      6'd7: {lambda_sse, lambda_satd} = {29'd735, 23'd6942};
      6'd8: {lambda_sse, lambda_satd} = {29'd927, 23'd7792};
      6'd9: {lambda_sse, lambda_satd} = {29'd1167, 23'd8747};
      6'd10: {lambda_sse, lambda_satd} = {29'd1471, 23'd9818};
      6'd11: {lambda_sse, lambda_satd} = {29'd1853, 23'd11020};
      6'd12: {lambda_sse, lambda_satd} = {29'd2335, 23'd12370};
      6'd13: {lambda_sse, lambda_satd} = {29'd2942, 23'd13884};
      6'd14: {lambda_sse, lambda_satd} = {29'd3706, 23'd15585};
      6'd15: {lambda_sse, lambda_satd} = {29'd4669, 23'd17493};
      6'd16: {lambda_sse, lambda_satd} = {29'd5883, 23'd19636};
      6'd17: {lambda_sse, lambda_satd} = {29'd7412, 23'd22040};
      6'd18: {lambda_sse, lambda_satd} = {29'd9339, 23'd24739};
      6'd19: {lambda_sse, lambda_satd} = {29'd11766, 23'd27769};
      6'd20: {lambda_sse, lambda_satd} = {29'd14825, 23'd31170};
      6'd21: {lambda_sse, lambda_satd} = {29'd18678, 23'd34987};
      6'd22: {lambda_sse, lambda_satd} = {29'd23533, 23'd39271};
      6'd23: {lambda_sse, lambda_satd} = {29'd29649, 23'd44080};
      6'd24: {lambda_sse, lambda_satd} = {29'd37356, 23'd49479};
      6'd25: {lambda_sse, lambda_satd} = {29'd47065, 23'd55538};
      6'd26: {lambda_sse, lambda_satd} = {29'd59298, 23'd62339};
      6'd27: {lambda_sse, lambda_satd} = {29'd74711, 23'd69973};
      6'd28: {lambda_sse, lambda_satd} = {29'd94130, 23'd78542};
      6'd29: {lambda_sse, lambda_satd} = {29'd118596, 23'd88161};
      6'd30: {lambda_sse, lambda_satd} = {29'd149422, 23'd98957};
      6'd31: {lambda_sse, lambda_satd} = {29'd188260, 23'd111076};
      6'd32: {lambda_sse, lambda_satd} = {29'd237193, 23'd124678};
      6'd33: {lambda_sse, lambda_satd} = {29'd298844, 23'd139947};
      6'd34: {lambda_sse, lambda_satd} = {29'd376520, 23'd157085};
      6'd35: {lambda_sse, lambda_satd} = {29'd474386, 23'd176322};
      6'd36: {lambda_sse, lambda_satd} = {29'd597688, 23'd197914};
      6'd37: {lambda_sse, lambda_satd} = {29'd753040, 23'd222151};
      6'd38: {lambda_sse, lambda_satd} = {29'd948771, 23'd249356};
      6'd39: {lambda_sse, lambda_satd} = {29'd1195377, 23'd279893};
      6'd40: {lambda_sse, lambda_satd} = {29'd1506080, 23'd314169};
      6'd41: {lambda_sse, lambda_satd} = {29'd1897542, 23'd352643};
      6'd42: {lambda_sse, lambda_satd} = {29'd2390753, 23'd395829};
      6'd43: {lambda_sse, lambda_satd} = {29'd3012160, 23'd444303};
      6'd44: {lambda_sse, lambda_satd} = {29'd3795084, 23'd498713};
      6'd45: {lambda_sse, lambda_satd} = {29'd4781507, 23'd559786};
      6'd46: {lambda_sse, lambda_satd} = {29'd6024321, 23'd628339};
      6'd47: {lambda_sse, lambda_satd} = {29'd7590169, 23'd705287};
      6'd48: {lambda_sse, lambda_satd} = {29'd9563013, 23'd791658};
      6'd49: {lambda_sse, lambda_satd} = {29'd12048642, 23'd888606};
      6'd50: {lambda_sse, lambda_satd} = {29'd15180337, 23'd997426};
      6'd51: {lambda_sse, lambda_satd} = {29'd19126026, 23'd1119573};
      6'd52: {lambda_sse, lambda_satd} = {29'd24097283, 23'd1256678};
      6'd53: {lambda_sse, lambda_satd} = {29'd30360674, 23'd1410573};
      6'd54: {lambda_sse, lambda_satd} = {29'd38252052, 23'd1583315};
      6'd55: {lambda_sse, lambda_satd} = {29'd48194566, 23'd1777211};
      6'd56: {lambda_sse, lambda_satd} = {29'd60721348, 23'd1994852};
      6'd57: {lambda_sse, lambda_satd} = {29'd76504105, 23'd2239146};
      6'd58: {lambda_sse, lambda_satd} = {29'd96389132, 23'd2513356};
      6'd59: {lambda_sse, lambda_satd} = {29'd121442697, 23'd2821147};
      6'd60: {lambda_sse, lambda_satd} = {29'd153008210, 23'd3166630};
      6'd61: {lambda_sse, lambda_satd} = {29'd192778264, 23'd3554422};
      6'd62: {lambda_sse, lambda_satd} = {29'd242885393, 23'd3989704};
      6'd63: {lambda_sse, lambda_satd} = {29'd306016420, 23'd4478291};
      default: {lambda_sse, lambda_satd} = {29'd0, 23'd0};
    endcase
  end

  wire unused_ok = &{1'b0, index[`JV_QP_W-1]};

endmodule
