// Credit and beat FIFO checks of the transport-block gather, bound into kfec_tx_seg_gather.
module kfec_tx_seg_gather_checker #(
    parameter int unsigned FIFO_DEPTH = 16
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [31:0] fifo_used,
    input logic [31:0] rd_beats_owed,
    input logic [ 4:0] fifo_wr_ptr,
    input logic [ 4:0] fifo_rd_ptr,
    input logic        fifo_push,
    input logic        head_pop,
    input logic        head_valid_q,
    input logic        job_start,
    input logic        job_drop,
    input logic [31:0] bytes_left
);

  // CHECK ENABLE
  bit checks_on;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  ()
  );

  a_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fifo_used + rd_beats_owed <= FIFO_DEPTH)
  else $error("more read beats owed than the beat FIFO can hold");

  a_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fifo_push |-> 32'(5'(fifo_wr_ptr - fifo_rd_ptr)) < FIFO_DEPTH)
  else $error("read beat pushed into a full FIFO");

  a_drop_ends_gather :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    job_drop && !job_start |=> (bytes_left == 0))
  else $error("dropped job still has bytes to gather");

  a_head_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) head_pop |-> head_valid_q)
  else $error("beat FIFO popped while empty");

endmodule

bind kfec_tx_seg_gather kfec_tx_seg_gather_checker #(
    .FIFO_DEPTH(FIFO_DEPTH)
) u_tx_seg_gather_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .fifo_used    (32'(fifo_used_q)),
    .rd_beats_owed(32'(rd_beats_owed_q)),
    .fifo_wr_ptr  (fifo_wr_ptr_q),
    .fifo_rd_ptr  (fifo_rd_ptr_q),
    .fifo_push    (fifo_push),
    .head_pop     (seg_gather_pop_i),
    .head_valid_q (head_valid_q),
    .job_start    (job_start_i),
    .job_drop     (job_drop_i),
    .bytes_left   (32'(gather_bytes_left_q))
);
