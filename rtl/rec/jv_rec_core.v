// RECON core: prediction, transform and reconstruction loop

`include "jv_defs.vh"

module jv_rec_core (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         aborting,
    output wire                         idle,

    // Picture parameters
    input  wire [`JV_DIM_W-1:0]         pic_width,
    input  wire [`JV_DIM_W-1:0]         pic_height,
    input  wire                         pic_ten_bit,
    input  wire                         pic_constrained_intra,
    input  wire                         pic_inter,

    // CTUs from DECIDE
    input  wire                         in_valid,
    output wire                         in_ready,
    input  wire [`JV_DESC_W-1:0]        in_desc,
    input  wire [2:0]                   in_src_slot,
    input  wire                         in_dec_slot,

    // Source read port 3
    output wire                         src_rd_en,
    output wire [2:0]                   src_rd_slot,
    output wire [1:0]                   src_rd_plane,
    output wire [2:0]                   src_rd_block_x,
    output wire [2:0]                   src_rd_block_y,
    input  wire [639:0]                 src_rd_data,
    output wire                         src_release,

    // Window port 3
    output wire                         win_req,
    output wire [`JV_CTU_COL_W-1:0]     win_req_col,
    output wire [`JV_CTU_ROW_W-1:0]     win_req_row,
    input  wire                         win_grant,
    output wire                         win_free,
    output wire                         win_rd_en,
    output wire                         win_rd_plane,
    output wire [7:0]                   win_rd_col,
    output wire [6:0]                   win_rd_word,
    input  wire [2*192*10-1:0]          win_rd_data,
    input  wire [2:0]                   win_phase,

    // Decision words
    output wire                         dec_rd_en,
    output wire                         dec_rd_slot,
    output wire [5:0]                   dec_rd_block,
    input  wire [`JV_DEC_W-1:0]         dec_rd_data,
    output wire                         dec_release,

    // Recon-out port
    input  wire                         ro_ready,
    input  wire                         ro_slot,
    output wire                         ro_wr_en,
    output wire [1:0]                   ro_wr_plane,
    output wire [5:0]                   ro_wr_y,
    output wire [1:0]                   ro_wr_x16,
    output wire [15:0]                  ro_wr_mask,
    output wire [16*`JV_SAMPLE_W-1:0]   ro_wr_data,
    output wire                         ro_commit,
    output wire [`JV_DESC_W-1:0]        ro_desc,

    // Level store and events of the syntax side
    output wire                         lv_wr_en,
    output wire                         lv_wr_bank,
    output wire [1:0]                   lv_wr_comp,
    output wire [3:0]                   lv_wr_x4,
    output wire [3:0]                   lv_wr_y4,
    output wire [16*`JV_COEF_W-1:0]     lv_wr_data,
    input  wire [1:0]                   lv_bank_free,
    output wire                         cu_valid,
    input  wire                         cu_ready,
    output wire                         cu_bank,
    output wire [2:0]                   cu_x8,
    output wire [2:0]                   cu_y8,
    output wire [2:0]                   cu_log2,
    output wire [2:0]                   cu_pred,
    output wire                         cu_tu_split,
    output wire [23:0]                  cu_modes,
    output wire [15:0]                  cu_cbf_y,
    output wire [15:0]                  cu_cbf_cb,
    output wire [15:0]                  cu_cbf_cr,
    output wire [15:0]                  cu_mv_x,
    output wire [15:0]                  cu_mv_y,
    output wire                         ctu_start_valid,
    input  wire                         ctu_start_ready,
    output wire [`JV_DESC_W-1:0]        ctu_desc,
    output wire                         ctu_end_valid,
    input  wire                         ctu_end_ready,
    input  wire                         side_done,

    // Statistics
    input  wire                         external_stall,
    output wire                         stat_valid,
    output wire [`JV_CYCLE_COUNT_W-1:0] stat_cycles
);

  localparam CU_SLOTS = 4;

  // Sequence the CTU
  wire                     run;
  wire                     active;
  wire                     bank;
  wire [2:0]               src_slot;
  wire [`JV_QP_W-1:0]      qp;
  wire [`JV_CTU_COL_W-1:0] ctu_col;
  wire [`JV_CTU_ROW_W-1:0] ctu_row;
  wire [6:0]               unused_ctu_width;
  wire [6:0]               unused_ctu_height;
  wire [CU_SLOTS*`JV_REC_CU_W-1:0] table_cu;
  wire [CU_SLOTS*32-1:0]   table_mv;
  wire                     ctl_idle;
  wire                     ctl_in_ready;
  wire                     window_ready;
  wire                     window_granted;
  wire                     window_idle;
  wire                     mc_idle;
  wire                     grant_wait;
  wire [8:0]               table_count;
  wire [63:0]              flags_ctu;
  wire [7:0]               flags_left;
  wire [16:0]              flags_above;
  wire [2:0]               result_valid;
  wire [2:0]               result_cbf;
  wire [2:0]               written_valid;
  wire                     datapath_idle;
  wire                     engines_idle;
  wire                     line_load;
  wire                     line_store;
  wire                     line_store_done;

  jv_rec_ctl #(
      .CU_SLOTS(CU_SLOTS)
  ) u_ctl (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (aborting),
      .idle           (ctl_idle),
      .in_valid       (in_valid && window_ready),
      .in_ready       (ctl_in_ready),
      .in_desc        (in_desc),
      .in_src_slot    (in_src_slot),
      .in_dec_slot    (in_dec_slot),
      .dec_rd_en      (dec_rd_en),
      .dec_rd_slot    (dec_rd_slot),
      .dec_rd_block   (dec_rd_block),
      .dec_rd_data    (dec_rd_data),
      .dec_release    (dec_release),
      .src_release    (src_release),
      .ro_ready       (ro_ready),
      .ro_slot        (ro_slot),
      .ro_commit      (ro_commit),
      .ro_desc        (ro_desc),
      .ctu_start_valid(ctu_start_valid),
      .ctu_start_ready(ctu_start_ready),
      .ctu_desc       (ctu_desc),
      .ctu_end_valid  (ctu_end_valid),
      .ctu_end_ready  (ctu_end_ready),
      .cu_valid       (cu_valid),
      .cu_ready       (cu_ready),
      .cu_bank        (cu_bank),
      .cu_x8          (cu_x8),
      .cu_y8          (cu_y8),
      .cu_log2        (cu_log2),
      .cu_pred        (cu_pred),
      .cu_tu_split    (cu_tu_split),
      .cu_modes       (cu_modes),
      .cu_cbf_y       (cu_cbf_y),
      .cu_cbf_cb      (cu_cbf_cb),
      .cu_cbf_cr      (cu_cbf_cr),
      .cu_mv_x        (cu_mv_x),
      .cu_mv_y        (cu_mv_y),
      .lv_bank_free   (lv_bank_free),
      .side_done      (side_done),
      .run            (run),
      .active         (active),
      .bank           (bank),
      .src_slot       (src_slot),
      .qp             (qp),
      .ctu_col        (ctu_col),
      .ctu_row        (ctu_row),
      .ctu_width      (unused_ctu_width),
      .ctu_height     (unused_ctu_height),
      .table_cu       (table_cu),
      .table_mv       (table_mv),
      .table_count    (table_count),
      .flags_ctu      (flags_ctu),
      .flags_left     (flags_left),
      .flags_above    (flags_above),
      .result_valid   (result_valid),
      .result_cbf     (result_cbf),
      .written_valid  (written_valid),
      .datapath_idle  (datapath_idle),
      .engines_idle   (engines_idle),
      .line_load      (line_load),
      .line_store     (line_store),
      .line_store_done(line_store_done),
      .external_stall (external_stall || grant_wait),
      .stat_valid     (stat_valid),
      .stat_cycles    (stat_cycles)
  );

  wire flush = aborting || !active;

  // Hold the window for each CTU of a P picture from the accept to the commit
  assign in_ready = ctl_in_ready && window_ready;

  jv_rec_win u_win (
      .clk        (clk),
      .rst_n      (rst_n),
      .aborting   (aborting),
      .pic_inter  (pic_inter),
      .start      (in_valid && in_ready),
      .start_col  (in_desc[`JV_DESC_COL]),
      .start_row  (in_desc[`JV_DESC_ROW]),
      .finish     (ro_commit),
      .ready      (window_ready),
      .granted    (window_granted),
      .win_req    (win_req),
      .win_req_col(win_req_col),
      .win_req_row(win_req_row),
      .win_grant  (win_grant),
      .win_free   (win_free),
      .idle       (window_idle)
  );


  // Generate the TUs of each component
  wire [2:0]      job_valid;
  wire [3*`JV_REC_JOB_W-1:0] job_data;
  wire [2:0]      job_pop;
  wire [2:0]      fetch_valid;
  wire [3*`JV_REC_FETCH_W-1:0] fetch_data;
  wire [2:0]      fetch_pop;

  genvar comp;
  generate
    for (comp = 0; comp < 3; comp = comp + 1) begin : g_tu
      jv_rec_tu #(
          .COMP    (comp),
          .CU_SLOTS(CU_SLOTS)
      ) u_tu (
          .clk                  (clk),
          .rst_n                (rst_n),
          .flush                (flush),
          .table_cu             (table_cu),
          .table_count          (table_count),
          .pic_width            (pic_width),
          .pic_height           (pic_height),
          .pic_constrained_intra(pic_constrained_intra),
          .ctu_col              (ctu_col),
          .ctu_row              (ctu_row),
          .flags_ctu            (flags_ctu),
          .flags_left           (flags_left),
          .flags_above          (flags_above),
          .job_valid            (job_valid[comp]),
          .job_data             (job_data[`JV_REC_JOB_W*comp+:`JV_REC_JOB_W]),
          .job_pop              (job_pop[comp]),
          .fetch_valid          (fetch_valid[comp]),
          .fetch_data           (fetch_data[`JV_REC_FETCH_W*comp+:`JV_REC_FETCH_W]),
          .fetch_pop            (fetch_pop[comp])
      );
    end
  endgenerate

  // Track the TU in flight of each component
  wire       issue_valid;
  wire [1:0] issue_comp;
  wire [5:0] issue_x;
  wire [5:0] issue_y;
  wire [2:0] issue_log2;
  wire       issue_intra;

  reg [5:0] flight_x_reg [0:2];
  reg [5:0] flight_y_reg [0:2];
  reg [2:0] chain_busy_reg;
  reg [1:0] x4_pending_reg;

  wire         x4_out_valid;
  wire [255:0] x4_out_level;
  wire [159:0] x4_out_recon;
  wire         x4_out_nonzero;
  wire [`JV_REC_USER_W-1:0] x4_out_user;
  wire         recon_valid;
  wire [319:0] recon_data;
  wire [1:0]   recon_comp;
  wire [2:0]   recon_log2;
  wire [4:0]   recon_beat;
  wire         recon_last;

  wire [1:0] x4_out_comp = x4_out_user[`JV_REC_USER_COMP];
  wire [2:0] x4_done = {3{x4_out_valid}} & {x4_out_comp == 2'd2, x4_out_comp == 2'd1, x4_out_comp == 2'd0};
  wire [2:0] beat_done = {3{recon_valid && recon_last}} & {recon_comp == 2'd2, recon_comp == 2'd1,
                                                             recon_comp == 2'd0};
  wire [2:0] chain_free = ~chain_busy_reg | x4_done | beat_done;
  wire [2:0] issued = {3{issue_valid}} & {issue_comp == 2'd2, issue_comp == 2'd1, issue_comp == 2'd0};

  integer c;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      chain_busy_reg <= 3'b000;
      x4_pending_reg <= 2'd0;
    end else begin
      chain_busy_reg <= (chain_busy_reg & ~x4_done & ~beat_done) | issued;
      x4_pending_reg <= x4_pending_reg + {1'b0, issue_valid && issue_log2 == 3'd2} - {1'b0, x4_out_valid};
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < 3; c = c + 1) begin
      if (issued[c]) begin
        flight_x_reg[c] <= issue_x;
        flight_y_reg[c] <= issue_y;
      end
    end
  end

  wire [17:0] flight_x = {flight_x_reg[2], flight_x_reg[1], flight_x_reg[0]};
  wire [17:0] flight_y = {flight_y_reg[2], flight_y_reg[1], flight_y_reg[0]};

  // Keep the neighbor line and buffers
  wire         line_ready;
  wire         load_en;
  wire [1:0]   load_word;
  wire [319:0] luma_load;
  wire [319:0] chroma_load;
  wire         init_diag;
  wire         store_word;
  wire [319:0] luma_store;
  wire [159:0] cb_store;
  wire [159:0] cr_store;

  jv_rec_line u_line (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (aborting),
      .ctu_col     (ctu_col),
      .load        (line_load),
      .ready       (line_ready),
      .load_en     (load_en),
      .load_word   (load_word),
      .luma_data   (luma_load),
      .chroma_data (chroma_load),
      .init_diag   (init_diag),
      .store       (line_store),
      .store_done  (line_store_done),
      .store_word  (store_word),
      .luma_store  (luma_store),
      .chroma_store({cr_store, cb_store})
  );

  wire [639:0] luma_left;
  wire [639:0] luma_top;
  wire [9:0]   luma_corner;
  wire [319:0] cb_left;
  wire [319:0] cb_top;
  wire [9:0]   cb_corner;
  wire [319:0] cr_left;
  wire [319:0] cr_top;
  wire [9:0]   cr_corner;

  wire [`JV_REC_JOB_W-1:0] luma_job = job_data[0+:`JV_REC_JOB_W];
  wire [`JV_REC_JOB_W-1:0] cb_job   = job_data[`JV_REC_JOB_W+:`JV_REC_JOB_W];
  wire [`JV_REC_JOB_W-1:0] cr_job   = job_data[2*`JV_REC_JOB_W+:`JV_REC_JOB_W];

  wire [2:0]   nb_wr_en;
  wire [319:0] nb_wr_data [0:2];
  wire [5:0]   nb_wr_x [0:2];
  wire [5:0]   nb_wr_y [0:2];
  wire [2:0]   nb_wr_log2 [0:2];
  wire [4:0]   nb_wr_beat [0:2];

  generate
    for (comp = 0; comp < 3; comp = comp + 1) begin : g_write
      wire from_x4 = x4_out_valid && (x4_out_comp == comp);
      wire from_beat = recon_valid && (recon_comp == comp);
      assign nb_wr_en[comp]   = from_x4 || from_beat;
      assign nb_wr_data[comp] = from_x4 ? {160'd0, x4_out_recon} : recon_data;
      assign nb_wr_x[comp]    = flight_x_reg[comp];
      assign nb_wr_y[comp]    = flight_y_reg[comp];
      assign nb_wr_log2[comp] = from_x4 ? 3'd2 : recon_log2;
      assign nb_wr_beat[comp] = from_x4 ? 5'd0 : recon_beat;
    end
  endgenerate

  jv_rec_nb #(
      .SIZE(64)
  ) u_nb_luma (
      .clk             (clk),
      .load_en         (load_en),
      .load_word       (load_word),
      .load_data       (luma_load),
      .init_diag       (init_diag),
      .store_word      (store_word),
      .store_data      (luma_store),
      .wr_en           (nb_wr_en[0]),
      .wr_x            (nb_wr_x[0]),
      .wr_y            (nb_wr_y[0]),
      .wr_log2         (nb_wr_log2[0]),
      .wr_beat         (nb_wr_beat[0]),
      .wr_data         (nb_wr_data[0]),
      .ref_x           (luma_job[`JV_REC_JOB_X]),
      .ref_y           (luma_job[`JV_REC_JOB_Y]),
      .ref_avail_left  (luma_job[`JV_REC_JOB_LEFT]),
      .ref_avail_corner(luma_job[`JV_REC_JOB_CORNER]),
      .ref_avail_top   (luma_job[`JV_REC_JOB_TOP]),
      .ten_bit         (pic_ten_bit),
      .ref_left        (luma_left),
      .ref_top         (luma_top),
      .ref_corner      (luma_corner)
  );

  jv_rec_nb #(
      .SIZE(32)
  ) u_nb_cb (
      .clk             (clk),
      .load_en         (load_en),
      .load_word       (load_word),
      .load_data       (chroma_load[159:0]),
      .init_diag       (init_diag),
      .store_word      (store_word),
      .store_data      (cb_store),
      .wr_en           (nb_wr_en[1]),
      .wr_x            (nb_wr_x[1]),
      .wr_y            (nb_wr_y[1]),
      .wr_log2         (nb_wr_log2[1]),
      .wr_beat         (nb_wr_beat[1]),
      .wr_data         (nb_wr_data[1]),
      .ref_x           (cb_job[`JV_REC_JOB_X]),
      .ref_y           (cb_job[`JV_REC_JOB_Y]),
      .ref_avail_left  (cb_job[`JV_REC_JOB_LEFT]),
      .ref_avail_corner(cb_job[`JV_REC_JOB_CORNER]),
      .ref_avail_top   (cb_job[`JV_REC_JOB_TOP]),
      .ten_bit         (pic_ten_bit),
      .ref_left        (cb_left),
      .ref_top         (cb_top),
      .ref_corner      (cb_corner)
  );

  jv_rec_nb #(
      .SIZE(32)
  ) u_nb_cr (
      .clk             (clk),
      .load_en         (load_en),
      .load_word       (load_word),
      .load_data       (chroma_load[319:160]),
      .init_diag       (init_diag),
      .store_word      (store_word),
      .store_data      (cr_store),
      .wr_en           (nb_wr_en[2]),
      .wr_x            (nb_wr_x[2]),
      .wr_y            (nb_wr_y[2]),
      .wr_log2         (nb_wr_log2[2]),
      .wr_beat         (nb_wr_beat[2]),
      .wr_data         (nb_wr_data[2]),
      .ref_x           (cr_job[`JV_REC_JOB_X]),
      .ref_y           (cr_job[`JV_REC_JOB_Y]),
      .ref_avail_left  (cr_job[`JV_REC_JOB_LEFT]),
      .ref_avail_corner(cr_job[`JV_REC_JOB_CORNER]),
      .ref_avail_top   (cr_job[`JV_REC_JOB_TOP]),
      .ten_bit         (pic_ten_bit),
      .ref_left        (cr_left),
      .ref_top         (cr_top),
      .ref_corner      (cr_corner)
  );

  // Prefetch the source
  wire         beat_read;
  wire [1:0]   beat_comp;
  wire [319:0] beat_data;
  wire [17:0]  src_count;

  jv_rec_src u_src (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .src_slot   (src_slot),
      .fetch_valid(fetch_valid),
      .fetch_data (fetch_data),
      .fetch_pop  (fetch_pop),
      .rd_en      (src_rd_en),
      .rd_slot    (src_rd_slot),
      .rd_plane   (src_rd_plane),
      .rd_block_x (src_rd_block_x),
      .rd_block_y (src_rd_block_y),
      .rd_data    (src_rd_data),
      .beat_read  (beat_read),
      .beat_comp  (beat_comp),
      .beat_data  (beat_data),
      .beat_count (src_count)
  );

  // Predict the inter CUs from the window
  wire         mc_read;
  wire [319:0] mc_data;
  wire [17:0]  mc_count;

  jv_rec_mc #(
      .CU_SLOTS(CU_SLOTS)
  ) u_mc (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .ten_bit     (pic_ten_bit),
      .table_cu    (table_cu),
      .table_mv    (table_mv),
      .table_count (table_count),
      .ctu_col     (ctu_col),
      .granted     (window_granted),
      .win_rd_en   (win_rd_en),
      .win_rd_plane(win_rd_plane),
      .win_rd_col  (win_rd_col),
      .win_rd_word (win_rd_word),
      .win_rd_data (win_rd_data),
      .win_phase   (win_phase),
      .pred_read   (mc_read),
      .pred_comp   (beat_comp),
      .pred_data   (mc_data),
      .pred_count  (mc_count),
      .grant_wait  (grant_wait),
      .idle        (mc_idle)
  );

  // Issue jobs and predict
  wire         x4_in_valid;
  wire [159:0] x4_in_source;
  wire [159:0] x4_in_pred;
  wire         x4_in_dst;
  wire [1:0]   x4_in_comp;
  wire         x4_in_intra;
  wire         fwd_valid;
  wire         fwd_ready;
  wire [319:0] fwd_pred;
  wire [319:0] fwd_source;
  wire [2:0]   fwd_log2;
  wire         fwd_last;
  wire [1:0]   fwd_comp;
  wire         fwd_intra;
  wire         pred_busy;
  wire [3:0]   level_blocks;
  wire [2:0]   out_blocks;

  wire x4_room = ({2'b00, x4_pending_reg} + level_blocks < 4'd8) && ({1'b0, x4_pending_reg} + out_blocks < 3'd4);

  jv_rec_pred u_pred (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .enable     (run && line_ready),
      .ten_bit    (pic_ten_bit),
      .job_valid  (job_valid),
      .job_data   (job_data),
      .job_pop    (job_pop),
      .chain_free (chain_free),
      .src_count  (src_count),
      .mc_count   (mc_count),
      .x4_room    (x4_room),
      .luma_left  (luma_left),
      .luma_top   (luma_top),
      .luma_corner(luma_corner),
      .cb_left    (cb_left),
      .cb_top     (cb_top),
      .cb_corner  (cb_corner),
      .cr_left    (cr_left),
      .cr_top     (cr_top),
      .cr_corner  (cr_corner),
      .beat_read  (beat_read),
      .beat_comp  (beat_comp),
      .beat_data  (beat_data),
      .mc_read    (mc_read),
      .mc_data    (mc_data),
      .issue_valid(issue_valid),
      .issue_comp (issue_comp),
      .issue_x    (issue_x),
      .issue_y    (issue_y),
      .issue_log2 (issue_log2),
      .issue_intra(issue_intra),
      .x4_valid   (x4_in_valid),
      .x4_source  (x4_in_source),
      .x4_pred    (x4_in_pred),
      .x4_dst     (x4_in_dst),
      .x4_comp    (x4_in_comp),
      .x4_intra   (x4_in_intra),
      .fwd_valid  (fwd_valid),
      .fwd_ready  (fwd_ready),
      .fwd_pred   (fwd_pred),
      .fwd_source (fwd_source),
      .fwd_log2   (fwd_log2),
      .fwd_last   (fwd_last),
      .fwd_comp   (fwd_comp),
      .fwd_intra  (fwd_intra),
      .busy       (pred_busy)
  );

  // Code 4x4 TUs
  wire [15:0] unused_x4_rate;
  wire [31:0] unused_x4_dist;

  wire [`JV_REC_USER_W-1:0] x4_in_user;

  assign x4_in_user[`JV_REC_USER_COMP]  = x4_in_comp;
  assign x4_in_user[`JV_REC_USER_INTRA] = x4_in_intra;

  jv_x4 #(
      .USER_W(`JV_REC_USER_W)
  ) u_x4 (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (x4_in_valid),
      .s_source     (x4_in_source),
      .s_pred       (x4_in_pred),
      .s_dst        (x4_in_dst),
      .s_qp         (qp),
      .s_chroma     (x4_in_comp != 2'd0),
      .s_ten_bit    (pic_ten_bit),
      .s_intra      (x4_in_intra),
      .s_no_residual(1'b0),
      .s_user       (x4_in_user),
      .m_valid      (x4_out_valid),
      .m_level      (x4_out_level),
      .m_recon      (x4_out_recon),
      .m_rate       (unused_x4_rate),
      .m_dist       (unused_x4_dist),
      .m_nonzero    (x4_out_nonzero),
      .m_user       (x4_out_user)
  );

  // Code larger TUs on engine B
  wire         level_valid;
  wire [511:0] level_data;
  wire [1:0]   level_size;
  wire         level_last;
  wire [1:0]   level_comp;
  wire         feed_result_valid;
  wire         feed_result_nonzero;
  wire [1:0]   feed_result_comp;
  wire         feed_idle;

  jv_rec_feed u_feed (
      .clk           (clk),
      .rst_n         (rst_n),
      .aborting      (aborting),
      .ten_bit       (pic_ten_bit),
      .qp            (qp),
      .fwd_valid     (fwd_valid),
      .fwd_ready     (fwd_ready),
      .fwd_pred      (fwd_pred),
      .fwd_source    (fwd_source),
      .fwd_log2      (fwd_log2),
      .fwd_last      (fwd_last),
      .fwd_comp      (fwd_comp),
      .fwd_intra     (fwd_intra),
      .level_valid   (level_valid),
      .level_data    (level_data),
      .level_size    (level_size),
      .level_last    (level_last),
      .level_comp    (level_comp),
      .result_valid  (feed_result_valid),
      .result_nonzero(feed_result_nonzero),
      .result_comp   (feed_result_comp),
      .recon_valid   (recon_valid),
      .recon_data    (recon_data),
      .recon_comp    (recon_comp),
      .recon_log2    (recon_log2),
      .recon_beat    (recon_beat),
      .recon_last    (recon_last),
      .idle          (feed_idle)
  );

  assign result_valid = x4_done | ({3{feed_result_valid}} & {feed_result_comp == 2'd2, feed_result_comp == 2'd1,
                                                                 feed_result_comp == 2'd0});
  assign result_cbf = (x4_done & {3{x4_out_nonzero}}) | (~x4_done & {3{feed_result_nonzero}});

  // Write levels and samples
  wire level_idle;
  wire out_idle;

  jv_rec_level u_level (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .tu_x         (flight_x),
      .tu_y         (flight_y),
      .beat_valid   (level_valid && run),
      .beat_level   (level_data),
      .beat_size    (level_size),
      .beat_last    (level_last),
      .beat_comp    (level_comp),
      .block_valid  (x4_out_valid && run),
      .block_level  (x4_out_level),
      .block_comp   (x4_out_comp),
      .lv_wr_en     (lv_wr_en),
      .lv_wr_comp   (lv_wr_comp),
      .lv_wr_x4     (lv_wr_x4),
      .lv_wr_y4     (lv_wr_y4),
      .lv_wr_data   (lv_wr_data),
      .written_valid(written_valid),
      .block_count  (level_blocks),
      .idle         (level_idle)
  );

  jv_rec_out u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .tu_x       (flight_x),
      .tu_y       (flight_y),
      .beat_valid (recon_valid && run),
      .beat_data  (recon_data),
      .beat_comp  (recon_comp),
      .beat_log2  (recon_log2),
      .beat_index (recon_beat),
      .block_valid(x4_out_valid && run),
      .block_data (x4_out_recon),
      .block_comp (x4_out_comp),
      .ro_wr_en   (ro_wr_en),
      .ro_wr_plane(ro_wr_plane),
      .ro_wr_y    (ro_wr_y),
      .ro_wr_x16  (ro_wr_x16),
      .ro_wr_mask (ro_wr_mask),
      .ro_wr_data (ro_wr_data),
      .block_count(out_blocks),
      .idle       (out_idle)
  );

  // Watch the 4x4 path drain after an abort
  reg [8:0] x4_flight_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      x4_flight_reg <= 9'd0;
    end else begin
      x4_flight_reg <= {x4_flight_reg[7:0], x4_in_valid};
    end
  end

  assign datapath_idle = (chain_busy_reg == 3'b000) && !pred_busy && level_idle && out_idle;
  assign engines_idle  = feed_idle && (x4_flight_reg == 9'd0);
  assign lv_wr_bank    = bank;
  assign idle          = ctl_idle && window_idle && mc_idle;

  wire unused_ok = &{1'b0, unused_ctu_width, unused_ctu_height, unused_x4_rate, unused_x4_dist, issue_intra,
                     x4_out_user[`JV_REC_USER_INTRA], luma_job[`JV_REC_JOB_LOG2], luma_job[`JV_REC_JOB_MODE],
                     luma_job[`JV_REC_JOB_INTRA], cb_job[`JV_REC_JOB_LOG2], cb_job[`JV_REC_JOB_MODE],
                     cb_job[`JV_REC_JOB_INTRA], cr_job[`JV_REC_JOB_LOG2], cr_job[`JV_REC_JOB_MODE],
                     cr_job[`JV_REC_JOB_INTRA], luma_job[`JV_REC_JOB_SKIP], cb_job[`JV_REC_JOB_SKIP],
                     cr_job[`JV_REC_JOB_SKIP]};

endmodule
