// Luma mode coding of one PU against its MPM list

module jv_rec_syntax_mpm (
    input  wire [5:0] left_mode,
    input  wire [5:0] above_mode,
    input  wire [5:0] mode,
    output wire       prev_flag,
    output wire [1:0] mpm_idx,
    output wire [4:0] rem_mode
);

  localparam [5:0] PLANAR = 6'd0;
  localparam [5:0] DC = 6'd1;
  localparam [5:0] VERTICAL = 6'd26;

  // Build the candidate list
  wire [5:0] minus_one = 6'd2 + {1'b0, left_mode[4:0] + 5'd29};
  wire [5:0] plus_one = 6'd2 + {1'b0, left_mode[4:0] + 5'd31};
  wire same = (left_mode == above_mode);
  wire angular = (left_mode > DC);
  wire [5:0] third = ((left_mode != PLANAR) && (above_mode != PLANAR)) ? PLANAR :
                     ((left_mode != DC) && (above_mode != DC)) ? DC : VERTICAL;

  wire [5:0] cand0 = (same && !angular) ? PLANAR : left_mode;
  wire [5:0] cand1 = same ? (angular ? minus_one : DC) : above_mode;
  wire [5:0] cand2 = same ? (angular ? plus_one : VERTICAL) : third;

  // Code the mode
  wire hit0 = (mode == cand0);
  wire hit1 = (mode == cand1);
  wire hit2 = (mode == cand2);
  wire [1:0] below = {1'b0, cand0 < mode} + {1'b0, cand1 < mode} + {1'b0, cand2 < mode};
  wire [5:0] rem_full = mode - {4'd0, below};
  wire       unused_rem = rem_full[5];

  assign prev_flag = hit0 || hit1 || hit2;
  assign mpm_idx   = hit0 ? 2'd0 : hit1 ? 2'd1 : hit2 ? 2'd2 : 2'd0;
  assign rem_mode  = prev_flag ? 5'd0 : rem_full[4:0];

endmodule
