// Transform engine checker
module jv_xfm_chk #(
    parameter USER_W = 8,
    parameter DIRECT_8X8 = 0
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s_valid,
    input logic              s_ready,
    input logic [       1:0] s_size,
    input logic              s_inverse,
    input logic              s_dst,
    input logic              s_ten_bit,
    input logic              s_last,
    input logic [USER_W-1:0] s_user,
    input logic              m_valid,
    input logic [       1:0] m_size,
    input logic              m_inverse,
    input logic              m_dst,
    input logic              m_ten_bit,
    input logic              m_last,
    input logic [USER_W-1:0] m_user,
    input logic              write_row,
    input logic              column_issue,
    input logic              column_last,
    input logic [       1:0] column_size,
    input logic              push,
    input logic [       5:0] queue_count_reg,
    input logic              core_in_valid,
    input logic              take_direct,
    input logic              take_read,
    input logic              read_valid_reg,
    input logic              accept,
    input logic              direct_start,
    input logic [       6:0] ring_blocks_reg
);

  localparam RING_ROWS = 64;
  localparam QUEUE_DEPTH = 32;

  function automatic logic [4:0] last_beat(logic [1:0] size);
    case (size)
      2'd3: return 5'd31;
      2'd2: return 5'd7;
      2'd1: return 5'd1;
      default: return 5'd0;
    endcase
  endfunction

  // Track input blocks
  logic [4:0] in_beat;
  logic [1:0] in_size;
  logic in_inverse, in_dst, in_ten_bit;
  logic [USER_W-1:0] in_user;
  wire [1:0] block_size = (in_beat == 5'd0) ? s_size : in_size;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_beat <= 5'd0;
    end else if (accept) begin
      in_beat <= (in_beat == last_beat(block_size)) ? 5'd0 : in_beat + 5'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && in_beat == 5'd0) begin
      in_size <= s_size;
      in_inverse <= s_inverse;
      in_dst <= s_dst;
      in_ten_bit <= s_ten_bit;
      in_user <= s_user;
    end
  end

  // Track output blocks
  logic [4:0] out_beat;
  logic [1:0] out_size;
  logic out_inverse, out_dst, out_ten_bit;
  logic [USER_W-1:0] out_user;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_beat <= 5'd0;
    end else if (m_valid) begin
      out_beat <= m_last ? 5'd0 : out_beat + 5'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (m_valid && out_beat == 5'd0) begin
      out_size <= m_size;
      out_inverse <= m_inverse;
      out_dst <= m_dst;
      out_ten_bit <= m_ten_bit;
      out_user <= m_user;
    end
  end

  // Rows in the ring whose block still has reads to come
  logic [7:0] live_rows;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_rows <= 8'd0;
    end else if (write_row) begin
      live_rows <= live_rows + 8'd1;
    end else if (column_issue && column_last) begin
      live_rows <= live_rows - 8'(32'(last_beat(column_size)) + 1);
    end
  end

  // Reset seen in the previous cycle, so the outputs have had an edge to clear
  logic in_reset = 1'b0;

  always_ff @(posedge clk) begin
    in_reset <= !rst_n;
  end

  a_last_matches_size :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> (s_last == (in_beat == last_beat(block_size))));

  // The engine takes a block's attributes from its first beat, and its callers keep them constant. Testbench
  // runs that drive other attributes on later beats turn this check off with +xfm_free_attributes
  bit free_attributes;

  initial free_attributes = $test$plusargs("xfm_free_attributes");

  a_input_block_constant :
  assert property (@(posedge clk) disable iff (!rst_n || free_attributes)
    (accept && in_beat != 5'd0) |-> (s_size == in_size && s_inverse == in_inverse && s_dst == in_dst &&
                                     s_ten_bit == in_ten_bit && s_user == in_user));

  a_dst_only_4 :
  assert property (@(posedge clk) disable iff (!rst_n) (accept && in_beat == 5'd0 && s_dst) |-> (s_size == 2'd0));

  a_output_block_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
    (m_valid && out_beat != 5'd0) |-> (m_size == out_size && m_inverse == out_inverse && m_dst == out_dst &&
                                       m_ten_bit == out_ten_bit && m_user == out_user));

  a_output_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> (m_last == (out_beat == last_beat(m_size))));

  // Forward results feed a quantizer that takes a beat every second cycle. Only the direct path sends
  // inverse results in consecutive cycles
  a_output_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) DIRECT_8X8 == 0 |-> (m_valid |=> !m_valid));

  a_forward_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) (m_valid && !m_inverse) |=> !(m_valid && !m_inverse));

  a_ready_alternates :
  assert property (@(posedge clk) disable iff (!rst_n) DIRECT_8X8 == 0 |-> (s_ready |=> !s_ready));

  // Column beats of direct blocks still to enter the datapath
  logic [3:0] direct_columns;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_columns <= 4'd0;
    end else begin
      direct_columns <= direct_columns + ((direct_start && accept) ? 4'd2 : 4'd0) - (take_direct ? 4'd1 : 4'd0);
    end
  end

  a_direct_columns :
  assert property (@(posedge clk) disable iff (!rst_n) take_direct |-> direct_columns != 4'd0);

  a_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept == (s_valid && s_ready));

  // One source a cycle into the datapath
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({take_direct, read_valid_reg, accept})
    && (core_in_valid == (take_direct || read_valid_reg || accept)));

  a_direct_only_8 :
  assert property (@(posedge clk) disable iff (!rst_n) direct_start && accept |-> (s_size == 2'd1 && !s_dst));

  a_direct_behind_ring :
  assert property (@(posedge clk) disable iff (!rst_n) direct_start && accept |-> ring_blocks_reg == 7'd0);

  a_ring_count :
  assert property (@(posedge clk) disable iff (!rst_n) ring_blocks_reg <= 7'd64);

  a_quiet_in_reset :
  assert property (@(posedge clk) (in_reset && !rst_n) |-> (!s_ready && !m_valid));

  a_memory_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_row && column_issue));

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (queue_count_reg < 6'(QUEUE_DEPTH)));

  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_row |-> (live_rows < 8'(RING_ROWS)));

  c_input_4 :
  cover property (@(posedge clk) disable iff (!rst_n) accept && s_size == 2'd0 && s_dst && s_inverse);
  c_input_32 :
  cover property (@(posedge clk) disable iff (!rst_n) accept && s_size == 2'd3 && s_last);
  c_queue_deep :
  cover property (@(posedge clk) disable iff (!rst_n) push && queue_count_reg >= 6'd24);
  c_direct_8 :
  cover property (@(posedge clk) disable iff (!rst_n) direct_start && accept);
  c_ring_behind_direct :
  cover property (@(posedge clk) disable iff (!rst_n)
    accept && in_beat == 5'd0 && !direct_start && direct_columns != 4'd0);
  c_direct_behind_direct :
  cover property (@(posedge clk) disable iff (!rst_n) accept && direct_start && direct_columns != 4'd0);
  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) write_row && live_rows >= 8'd56);

endmodule

bind jv_xfm jv_xfm_chk #(
    .USER_W    (USER_W),
    .DIRECT_8X8(DIRECT_8X8)
) u_jv_xfm_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_valid        (s_valid),
    .s_ready        (s_ready),
    .s_size         (s_size),
    .s_inverse      (s_inverse),
    .s_dst          (s_dst),
    .s_ten_bit      (s_ten_bit),
    .s_last         (s_last),
    .s_user         (s_user),
    .m_valid        (m_valid),
    .m_size         (m_size),
    .m_inverse      (m_inverse),
    .m_dst          (m_dst),
    .m_ten_bit      (m_ten_bit),
    .m_last         (m_last),
    .m_user         (m_user),
    .write_row      (write_row),
    .column_issue   (column_issue),
    .column_last    (column_last),
    .column_size    (column_size),
    .push           (push),
    .queue_count_reg(queue_count_reg),
    .core_in_valid  (core_in_valid),
    .take_direct    (take_direct),
    .take_read      (take_read),
    .read_valid_reg (read_valid_reg),
    .accept         (accept),
    .direct_start   (direct_start),
    .ring_blocks_reg(ring_blocks_reg)
);
