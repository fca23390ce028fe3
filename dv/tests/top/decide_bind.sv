// Checkers of the prediction service and of its use in DECIDE
bind jv_pred jv_pred_chk u_pred_chk (.*);

bind jv_core jv_decide_chk u_decide_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .aborting      (abort_units),
    .accept        (decide_accept),
    .md_commit     (rctu_valid),
    .pred_idle     (pred_idle),
    .src_wr_en     (u_decide_pred.src_wr_en),
    .src_wr_plane  (u_decide_pred.src_wr_plane),
    .src_wr_block_x(u_decide_pred.src_wr_block_x),
    .src_wr_block_y(u_decide_pred.src_wr_block_y),
    .pred_req_valid(pred_req_valid),
    .pred_req_ready(pred_req_ready),
    .pred_req_score(pred_req_score),
    .pred_req_x    (pred_req_x),
    .pred_req_y    (pred_req_y),
    .pred_req_size (pred_req_size),
    .fme_lane_en   (fme_lane_rd_en),
    .pred_lane_en  (u_decide_pred.service_rd_en)
);
