// Walk position, k0 and channel-position checks of the rate matcher, bound into kfec_rate_match_walk.
// The coded record is passed whole, and its tail bits are not checked here.
// verilator lint_off UNUSEDSIGNAL
module kfec_rate_match_checker
  import kfec_pkg::*;
  import kfec_tx_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  job_drop_i,
    input logic                  walk_setup,
    input logic                  walk_run,
    input kfec_tx_coded_t        coded_q,
    input logic           [ 1:0] region_q,
    input logic           [ 4:0] col_q,
    input logic           [ 7:0] row_q,
    input logic                  toggle_q,
    input logic           [ 7:0] last_row_q,
    input logic                  walking,
    input logic                  emit,
    input logic           [12:0] k_index,
    input logic           [ 1:0] stream,
    input logic           [14:0] chan_position,
    input logic           [14:0] emit_count_q,
    input logic           [14:0] div_quotient,
    input logic           [ 5:0] div_remainder,
    input logic                  s3_valid_q,
    input logic           [14:0] s3_position_q,
    input logic                  walk_done_o
);

  // CHECK ENABLE
  bit checks_on;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  ()
  );


  int rows;
  int kpi;
  int kw;
  int length;
  int position;
  int k0;

  always_comb begin
    length = coded_q.blk.conv ? int'(coded_q.blk.k) : int'(coded_q.blk.k) + 4;
    rows = (length + 31) >> 5;
    kpi = 32 * rows;
    kw = 3 * kpi;
    k0 = coded_q.blk.conv ? 0 : 24 * rows * int'(coded_q.blk.rv);
    if (coded_q.blk.conv) begin
      position = int'(region_q) * kpi + int'(col_q) * rows + int'(row_q);
    end else if (region_q == 2'd0) begin
      position = int'(col_q) * rows + int'(row_q);
    end else begin
      position = kpi + 2 * (int'(col_q) * rows + int'(row_q)) + int'(toggle_q);
    end
  end

  // WALK POSITION
  a_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    walk_run |-> (int'(last_row_q) == rows - 1) && (row_q <= last_row_q)
      && (region_q <= (coded_q.blk.conv ? 2'd2 : 2'd1)))
  else $error("walk row or region out of range");

  a_position_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    walk_run |-> (position >= 0) && (position < kw))
  else $error("walk position %0d outside the buffer of %0d", position, kw);

  // Position and state of the previous cycle.
  int   position_q;
  logic walk_run_q;
  logic walking_q;
  int   position_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= 0;
      walk_run_q <= 1'b0;
      walking_q  <= 1'b0;
    end else begin
      position_q <= position;
      walk_run_q <= walk_run;
      walking_q  <= walking;
    end
  end

  assign position_next = (position_q + 1 == kw) ? 0 : position_q + 1;

  a_k0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    walk_run && !walk_run_q |-> (position == k0) && (k0 < kw))
  else $error("walk starts at %0d, k0 is %0d", position, k0);

  a_position_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    walking_q && walk_run_q && walk_run
      |-> (position == position_next))
  else $error("walk position does not advance by one");

  // SELECTED BITS
  a_emit_real :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    emit |-> (int'(k_index) < length)
      && ((coded_q.blk.conv || (stream == 2'd2)) || (k_index >= 13'(coded_q.blk.filler))))
  else $error("walk selected a dummy or filler position");

  a_channel_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    emit |-> (chan_position < coded_q.blk.e) && (emit_count_q < coded_q.blk.e))
  else $error("channel position %0d outside E = %0d", chan_position, coded_q.blk.e);

  a_divider :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    walk_run |-> (int'(div_quotient) * int'(coded_q.blk.cols)
      + int'(div_remainder) == int'(coded_q.blk.e)) && (div_remainder < coded_q.blk.cols))
  else $error("channel interleaver rows wrong");

  // Every channel position of a block is written exactly once.
  bit written[E_MAX];
  int unsigned written_count;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_count <= 0;
    end else if (walk_setup || job_drop_i) begin
      for (int i = 0; i < E_MAX; i++) written[i] <= 1'b0;
      written_count <= 0;
    end else begin
      if (s3_valid_q) begin
        if (written[s3_position_q]) $error("channel position %0d written twice", s3_position_q);
        written[s3_position_q] <= 1'b1;
        written_count <= written_count + 1;
      end
      if (walk_done_o && (written_count != int'(coded_q.blk.e))) begin
        $error("walk wrote %0d of %0d positions", written_count, coded_q.blk.e);
      end
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL

bind kfec_rate_match_walk kfec_rate_match_checker u_rate_match_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .job_drop_i   (job_drop_i),
    .walk_setup   (walk_state_q == WALK_SETUP),
    .walk_run     (walk_state_q == WALK_RUN),
    .coded_q      (coded_q),
    .region_q     (region_q),
    .col_q        (col_q),
    .row_q        (row_q),
    .toggle_q     (toggle_q),
    .last_row_q   (last_row_q),
    .walking      (walking),
    .emit         (emit),
    .k_index      (k_index),
    .stream       (stream),
    .chan_position(chan_position),
    .emit_count_q (emit_count_q),
    .div_quotient (div_dividend_q),
    .div_remainder(div_remainder_q),
    .s3_valid_q   (s3_valid_q),
    .s3_position_q(s3_position_q),
    .walk_done_o  (walk_done_o)
);
