// RECON engine B path: forward, quantize, inverse, reconstruct

`include "jv_defs.vh"

module jv_rec_feed (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  aborting,
    input  wire                  ten_bit,
    input  wire [`JV_QP_W-1:0]   qp,

    // Forward beats from the prediction
    input  wire                  fwd_valid,
    output wire                  fwd_ready,
    input  wire [319:0]          fwd_pred,
    input  wire [319:0]          fwd_source,
    input  wire [2:0]            fwd_log2,
    input  wire                  fwd_last,
    input  wire [1:0]            fwd_comp,
    input  wire                  fwd_intra,

    // Levels of each quantized beat
    output wire                  level_valid,
    output wire [511:0]          level_data,
    output wire [1:0]            level_size,
    output wire                  level_last,
    output wire [1:0]            level_comp,

    // Nonzero flag of each quantized TU
    output wire                  result_valid,
    output wire                  result_nonzero,
    output wire [1:0]            result_comp,

    // Reconstructed beats
    output wire                  recon_valid,
    output wire [319:0]          recon_data,
    output wire [1:0]            recon_comp,
    output wire [2:0]            recon_log2,
    output wire [4:0]            recon_beat,
    output wire                  recon_last,

    output wire                  idle
);

  localparam USER_W = `JV_REC_USER_W;
  // Dequantized beat: levels, size, last and user bits
  localparam DQ_SIZE = 512;
  localparam DQ_LAST = DQ_SIZE + 2;
  localparam DQ_USER = DQ_LAST + 1;
  localparam DQ_W    = DQ_USER + USER_W;

  localparam [1:0] OWNER_NONE    = 2'd0;
  localparam [1:0] OWNER_FORWARD = 2'd1;
  localparam [1:0] OWNER_INVERSE = 2'd2;

  // Engine and quantizer signals
  wire                  engine_ready;
  reg                   engine_valid;
  reg  [511:0]          engine_data;
  reg  [1:0]            engine_size;
  reg                   engine_inverse;
  reg                   engine_last;
  reg  [USER_W-1:0]     engine_user;
  wire                  out_valid;
  wire [511:0]          out_data;
  wire [1:0]            out_size;
  wire                  out_inverse;
  wire                  unused_out_dst;
  wire                  unused_out_ten_bit;
  wire                  out_last;
  wire [USER_W-1:0]     out_user;

  wire                  quant_valid;
  wire [511:0]          quant_level;
  wire [511:0]          quant_dequant;
  wire                  quant_last;
  wire [1:0]            quant_size;
  wire [USER_W-1:0]     quant_user;
  wire                  est_valid;
  wire [31:0]           unused_est_rate;
  wire [63:0]           unused_est_dist;
  wire [1:0]            est_nonzero;
  wire [USER_W-1:0]     est_user;

  // Dequantized beats wait here while a forward block holds the engine input
  wire               dq_valid;
  wire [DQ_W-1:0]    dq_head;
  wire [7:0]         dq_count;
  wire               dq_full;
  wire               dq_empty = (dq_count == 8'd0);
  wire               inverse_ready = dq_valid || (quant_valid && dq_empty);
  wire [DQ_W-1:0]    quant_word;
  wire [DQ_W-1:0]    inverse_word = dq_valid ? dq_head : quant_word;

  assign quant_word[DQ_SIZE-1:0]     = quant_dequant;
  assign quant_word[DQ_SIZE+:2]      = quant_size;
  assign quant_word[DQ_LAST]         = quant_last;
  assign quant_word[DQ_USER+:USER_W] = quant_user;

  // Own the engine input by block, because blocks never interleave on it
  reg [1:0]        owner_reg;
  reg [1:0]        owner_size_reg;
  reg              owner_inverse_reg;
  reg [USER_W-1:0] owner_user_reg;
  reg [4:0]        owner_beat_reg;

  wire [USER_W-1:0] fwd_user;

  assign fwd_user[`JV_REC_USER_COMP]  = fwd_comp;
  assign fwd_user[`JV_REC_USER_INTRA] = fwd_intra;

  function [4:0] last_beat;
    input [1:0] size;
    begin
      case (size)
        2'd3: last_beat = 5'd31;
        2'd2: last_beat = 5'd7;
        2'd1: last_beat = 5'd1;
        default: last_beat = 5'd0;
      endcase
    end
  endfunction

  wire take_inverse = engine_ready && !aborting && inverse_ready
                      && (owner_reg == OWNER_INVERSE || owner_reg == OWNER_NONE);
  wire take_forward = engine_ready && !aborting && !take_inverse && fwd_valid
                      && (owner_reg == OWNER_FORWARD || owner_reg == OWNER_NONE);
  wire pad = engine_ready && aborting && (owner_reg != OWNER_NONE);

  // Form the residual of the forward beat
  reg [511:0] residual;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < 32; lane = lane + 1) begin
      residual[16*lane+:16] = {{6{1'b0}}, fwd_source[10*lane+:10]} - {{6{1'b0}}, fwd_pred[10*lane+:10]};
    end
  end

  always @(*) begin
    engine_valid   = take_inverse || take_forward || pad;
    engine_data    = 512'd0;
    engine_size    = owner_size_reg;
    engine_inverse = owner_inverse_reg;
    engine_last    = (owner_beat_reg == last_beat(owner_size_reg));
    engine_user    = owner_user_reg;
    if (take_inverse) begin
      engine_data    = inverse_word[DQ_SIZE-1:0];
      engine_size    = inverse_word[DQ_SIZE+:2];
      engine_inverse = 1'b1;
      engine_last    = inverse_word[DQ_LAST];
      engine_user    = inverse_word[DQ_USER+:USER_W];
    end else if (take_forward) begin
      engine_data    = residual;
      engine_size    = fwd_log2[1:0] - 2'd2;
      engine_inverse = 1'b0;
      engine_last    = fwd_last;
      engine_user    = fwd_user;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owner_reg      <= OWNER_NONE;
      owner_beat_reg <= 5'd0;
    end else if (engine_valid) begin
      owner_reg      <= engine_last ? OWNER_NONE : (engine_inverse ? OWNER_INVERSE : OWNER_FORWARD);
      owner_beat_reg <= engine_last ? 5'd0 : owner_beat_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (engine_valid) begin
      owner_size_reg    <= engine_size;
      owner_inverse_reg <= engine_inverse;
      owner_user_reg    <= engine_user;
    end
  end

  jv_xfm #(
      .USER_W    (USER_W),
      .DIRECT_8X8(1)
  ) u_engine (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (engine_valid),
      .s_ready  (engine_ready),
      .s_data   (engine_data),
      .s_size   (engine_size),
      .s_inverse(engine_inverse),
      .s_dst    (1'b0),
      .s_ten_bit(ten_bit),
      .s_last   (engine_last),
      .s_user   (engine_user),
      .m_valid  (out_valid),
      .m_data   (out_data),
      .m_size   (out_size),
      .m_inverse(out_inverse),
      .m_dst    (unused_out_dst),
      .m_ten_bit(unused_out_ten_bit),
      .m_last   (out_last),
      .m_user   (out_user)
  );

  // Quantize forward results
  wire quant_in = out_valid && !out_inverse;

  jv_quant #(
      .USER_W(USER_W)
  ) u_quant (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (quant_in),
      .s_coeff      (out_data),
      .s_size       (out_size),
      .s_last       (out_last),
      .s_user       (out_user),
      .s_qp         (qp),
      .s_chroma     (out_user[`JV_REC_USER_COMP] != 2'd0),
      .s_ten_bit    (ten_bit),
      .s_intra      (out_user[`JV_REC_USER_INTRA]),
      .m_valid      (quant_valid),
      .m_level      (quant_level),
      .m_dequant    (quant_dequant),
      .m_last       (quant_last),
      .m_size       (quant_size),
      .m_user       (quant_user),
      .m_est_valid  (est_valid),
      .m_est_rate   (unused_est_rate),
      .m_est_dist   (unused_est_dist),
      .m_est_nonzero(est_nonzero),
      .m_est_user   (est_user)
  );

  wire bypass = take_inverse && !dq_valid;
  wire dq_push = quant_valid && !bypass && !aborting;

  jv_rec_fifo #(
      .WIDTH  (DQ_W),
      .DEPTH  (64),
      .COUNT_W(8)
  ) u_dequant (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (aborting),
      .push      (dq_push),
      .push_data (quant_word),
      .pop       (take_inverse && dq_valid),
      .head_valid(dq_valid),
      .head_data (dq_head),
      .count     (dq_count),
      .full      (dq_full)
  );

  // Queue the predictions for their inverse results, in engine order
  wire         pred_valid;
  wire [319:0] pred_head;
  wire [7:0]   pred_count;
  wire         pred_full;
  wire         recon_in = out_valid && out_inverse;

  jv_rec_fifo #(
      .WIDTH  (320),
      .DEPTH  (64),
      .COUNT_W(8)
  ) u_pred (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (aborting),
      .push      (take_forward),
      .push_data (fwd_pred),
      .pop       (recon_in),
      .head_valid(pred_valid),
      .head_data (pred_head),
      .count     (pred_count),
      .full      (pred_full)
  );

  // Add prediction and residual, and clip
  wire [9:0] maximum = ten_bit ? 10'd1023 : 10'd255;
  reg  [319:0] recon_next;
  reg  signed [16:0] total;

  always @(*) begin
    for (lane = 0; lane < 32; lane = lane + 1) begin
      total = $signed({7'd0, pred_head[10*lane+:10]}) + $signed({out_data[16*lane+15], out_data[16*lane+:16]});
      if (total < 0) begin
        recon_next[10*lane+:10] = 10'd0;
      end else if (total > $signed({7'd0, maximum})) begin
        recon_next[10*lane+:10] = maximum;
      end else begin
        recon_next[10*lane+:10] = total[9:0];
      end
    end
  end

  reg         recon_valid_reg;
  reg [319:0] recon_data_reg;
  reg [1:0]   recon_comp_reg;
  reg [2:0]   recon_log2_reg;
  reg [4:0]   recon_beat_reg;
  reg         recon_last_reg;
  reg [4:0]   inverse_beat_reg;

  always @(posedge clk) begin
    if (!rst_n || aborting) begin
      recon_valid_reg  <= 1'b0;
      inverse_beat_reg <= 5'd0;
    end else begin
      recon_valid_reg <= recon_in;
      if (recon_in) begin
        inverse_beat_reg <= out_last ? 5'd0 : inverse_beat_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (recon_in) begin
      recon_data_reg <= recon_next;
      recon_comp_reg <= out_user[`JV_REC_USER_COMP];
      recon_log2_reg <= {1'b0, out_size} + 3'd2;
      recon_beat_reg <= inverse_beat_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      recon_last_reg <= 1'b0;
    end else if (recon_in) begin
      recon_last_reg <= out_last;
    end
  end

  // Count the work in flight for the idle report after an abort
  reg [3:0] engine_blocks_reg;
  reg [5:0] quant_beats_reg;
  reg [3:0] quant_blocks_reg;

  wire block_in = engine_valid && engine_ready && engine_last;
  wire block_out = out_valid && out_last;
  wire quant_block_in = quant_in && out_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      engine_blocks_reg <= 4'd0;
      quant_beats_reg   <= 6'd0;
      quant_blocks_reg  <= 4'd0;
    end else begin
      engine_blocks_reg <= engine_blocks_reg + {3'd0, block_in} - {3'd0, block_out};
      quant_beats_reg   <= quant_beats_reg + {5'd0, quant_in} - {5'd0, quant_valid};
      quant_blocks_reg  <= quant_blocks_reg + {3'd0, quant_block_in} - {3'd0, est_valid};
    end
  end

  // Outputs
  assign fwd_ready      = take_forward;
  assign level_valid    = quant_valid && !aborting;
  assign level_data     = quant_level;
  assign level_size     = quant_size;
  assign level_last     = quant_last;
  assign level_comp     = quant_user[`JV_REC_USER_COMP];
  assign result_valid   = est_valid && !aborting;
  assign result_nonzero = est_nonzero[0];
  assign result_comp    = est_user[`JV_REC_USER_COMP];
  assign recon_valid    = recon_valid_reg;
  assign recon_data     = recon_data_reg;
  assign recon_comp     = recon_comp_reg;
  assign recon_log2     = recon_log2_reg;
  assign recon_beat     = recon_beat_reg;
  assign recon_last     = recon_last_reg;
  assign idle           = (owner_reg == OWNER_NONE) && (engine_blocks_reg == 4'd0) && (quant_beats_reg == 6'd0)
                          && (quant_blocks_reg == 4'd0);

  wire unused_ok = &{1'b0, fwd_log2[2], unused_out_dst, unused_out_ten_bit, unused_est_rate, unused_est_dist, est_nonzero[1],
                     est_user[`JV_REC_USER_INTRA], dq_full, pred_valid, pred_count, pred_full};

endmodule
