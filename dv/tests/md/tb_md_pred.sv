// Prediction service and motion results for the mode-decision testbench
`include "jv_defs.vh"

module tb_md_pred #(
    parameter int MAX_CTUS   = 64,
    parameter int MAX_ROWS   = 32768,
    parameter int MAX_BLOCKS = 131072
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         abort,
    input  int                           ctu,
    input  logic                         ctu_start,

    // Motion results of jv_fme
    input  logic                         fmv_rd_en,
    input  logic [`JV_PU_W-1:0]          fmv_rd_pu,
    output logic [`JV_FMV_W-1:0]         fmv_rd_data,
    output logic [6:0]                   fmv_count,

    // Prediction service
    input  logic                         pred_req_valid,
    output logic                         pred_req_ready,
    input  logic [`JV_PRED_POS_W-1:0]    pred_req_x,
    input  logic [`JV_PRED_POS_W-1:0]    pred_req_y,
    input  logic [`JV_PRED_SIZE_W-1:0]   pred_req_size,
    input  logic [`JV_PRED_MVX_W-1:0]    pred_req_mvx,
    input  logic [`JV_PRED_MVY_W-1:0]    pred_req_mvy,
    input  logic                         pred_req_score,
    output logic                         pred_score_valid,
    input  logic                         pred_score_ready,
    output logic [`JV_SATD_W-1:0]        pred_score_satd,
    output logic [33:0]                  pred_score_sse_y,
    output logic [33:0]                  pred_score_sse_cb,
    output logic [33:0]                  pred_score_sse_cr,
    output logic                         pred_valid,
    output logic                         pred_slot,
    input  logic                         pred_rd_en,
    input  logic                         pred_rd_slot,
    input  logic [`JV_PRED_PLANE_W-1:0]  pred_rd_plane,
    input  logic [2:0]                   pred_rd_block_x,
    input  logic [2:0]                   pred_rd_block_y,
    output logic [`JV_PRED_DATA_W-1:0]   pred_rd_data,
    input  logic                         pred_release
);

  localparam int SCORE_DEPTH = 16;
  localparam int SAMPLE_DEPTH = 4;

  // Model data
  bit                         enabled = 1'b0;
  int                         ctus;
  int                         rows;
  int                         blocks;
  int                         refresh_first;
  int                         refresh_count;
  int                         ctu_kind[MAX_CTUS];
  int                         ctu_clean_x[MAX_CTUS];
  logic [`JV_FMV_W-1:0]       fmv_words[MAX_CTUS*85];
  int                         row_of[longint];
  int                         row_size[MAX_ROWS];
  longint                     row_satd[MAX_ROWS];
  longint                     row_sse[MAX_ROWS][3];
  int                         row_first[MAX_ROWS];
  logic [`JV_PRED_DATA_W-1:0] sample_blocks[MAX_BLOCKS];

  // Options and figures
  int     pred_slow;
  int     ready_stall;
  int     fmv_interval;
  int     errors = 0;
  int     score_requests = 0;
  int     sample_requests = 0;
  int     unknown_requests = 0;
  int     fmv_reads = 0;
  int     worst_latency = 0;

  task automatic error(input string text);
    errors++;
    if (errors <= 20) $display("ERROR tb_md_pred: %s", text);
  endtask

  // Load the model's motion results and predictions when the run has them
  task automatic load(input int ctu_total);
    int handle;
    int code;
    int n;
    int x8;
    int y8;
    int size_code;
    int mvx;
    int mvy;
    longint satd;
    longint sse_y;
    longint sse_cb;
    longint sse_cr;
    int first;
    ctus = ctu_total;
    if (!$value$plusargs("pred_slow=%d", pred_slow)) pred_slow = 1;
    if (!$value$plusargs("pred_stall=%d", ready_stall)) ready_stall = 0;
    if (!$value$plusargs("fmv_interval=%d", fmv_interval)) fmv_interval = 12;
    handle = $fopen("md_motion.txt", "r");
    if (handle == 0) $fatal(1, "TEST FAILED: cannot open md_motion.txt");
    code = $fscanf(handle, "%d %d %d %d\n", rows, blocks, refresh_first, refresh_count);
    if (code != 4 || rows > MAX_ROWS || blocks > MAX_BLOCKS) $fatal(1, "TEST FAILED: unreadable md_motion.txt");
    for (int c = 0; c < ctus; c++) begin
      code = $fscanf(handle, "%d %d\n", ctu_kind[c], ctu_clean_x[c]);
      if (code != 2) $fatal(1, "TEST FAILED: unreadable kind of CTU %0d in md_motion.txt", c);
    end
    for (int r = 0; r < rows; r++) begin
      code = $fscanf(handle, "%d %d %d %d %d %d %d %d %d %d %d\n", n, x8, y8, size_code, mvx, mvy, satd, sse_y,
                     sse_cb, sse_cr, first);
      if (code != 11) $fatal(1, "TEST FAILED: unreadable prediction %0d in md_motion.txt", r);
      row_of[key(n, 3'(x8), 3'(y8), 2'(size_code), 11'(mvx), 9'(mvy))] = r;
      row_size[r] = 8 << size_code;
      row_satd[r] = satd;
      row_sse[r][0] = sse_y;
      row_sse[r][1] = sse_cb;
      row_sse[r][2] = sse_cr;
      row_first[r] = first;
    end
    $fclose(handle);
    $readmemh("md_fmv.hex", fmv_words, 0, ctus * 85 - 1);
    $readmemh("md_pred.hex", sample_blocks, 0, blocks - 1);
    enabled = 1;
    $display("tb_md_pred: %0d predictions, %0d sample blocks, refresh column %0d width %0d, service cost x%0d",
             rows, blocks, refresh_first, refresh_count, pred_slow);
  endtask

  function automatic longint key(input int n, input logic [2:0] x8, input logic [2:0] y8, input logic [1:0] size_code,
                                 input logic [10:0] mvx, input logic [8:0] mvy);
    return {28'(n), x8, y8, size_code, mvx, mvy};
  endfunction

  // Rank of a PU index in post-order, the order in which jv_fme finishes them
  function automatic int post_rank(input int pu);
    int m;
    if (pu == 0) return 84;
    if (pu < 5) return (pu - 1) * 21 + 20;
    if (pu < 21) begin
      m = pu - 5;
      return (m >> 2) * 21 + (m & 3) * 5 + 4;
    end
    m = pu - 21;
    return (m >> 4) * 21 + ((m >> 2) & 3) * 5 + (m & 3);
  endfunction

  // Occupancy of the service by one request in a stream, and the latency that follows it, from the service
  // figures of jv_pred (stream figure rounded up, and the single-request latency less the occupancy)
  function automatic int cost(input int size, input bit score);
    int figure;
    case (size)
      8: figure = score ? 4 : 7;
      16: figure = score ? 6 : 7;
      32: figure = 12;
      default: figure = 48;
    endcase
    return pred_slow * figure;
  endfunction

  function automatic int latency(input int size, input bit score);
    int figure;
    case (size)
      8: figure = score ? 29 : 18;
      16: figure = score ? 29 : 20;
      32: figure = score ? 38 : 30;
      default: figure = score ? 41 : 33;
    endcase
    return pred_slow * figure;
  endfunction

  // jv_fme results, one more PU in post-order every fmv_interval cycles. A PU without a vector, which includes
  // every PU outside the picture, is passed in one cycle, as jv_fme passes a unit without vectors.
  int     fmv_ticks;
  int     fmv_done;
  int     rank_pu[85];
  logic   fmv_pipe_valid;
  logic [`JV_PU_W-1:0] fmv_pipe_pu;

  initial begin
    for (int pu = 0; pu < 85; pu++) rank_pu[post_rank(pu)] = pu;
  end

  function automatic bit fmv_vector(input int n, input int rank);
    if (n < 0 || rank > 84) return 1'b0;
    return fmv_words[n*85+rank_pu[rank]][`JV_FMV_VALID];
  endfunction

  assign fmv_count = (!enabled || ctu_kind[ctu < 0 ? 0 : ctu] == 2) ? 7'd85 : 7'(fmv_done);

  always @(posedge clk) begin
    if (!rst_n || abort || ctu_start) begin
      fmv_ticks <= 0;
      fmv_done <= 0;
    end else if (fmv_done < 85) begin
      if (fmv_ticks == fmv_interval - 1 || !fmv_vector(ctu, fmv_done)) begin
        fmv_ticks <= 0;
        fmv_done <= fmv_done + 1;
      end else begin
        fmv_ticks <= fmv_ticks + 1;
      end
    end
    fmv_pipe_valid <= fmv_rd_en && rst_n && !abort;
    fmv_pipe_pu <= fmv_rd_pu;
    if (fmv_rd_en && rst_n && !abort) begin
      fmv_reads++;
      if (!enabled) error("motion result read in a run without motion");
      else if (fmv_rd_pu > 84) error($sformatf("motion result read of PU %0d", fmv_rd_pu));
      else if (post_rank(int'(fmv_rd_pu)) >= int'(fmv_count))
        error($sformatf("CTU %0d: motion result of PU %0d read while fmv_count is %0d", ctu, fmv_rd_pu, fmv_count));
    end
    if (fmv_pipe_valid && rst_n && enabled && ctu >= 0) fmv_rd_data <= fmv_words[ctu*85+int'(fmv_pipe_pu)];
    else fmv_rd_data <= {$urandom, $urandom[16:0]};
  end

  // Requests in order, each finished after its service time
  typedef struct {
    int     row;
    bit     score;
    longint due;
    longint taken;
  } request_t;

  request_t score_queue[$];
  request_t sample_queue[$];
  longint   cycle = 0;
  longint   busy_until;
  int       slot_row[2];
  bit       slot_full[2];
  int       complete[$];
  bit       next_slot;
  logic     rd_pipe_valid[1];
  int       rd_pipe_index[1];

  always @(posedge clk) begin
    request_t request;
    int size;
    int row;
    int per_side;
    int chroma_side;
    int index;
    cycle <= cycle + 1;
    if (!rst_n || abort) begin
      score_queue.delete();
      sample_queue.delete();
      complete.delete();
      slot_full[0] = 0;
      slot_full[1] = 0;
      next_slot = 0;
      busy_until = 0;
      pred_req_ready <= 1'b0;
      pred_score_valid <= 1'b0;
      pred_valid <= 1'b0;
      rd_pipe_valid[0] = 0;
    end else begin

      // Take a request
      if (pred_req_valid && pred_req_ready) begin
        size = 8 << pred_req_size;
        request.score = pred_req_score;
        request.taken = cycle;
        if (!enabled || !row_of.exists(key(ctu, pred_req_x, pred_req_y, pred_req_size, pred_req_mvx, pred_req_mvy)))
        begin
          unknown_requests++;
          error($sformatf("CTU %0d: request for the %0dx%0d CU at (%0d, %0d) with vector (%0d, %0d), which the model never predicts",
                          ctu, size, size, 8 * pred_req_x, 8 * pred_req_y, $signed(pred_req_mvx),
                          $signed(pred_req_mvy)));
          request.row = -1;
        end else begin
          request.row = row_of[key(ctu, pred_req_x, pred_req_y, pred_req_size, pred_req_mvx, pred_req_mvy)];
        end
        if (busy_until < cycle) busy_until = cycle;
        busy_until += cost(size, pred_req_score);
        request.due = busy_until + latency(size, pred_req_score);
        if (pred_req_score) begin
          score_queue.push_back(request);
          score_requests++;
        end else begin
          sample_queue.push_back(request);
          sample_requests++;
        end
      end
      pred_req_ready <= enabled && (score_queue.size() < SCORE_DEPTH) && (sample_queue.size() < SAMPLE_DEPTH)
                        && (ready_stall == 0 || $urandom_range(99) >= ready_stall);

      // Scores in request order
      if (pred_score_valid && pred_score_ready) void'(score_queue.pop_front());
      if (score_queue.size() > 0 && score_queue[0].due <= cycle + 1
          && !(pred_score_valid && !pred_score_ready)) begin
        row = score_queue[0].row;
        pred_score_valid <= 1'b1;
        pred_score_satd <= (row < 0) ? '0 : `JV_SATD_W'(row_satd[row]);
        pred_score_sse_y <= (row < 0) ? '0 : 34'(row_sse[row][0]);
        pred_score_sse_cb <= (row < 0) ? '0 : 34'(row_sse[row][1]);
        pred_score_sse_cr <= (row < 0) ? '0 : 34'(row_sse[row][2]);
        if (int'(cycle + 1 - score_queue[0].taken) > worst_latency) worst_latency = int'(cycle + 1 - score_queue[0].taken);
      end else if (!(pred_score_valid && !pred_score_ready)) begin
        pred_score_valid <= 1'b0;
      end

      // Sample results fill the two slots in request order
      if (pred_release) begin
        if (complete.size() == 0) error("pred_release with no complete slot");
        else begin
          slot_full[complete[0]] = 0;
          void'(complete.pop_front());
        end
      end
      if (sample_queue.size() > 0 && sample_queue[0].due <= cycle && !slot_full[next_slot]) begin
        slot_full[next_slot] = 1;
        slot_row[next_slot] = sample_queue[0].row;
        complete.push_back(int'(next_slot));
        next_slot = !next_slot;
        void'(sample_queue.pop_front());
      end
      pred_valid <= complete.size() > 0;
      pred_slot <= (complete.size() > 0) ? 1'(complete[0]) : 1'b0;

      // Slot reads, data in the second cycle after the read
      if (rd_pipe_valid[0]) begin
        pred_rd_data <= (rd_pipe_index[0] < 0) ? '0 : sample_blocks[rd_pipe_index[0]];
      end else begin
        pred_rd_data <= {20{$urandom}};
      end
      rd_pipe_valid[0] = 0;
      if (pred_rd_en) begin
        index = -1;
        if (!slot_full[pred_rd_slot]) begin
          error($sformatf("read of prediction slot %0d, which holds no complete result", pred_rd_slot));
        end else if (slot_row[pred_rd_slot] >= 0) begin
          row = slot_row[pred_rd_slot];
          per_side = row_size[row] / 8;
          chroma_side = (row_size[row] == 8) ? 1 : row_size[row] / 16;
          if (pred_rd_plane == `JV_PRED_PLANE_LUMA && pred_rd_block_x < per_side && pred_rd_block_y < per_side)
            index = row_first[row] + int'(pred_rd_block_y) * per_side + int'(pred_rd_block_x);
          else if (pred_rd_plane != `JV_PRED_PLANE_LUMA && pred_rd_plane <= `JV_PRED_PLANE_CR
                   && pred_rd_block_x < chroma_side && pred_rd_block_y < chroma_side)
            index = row_first[row] + per_side * per_side + (int'(pred_rd_plane) - 1) * chroma_side * chroma_side
                    + int'(pred_rd_block_y) * chroma_side + int'(pred_rd_block_x);
          else
            error($sformatf("read of plane %0d block (%0d, %0d) outside the %0dx%0d CU", pred_rd_plane,
                            pred_rd_block_x, pred_rd_block_y, row_size[row], row_size[row]));
        end
        rd_pipe_valid[0] = 1;
        rd_pipe_index[0] = index;
      end
    end
  end

  // Check that every CTU starts with empty queues
  always @(posedge clk) begin
    if (rst_n && !abort && ctu_start && (score_queue.size() > 0 || sample_queue.size() > 0 || complete.size() > 0))
      error($sformatf("CTU %0d starts with %0d score, %0d sample requests and %0d slots left", ctu,
                      score_queue.size(), sample_queue.size(), complete.size()));
  end

endmodule
