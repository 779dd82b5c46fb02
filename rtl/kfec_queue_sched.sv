// Four submission and completion ring pairs with strict-priority dispatch and in-order completion.
module kfec_queue_sched
  import kfec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REGISTER BANK
    input  logic              [NUM_QUEUES-1:0][     ADDR_W-1:0] csr_sched_sq_base_i,
    input  logic              [NUM_QUEUES-1:0][     ADDR_W-1:0] csr_sched_cq_base_i,
    input  logic              [NUM_QUEUES-1:0][RING_LOG2_W-1:0] csr_sched_sq_log2_i,
    input  logic              [NUM_QUEUES-1:0][RING_LOG2_W-1:0] csr_sched_cq_log2_i,
    input  logic              [NUM_QUEUES-1:0]                  csr_sched_ring_write_i,
    input  logic              [NUM_QUEUES-1:0]                  csr_sched_sq_tail_write_i,
    input  logic              [NUM_QUEUES-1:0]                  csr_sched_cq_head_write_i,
    input  logic              [SQ_INDEX_W-1:0]                  csr_sched_index_i,
    input  logic              [NUM_QUEUES-1:0]                  csr_sched_ctrl_write_i,
    input  logic                                                csr_sched_ctrl_enable_i,
    input  logic                                                csr_sched_ctrl_abort_i,
    output kfec_queue_state_e [NUM_QUEUES-1:0]                  sched_csr_state_o,
    output logic              [NUM_QUEUES-1:0][ SQ_INDEX_W-1:0] sched_csr_sq_head_o,
    output logic              [NUM_QUEUES-1:0][ SQ_INDEX_W-1:0] sched_csr_sq_tail_o,
    output logic              [NUM_QUEUES-1:0][ SQ_INDEX_W-1:0] sched_csr_cq_head_o,
    output logic              [NUM_QUEUES-1:0][ SQ_INDEX_W-1:0] sched_csr_cq_tail_o,
    output logic              [NUM_QUEUES-1:0][IN_FLIGHT_W-1:0] sched_csr_in_flight_o,
    output logic              [NUM_QUEUES-1:0][  DROPPED_W-1:0] sched_csr_dropped_o,
    output logic              [NUM_QUEUES-1:0]                  sched_csr_phase_o,
    output logic              [NUM_QUEUES-1:0][     ADDR_W-1:0] sched_csr_err_addr_o,
    output logic              [NUM_QUEUES-1:0][ ERR_KIND_W-1:0] sched_csr_err_kind_o,
    output logic              [NUM_QUEUES-1:0][ SQ_INDEX_W-1:0] sched_csr_err_index_o,
    output logic              [NUM_QUEUES-1:0]                  sched_csr_err_valid_o,

    // DISPATCH
    output logic               sched_fetch_valid_o,
    input  logic               fetch_sched_ready_i,
    output kfec_dispatch_t     sched_fetch_dispatch_o,
    input  logic               fetch_sched_result_valid_i,
    input  kfec_fetch_result_t fetch_sched_result_i,

    // JOB RESULTS
    input logic         tx_sched_result_valid_i,
    input kfec_result_t tx_sched_result_i,
    input logic         rx_sched_result_valid_i,
    input kfec_result_t rx_sched_result_i,

    // DMA STATUS
    input  logic                           dma_sched_rd_error_valid_i,
    input  kfec_dma_error_t                dma_sched_rd_error_i,
    input  logic                           dma_sched_wr_error_valid_i,
    input  kfec_dma_error_t                dma_sched_wr_error_i,
    input  logic            [NUM_TAGS-1:0] dma_rd_tag_busy_i,
    input  logic            [NUM_TAGS-1:0] dma_wr_tag_busy_i,
    output logic            [NUM_TAGS-1:0] job_kill_o,

    // COMPLETION ENTRIES
    output logic              sched_dma_wr_req_valid_o,
    input  logic              dma_sched_wr_req_ready_i,
    output kfec_dma_req_t     sched_dma_wr_req_o,
    output logic              sched_dma_wr_beat_valid_o,
    input  logic              dma_sched_wr_beat_ready_i,
    output kfec_dma_wr_beat_t sched_dma_wr_beat_o,
    input  logic              dma_sched_wr_done_valid_i,
    input  kfec_dma_wr_done_t dma_sched_wr_done_i,

    // INTERRUPT EVENTS
    output logic [NUM_QUEUES-1:0] sched_irq_entry_o,
    output logic [NUM_QUEUES-1:0] sched_irq_entry_error_o,
    output logic [NUM_QUEUES-1:0] sched_irq_entry_full_o,
    output logic [NUM_QUEUES-1:0] sched_irq_queue_error_o,

    // RETIRED COMPLETION ENTRIES
    output logic                    sched_csr_retire_valid_o,
    output logic      [QUEUE_W-1:0] sched_csr_retire_queue_o,
    output kfec_cqe_t               sched_csr_retire_entry_o,

    // POWER CONTROL
    output logic sched_jobs_in_flight_o,
    output logic sched_work_pending_o
);

  localparam int unsigned RING_SIZE_W = SQ_INDEX_W + 1;
  localparam int unsigned SQ_ALIGN = 6;  // 64-byte descriptors
  localparam int unsigned CQ_ALIGN = 4;  // 16-byte completion entries
  localparam int unsigned BEAT_W = AXI_DATA_W;

  localparam logic [ERR_KIND_W-1:0] ERR_KIND_FETCH = 3'd1;
  localparam logic [ERR_KIND_W-1:0] ERR_KIND_READ = 3'd2;
  localparam logic [ERR_KIND_W-1:0] ERR_KIND_WRITE = 3'd3;
  localparam logic [ERR_KIND_W-1:0] ERR_KIND_CQE = 3'd4;

  typedef struct packed {
    kfec_status_e status;
    logic         tb_crc_checked;
    logic         tb_crc_pass;
    logic [7:0]   cb_crc_fail;
    logic [15:0]  half_iters;
    logic [7:0]   cb_count;
  } kfec_job_result_t;

  typedef enum logic [1:0] {
    WRITER_IDLE,
    WRITER_SEND,
    WRITER_WAIT
  } kfec_writer_state_e;

  logic sched_clk;  // gated, every flop below runs on it

  // QUEUE REGISTERS
  kfec_queue_state_e [NUM_QUEUES-1:0] state_q;
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0] sq_tail_q;
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0] sq_head_q;
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0] sq_next_q;  // next descriptor to dispatch
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0] cq_tail_q;
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0] cq_head_q;
  logic [NUM_QUEUES-1:0] phase_q;
  logic [NUM_QUEUES-1:0][DROPPED_W-1:0] dropped_q;
  logic [NUM_QUEUES-1:0][ADDR_W-1:0] err_addr_q;
  logic [NUM_QUEUES-1:0][ERR_KIND_W-1:0] err_kind_q;
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0] err_index_q;
  logic [NUM_QUEUES-1:0] err_valid_q;

  // TAG TABLE
  logic [NUM_TAGS-1:0] tag_used_q;
  logic [NUM_TAGS-1:0][QUEUE_W-1:0] tag_queue_q;
  logic [NUM_TAGS-1:0][SQ_INDEX_W-1:0] tag_index_q;
  logic [NUM_TAGS-1:0] tag_fetched_q;
  kfec_status_e [NUM_TAGS-1:0] tag_fetch_status_q;
  logic [NUM_TAGS-1:0][SW_TAG_W-1:0] tag_sw_tag_q;
  logic [NUM_TAGS-1:0] tag_finished_q;
  kfec_job_result_t [NUM_TAGS-1:0] tag_result_q;
  logic [NUM_TAGS-1:0] tag_bus_error_q;
  logic [NUM_TAGS-1:0] tag_aborted_q;
  logic [NUM_TAGS-1:0] tag_dropped_q;
  logic [NUM_TAGS-1:0] tag_busy_q;
  logic [TAG_W-1:0] alloc_tag_q;  // tags are taken and freed in dispatch order
  logic [TAG_W-1:0] head_tag_q;

  // RING GEOMETRY
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0] sq_mask;
  logic [NUM_QUEUES-1:0][SQ_INDEX_W-1:0] cq_mask;
  logic [NUM_QUEUES-1:0][RING_SIZE_W-1:0] cq_size;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_geometry
    assign sq_mask[q] = SQ_INDEX_W'((RING_SIZE_W'(1) << csr_sched_sq_log2_i[q]) - 1'b1);
    assign cq_size[q] = RING_SIZE_W'(1) << csr_sched_cq_log2_i[q];
    assign cq_mask[q] = SQ_INDEX_W'(cq_size[q] - 1'b1);
  end

  // JOBS IN FLIGHT PER QUEUE
  logic [NUM_QUEUES-1:0][IN_FLIGHT_W-1:0] in_flight;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      in_flight[q] = '0;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (tag_used_q[t] && tag_queue_q[t] == QUEUE_W'(q)) in_flight[q] += 1'b1;
      end
    end
  end

  // QUEUE COMMANDS
  logic [NUM_QUEUES-1:0] queue_start;
  logic [NUM_QUEUES-1:0] queue_stop;
  logic [NUM_QUEUES-1:0] queue_abort;

  assign queue_start = csr_sched_ctrl_write_i
      & {NUM_QUEUES{csr_sched_ctrl_enable_i && !csr_sched_ctrl_abort_i}};
  assign queue_stop = csr_sched_ctrl_write_i
      & {NUM_QUEUES{!csr_sched_ctrl_enable_i || csr_sched_ctrl_abort_i}};
  assign queue_abort = csr_sched_ctrl_write_i & {NUM_QUEUES{csr_sched_ctrl_abort_i}};

  // DISPATCH SELECT
  // The credit counts this queue's jobs in flight, so a completion entry always has a free slot.
  logic [NUM_QUEUES-1:0] queue_ready;
  logic [NUM_QUEUES-1:0][RING_SIZE_W-1:0] cq_demand;
  logic [QUEUE_W-1:0] dispatch_queue;
  logic dispatch_load;
  logic dispatch_valid_q;
  kfec_dispatch_t dispatch_q;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_ready
    assign cq_demand[q] = RING_SIZE_W'((cq_tail_q[q] - cq_head_q[q]) & cq_mask[q])
        + RING_SIZE_W'(in_flight[q]) + 1'b1;
    assign queue_ready[q] = state_q[q] == QUEUE_ENABLED && sq_next_q[q] != sq_tail_q[q]
        && cq_demand[q] < cq_size[q];
  end

  always_comb begin
    dispatch_queue = '0;
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (queue_ready[q]) dispatch_queue = QUEUE_W'(q);
    end
  end

  assign dispatch_load = !dispatch_valid_q && !tag_used_q[alloc_tag_q] && |queue_ready;

  // DISPATCH REGISTER
  always_ff @(posedge sched_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatch_valid_q <= 1'b0;
    end else if (dispatch_load || fetch_sched_ready_i) begin
      dispatch_valid_q <= dispatch_load;
    end
  end

  always_ff @(posedge sched_clk) begin
    if (dispatch_load) begin
      dispatch_q.tag <= alloc_tag_q;
      dispatch_q.queue_id <= dispatch_queue;
      dispatch_q.sq_index <= sq_next_q[dispatch_queue];
      dispatch_q.desc_addr <= csr_sched_sq_base_i[dispatch_queue]
          + ADDR_W'({sq_next_q[dispatch_queue], SQ_ALIGN'(0)});
    end
  end

  assign sched_fetch_valid_o = dispatch_valid_q;
  assign sched_fetch_dispatch_o = dispatch_q;

  // COMPLETION WRITER STATE
  kfec_writer_state_e writer_state_q;
  logic [QUEUE_W-1:0] writer_queue_q;
  logic [SQ_INDEX_W-1:0] writer_index_q;
  logic writer_error_entry_q;  // DESC_ERROR or BUS_ERROR, which interrupts at once
  logic writer_req_pending_q;
  logic writer_beat_pending_q;
  logic writer_beat_second_q;
  kfec_cqe_t writer_entry_q;
  logic [ADDR_W-1:0] writer_addr_q;
  logic head_ready;
  logic writer_start;
  logic writer_retire;
  logic writer_done;
  logic writer_fail;
  logic tag_free;

  // DMA ERROR RECORDS
  // A completion-write error belongs to the entry in the writer, whose tag may be freed by then.
  logic rd_error_hit;
  logic [QUEUE_W-1:0] rd_error_queue;
  logic [ERR_KIND_W-1:0] rd_error_kind;
  logic wr_error_hit;
  logic wr_error_cqe;
  logic [QUEUE_W-1:0] wr_error_queue;
  logic [SQ_INDEX_W-1:0] wr_error_index;
  logic [ERR_KIND_W-1:0] wr_error_kind;

  assign rd_error_hit = dma_sched_rd_error_valid_i && tag_used_q[dma_sched_rd_error_i.tag];
  assign rd_error_queue = tag_queue_q[dma_sched_rd_error_i.tag];
  assign rd_error_kind = (dma_sched_rd_error_i.client == 2'(RD_CLIENT_DESC)) ? ERR_KIND_FETCH
      : ERR_KIND_READ;
  assign wr_error_cqe = dma_sched_wr_error_i.client == 2'(WR_CLIENT_CQE);
  assign wr_error_hit = dma_sched_wr_error_valid_i
      && (wr_error_cqe || tag_used_q[dma_sched_wr_error_i.tag]);
  assign wr_error_queue = wr_error_cqe ? writer_queue_q : tag_queue_q[dma_sched_wr_error_i.tag];
  assign wr_error_index = wr_error_cqe ? writer_index_q : tag_index_q[dma_sched_wr_error_i.tag];
  assign wr_error_kind = wr_error_cqe ? ERR_KIND_CQE : ERR_KIND_WRITE;

  // QUEUE STATE AND INDICES
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic dispatch_here;
    logic fetch_here;
    logic entry_here;
    logic fail_here;
    logic retire_here;
    logic [SQ_INDEX_W-1:0] cq_tail_next;

    assign dispatch_here = dispatch_load && dispatch_queue == QUEUE_W'(q);
    assign fetch_here = fetch_sched_result_valid_i
        && tag_queue_q[fetch_sched_result_i.tag] == QUEUE_W'(q);
    assign entry_here = writer_done && !writer_fail && writer_queue_q == QUEUE_W'(q);
    assign fail_here = writer_fail && writer_queue_q == QUEUE_W'(q);
    assign retire_here = writer_retire && tag_queue_q[head_tag_q] == QUEUE_W'(q);
    assign cq_tail_next = (cq_tail_q[q] + 1'b1) & cq_mask[q];

    always_ff @(posedge sched_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[q] <= QUEUE_IDLE;
      end else begin
        unique case (state_q[q])
          QUEUE_IDLE: if (queue_start[q]) state_q[q] <= QUEUE_ENABLED;
          QUEUE_ENABLED:
          if (queue_stop[q]) state_q[q] <= QUEUE_DRAINING;
          else if (fail_here) state_q[q] <= QUEUE_ERROR;
          QUEUE_DRAINING: if (in_flight[q] == '0) state_q[q] <= QUEUE_IDLE;
          QUEUE_ERROR: if (queue_stop[q]) state_q[q] <= QUEUE_DRAINING;
          default: state_q[q] <= QUEUE_IDLE;
        endcase
      end
    end

    always_ff @(posedge sched_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_tail_q[q] <= '0;
      end else if (csr_sched_ring_write_i[q]) begin
        sq_tail_q[q] <= '0;
      end else if (csr_sched_sq_tail_write_i[q]) begin
        sq_tail_q[q] <= csr_sched_index_i & sq_mask[q];
      end
    end

    always_ff @(posedge sched_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_next_q[q] <= '0;
      end else if (csr_sched_ring_write_i[q]) begin
        sq_next_q[q] <= '0;
      end else if (dispatch_here) begin
        sq_next_q[q] <= (sq_next_q[q] + 1'b1) & sq_mask[q];
      end
    end

    always_ff @(posedge sched_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_head_q[q] <= '0;
      end else if (csr_sched_ring_write_i[q]) begin
        sq_head_q[q] <= '0;
      end else if (fetch_here) begin
        sq_head_q[q] <= (sq_head_q[q] + 1'b1) & sq_mask[q];
      end
    end

    always_ff @(posedge sched_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        cq_head_q[q] <= '0;
      end else if (csr_sched_ring_write_i[q]) begin
        cq_head_q[q] <= '0;
      end else if (csr_sched_cq_head_write_i[q]) begin
        cq_head_q[q] <= csr_sched_index_i & cq_mask[q];
      end
    end

    always_ff @(posedge sched_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        cq_tail_q[q] <= '0;
        phase_q[q]   <= 1'b1;
      end else if (csr_sched_ring_write_i[q]) begin
        cq_tail_q[q] <= '0;
        phase_q[q]   <= 1'b1;
      end else if (entry_here) begin
        cq_tail_q[q] <= cq_tail_next;
        if (cq_tail_next == '0) phase_q[q] <= !phase_q[q];
      end
    end

    always_ff @(posedge sched_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        dropped_q[q] <= '0;
      end else if (csr_sched_ring_write_i[q]) begin
        dropped_q[q] <= '0;
      end else if (retire_here && dropped_q[q] != '1) begin
        dropped_q[q] <= dropped_q[q] + 1'b1;
      end
    end

    // ERROR LOG
    // A write error wins over a read error of the same queue in the same cycle.
    always_ff @(posedge sched_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        err_addr_q[q]  <= '0;
        err_kind_q[q]  <= '0;
        err_index_q[q] <= '0;
        err_valid_q[q] <= 1'b0;
      end else if (wr_error_hit && wr_error_queue == QUEUE_W'(q)) begin
        err_addr_q[q]  <= dma_sched_wr_error_i.addr;
        err_kind_q[q]  <= wr_error_kind;
        err_index_q[q] <= wr_error_index;
        err_valid_q[q] <= 1'b1;
      end else if (rd_error_hit && rd_error_queue == QUEUE_W'(q)) begin
        err_addr_q[q]  <= dma_sched_rd_error_i.addr;
        err_kind_q[q]  <= rd_error_kind;
        err_index_q[q] <= tag_index_q[dma_sched_rd_error_i.tag];
        err_valid_q[q] <= 1'b1;
      end
    end

    // An entry that fills the CQ sets CQ_DONE to wake a driver whose dispatch waits for a
    // slot. The check uses the head from before a CQ_HEAD write at that edge.
    assign sched_irq_entry_o[q] = entry_here;
    assign sched_irq_entry_error_o[q] = entry_here && writer_error_entry_q;
    assign sched_irq_entry_full_o[q] = entry_here
        && ((cq_tail_next + 1'b1) & cq_mask[q]) == cq_head_q[q];
    assign sched_irq_queue_error_o[q] = fail_here
        || (wr_error_hit && wr_error_queue == QUEUE_W'(q))
        || (rd_error_hit && rd_error_queue == QUEUE_W'(q));
  end

  // TAG TABLE
  // A job whose completion entry is issued, or is being latched, keeps its own status on an abort.
  for (genvar t = 0; t < NUM_TAGS; t++) begin : g_tag
    logic alloc_here;
    logic free_here;
    logic fetch_here;
    logic tx_here;
    logic rx_here;
    logic error_here;
    logic entry_issued;
    logic abort_here;
    logic drop_here;

    assign alloc_here = dispatch_load && alloc_tag_q == TAG_W'(t);
    assign free_here = tag_free && head_tag_q == TAG_W'(t);
    assign fetch_here = fetch_sched_result_valid_i && fetch_sched_result_i.tag == TAG_W'(t);
    assign tx_here = tx_sched_result_valid_i && tx_sched_result_i.tag == TAG_W'(t);
    assign rx_here = rx_sched_result_valid_i && rx_sched_result_i.tag == TAG_W'(t);
    assign error_here = (rd_error_hit && dma_sched_rd_error_i.tag == TAG_W'(t))
        || (wr_error_hit && !wr_error_cqe && dma_sched_wr_error_i.tag == TAG_W'(t));
    assign entry_issued = head_tag_q == TAG_W'(t) && (writer_state_q != WRITER_IDLE || writer_start);
    assign abort_here = tag_used_q[t] && queue_abort[tag_queue_q[t]] && !entry_issued;
    assign drop_here = tag_used_q[t] && writer_fail && tag_queue_q[t] == writer_queue_q
        && head_tag_q != TAG_W'(t);

    always_ff @(posedge sched_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_used_q[t] <= 1'b0;
      end else if (alloc_here || free_here) begin
        tag_used_q[t] <= alloc_here;
      end
    end

    always_ff @(posedge sched_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_queue_q[t] <= '0;
        tag_index_q[t] <= '0;
      end else if (alloc_here) begin
        tag_queue_q[t] <= dispatch_queue;
        tag_index_q[t] <= sq_next_q[dispatch_queue];
      end
    end

    always_ff @(posedge sched_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_fetched_q[t] <= 1'b0;
        tag_fetch_status_q[t] <= STATUS_OK;
        tag_sw_tag_q[t] <= '0;
      end else if (alloc_here) begin
        tag_fetched_q[t] <= 1'b0;
      end else if (fetch_here) begin
        tag_fetched_q[t] <= 1'b1;
        tag_fetch_status_q[t] <= fetch_sched_result_i.status;
        tag_sw_tag_q[t] <= fetch_sched_result_i.sw_tag;
      end
    end

    always_ff @(posedge sched_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_finished_q[t] <= 1'b0;
        tag_result_q[t]   <= '0;
      end else if (alloc_here) begin
        tag_finished_q[t] <= 1'b0;
      end else if (tx_here || rx_here) begin
        tag_finished_q[t] <= 1'b1;
        tag_result_q[t] <= tx_here ?
        '{
            status: tx_sched_result_i.status,
            tb_crc_checked: tx_sched_result_i.tb_crc_checked,
            tb_crc_pass: tx_sched_result_i.tb_crc_pass,
            cb_crc_fail: tx_sched_result_i.cb_crc_fail,
            half_iters: tx_sched_result_i.half_iters,
            cb_count: tx_sched_result_i.cb_count
        }
        :
        '{
            status: rx_sched_result_i.status,
            tb_crc_checked: rx_sched_result_i.tb_crc_checked,
            tb_crc_pass: rx_sched_result_i.tb_crc_pass,
            cb_crc_fail: rx_sched_result_i.cb_crc_fail,
            half_iters: rx_sched_result_i.half_iters,
            cb_count: rx_sched_result_i.cb_count
        };
      end
    end

    always_ff @(posedge sched_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_bus_error_q[t] <= 1'b0;
      end else if (alloc_here || error_here) begin
        tag_bus_error_q[t] <= !alloc_here;
      end
    end

    always_ff @(posedge sched_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_aborted_q[t] <= 1'b0;
      end else if (alloc_here) begin
        tag_aborted_q[t] <= queue_abort[dispatch_queue];
      end else if (abort_here) begin
        tag_aborted_q[t] <= 1'b1;
      end
    end

    always_ff @(posedge sched_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_dropped_q[t] <= 1'b0;
      end else if (alloc_here) begin
        tag_dropped_q[t] <= writer_fail && writer_queue_q == dispatch_queue;
      end else if (drop_here) begin
        tag_dropped_q[t] <= 1'b1;
      end
    end

    // The busy flags are also taken a cycle late, so an error record that arrives with the
    // last response is in the table before the job completes.
    always_ff @(posedge sched_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_busy_q[t] <= 1'b0;
      end else begin
        tag_busy_q[t] <= dma_rd_tag_busy_i[t] || dma_wr_tag_busy_i[t];
      end
    end

    // The kill waits for the fetch result, so that the descriptor of an aborted job is still
    // read and its entry carries the sw_tag. It ends when the completion entry is issued,
    // because that write carries the job's tag and the DMA would otherwise discard it.
    assign job_kill_o[t] = tag_used_q[t] && tag_fetched_q[t]
        && (tag_aborted_q[t] || tag_bus_error_q[t])
        && !(head_tag_q == TAG_W'(t) && writer_state_q != WRITER_IDLE);
  end

  always_ff @(posedge sched_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_tag_q <= '0;
    end else if (dispatch_load) begin
      alloc_tag_q <= alloc_tag_q + 1'b1;
    end
  end

  always_ff @(posedge sched_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_tag_q <= '0;
    end else if (tag_free) begin
      head_tag_q <= head_tag_q + 1'b1;
    end
  end

  // HEAD JOB
  logic [QUEUE_W-1:0] head_queue;
  logic head_busy;
  logic head_known;
  kfec_status_e head_fetch_status;
  kfec_status_e head_status;
  kfec_job_result_t head_result;
  kfec_cqe_t head_entry;

  assign head_queue = tag_queue_q[head_tag_q];
  assign head_fetch_status = tag_fetch_status_q[head_tag_q];
  assign head_result = tag_result_q[head_tag_q];
  assign head_busy = tag_busy_q[head_tag_q] || dma_rd_tag_busy_i[head_tag_q]
      || dma_wr_tag_busy_i[head_tag_q];
  assign head_known = tag_fetched_q[head_tag_q]
      && (head_fetch_status != STATUS_OK || tag_finished_q[head_tag_q]);
  assign head_ready = tag_used_q[head_tag_q] && head_known && !head_busy;

  always_comb begin
    if (tag_bus_error_q[head_tag_q]) begin
      head_status = STATUS_BUS_ERROR;
    end else if (tag_aborted_q[head_tag_q]) begin
      head_status = STATUS_ABORTED;
    end else if (head_fetch_status != STATUS_OK) begin
      head_status = head_fetch_status;
    end else begin
      head_status = head_result.status;
    end
  end

  // A job that failed in fetch reports only its tag, index, status and phase.
  always_comb begin
    head_entry = '0;
    head_entry.sw_tag = (head_fetch_status == STATUS_BUS_ERROR) ? '0 : tag_sw_tag_q[head_tag_q];
    head_entry.sq_index = 16'(tag_index_q[head_tag_q]);
    head_entry.status = 8'(head_status);
    head_entry.flags[CQE_FLAG_PHASE] = phase_q[head_queue];
    if (head_fetch_status == STATUS_OK) begin
      head_entry.flags[CQE_FLAG_TB_CRC_CHECKED] = head_result.tb_crc_checked;
      head_entry.flags[CQE_FLAG_TB_CRC_PASS] = head_result.tb_crc_pass;
      head_entry.half_iters = head_result.half_iters;
      head_entry.cb_crc_fail = head_result.cb_crc_fail;
      head_entry.cb_count = head_result.cb_count;
    end
  end

  // COMPLETION WRITER
  // One entry is written at a time and its response awaited, so CQ_TAIL only moves over
  // delivered entries and a failed write stops its queue before any later entry is issued.
  logic req_accept;
  logic beat_accept;
  logic req_pending_next;
  logic beat_pending_next;

  assign writer_start = writer_state_q == WRITER_IDLE && head_ready && !tag_dropped_q[head_tag_q];
  assign writer_retire = writer_state_q == WRITER_IDLE && head_ready && tag_dropped_q[head_tag_q];
  assign writer_done = writer_state_q == WRITER_WAIT && dma_sched_wr_done_valid_i
      && dma_sched_wr_done_i.tag == head_tag_q;
  assign writer_fail = writer_done && dma_sched_wr_done_i.err;
  assign tag_free = writer_retire || writer_done;

  assign req_accept = writer_req_pending_q && dma_sched_wr_req_ready_i;
  assign beat_accept = writer_beat_pending_q && dma_sched_wr_beat_ready_i;
  assign req_pending_next = writer_req_pending_q && !req_accept;
  assign beat_pending_next = writer_beat_pending_q && !(beat_accept && writer_beat_second_q);

  always_ff @(posedge sched_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      writer_state_q <= WRITER_IDLE;
    end else begin
      unique case (writer_state_q)
        WRITER_IDLE: if (writer_start) writer_state_q <= WRITER_SEND;
        WRITER_SEND: if (!req_pending_next && !beat_pending_next) writer_state_q <= WRITER_WAIT;
        WRITER_WAIT: if (writer_done) writer_state_q <= WRITER_IDLE;
        default: writer_state_q <= WRITER_IDLE;
      endcase
    end
  end

  always_ff @(posedge sched_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      writer_req_pending_q  <= 1'b0;
      writer_beat_pending_q <= 1'b0;
      writer_beat_second_q  <= 1'b0;
    end else if (writer_start) begin
      writer_req_pending_q  <= 1'b1;
      writer_beat_pending_q <= 1'b1;
      writer_beat_second_q  <= 1'b0;
    end else begin
      writer_req_pending_q  <= req_pending_next;
      writer_beat_pending_q <= beat_pending_next;
      if (beat_accept) writer_beat_second_q <= 1'b1;
    end
  end

  always_ff @(posedge sched_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      writer_queue_q <= '0;
      writer_index_q <= '0;
      writer_error_entry_q <= 1'b0;
    end else if (writer_start) begin
      writer_queue_q <= head_queue;
      writer_index_q <= tag_index_q[head_tag_q];
      writer_error_entry_q <= head_status == STATUS_DESC_ERROR || head_status == STATUS_BUS_ERROR;
    end
  end

  always_ff @(posedge sched_clk) begin
    if (writer_start) begin
      writer_entry_q <= head_entry;
      writer_addr_q  <= csr_sched_cq_base_i[head_queue]
          + ADDR_W'({cq_tail_q[head_queue], CQ_ALIGN'(0)});
    end
  end

  assign sched_dma_wr_req_valid_o = writer_req_pending_q;
  assign sched_dma_wr_req_o.tag = head_tag_q;
  assign sched_dma_wr_req_o.addr = writer_addr_q;
  assign sched_dma_wr_req_o.len = DMA_LEN_W'(CQE_BYTES);
  assign sched_dma_wr_beat_valid_o = writer_beat_pending_q;
  assign sched_dma_wr_beat_o.data = writer_beat_second_q ? writer_entry_q[2*BEAT_W-1:BEAT_W]
      : writer_entry_q[BEAT_W-1:0];
  assign sched_dma_wr_beat_o.last = writer_beat_second_q;

  // RETIRED COMPLETION ENTRIES
  assign sched_csr_retire_valid_o = writer_done && !writer_fail;
  assign sched_csr_retire_queue_o = writer_queue_q;
  assign sched_csr_retire_entry_o = writer_entry_q;

  // CLOCK GATE
  // Each term is a cycle in which some flop of the unit can change. An update that no term
  // covers would be lost while the clock is off, so every new flop update needs its term.
  // Because the terms name the cycle itself, the clock has no hangover.
  logic [NUM_QUEUES-1:0] queue_settle;
  logic                  sched_wake;
  logic                  unused_clock_enable;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_settle
    assign queue_settle[q] = state_q[q] == QUEUE_DRAINING && in_flight[q] == '0;
  end

  assign sched_wake = dispatch_load || dispatch_valid_q || head_ready
      || writer_state_q != WRITER_IDLE || |queue_settle
      || |{csr_sched_ring_write_i, csr_sched_sq_tail_write_i, csr_sched_cq_head_write_i,
           csr_sched_ctrl_write_i}
      || fetch_sched_result_valid_i || tx_sched_result_valid_i || rx_sched_result_valid_i
      || dma_sched_rd_error_valid_i || dma_sched_wr_error_valid_i || dma_sched_wr_done_valid_i
      || |tag_busy_q || |dma_rd_tag_busy_i || |dma_wr_tag_busy_i;

  kfec_unit_clock #(
      .HOLD(0)
  ) u_clock (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .wake_i  (sched_wake),
      .clk_o   (sched_clk),
      .clk_en_o(unused_clock_enable)
  );

  // REGISTER VIEW
  assign sched_csr_state_o = state_q;
  assign sched_csr_sq_head_o = sq_head_q;
  assign sched_csr_sq_tail_o = sq_tail_q;
  assign sched_csr_cq_head_o = cq_head_q;
  assign sched_csr_cq_tail_o = cq_tail_q;
  assign sched_csr_in_flight_o = in_flight;
  assign sched_csr_dropped_o = dropped_q;
  assign sched_csr_phase_o = phase_q;
  assign sched_csr_err_addr_o = err_addr_q;
  assign sched_csr_err_kind_o = err_kind_q;
  assign sched_csr_err_index_o = err_index_q;
  assign sched_csr_err_valid_o = err_valid_q;

  // POWER CONTROL
  logic [NUM_QUEUES-1:0] queue_pending;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_pending
    assign queue_pending[q] = state_q[q] == QUEUE_ENABLED && sq_next_q[q] != sq_tail_q[q];
  end

  assign sched_jobs_in_flight_o = |tag_used_q;
  assign sched_work_pending_o   = |queue_pending;

endmodule
