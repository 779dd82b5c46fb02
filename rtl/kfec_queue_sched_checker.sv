// Ordering, ownership and handshake checks of the queues, bound into kfec_queue_sched.
module kfec_queue_sched_checker
  import kfec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // PORTS
    input logic                                                fetch_valid_i,
    input logic                                                fetch_ready_i,
    input kfec_dispatch_t                                      dispatch_i,
    input logic                                                fetch_result_valid_i,
    input logic              [     TAG_W-1:0]                  fetch_result_tag_i,
    input logic                                                tx_result_valid_i,
    input logic              [     TAG_W-1:0]                  tx_result_tag_i,
    input logic                                                rx_result_valid_i,
    input logic              [     TAG_W-1:0]                  rx_result_tag_i,
    input logic              [  NUM_TAGS-1:0]                  job_kill_i,
    input logic                                                req_valid_i,
    input logic                                                req_ready_i,
    input kfec_dma_req_t                                       req_i,
    input logic                                                beat_valid_i,
    input logic                                                beat_ready_i,
    input kfec_dma_wr_beat_t                                   beat_i,
    input logic                                                done_valid_i,
    input logic              [     TAG_W-1:0]                  done_tag_i,
    input logic              [NUM_QUEUES-1:0][RING_LOG2_W-1:0] cq_log2_i,
    input logic              [NUM_QUEUES-1:0][RING_LOG2_W-1:0] sq_log2_i,
    input logic              [NUM_QUEUES-1:0]                  ring_write_i,
    input logic              [NUM_QUEUES-1:0]                  irq_entry_i,
    input logic              [NUM_QUEUES-1:0]                  irq_entry_full_i,

    // INTERNALS
    input kfec_queue_state_e [NUM_QUEUES-1:0]                  state_i,
    input logic              [NUM_QUEUES-1:0][ SQ_INDEX_W-1:0] sq_next_i,
    input logic              [NUM_QUEUES-1:0][ SQ_INDEX_W-1:0] sq_tail_i,
    input logic              [NUM_QUEUES-1:0][ SQ_INDEX_W-1:0] cq_tail_i,
    input logic              [NUM_QUEUES-1:0][ SQ_INDEX_W-1:0] cq_head_i,
    input logic              [NUM_QUEUES-1:0][IN_FLIGHT_W-1:0] in_flight_i,
    input logic              [  NUM_TAGS-1:0]                  tag_used_i,
    input logic              [  NUM_TAGS-1:0][    QUEUE_W-1:0] tag_queue_i,
    input logic              [  NUM_TAGS-1:0]                  tag_fetched_i,
    input logic                                                dispatch_load_i,
    input logic              [   QUEUE_W-1:0]                  dispatch_queue_i,
    input logic              [     TAG_W-1:0]                  alloc_tag_i,
    input logic              [     TAG_W-1:0]                  head_tag_i,
    input logic                                                writer_idle_i,
    input logic                                                writer_wait_i,
    input logic                                                writer_start_i,
    input logic                                                writer_retire_i,
    input logic                                                tag_free_i
);

  // CHECK ENABLE
  bit   checks_on;
  logic started_q;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  (started_q)
  );

  // SHADOW ORDER OF DISPATCH
  logic [NUM_TAGS-1:0][TAG_W-1:0] order_q;
  logic [TAG_W:0] order_push_q;
  logic [TAG_W:0] order_fetch_q;
  logic [TAG_W:0] order_free_q;
  logic [NUM_TAGS-1:0] tag_out_q;
  int shadow_in_flight_q[NUM_QUEUES];
  logic dispatch_accept;

  assign dispatch_accept = fetch_valid_i && fetch_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q <= '0;
      order_push_q <= '0;
      order_fetch_q <= '0;
      order_free_q <= '0;
      tag_out_q <= '0;
    end else begin
      if (dispatch_accept) begin
        order_q[order_push_q[TAG_W-1:0]] <= dispatch_i.tag;
        order_push_q <= order_push_q + 1'b1;
        tag_out_q[dispatch_i.tag] <= 1'b1;
      end
      if (fetch_result_valid_i) order_fetch_q <= order_fetch_q + 1'b1;
      if (tag_free_i) begin
        order_free_q <= order_free_q + 1'b1;
        tag_out_q[head_tag_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NUM_QUEUES; q++) shadow_in_flight_q[q] <= 0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        shadow_in_flight_q[q] <= shadow_in_flight_q[q]
            + ((dispatch_load_i && dispatch_queue_i == QUEUE_W'(q)) ? 1 : 0)
            - ((tag_free_i && tag_queue_i[head_tag_i] == QUEUE_W'(q)) ? 1 : 0);
      end
    end
  end

  // DISPATCH HANDSHAKE
  a_dispatch_held :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    fetch_valid_i && !fetch_ready_i |=> fetch_valid_i && $stable(
      dispatch_i
  ))
  else $error("dispatch dropped or changed before it was taken");

  a_tag_once :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    dispatch_accept |-> !tag_out_q[dispatch_i.tag])
  else $error("tag %0d dispatched while still in use", dispatch_i.tag);

  a_tag_alloc_free :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    dispatch_load_i |-> !tag_used_i[alloc_tag_i])
  else $error("tag %0d allocated while in use", alloc_tag_i);

  a_dispatch_enabled :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    dispatch_load_i |-> state_i[dispatch_queue_i] == QUEUE_ENABLED
        && sq_next_i[dispatch_queue_i] != sq_tail_i[dispatch_queue_i])
  else $error("dispatch from a queue that is not enabled or is empty");

  a_in_flight_limit :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q) $countones(
      tag_used_i
  ) <= NUM_TAGS && $countones(
      tag_out_q
  ) <= $countones(
      tag_used_i
  ))
  else $error("more jobs in flight than tags");

  // RESULTS IN DISPATCH ORDER
  a_fetch_order :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    fetch_result_valid_i |-> order_fetch_q != order_push_q
        && fetch_result_tag_i == order_q[order_fetch_q[TAG_W-1:0]])
  else $error("fetch result of tag %0d out of dispatch order", fetch_result_tag_i);

  a_tx_result_in_use :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    tx_result_valid_i |-> tag_out_q[tx_result_tag_i])
  else $error("transmit result for tag %0d not in use", tx_result_tag_i);

  a_rx_result_in_use :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    rx_result_valid_i |-> tag_out_q[rx_result_tag_i])
  else $error("receive result for tag %0d not in use", rx_result_tag_i);

  a_results_apart :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    tx_result_valid_i && rx_result_valid_i |-> tx_result_tag_i != rx_result_tag_i)
  else $error("both paths report tag %0d in one cycle", tx_result_tag_i);

  // COMPLETIONS IN DISPATCH ORDER
  a_completion_order :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    writer_start_i || writer_retire_i |-> order_free_q != order_fetch_q
        && head_tag_i == order_q[order_free_q[TAG_W-1:0]])
  else $error("tag %0d completes out of dispatch order", head_tag_i);

  a_entry_tag :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    req_valid_i |-> req_i.tag == head_tag_i)
  else $error("completion entry written for tag %0d, not the oldest job", req_i.tag);

  a_done_expected :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    done_valid_i |-> writer_wait_i && done_tag_i == head_tag_i)
  else $error("completion-write response for tag %0d not awaited", done_tag_i);

  // COMPLETION HANDSHAKES
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    req_valid_i && !req_ready_i |=> req_valid_i && $stable(
      req_i
  ))
  else $error("completion-write request dropped or changed before it was taken");

  a_beat_held :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    beat_valid_i && !beat_ready_i |=> beat_valid_i && $stable(
      beat_i
  ))
  else $error("completion-entry beat dropped or changed before it was taken");

  a_req_length :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    req_valid_i |-> req_i.len == DMA_LEN_W'(CQE_BYTES) && req_i.addr[3:0] == '0)
  else $error("completion-write request is not one aligned 16-byte entry");

  // CQ NEVER OVERFILLED
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    int cq_size;
    int cq_used;

    assign cq_size = 1 << cq_log2_i[q];
    assign cq_used = (int'(cq_tail_i[q]) - int'(cq_head_i[q]) + cq_size) % cq_size;

    a_in_flight_count :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      int'(in_flight_i[q]) == shadow_in_flight_q[q])
    else
      $error(
          "queue %0d in-flight count %0d, expected %0d", q, in_flight_i[q], shadow_in_flight_q[q]
      );

    // Full is size - 1 entries after this one, counted against the head from before a
    // CQ_HEAD write at the same edge.
    a_entry_full :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      irq_entry_i[q] |-> irq_entry_full_i[q] == (cq_used + 1 == cq_size - 1))
    else
      $error(
          "queue %0d full-CQ event %0d with %0d entries before it", q, irq_entry_full_i[q], cq_used
      );

    a_credit :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      dispatch_load_i && dispatch_queue_i == QUEUE_W'(q)
        |-> cq_used + shadow_in_flight_q[q] < cq_size - 1)
    else $error("queue %0d dispatched with no free CQ slot", q);

    if (q < NUM_QUEUES - 1) begin : g_priority
      a_priority :
      assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
        dispatch_load_i && dispatch_queue_i > QUEUE_W'(q)
          |-> !(state_i[q] == QUEUE_ENABLED && sq_next_i[q] != sq_tail_i[q]
                && cq_used + shadow_in_flight_q[q] < cq_size - 1))
      else $error("queue %0d passed over by a lower-priority queue", q);
    end

    // QUEUE STATES
    a_state_idle :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      state_i[q] == QUEUE_IDLE |=> state_i[q] inside {QUEUE_IDLE, QUEUE_ENABLED})
    else $error("queue %0d left IDLE illegally", q);

    a_state_enabled :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      state_i[q] == QUEUE_ENABLED
        |=> state_i[q] inside {QUEUE_ENABLED, QUEUE_DRAINING, QUEUE_ERROR})
    else $error("queue %0d left ENABLED illegally", q);

    a_state_draining :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      state_i[q] == QUEUE_DRAINING |=> state_i[q] inside {QUEUE_DRAINING, QUEUE_IDLE})
    else $error("queue %0d left DRAINING illegally", q);

    a_state_error :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      state_i[q] == QUEUE_ERROR |=> state_i[q] inside {QUEUE_ERROR, QUEUE_DRAINING})
    else $error("queue %0d left ERROR illegally", q);

    a_idle_empty :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      state_i[q] == QUEUE_IDLE |-> shadow_in_flight_q[q] == 0)
    else $error("queue %0d IDLE with jobs in flight", q);

    a_ring_write_idle :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      ring_write_i[q] |-> state_i[q] == QUEUE_IDLE)
    else $error("queue %0d ring registers written outside IDLE", q);
  end

  // PER-QUEUE ORDER
  // A job ends when its entry request is taken or it is retired. Each queue dispatches in SQ
  // order, its jobs end once each in the same order, the entry names the job's SQ index,
  // and a tag goes to a new job only after the old one's entry response or retirement.
  logic [  NUM_TAGS-1:0][SQ_INDEX_W-1:0] job_index_q;
  logic [  NUM_TAGS-1:0][   QUEUE_W-1:0] job_queue_q;
  logic [  NUM_TAGS-1:0]                 job_ended_q;
  logic [  NUM_TAGS-1:0]                 job_held_q;
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0] next_dispatch_q;
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0] next_end_q;
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0] sq_mask;
  logic                                  job_end;

  assign job_end = (req_valid_i && req_ready_i) || writer_retire_i;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_sq_mask
    assign sq_mask[q] = SQ_INDEX_W'((9'(1) << sq_log2_i[q]) - 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_index_q <= '0;
      job_queue_q <= '0;
      job_ended_q <= '0;
      job_held_q <= '0;
      next_dispatch_q <= '0;
      next_end_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (ring_write_i[q]) begin
          next_dispatch_q[q] <= '0;
          next_end_q[q] <= '0;
        end else begin
          if (dispatch_accept && dispatch_i.queue_id == QUEUE_W'(q)) begin
            next_dispatch_q[q] <= (next_dispatch_q[q] + 1'b1) & sq_mask[q];
          end
          if (job_end && job_queue_q[head_tag_i] == QUEUE_W'(q)) begin
            next_end_q[q] <= (next_end_q[q] + 1'b1) & sq_mask[q];
          end
        end
      end
      if (job_end) job_ended_q[head_tag_i] <= 1'b1;
      if (done_valid_i) job_held_q[done_tag_i] <= 1'b0;
      if (writer_retire_i) job_held_q[head_tag_i] <= 1'b0;
      if (dispatch_accept) begin
        job_index_q[dispatch_i.tag] <= dispatch_i.sq_index;
        job_queue_q[dispatch_i.tag] <= dispatch_i.queue_id;
        job_ended_q[dispatch_i.tag] <= 1'b0;
        job_held_q[dispatch_i.tag]  <= 1'b1;
      end
    end
  end

  a_tag_after_response :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    !(dispatch_accept && job_held_q[dispatch_i.tag]))
  else $error("tag %0d dispatched before its last job's entry response", dispatch_i.tag);

  a_dispatch_sq_order :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    !(dispatch_accept && dispatch_i.sq_index != next_dispatch_q[dispatch_i.queue_id]))
  else
    $error(
        "queue %0d dispatched SQ entry %0d out of order", dispatch_i.queue_id, dispatch_i.sq_index
    );

  a_end_held :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    !(job_end && (!job_held_q[head_tag_i] || job_ended_q[head_tag_i])))
  else $error("tag %0d ended twice or without a job", head_tag_i);

  a_end_sq_order :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    !(job_end && job_index_q[head_tag_i] != next_end_q[job_queue_q[head_tag_i]]))
  else
    $error(
        "queue %0d ended SQ entry %0d out of order",
        job_queue_q[head_tag_i],
        job_index_q[head_tag_i]
    );

  a_entry_index :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    !(beat_valid_i && beat_ready_i && !beat_i.last
      && beat_i.data[47:32] != 16'(job_index_q[req_i.tag])))
  else $error("completion entry of tag %0d carries the wrong SQ index", req_i.tag);

  // KILL VECTOR
  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_tag
    a_kill_in_use :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      job_kill_i[t] |-> tag_used_i[t])
    else $error("kill of tag %0d, which is not in use", t);

    a_kill_fetched :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      job_kill_i[t] |-> tag_fetched_i[t])
    else $error("kill of tag %0d before its descriptor was read", t);

    a_kill_held :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      job_kill_i[t] && !((tag_free_i || writer_start_i) && head_tag_i == TAG_W'(t))
        |=> job_kill_i[t])
    else $error("kill of tag %0d dropped before its completion entry was issued", t);

    a_kill_entry :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
      !writer_idle_i && head_tag_i == TAG_W'(t) |-> !job_kill_i[t])
    else $error("kill of tag %0d held while its completion entry is written", t);
  end

  // WRITER
  a_writer_exclusive :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !started_q)
    writer_start_i || writer_retire_i |-> writer_idle_i && !(writer_start_i && writer_retire_i))
  else $error("completion writer started twice");

