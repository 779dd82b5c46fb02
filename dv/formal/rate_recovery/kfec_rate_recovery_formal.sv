// Formal harness of the loader, for the order of HARQ gathers behind HARQ write-backs.
module kfec_rate_recovery_formal
  import kfec_pkg::*;
  import kfec_rx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // JOBS
    input logic      [NUM_TAGS-1:0] job_kill_i,
    input logic                     job_valid_i,
    input kfec_job_t                job_i,

    // DMA
    input logic              llr_req_ready_i,
    input logic              llr_beat_valid_i,
    input kfec_dma_rd_beat_t llr_beat_i,
    input logic              harq_rd_req_ready_i,
    input logic              harq_rd_beat_valid_i,
    input kfec_dma_rd_beat_t harq_rd_beat_i,
    input logic              harq_wr_req_ready_i,
    input logic              harq_wr_beat_ready_i,
    input logic              harq_wr_done_valid_i,
    input kfec_dma_wr_done_t harq_wr_done_i,

    // LLR BUFFER, DECODER AND OUTPUT
    input kfec_llr_rsp_t llr_buf_rsp_i,
    input logic          cb_ready_i,
    input logic          job_pop_i
);

  localparam int unsigned MAX_E = 48;  // staging of six beats
  localparam int unsigned K_USED = 40;
  localparam int unsigned F1_USED = 3;
  localparam int unsigned F2_USED = 10;
  localparam int unsigned C_USED = 2;
  localparam int unsigned ADDR_USED_W = 16;
  localparam int unsigned WB_OPEN_MAX = 2;  // requests the DMA holds for one write client
  localparam int unsigned REQS = 4;
  localparam int unsigned REQS_W = $clog2(REQS);
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned BEATS_W = DMA_LEN_W - 2;

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // UNIT
  logic                             job_ready;
  logic                             llr_req_valid;
  kfec_dma_req_t                    llr_req;
  logic                             llr_beat_ready;
  logic                             harq_rd_req_valid;
  kfec_dma_req_t                    harq_rd_req;
  logic                             harq_rd_beat_ready;
  logic                             harq_wr_req_valid;
  kfec_dma_req_t                    harq_wr_req;
  logic                             harq_wr_beat_valid;
  kfec_dma_wr_beat_t                harq_wr_beat;
  kfec_llr_req_t                    llr_buf_req;
  logic                             cb_valid;
  kfec_cb_t                         cb;
  logic                             out_job_valid;
  kfec_rx_job_info_t                out_job;
  logic              [NUM_TAGS-1:0] drop;
  logic              [NUM_TAGS-1:0] harq_busy;
  logic                             busy;

  kfec_rate_recovery #(
      .MAX_E(MAX_E)
  ) u_loader (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .job_kill_i                 (job_kill_i),
      .fetch_rx_job_valid_i       (job_valid_i),
      .rx_fetch_job_ready_o       (job_ready),
      .fetch_rx_job_i             (job_i),
      .rx_dma_llr_rd_req_valid_o  (llr_req_valid),
      .dma_rx_llr_rd_req_ready_i  (llr_req_ready_i),
      .rx_dma_llr_rd_req_o        (llr_req),
      .dma_rx_llr_rd_beat_valid_i (llr_beat_valid_i),
      .rx_dma_llr_rd_beat_ready_o (llr_beat_ready),
      .dma_rx_llr_rd_beat_i       (llr_beat_i),
      .rx_dma_harq_rd_req_valid_o (harq_rd_req_valid),
      .dma_rx_harq_rd_req_ready_i (harq_rd_req_ready_i),
      .rx_dma_harq_rd_req_o       (harq_rd_req),
      .dma_rx_harq_rd_beat_valid_i(harq_rd_beat_valid_i),
      .rx_dma_harq_rd_beat_ready_o(harq_rd_beat_ready),
      .dma_rx_harq_rd_beat_i      (harq_rd_beat_i),
      .rx_dma_harq_wr_req_valid_o (harq_wr_req_valid),
      .dma_rx_harq_wr_req_ready_i (harq_wr_req_ready_i),
      .rx_dma_harq_wr_req_o       (harq_wr_req),
      .rx_dma_harq_wr_beat_valid_o(harq_wr_beat_valid),
      .dma_rx_harq_wr_beat_ready_i(harq_wr_beat_ready_i),
      .rx_dma_harq_wr_beat_o      (harq_wr_beat),
      .dma_rx_harq_wr_done_valid_i(harq_wr_done_valid_i),
      .dma_rx_harq_wr_done_i      (harq_wr_done_i),
      .ldr_llr_req_o              (llr_buf_req),
      .llr_ldr_rsp_i              (llr_buf_rsp_i),
      .ldr_dec_cb_valid_o         (cb_valid),
      .dec_ldr_cb_ready_i         (cb_ready_i),
      .ldr_dec_cb_o               (cb),
      .ldr_out_job_valid_o        (out_job_valid),
      .out_ldr_job_pop_i          (job_pop_i),
      .ldr_out_job_o              (out_job),
      .ldr_out_drop_o             (drop),
      .ldr_out_harq_busy_o        (harq_busy),
      .ldr_busy_o                 (busy)
  );

  // EVENTS
  logic job_fire;
  logic llr_req_fire;
  logic llr_beat_fire;
  logic harq_rd_fire;
  logic harq_rd_beat_fire;
  logic harq_wr_fire;
  logic harq_wr_beat_fire;

  assign job_fire          = job_valid_i && job_ready;
  assign llr_req_fire      = llr_req_valid && llr_req_ready_i;
  assign llr_beat_fire     = llr_beat_valid_i && llr_beat_ready;
  assign harq_rd_fire      = harq_rd_req_valid && harq_rd_req_ready_i;
  assign harq_rd_beat_fire = harq_rd_beat_valid_i && harq_rd_beat_ready;
  assign harq_wr_fire      = harq_wr_req_valid && harq_wr_req_ready_i;
  assign harq_wr_beat_fire = harq_wr_beat_valid && harq_wr_beat_ready_i;

  // GHOST READ CLIENTS
  // Each read request gets ceil(len/8) beats, the last one flagged.
  logic [   REQS-1:0][BEATS_W-1:0] llr_beats_q;
  logic [   REQS_W:0]              llr_wptr_q;
  logic [   REQS_W:0]              llr_rptr_q;
  logic [BEATS_W-1:0]              llr_count_q;
  logic [   REQS-1:0][BEATS_W-1:0] harq_beats_q;
  logic [   REQS_W:0]              harq_wptr_q;
  logic [   REQS_W:0]              harq_rptr_q;
  logic [BEATS_W-1:0]              harq_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llr_wptr_q   <= '0;
      llr_rptr_q   <= '0;
      llr_count_q  <= '0;
      harq_wptr_q  <= '0;
      harq_rptr_q  <= '0;
      harq_count_q <= '0;
    end else begin
      if (llr_req_fire) llr_wptr_q <= llr_wptr_q + 1'b1;
      if (llr_beat_fire) begin
        llr_count_q <= llr_beat_i.last ? '0 : llr_count_q + 1'b1;
        if (llr_beat_i.last) llr_rptr_q <= llr_rptr_q + 1'b1;
      end
      if (harq_rd_fire) harq_wptr_q <= harq_wptr_q + 1'b1;
      if (harq_rd_beat_fire) begin
        harq_count_q <= harq_rd_beat_i.last ? '0 : harq_count_q + 1'b1;
        if (harq_rd_beat_i.last) harq_rptr_q <= harq_rptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (llr_req_fire) llr_beats_q[llr_wptr_q[REQS_W-1:0]] <= BEATS_W'((llr_req.len + 20'd7) >> 3);
    if (harq_rd_fire) begin
      harq_beats_q[harq_wptr_q[REQS_W-1:0]] <= BEATS_W'((harq_rd_req.len + 20'd7) >> 3);
    end
  end

  // GHOST WRITE-BACKS
  // A write-back is open from its request until its done. The done may come at any time
  // after the request, earlier than the DMA would give it, which only adds behaviour.
  logic [COUNT_W-1:0] wb_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_open_q <= '0;
    end else begin
      wb_open_q <= wb_open_q + COUNT_W'(harq_wr_fire) - COUNT_W'(harq_wr_done_valid_i);
    end
  end

  // ENVIRONMENT
  // Jobs are valid turbo decode records with K = 40 and up to two code blocks. The DMA
  // answers each request with its own beats and holds two write-back requests at most.
  always_comb begin
    assume (rst_ni == started_q);
    assume (!job_valid_i || (job_i.opcode == OP_TURBO_DEC && job_i.c >= C_W'(1)
        && job_i.c <= C_W'(C_USED) && job_i.c_minus == '0 && job_i.filler <= F_W'(8)
        && job_i.k_plus == K_W'(K_USED) && job_i.f1_plus == K_W'(F1_USED)
        && job_i.f2_plus == K_W'(F2_USED) && job_i.e_switch <= job_i.c
        && job_i.e0 >= E_W'(1) && job_i.e0 <= E_W'(MAX_E)
        && job_i.e1 >= E_W'(1) && job_i.e1 <= E_W'(MAX_E)
        && job_i.cols >= COLS_W'(1) && job_i.cols <= COLS_W'(COLS_MAX)
        && job_i.max_iter >= ITER_W'(1) && job_i.max_iter <= ITER_W'(ITER_MAX)
        && job_i.input_addr < ADDR_W'(1 << ADDR_USED_W)
        && job_i.harq_addr < ADDR_W'(1 << ADDR_USED_W)));
    assume (!llr_beat_valid_i || (llr_wptr_q != llr_rptr_q
        && llr_beat_i.last == (llr_count_q == llr_beats_q[llr_rptr_q[REQS_W-1:0]] - 1'b1)));
    assume (!harq_rd_beat_valid_i || (harq_wptr_q != harq_rptr_q
        && harq_rd_beat_i.last == (harq_count_q == harq_beats_q[harq_rptr_q[REQS_W-1:0]] - 1'b1)));
    assume (!harq_wr_req_ready_i || wb_open_q < COUNT_W'(WB_OPEN_MAX));
    assume (!harq_wr_done_valid_i || wb_open_q != '0);
    assume (!job_pop_i || out_job_valid);
  end

`ifdef COVER
  // A busy, error-free environment for the cover task only, so that its traces stay short.
  always_comb begin
    assume (job_kill_i == '0);
    assume (!job_valid_i || (job_i.combine && job_i.c == C_W'(C_USED) && job_i.e0 == E_W'(8)
        && job_i.e1 == E_W'(8) && job_i.filler == '0));
    assume (llr_req_ready_i && harq_rd_req_ready_i && harq_wr_beat_ready_i && cb_ready_i);
    assume (llr_buf_rsp_i.free == 2'b11);
    assume (harq_rd_beat_valid_i == (harq_wptr_q != harq_rptr_q));
    assume (!harq_rd_beat_valid_i || !harq_rd_beat_i.err);
    assume (llr_beat_valid_i == (llr_wptr_q != llr_rptr_q));
    assume (!llr_beat_valid_i || !llr_beat_i.err);
  end
`endif

  // PROPERTIES
  // A HARQ gather request is issued only when no earlier write-back waits for its response.
  always_comb begin
    if (rst_ni) begin
      a_harq_order : assert (!(harq_rd_req_valid && wb_open_q != '0));
      a_open_count : assert (!(5'(wb_open_q) != u_loader.wb_pending_q));
      a_open_max : assert (!(wb_open_q > COUNT_W'(WB_OPEN_MAX)));
      c_gather_request : cover (harq_rd_fire);
      c_write_back_request : cover (harq_wr_fire);
      c_write_back_answered : cover (harq_wr_done_valid_i);
    end
  end

endmodule
