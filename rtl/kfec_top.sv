// Top level of the Kupang-FEC forward-error-correction subsystem.
module kfec_top
  import kfec_pkg::*;
#(
    parameter int unsigned LDPC_LANES = LDPC_Z_MAX  // lanes of the LDPC decoder, Z limit
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-LITE REGISTER PORT
    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [            2:0] s_axil_awprot_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
    input  logic [AXIL_STRB_W-1:0] s_axil_wstrb_i,
    output logic                   s_axil_bvalid_o,
    input  logic                   s_axil_bready_i,
    output logic [            1:0] s_axil_bresp_o,
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [            2:0] s_axil_arprot_i,
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,

    // AXI4 MANAGER
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic                  m_axi_awlock_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic                  m_axi_arlock_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,

    // INTERRUPT AND Q-CHANNEL
    output logic irq_o,
    input  logic qreqn_i,
    output logic qacceptn_o,
    output logic qdeny_o,
    output logic qactive_o
);

  // RESET
  logic rst_n;
  logic port_open_q;  // ports stay shut for the cycle in which the reset releases

  kfec_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      port_open_q <= 1'b0;
    end else begin
      port_open_q <= 1'b1;
    end
  end

  // REGISTER BANK AND QUEUES
  logic                                                         csr_port_idle;
  logic                                                         csr_access_pending;
  logic               [       NUM_QUEUES-1:0][      ADDR_W-1:0] csr_sched_sq_base;
  logic               [       NUM_QUEUES-1:0][      ADDR_W-1:0] csr_sched_cq_base;
  logic               [       NUM_QUEUES-1:0][ RING_LOG2_W-1:0] csr_sched_sq_log2;
  logic               [       NUM_QUEUES-1:0][ RING_LOG2_W-1:0] csr_sched_cq_log2;
  logic               [       NUM_QUEUES-1:0]                   csr_sched_ring_write;
  logic               [       NUM_QUEUES-1:0]                   csr_sched_sq_tail_write;
  logic               [       NUM_QUEUES-1:0]                   csr_sched_cq_head_write;
  logic               [       SQ_INDEX_W-1:0]                   csr_sched_index;
  logic               [       NUM_QUEUES-1:0]                   csr_sched_ctrl_write;
  logic                                                         csr_sched_ctrl_enable;
  logic                                                         csr_sched_ctrl_abort;
  kfec_queue_state_e  [       NUM_QUEUES-1:0]                   sched_csr_state;
  logic               [       NUM_QUEUES-1:0][  SQ_INDEX_W-1:0] sched_csr_sq_head;
  logic               [       NUM_QUEUES-1:0][  SQ_INDEX_W-1:0] sched_csr_sq_tail;
  logic               [       NUM_QUEUES-1:0][  SQ_INDEX_W-1:0] sched_csr_cq_head;
  logic               [       NUM_QUEUES-1:0][  SQ_INDEX_W-1:0] sched_csr_cq_tail;
  logic               [       NUM_QUEUES-1:0][ IN_FLIGHT_W-1:0] sched_csr_in_flight;
  logic               [       NUM_QUEUES-1:0][   DROPPED_W-1:0] sched_csr_dropped;
  logic               [       NUM_QUEUES-1:0]                   sched_csr_phase;
  logic               [       NUM_QUEUES-1:0][      ADDR_W-1:0] sched_csr_err_addr;
  logic               [       NUM_QUEUES-1:0][  ERR_KIND_W-1:0] sched_csr_err_kind;
  logic               [       NUM_QUEUES-1:0][  SQ_INDEX_W-1:0] sched_csr_err_index;
  logic               [       NUM_QUEUES-1:0]                   sched_csr_err_valid;
  logic               [            IRQ_W-1:0]                   csr_irq_enable;
  logic               [            IRQ_W-1:0]                   csr_irq_clear;
  logic               [       NUM_QUEUES-1:0][COAL_COUNT_W-1:0] csr_irq_coal_count;
  logic               [       NUM_QUEUES-1:0][COAL_TIMER_W-1:0] csr_irq_coal_timer;
  logic               [            IRQ_W-1:0]                   irq_csr_status;
  kfec_logmap_table_t [NUM_LOGMAP_TABLES-1:0]                   csr_fetch_logmap;
  logic               [       NUM_QUEUES-1:0]                   sched_irq_entry;
  logic               [       NUM_QUEUES-1:0]                   sched_irq_entry_error;
  logic               [       NUM_QUEUES-1:0]                   sched_irq_entry_full;
  logic               [       NUM_QUEUES-1:0]                   sched_irq_queue_error;
  logic                                                         sched_jobs_in_flight;
  logic                                                         sched_work_pending;
  logic                                                         irq_timer_running;
  logic                                                         sched_csr_retire_valid;
  logic               [          QUEUE_W-1:0]                   sched_csr_retire_queue;
  kfec_cqe_t                                                    sched_csr_retire_entry;

  logic                                                         sched_fetch_valid;
  logic                                                         fetch_sched_ready;
  kfec_dispatch_t                                               sched_fetch_dispatch;
  logic                                                         fetch_sched_result_valid;
  kfec_fetch_result_t                                           fetch_sched_result;
  logic                                                         tx_sched_result_valid;
  kfec_result_t                                                 tx_sched_result;
  logic                                                         rx_sched_result_valid;
  kfec_result_t                                                 rx_sched_result;
  logic               [         NUM_TAGS-1:0]                   job_kill;

  logic                                                         power_port_close;

  kfec_csr u_csr (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .s_axil_awvalid_i         (s_axil_awvalid_i),
      .s_axil_awready_o         (s_axil_awready_o),
      .s_axil_awaddr_i          (s_axil_awaddr_i),
      .s_axil_awprot_i          (s_axil_awprot_i),
      .s_axil_wvalid_i          (s_axil_wvalid_i),
      .s_axil_wready_o          (s_axil_wready_o),
      .s_axil_wdata_i           (s_axil_wdata_i),
      .s_axil_wstrb_i           (s_axil_wstrb_i),
      .s_axil_bvalid_o          (s_axil_bvalid_o),
      .s_axil_bready_i          (s_axil_bready_i),
      .s_axil_bresp_o           (s_axil_bresp_o),
      .s_axil_arvalid_i         (s_axil_arvalid_i),
      .s_axil_arready_o         (s_axil_arready_o),
      .s_axil_araddr_i          (s_axil_araddr_i),
      .s_axil_arprot_i          (s_axil_arprot_i),
      .s_axil_rvalid_o          (s_axil_rvalid_o),
      .s_axil_rready_i          (s_axil_rready_i),
      .s_axil_rdata_o           (s_axil_rdata_o),
      .s_axil_rresp_o           (s_axil_rresp_o),
      .csr_port_close_i         (!port_open_q || power_port_close),
      .csr_port_idle_o          (csr_port_idle),
      .csr_access_pending_o     (csr_access_pending),
      .csr_sched_sq_base_o      (csr_sched_sq_base),
      .csr_sched_cq_base_o      (csr_sched_cq_base),
      .csr_sched_sq_log2_o      (csr_sched_sq_log2),
      .csr_sched_cq_log2_o      (csr_sched_cq_log2),
      .csr_sched_ring_write_o   (csr_sched_ring_write),
      .csr_sched_sq_tail_write_o(csr_sched_sq_tail_write),
      .csr_sched_cq_head_write_o(csr_sched_cq_head_write),
      .csr_sched_index_o        (csr_sched_index),
      .csr_sched_ctrl_write_o   (csr_sched_ctrl_write),
      .csr_sched_ctrl_enable_o  (csr_sched_ctrl_enable),
      .csr_sched_ctrl_abort_o   (csr_sched_ctrl_abort),
      .sched_csr_state_i        (sched_csr_state),
      .sched_csr_sq_head_i      (sched_csr_sq_head),
      .sched_csr_sq_tail_i      (sched_csr_sq_tail),
      .sched_csr_cq_head_i      (sched_csr_cq_head),
      .sched_csr_cq_tail_i      (sched_csr_cq_tail),
      .sched_csr_in_flight_i    (sched_csr_in_flight),
      .sched_csr_dropped_i      (sched_csr_dropped),
      .sched_csr_phase_i        (sched_csr_phase),
      .sched_csr_err_addr_i     (sched_csr_err_addr),
      .sched_csr_err_kind_i     (sched_csr_err_kind),
      .sched_csr_err_index_i    (sched_csr_err_index),
      .sched_csr_err_valid_i    (sched_csr_err_valid),
      .csr_fetch_logmap_o       (csr_fetch_logmap),
      .csr_irq_enable_o         (csr_irq_enable),
      .csr_irq_clear_o          (csr_irq_clear),
      .csr_irq_coal_count_o     (csr_irq_coal_count),
      .csr_irq_coal_timer_o     (csr_irq_coal_timer),
      .irq_csr_status_i         (irq_csr_status),
      .sched_csr_retire_valid_i (sched_csr_retire_valid),
      .sched_csr_retire_queue_i (sched_csr_retire_queue),
      .sched_csr_retire_entry_i (sched_csr_retire_entry)
  );

  // DMA CLIENT BUSES
  logic              [NUM_RD_CLIENTS-1:0] client_dma_rd_req_valid;
  logic              [NUM_RD_CLIENTS-1:0] dma_client_rd_req_ready;
  kfec_dma_req_t     [NUM_RD_CLIENTS-1:0] client_dma_rd_req;
  logic              [NUM_RD_CLIENTS-1:0] dma_client_rd_beat_valid;
  logic              [NUM_RD_CLIENTS-1:0] client_dma_rd_beat_ready;
  kfec_dma_rd_beat_t [NUM_RD_CLIENTS-1:0] dma_client_rd_beat;
  logic              [NUM_WR_CLIENTS-1:0] client_dma_wr_req_valid;
  logic              [NUM_WR_CLIENTS-1:0] dma_client_wr_req_ready;
  kfec_dma_req_t     [NUM_WR_CLIENTS-1:0] client_dma_wr_req;
  logic              [NUM_WR_CLIENTS-1:0] client_dma_wr_beat_valid;
  logic              [NUM_WR_CLIENTS-1:0] dma_client_wr_beat_ready;
  kfec_dma_wr_beat_t [NUM_WR_CLIENTS-1:0] client_dma_wr_beat;
  logic              [NUM_WR_CLIENTS-1:0] dma_client_wr_done_valid;
  kfec_dma_wr_done_t [NUM_WR_CLIENTS-1:0] dma_client_wr_done;
  logic                                   dma_sched_rd_error_valid;
  kfec_dma_error_t                        dma_sched_rd_error;
  logic                                   dma_sched_wr_error_valid;
  kfec_dma_error_t                        dma_sched_wr_error;
  logic              [      NUM_TAGS-1:0] dma_rd_tag_busy;
  logic              [      NUM_TAGS-1:0] dma_wr_tag_busy;
  logic              [NUM_RD_CLIENTS-1:0] dma_rd_client_busy;
  logic              [NUM_WR_CLIENTS-1:0] dma_wr_client_busy;
  logic                                   dma_rd_busy;
  logic                                   dma_wr_busy;

  kfec_queue_sched u_queue_sched (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n),
      .csr_sched_sq_base_i       (csr_sched_sq_base),
      .csr_sched_cq_base_i       (csr_sched_cq_base),
      .csr_sched_sq_log2_i       (csr_sched_sq_log2),
      .csr_sched_cq_log2_i       (csr_sched_cq_log2),
      .csr_sched_ring_write_i    (csr_sched_ring_write),
      .csr_sched_sq_tail_write_i (csr_sched_sq_tail_write),
      .csr_sched_cq_head_write_i (csr_sched_cq_head_write),
      .csr_sched_index_i         (csr_sched_index),
      .csr_sched_ctrl_write_i    (csr_sched_ctrl_write),
      .csr_sched_ctrl_enable_i   (csr_sched_ctrl_enable),
      .csr_sched_ctrl_abort_i    (csr_sched_ctrl_abort),
      .sched_csr_state_o         (sched_csr_state),
      .sched_csr_sq_head_o       (sched_csr_sq_head),
      .sched_csr_sq_tail_o       (sched_csr_sq_tail),
      .sched_csr_cq_head_o       (sched_csr_cq_head),
      .sched_csr_cq_tail_o       (sched_csr_cq_tail),
      .sched_csr_in_flight_o     (sched_csr_in_flight),
      .sched_csr_dropped_o       (sched_csr_dropped),
      .sched_csr_phase_o         (sched_csr_phase),
      .sched_csr_err_addr_o      (sched_csr_err_addr),
      .sched_csr_err_kind_o      (sched_csr_err_kind),
      .sched_csr_err_index_o     (sched_csr_err_index),
      .sched_csr_err_valid_o     (sched_csr_err_valid),
      .sched_fetch_valid_o       (sched_fetch_valid),
      .fetch_sched_ready_i       (fetch_sched_ready),
      .sched_fetch_dispatch_o    (sched_fetch_dispatch),
      .fetch_sched_result_valid_i(fetch_sched_result_valid),
      .fetch_sched_result_i      (fetch_sched_result),
      .tx_sched_result_valid_i   (tx_sched_result_valid),
      .tx_sched_result_i         (tx_sched_result),
      .rx_sched_result_valid_i   (rx_sched_result_valid),
      .rx_sched_result_i         (rx_sched_result),
      .dma_sched_rd_error_valid_i(dma_sched_rd_error_valid),
      .dma_sched_rd_error_i      (dma_sched_rd_error),
      .dma_sched_wr_error_valid_i(dma_sched_wr_error_valid),
      .dma_sched_wr_error_i      (dma_sched_wr_error),
      .dma_rd_tag_busy_i         (dma_rd_tag_busy),
      .dma_wr_tag_busy_i         (dma_wr_tag_busy),
      .job_kill_o                (job_kill),
      .sched_dma_wr_req_valid_o  (client_dma_wr_req_valid[WR_CLIENT_CQE]),
      .dma_sched_wr_req_ready_i  (dma_client_wr_req_ready[WR_CLIENT_CQE]),
      .sched_dma_wr_req_o        (client_dma_wr_req[WR_CLIENT_CQE]),
      .sched_dma_wr_beat_valid_o (client_dma_wr_beat_valid[WR_CLIENT_CQE]),
      .dma_sched_wr_beat_ready_i (dma_client_wr_beat_ready[WR_CLIENT_CQE]),
      .sched_dma_wr_beat_o       (client_dma_wr_beat[WR_CLIENT_CQE]),
      .dma_sched_wr_done_valid_i (dma_client_wr_done_valid[WR_CLIENT_CQE]),
      .dma_sched_wr_done_i       (dma_client_wr_done[WR_CLIENT_CQE]),
      .sched_irq_entry_o         (sched_irq_entry),
      .sched_irq_entry_error_o   (sched_irq_entry_error),
      .sched_irq_entry_full_o    (sched_irq_entry_full),
      .sched_irq_queue_error_o   (sched_irq_queue_error),
      .sched_csr_retire_valid_o  (sched_csr_retire_valid),
      .sched_csr_retire_queue_o  (sched_csr_retire_queue),
      .sched_csr_retire_entry_o  (sched_csr_retire_entry),
      .sched_jobs_in_flight_o    (sched_jobs_in_flight),
      .sched_work_pending_o      (sched_work_pending)
  );

  kfec_irq u_irq (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .sched_irq_entry_i      (sched_irq_entry),
      .sched_irq_entry_error_i(sched_irq_entry_error),
      .sched_irq_entry_full_i (sched_irq_entry_full),
      .sched_irq_queue_error_i(sched_irq_queue_error),
      .csr_irq_enable_i       (csr_irq_enable),
      .csr_irq_clear_i        (csr_irq_clear),
      .csr_irq_coal_count_i   (csr_irq_coal_count),
      .csr_irq_coal_timer_i   (csr_irq_coal_timer),
      .irq_csr_status_o       (irq_csr_status),
      .irq_timer_running_o    (irq_timer_running),
      .irq_o                  (irq_o)
  );

  // UNIT CLOCKS
  logic                                fetch_clk;
  logic                                fetch_clk_en;
  logic                                tx_clk;
  logic                                tx_clk_en;
  logic                                dma_rd_clk;
  logic                                dma_rd_clk_en;
  logic                                dma_wr_clk;
  logic                                dma_wr_clk_en;

  // DESCRIPTOR FETCH
  logic                                fetch_tx_job_valid;
  logic                                tx_fetch_job_ready;
  kfec_job_t                           fetch_tx_job;
  logic                                fetch_rx_job_valid;
  logic                                rx_fetch_job_ready;
  kfec_job_t                           fetch_rx_job;
  logic                                fetch_busy;

  // LDPC CODE TABLES
  logic                                ldpc_fetch_alloc_ready;
  logic             [LDPC_TABLE_W-1:0] ldpc_fetch_alloc_index;
  logic                                fetch_ldpc_alloc_valid;
  logic             [       TAG_W-1:0] fetch_ldpc_alloc_tag;
  logic                                fetch_ldpc_entry_wr_en;
  logic             [LDPC_TABLE_W-1:0] fetch_ldpc_entry_wr_table;
  logic             [ LDPC_CIRC_W-1:0] fetch_ldpc_entry_wr_index;
  kfec_ldpc_entry_t                    fetch_ldpc_entry_wr;
  logic                                fetch_ldpc_free;
  logic             [LDPC_TABLE_W-1:0] fetch_ldpc_free_index;
  logic             [    NUM_TAGS-1:0] job_retire;

  // JOB RELEASE
  // The scheduler frees a tag in the cycle that the write response of its completion entry
  // arrives, which is the only completion write the DMA reports done on its client. A job that
  // a failed completion write of its queue drops is freed without this pulse.
  always_comb begin
    job_retire = '0;
    if (dma_client_wr_done_valid[WR_CLIENT_CQE]) begin
      job_retire[dma_client_wr_done[WR_CLIENT_CQE].tag] = 1'b1;
    end
  end

  kfec_desc_fetch #(
      .LDPC_LANES(LDPC_LANES)
  ) u_desc_fetch (
      .clk_i                      (fetch_clk),
      .rst_ni                     (rst_n),
      .job_kill_i                 (job_kill),
      .sched_fetch_valid_i        (sched_fetch_valid),
      .fetch_sched_ready_o        (fetch_sched_ready),
      .sched_fetch_dispatch_i     (sched_fetch_dispatch),
      .fetch_dma_rd_req_valid_o   (client_dma_rd_req_valid[RD_CLIENT_DESC]),
      .dma_fetch_rd_req_ready_i   (dma_client_rd_req_ready[RD_CLIENT_DESC]),
      .fetch_dma_rd_req_o         (client_dma_rd_req[RD_CLIENT_DESC]),
      .dma_fetch_rd_beat_valid_i  (dma_client_rd_beat_valid[RD_CLIENT_DESC]),
      .fetch_dma_rd_beat_ready_o  (client_dma_rd_beat_ready[RD_CLIENT_DESC]),
      .dma_fetch_rd_beat_i        (dma_client_rd_beat[RD_CLIENT_DESC]),
      .csr_fetch_logmap_i         (csr_fetch_logmap),
      .fetch_sched_result_valid_o (fetch_sched_result_valid),
      .fetch_sched_result_o       (fetch_sched_result),
      .fetch_tx_job_valid_o       (fetch_tx_job_valid),
      .tx_fetch_job_ready_i       (tx_fetch_job_ready),
      .fetch_tx_job_o             (fetch_tx_job),
      .fetch_rx_job_valid_o       (fetch_rx_job_valid),
      .rx_fetch_job_ready_i       (rx_fetch_job_ready),
      .fetch_rx_job_o             (fetch_rx_job),
      .fetch_busy_o               (fetch_busy),
      .fetch_ldpc_alloc_valid_o   (fetch_ldpc_alloc_valid),
      .ldpc_fetch_alloc_ready_i   (ldpc_fetch_alloc_ready),
      .fetch_ldpc_alloc_tag_o     (fetch_ldpc_alloc_tag),
      .ldpc_fetch_alloc_index_i   (ldpc_fetch_alloc_index),
      .fetch_ldpc_entry_wr_en_o   (fetch_ldpc_entry_wr_en),
      .fetch_ldpc_entry_wr_table_o(fetch_ldpc_entry_wr_table),
      .fetch_ldpc_entry_wr_index_o(fetch_ldpc_entry_wr_index),
      .fetch_ldpc_entry_wr_o      (fetch_ldpc_entry_wr),
      .fetch_ldpc_free_o          (fetch_ldpc_free),
      .fetch_ldpc_free_index_o    (fetch_ldpc_free_index)
  );

  // TRANSMIT PATH
  logic tx_busy;

  kfec_tx_path u_tx_path (
      .clk_i                  (tx_clk),
      .rst_ni                 (rst_n),
      .job_kill_i             (job_kill),
      .fetch_tx_job_valid_i   (fetch_tx_job_valid),
      .tx_fetch_job_ready_o   (tx_fetch_job_ready),
      .fetch_tx_job_i         (fetch_tx_job),
      .tx_dma_rd_req_valid_o  (client_dma_rd_req_valid[RD_CLIENT_TB]),
      .dma_tx_rd_req_ready_i  (dma_client_rd_req_ready[RD_CLIENT_TB]),
      .tx_dma_rd_req_o        (client_dma_rd_req[RD_CLIENT_TB]),
      .dma_tx_rd_beat_valid_i (dma_client_rd_beat_valid[RD_CLIENT_TB]),
      .tx_dma_rd_beat_ready_o (client_dma_rd_beat_ready[RD_CLIENT_TB]),
      .dma_tx_rd_beat_i       (dma_client_rd_beat[RD_CLIENT_TB]),
      .tx_dma_wr_req_valid_o  (client_dma_wr_req_valid[WR_CLIENT_CODED]),
      .dma_tx_wr_req_ready_i  (dma_client_wr_req_ready[WR_CLIENT_CODED]),
      .tx_dma_wr_req_o        (client_dma_wr_req[WR_CLIENT_CODED]),
      .tx_dma_wr_beat_valid_o (client_dma_wr_beat_valid[WR_CLIENT_CODED]),
      .dma_tx_wr_beat_ready_i (dma_client_wr_beat_ready[WR_CLIENT_CODED]),
      .tx_dma_wr_beat_o       (client_dma_wr_beat[WR_CLIENT_CODED]),
      .dma_tx_wr_done_valid_i (dma_client_wr_done_valid[WR_CLIENT_CODED]),
      .dma_tx_wr_done_i       (dma_client_wr_done[WR_CLIENT_CODED]),
      .tx_sched_result_valid_o(tx_sched_result_valid),
      .tx_sched_result_o      (tx_sched_result),
      .tx_busy_o              (tx_busy)
  );

  // RECEIVE PATH
  logic rx_busy;

  kfec_rx_path #(
      .LDPC_LANES(LDPC_LANES)
  ) u_rx_path (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_n),
      .job_kill_i                 (job_kill),
      .job_retire_i               (job_retire),
      .fetch_ldpc_alloc_valid_i   (fetch_ldpc_alloc_valid),
      .ldpc_fetch_alloc_ready_o   (ldpc_fetch_alloc_ready),
      .fetch_ldpc_alloc_tag_i     (fetch_ldpc_alloc_tag),
      .ldpc_fetch_alloc_index_o   (ldpc_fetch_alloc_index),
      .fetch_ldpc_entry_wr_en_i   (fetch_ldpc_entry_wr_en),
      .fetch_ldpc_entry_wr_table_i(fetch_ldpc_entry_wr_table),
      .fetch_ldpc_entry_wr_index_i(fetch_ldpc_entry_wr_index),
      .fetch_ldpc_entry_wr_i      (fetch_ldpc_entry_wr),
      .fetch_ldpc_free_i          (fetch_ldpc_free),
      .fetch_ldpc_free_index_i    (fetch_ldpc_free_index),
      .fetch_rx_job_valid_i       (fetch_rx_job_valid),
      .rx_fetch_job_ready_o       (rx_fetch_job_ready),
      .fetch_rx_job_i             (fetch_rx_job),
      .rx_dma_llr_rd_req_valid_o  (client_dma_rd_req_valid[RD_CLIENT_LLR]),
      .dma_rx_llr_rd_req_ready_i  (dma_client_rd_req_ready[RD_CLIENT_LLR]),
      .rx_dma_llr_rd_req_o        (client_dma_rd_req[RD_CLIENT_LLR]),
      .dma_rx_llr_rd_beat_valid_i (dma_client_rd_beat_valid[RD_CLIENT_LLR]),
      .rx_dma_llr_rd_beat_ready_o (client_dma_rd_beat_ready[RD_CLIENT_LLR]),
      .dma_rx_llr_rd_beat_i       (dma_client_rd_beat[RD_CLIENT_LLR]),
      .rx_dma_harq_rd_req_valid_o (client_dma_rd_req_valid[RD_CLIENT_HARQ]),
      .dma_rx_harq_rd_req_ready_i (dma_client_rd_req_ready[RD_CLIENT_HARQ]),
      .rx_dma_harq_rd_req_o       (client_dma_rd_req[RD_CLIENT_HARQ]),
      .dma_rx_harq_rd_beat_valid_i(dma_client_rd_beat_valid[RD_CLIENT_HARQ]),
      .rx_dma_harq_rd_beat_ready_o(client_dma_rd_beat_ready[RD_CLIENT_HARQ]),
      .dma_rx_harq_rd_beat_i      (dma_client_rd_beat[RD_CLIENT_HARQ]),
      .rx_dma_harq_wr_req_valid_o (client_dma_wr_req_valid[WR_CLIENT_HARQ]),
      .dma_rx_harq_wr_req_ready_i (dma_client_wr_req_ready[WR_CLIENT_HARQ]),
      .rx_dma_harq_wr_req_o       (client_dma_wr_req[WR_CLIENT_HARQ]),
      .rx_dma_harq_wr_beat_valid_o(client_dma_wr_beat_valid[WR_CLIENT_HARQ]),
      .dma_rx_harq_wr_beat_ready_i(dma_client_wr_beat_ready[WR_CLIENT_HARQ]),
      .rx_dma_harq_wr_beat_o      (client_dma_wr_beat[WR_CLIENT_HARQ]),
      .dma_rx_harq_wr_done_valid_i(dma_client_wr_done_valid[WR_CLIENT_HARQ]),
      .dma_rx_harq_wr_done_i      (dma_client_wr_done[WR_CLIENT_HARQ]),
      .rx_dma_hard_wr_req_valid_o (client_dma_wr_req_valid[WR_CLIENT_HARD]),
      .dma_rx_hard_wr_req_ready_i (dma_client_wr_req_ready[WR_CLIENT_HARD]),
      .rx_dma_hard_wr_req_o       (client_dma_wr_req[WR_CLIENT_HARD]),
      .rx_dma_hard_wr_beat_valid_o(client_dma_wr_beat_valid[WR_CLIENT_HARD]),
      .dma_rx_hard_wr_beat_ready_i(dma_client_wr_beat_ready[WR_CLIENT_HARD]),
      .rx_dma_hard_wr_beat_o      (client_dma_wr_beat[WR_CLIENT_HARD]),
      .dma_rx_hard_wr_done_valid_i(dma_client_wr_done_valid[WR_CLIENT_HARD]),
      .dma_rx_hard_wr_done_i      (dma_client_wr_done[WR_CLIENT_HARD]),
      .rx_sched_result_valid_o    (rx_sched_result_valid),
      .rx_sched_result_o          (rx_sched_result),
      .rx_busy_o                  (rx_busy)
  );

  // DMA
  kfec_dma_rd u_dma_rd (
      .clk_i                     (dma_rd_clk),
      .rst_ni                    (rst_n),
      .job_kill_i                (job_kill),
      .client_dma_rd_req_valid_i (client_dma_rd_req_valid),
      .dma_client_rd_req_ready_o (dma_client_rd_req_ready),
      .client_dma_rd_req_i       (client_dma_rd_req),
      .dma_client_rd_beat_valid_o(dma_client_rd_beat_valid),
      .client_dma_rd_beat_ready_i(client_dma_rd_beat_ready),
      .dma_client_rd_beat_o      (dma_client_rd_beat),
      .m_axi_arid_o              (m_axi_arid_o),
      .m_axi_araddr_o            (m_axi_araddr_o),
      .m_axi_arlen_o             (m_axi_arlen_o),
      .m_axi_arsize_o            (m_axi_arsize_o),
      .m_axi_arburst_o           (m_axi_arburst_o),
      .m_axi_arlock_o            (m_axi_arlock_o),
      .m_axi_arcache_o           (m_axi_arcache_o),
      .m_axi_arprot_o            (m_axi_arprot_o),
      .m_axi_arvalid_o           (m_axi_arvalid_o),
      .m_axi_arready_i           (m_axi_arready_i),
      .m_axi_rid_i               (m_axi_rid_i),
      .m_axi_rdata_i             (m_axi_rdata_i),
      .m_axi_rresp_i             (m_axi_rresp_i),
      .m_axi_rlast_i             (m_axi_rlast_i),
      .m_axi_rvalid_i            (m_axi_rvalid_i),
      .m_axi_rready_o            (m_axi_rready_o),
      .dma_sched_rd_error_valid_o(dma_sched_rd_error_valid),
      .dma_sched_rd_error_o      (dma_sched_rd_error),
      .dma_rd_tag_busy_o         (dma_rd_tag_busy),
      .dma_rd_client_busy_o      (dma_rd_client_busy),
      .dma_rd_busy_o             (dma_rd_busy)
  );

  kfec_dma_wr u_dma_wr (
      .clk_i                     (dma_wr_clk),
      .rst_ni                    (rst_n),
      .job_kill_i                (job_kill),
      .client_dma_wr_req_valid_i (client_dma_wr_req_valid),
      .dma_client_wr_req_ready_o (dma_client_wr_req_ready),
      .client_dma_wr_req_i       (client_dma_wr_req),
      .client_dma_wr_beat_valid_i(client_dma_wr_beat_valid),
      .dma_client_wr_beat_ready_o(dma_client_wr_beat_ready),
      .client_dma_wr_beat_i      (client_dma_wr_beat),
      .dma_client_wr_done_valid_o(dma_client_wr_done_valid),
      .dma_client_wr_done_o      (dma_client_wr_done),
      .m_axi_awid_o              (m_axi_awid_o),
      .m_axi_awaddr_o            (m_axi_awaddr_o),
      .m_axi_awlen_o             (m_axi_awlen_o),
      .m_axi_awsize_o            (m_axi_awsize_o),
      .m_axi_awburst_o           (m_axi_awburst_o),
      .m_axi_awlock_o            (m_axi_awlock_o),
      .m_axi_awcache_o           (m_axi_awcache_o),
      .m_axi_awprot_o            (m_axi_awprot_o),
      .m_axi_awvalid_o           (m_axi_awvalid_o),
      .m_axi_awready_i           (m_axi_awready_i),
      .m_axi_wdata_o             (m_axi_wdata_o),
      .m_axi_wstrb_o             (m_axi_wstrb_o),
      .m_axi_wlast_o             (m_axi_wlast_o),
      .m_axi_wvalid_o            (m_axi_wvalid_o),
      .m_axi_wready_i            (m_axi_wready_i),
      .m_axi_bid_i               (m_axi_bid_i),
      .m_axi_bresp_i             (m_axi_bresp_i),
      .m_axi_bvalid_i            (m_axi_bvalid_i),
      .m_axi_bready_o            (m_axi_bready_o),
      .dma_sched_wr_error_valid_o(dma_sched_wr_error_valid),
      .dma_sched_wr_error_o      (dma_sched_wr_error),
      .dma_wr_tag_busy_o         (dma_wr_tag_busy),
      .dma_wr_client_busy_o      (dma_wr_client_busy),
      .dma_wr_busy_o             (dma_wr_busy)
  );

  // UNIT CLOCK GATES
  // A unit wakes on a request at its inputs or on its own busy flag. Units that take the
  // kill vector also wake on any kill, so that they drop a killed tag they hold.
  logic kill_any;
  logic fetch_wake;
  logic tx_wake;
  logic dma_rd_wake;
  logic dma_wr_wake;

  assign kill_any = |job_kill;
  assign fetch_wake = fetch_busy || sched_fetch_valid || dma_client_rd_beat_valid[RD_CLIENT_DESC]
      || kill_any;
  assign tx_wake = tx_busy || fetch_tx_job_valid || dma_client_rd_beat_valid[RD_CLIENT_TB]
      || dma_client_wr_done_valid[WR_CLIENT_CODED] || kill_any;
  assign dma_rd_wake = dma_rd_busy || (|client_dma_rd_req_valid) || m_axi_rvalid_i || kill_any;
  assign dma_wr_wake = dma_wr_busy || (|client_dma_wr_req_valid) || (|client_dma_wr_beat_valid)
      || m_axi_bvalid_i || kill_any;

  kfec_unit_clock u_fetch_clock (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .wake_i  (fetch_wake),
      .clk_o   (fetch_clk),
      .clk_en_o(fetch_clk_en)
  );

  kfec_unit_clock u_tx_clock (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .wake_i  (tx_wake),
      .clk_o   (tx_clk),
      .clk_en_o(tx_clk_en)
  );

  kfec_unit_clock u_dma_rd_clock (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .wake_i  (dma_rd_wake),
      .clk_o   (dma_rd_clk),
      .clk_en_o(dma_rd_clk_en)
  );

  kfec_unit_clock u_dma_wr_clock (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .wake_i  (dma_wr_wake),
      .clk_o   (dma_wr_clk),
      .clk_en_o(dma_wr_clk_en)
  );

  // Q-CHANNEL
  localparam int unsigned POWER_UNITS = 3;

  kfec_power_ctrl #(
      .NUM_UNITS(POWER_UNITS)
  ) u_power_ctrl (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .qreqn_i               (qreqn_i),
      .qacceptn_o            (qacceptn_o),
      .qdeny_o               (qdeny_o),
      .qactive_o             (qactive_o),
      .csr_access_pending_i  (csr_access_pending),
      .csr_port_idle_i       (csr_port_idle),
      .power_port_close_o    (power_port_close),
      .sched_jobs_in_flight_i(sched_jobs_in_flight),
      .sched_work_pending_i  (sched_work_pending),
      .irq_timer_running_i   (irq_timer_running),
      .dma_rd_busy_i         (dma_rd_busy),
      .dma_wr_busy_i         (dma_wr_busy),
      .unit_busy_i           ({fetch_busy, tx_busy, rx_busy})
  );

endmodule
