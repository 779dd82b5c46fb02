// Free inputs of the formal harnesses, grouped so that each is registered in one place.
package kfec_formal_pkg;
  import kfec_pkg::*;

  // QUEUE SCHEDULER ENVIRONMENT
  typedef struct packed {
    logic [NUM_QUEUES-1:0] ring_write;
    logic [NUM_QUEUES-1:0] sq_tail_write;
    logic [NUM_QUEUES-1:0] cq_head_write;
    logic [SQ_INDEX_W-1:0] index;
    logic [NUM_QUEUES-1:0] ctrl_write;
    logic                  ctrl_enable;
    logic                  ctrl_abort;
    logic                  fetch_ready;
    logic                  fetch_result_valid;
    kfec_fetch_result_t    fetch_result;
    logic                  tx_result_valid;
    kfec_result_t          tx_result;
    logic                  rx_result_valid;
    kfec_result_t          rx_result;
    logic                  rd_error_valid;
    kfec_dma_error_t       rd_error;
    logic                  wr_error_valid;
    kfec_dma_error_t       wr_error;
    logic [NUM_TAGS-1:0]   rd_tag_busy;
    logic [NUM_TAGS-1:0]   wr_tag_busy;
    logic                  req_ready;
    logic                  beat_ready;
    logic                  done_valid;
    kfec_dma_wr_done_t     done;
  } kfec_sched_env_t;

endpackage
