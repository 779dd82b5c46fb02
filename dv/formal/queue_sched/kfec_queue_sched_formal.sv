// Formal harness of the queue scheduler with small rings and a free, legal environment.
module kfec_queue_sched_formal
  import kfec_pkg::*;
  import kfec_formal_pkg::*;
(
    (* gclk *) input logic global_clock_i,
    input logic reset_free_i,
    input kfec_sched_env_t env_free_i
);

  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH);
  localparam int unsigned LOG2_MIN = 1;
  localparam int unsigned LOG2_MAX = 2;  // rings of two or four entries

  // CLOCK, RESET AND INPUTS
  // The unit gates its own clock, so the model steps twice per cycle. Inputs and reset
  // change only at the falling edge, and every check is made in the low phase.
  logic            clk_i = 1'b0;
  logic            rst_ni = 1'b0;
  logic            started_q = 1'b0;
  logic            low_phase;
  kfec_sched_env_t env;

  always_ff @(posedge global_clock_i) clk_i <= !clk_i;

  always_ff @(negedge clk_i) begin
    started_q <= 1'b1;
    rst_ni <= started_q && reset_free_i;
    env <= env_free_i;
  end

  assign low_phase = !clk_i;

  // RING SIZES
  // Free constants: the flops keep whatever value they start with.
  logic [NUM_QUEUES-1:0][RING_LOG2_W-1:0] sq_log2_q;
  logic [NUM_QUEUES-1:0][RING_LOG2_W-1:0] cq_log2_q;

  always_ff @(posedge global_clock_i) begin
    sq_log2_q <= sq_log2_q;
    cq_log2_q <= cq_log2_q;
  end

  // UNIT
  kfec_queue_state_e [NUM_QUEUES-1:0]                  state;
  logic              [NUM_QUEUES-1:0][ SQ_INDEX_W-1:0] sq_head;
  logic              [NUM_QUEUES-1:0][ SQ_INDEX_W-1:0] sq_tail;
  logic              [NUM_QUEUES-1:0][ SQ_INDEX_W-1:0] cq_head;
  logic              [NUM_QUEUES-1:0][ SQ_INDEX_W-1:0] cq_tail;
  logic              [NUM_QUEUES-1:0][IN_FLIGHT_W-1:0] in_flight;
  logic              [NUM_QUEUES-1:0][  DROPPED_W-1:0] dropped;
  logic              [NUM_QUEUES-1:0]                  phase;
  logic              [NUM_QUEUES-1:0][     ADDR_W-1:0] err_addr;
  logic              [NUM_QUEUES-1:0][ ERR_KIND_W-1:0] err_kind;
  logic              [NUM_QUEUES-1:0][ SQ_INDEX_W-1:0] err_index;
  logic              [NUM_QUEUES-1:0]                  err_valid;
  logic                                                dispatch_valid;
  kfec_dispatch_t                                      dispatch;
  logic              [  NUM_TAGS-1:0]                  job_kill;
  logic                                                req_valid;
  kfec_dma_req_t                                       req;
  logic                                                beat_valid;
  kfec_dma_wr_beat_t                                   beat;
  logic              [NUM_QUEUES-1:0]                  irq_entry;
  logic              [NUM_QUEUES-1:0]                  irq_entry_error;
  logic              [NUM_QUEUES-1:0]                  irq_entry_full;
  logic              [NUM_QUEUES-1:0]                  irq_queue_error;
  logic                                                jobs_in_flight;
  logic                                                work_pending;

  kfec_queue_sched u_sched (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .csr_sched_sq_base_i       ('0),
      .csr_sched_cq_base_i       ('0),
      .csr_sched_sq_log2_i       (sq_log2_q),
      .csr_sched_cq_log2_i       (cq_log2_q),
      .csr_sched_ring_write_i    (env.ring_write),
      .csr_sched_sq_tail_write_i (env.sq_tail_write),
      .csr_sched_cq_head_write_i (env.cq_head_write),
      .csr_sched_index_i         (env.index),
      .csr_sched_ctrl_write_i    (env.ctrl_write),
      .csr_sched_ctrl_enable_i   (env.ctrl_enable),
      .csr_sched_ctrl_abort_i    (env.ctrl_abort),
      .sched_csr_state_o         (state),
      .sched_csr_sq_head_o       (sq_head),
      .sched_csr_sq_tail_o       (sq_tail),
      .sched_csr_cq_head_o       (cq_head),
      .sched_csr_cq_tail_o       (cq_tail),
      .sched_csr_in_flight_o     (in_flight),
      .sched_csr_dropped_o       (dropped),
      .sched_csr_phase_o         (phase),
      .sched_csr_err_addr_o      (err_addr),
      .sched_csr_err_kind_o      (err_kind),
      .sched_csr_err_index_o     (err_index),
      .sched_csr_err_valid_o     (err_valid),
      .sched_fetch_valid_o       (dispatch_valid),
      .fetch_sched_ready_i       (env.fetch_ready),
      .sched_fetch_dispatch_o    (dispatch),
      .fetch_sched_result_valid_i(env.fetch_result_valid),
      .fetch_sched_result_i      (env.fetch_result),
      .tx_sched_result_valid_i   (env.tx_result_valid),
      .tx_sched_result_i         (env.tx_result),
      .rx_sched_result_valid_i   (env.rx_result_valid),
      .rx_sched_result_i         (env.rx_result),
      .dma_sched_rd_error_valid_i(env.rd_error_valid),
      .dma_sched_rd_error_i      (env.rd_error),
      .dma_sched_wr_error_valid_i(env.wr_error_valid),
      .dma_sched_wr_error_i      (env.wr_error),
      .dma_rd_tag_busy_i         (env.rd_tag_busy),
      .dma_wr_tag_busy_i         (env.wr_tag_busy),
      .job_kill_o                (job_kill),
      .sched_dma_wr_req_valid_o  (req_valid),
      .dma_sched_wr_req_ready_i  (env.req_ready),
      .sched_dma_wr_req_o        (req),
      .sched_dma_wr_beat_valid_o (beat_valid),
      .dma_sched_wr_beat_ready_i (env.beat_ready),
      .sched_dma_wr_beat_o       (beat),
      .dma_sched_wr_done_valid_i (env.done_valid),
      .dma_sched_wr_done_i       (env.done),
      .sched_irq_entry_o         (irq_entry),
      .sched_irq_entry_error_o   (irq_entry_error),
      .sched_irq_entry_full_o    (irq_entry_full),
      .sched_irq_queue_error_o   (irq_queue_error),
      .sched_jobs_in_flight_o    (jobs_in_flight),
      .sched_work_pending_o      (work_pending)
  );

  // EVENTS
  // A job retired without an entry, behind a failed completion write, has no port event.
  logic             dispatch_fire;
  logic             req_fire;
  logic             beat_fire;
  logic             retire;
  logic [TAG_W-1:0] retire_tag;
  logic             complete;
  logic [TAG_W-1:0] complete_tag;

  assign dispatch_fire = dispatch_valid && env.fetch_ready;
  assign req_fire      = req_valid && env.req_ready;
  assign beat_fire     = beat_valid && env.beat_ready;
  assign retire        = u_sched.writer_retire;
  assign retire_tag    = u_sched.head_tag_q;
  assign complete      = req_fire || retire;
  assign complete_tag  = req_fire ? req.tag : retire_tag;

  // GHOST JOBS
  // Per tag: whether a job holds it, its queue and SQ index, and whether its end was issued.
  logic [NUM_TAGS-1:0]                                  held_q;
  logic [NUM_TAGS-1:0]                                  ended_q;
  logic [NUM_TAGS-1:0][QUEUE_W-1:0]                     queue_q;
  logic [NUM_TAGS-1:0][SQ_INDEX_W-1:0]                  index_q;
  logic [NUM_TAGS-1:0]                                  owes_result_q;
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0]                next_dispatch_q;
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0]                next_complete_q;
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0]                sq_mask;
  logic [ORDER_DEPTH-1:0][TAG_W-1:0]                    order_q;  // dispatched tags
  logic [ORDER_W:0]                                     order_push_q;
  logic [ORDER_W:0]                                     order_fetch_q;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_mask
    assign sq_mask[q] = SQ_INDEX_W'((9'(1) << sq_log2_q[q]) - 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q          <= '0;
      ended_q         <= '0;
      queue_q         <= '0;
      index_q         <= '0;
      owes_result_q   <= '0;
      next_dispatch_q <= '0;
      next_complete_q <= '0;
      order_q         <= '0;
      order_push_q    <= '0;
      order_fetch_q   <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (env.ring_write[q]) begin
          next_dispatch_q[q] <= '0;
          next_complete_q[q] <= '0;
        end else begin
          if (dispatch_fire && dispatch.queue_id == QUEUE_W'(q)) begin
            next_dispatch_q[q] <= (next_dispatch_q[q] + 1'b1) & sq_mask[q];
          end
          if (complete && queue_q[complete_tag] == QUEUE_W'(q)) begin
            next_complete_q[q] <= (next_complete_q[q] + 1'b1) & sq_mask[q];
          end
        end
      end
      if (complete) ended_q[complete_tag] <= 1'b1;
      if (env.done_valid) held_q[env.done.tag] <= 1'b0;
      if (retire) held_q[retire_tag] <= 1'b0;
      if (env.fetch_result_valid) begin
        owes_result_q[env.fetch_result.tag] <= env.fetch_result.status == STATUS_OK;
        order_fetch_q <= order_fetch_q + 1'b1;
      end
      if (env.tx_result_valid) owes_result_q[env.tx_result.tag] <= 1'b0;
      if (env.rx_result_valid) owes_result_q[env.rx_result.tag] <= 1'b0;
      if (dispatch_fire) begin
        held_q[dispatch.tag]       <= 1'b1;
        ended_q[dispatch.tag]      <= 1'b0;
        queue_q[dispatch.tag]      <= dispatch.queue_id;
        index_q[dispatch.tag]      <= dispatch.sq_index;
        order_q[order_push_q[ORDER_W-1:0]] <= dispatch.tag;
        order_push_q <= order_push_q + 1'b1;
      end
    end
  end

  // GHOST COMPLETION WRITE
  logic             cqe_open_q;  // request taken, response not yet
  logic [1:0]       cqe_beats_q;
  logic [TAG_W-1:0] cqe_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cqe_open_q  <= 1'b0;
      cqe_beats_q <= '0;
      cqe_tag_q   <= '0;
    end else begin
      if (req_fire) begin
        cqe_open_q <= 1'b1;
        cqe_tag_q  <= req.tag;
      end else if (env.done_valid) begin
        cqe_open_q <= 1'b0;
      end
      if (env.done_valid) cqe_beats_q <= '0;
      else if (beat_fire) cqe_beats_q <= cqe_beats_q + 1'b1;
    end
  end

  // ENVIRONMENT
  // Software follows the register rules, fetch answers in dispatch order, each fetched job
  // gets one path result, and the DMA reports only on tags and writes that it holds.
  always_comb begin
    if (low_phase) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        assume (sq_log2_q[q] >= RING_LOG2_W'(LOG2_MIN) && sq_log2_q[q] <= RING_LOG2_W'(LOG2_MAX));
        assume (cq_log2_q[q] >= RING_LOG2_W'(LOG2_MIN) && cq_log2_q[q] <= RING_LOG2_W'(LOG2_MAX));
        assume (!env.ring_write[q] || state[q] == QUEUE_IDLE);
      end
      assume (!env.fetch_result_valid || (order_fetch_q != order_push_q
          && env.fetch_result.tag == order_q[order_fetch_q[ORDER_W-1:0]]));
      assume (!env.fetch_result_valid
          || env.fetch_result.status inside {STATUS_OK, STATUS_DESC_ERROR, STATUS_BUS_ERROR});
      assume (!env.tx_result_valid || owes_result_q[env.tx_result.tag]);
      assume (!env.rx_result_valid || owes_result_q[env.rx_result.tag]);
      assume (!(env.tx_result_valid && env.rx_result_valid
          && env.tx_result.tag == env.rx_result.tag));
      assume (!env.rd_error_valid || held_q[env.rd_error.tag]);
      assume (!env.wr_error_valid || (env.wr_error.client == 2'(WR_CLIENT_CQE) ? cqe_open_q
          : held_q[env.wr_error.tag]));
      for (int t = 0; t < NUM_TAGS; t++) begin
        assume (!(env.rd_tag_busy[t] || env.wr_tag_busy[t]) || held_q[t]);
      end
      assume (!env.done_valid || (cqe_open_q && cqe_beats_q == 2'd2 && env.done.tag == cqe_tag_q));
    end
  end

  // FULL CQ
  logic [NUM_QUEUES-1:0] entry_fills;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_full
    logic [SQ_INDEX_W-1:0] cq_mask;
    logic [SQ_INDEX_W-1:0] cq_used;

    assign cq_mask = SQ_INDEX_W'((9'(1) << cq_log2_q[q]) - 1'b1);
    assign cq_used = (cq_tail[q] - cq_head[q]) & cq_mask;
    assign entry_fills[q] = irq_entry[q] && cq_used + 1'b1 == cq_mask;
  end

  // PROPERTIES
  // A tag goes to a new job only after the write response of the old job's entry, or its
  // retirement. An end is issued once per job, for the oldest job of its queue, and the
  // entry carries that job's SQ index. Each queue is dispatched in SQ order. The full-CQ
  // event marks exactly the entries after which the CQ holds its size less one.
  always_comb begin
    if (rst_ni && low_phase) begin
      a_tag_exclusive : assert (!(dispatch_fire && held_q[dispatch.tag]));
      a_end_held : assert (!(complete && !held_q[complete_tag]));
      a_end_once : assert (!(complete && ended_q[complete_tag]));
      a_end_in_order : assert (!(complete
          && index_q[complete_tag] != next_complete_q[queue_q[complete_tag]]));
      a_entry_index : assert (!(beat_fire && !beat.last
          && beat.data[47:32] != 16'(index_q[req.tag])));
      a_dispatch_in_order : assert (!(dispatch_fire
          && dispatch.sq_index != next_dispatch_q[dispatch.queue_id]));
      a_entry_full : assert (irq_entry_full == entry_fills);
      c_entry_done : cover (env.done_valid && !env.done.err);
      c_entry_full : cover (|irq_entry_full);
      c_retired : cover (retire);
    end
  end

endmodule