endmodule

bind kfec_queue_sched kfec_queue_sched_checker u_queue_sched_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .fetch_valid_i       (sched_fetch_valid_o),
    .fetch_ready_i       (fetch_sched_ready_i),
    .dispatch_i          (sched_fetch_dispatch_o),
    .fetch_result_valid_i(fetch_sched_result_valid_i),
    .fetch_result_tag_i  (fetch_sched_result_i.tag),
    .tx_result_valid_i   (tx_sched_result_valid_i),
    .tx_result_tag_i     (tx_sched_result_i.tag),
    .rx_result_valid_i   (rx_sched_result_valid_i),
    .rx_result_tag_i     (rx_sched_result_i.tag),
    .job_kill_i          (job_kill_o),
    .req_valid_i         (sched_dma_wr_req_valid_o),
    .req_ready_i         (dma_sched_wr_req_ready_i),
    .req_i               (sched_dma_wr_req_o),
    .beat_valid_i        (sched_dma_wr_beat_valid_o),
    .beat_ready_i        (dma_sched_wr_beat_ready_i),
    .beat_i              (sched_dma_wr_beat_o),
    .done_valid_i        (dma_sched_wr_done_valid_i),
    .done_tag_i          (dma_sched_wr_done_i.tag),
    .cq_log2_i           (csr_sched_cq_log2_i),
    .sq_log2_i           (csr_sched_sq_log2_i),
    .ring_write_i        (csr_sched_ring_write_i),
    .irq_entry_i         (sched_irq_entry_o),
    .irq_entry_full_i    (sched_irq_entry_full_o),
    .state_i             (state_q),
    .sq_next_i           (sq_next_q),
    .sq_tail_i           (sq_tail_q),
    .cq_tail_i           (cq_tail_q),
    .cq_head_i           (cq_head_q),
    .in_flight_i         (in_flight),
    .tag_used_i          (tag_used_q),
    .tag_queue_i         (tag_queue_q),
    .tag_fetched_i       (tag_fetched_q),
    .dispatch_load_i     (dispatch_load),
    .dispatch_queue_i    (dispatch_queue),
    .alloc_tag_i         (alloc_tag_q),
    .head_tag_i          (head_tag_q),
    .writer_idle_i       (writer_state_q == WRITER_IDLE),
    .writer_wait_i       (writer_state_q == WRITER_WAIT),
    .writer_start_i      (writer_start),
    .writer_retire_i     (writer_retire),
    .tag_free_i          (tag_free)
);
