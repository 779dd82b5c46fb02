// Ordering and handshake rules of the descriptor fetch, bound into kfec_desc_fetch.
module kfec_desc_fetch_checker
  import kfec_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic               [NUM_TAGS-1:0] job_kill_i,
    input logic                              sched_fetch_valid_i,
    input logic                              fetch_sched_ready_o,
    input kfec_dispatch_t                    sched_fetch_dispatch_i,
    input logic                              fetch_dma_rd_req_valid_o,
    input logic                              dma_fetch_rd_req_ready_i,
    input kfec_dma_req_t                     fetch_dma_rd_req_o,
    input logic                              dma_fetch_rd_beat_valid_i,
    input logic                              fetch_dma_rd_beat_ready_o,
    input logic                              beat_last_i,
    input logic                              fetch_sched_result_valid_o,
    input kfec_fetch_result_t                fetch_sched_result_o,
    input logic                              fetch_tx_job_valid_o,
    input logic                              tx_fetch_job_ready_i,
    input kfec_job_t                         fetch_tx_job_o,
    input logic                              fetch_rx_job_valid_o,
    input logic                              rx_fetch_job_ready_i,
    input kfec_job_t                         fetch_rx_job_o,

    input kfec_logmap_table_t [NUM_LOGMAP_TABLES-1:0] csr_fetch_logmap_i,
    input logic               [                  7:0] desc_flags_i         // of the job offered
);

  localparam int unsigned TRACK = 8;
  localparam int unsigned TRACK_IDX_W = $clog2(TRACK);
  localparam int unsigned DESC_BEATS = DESC_BYTES / AXI_STRB_W;

  logic dispatch_handshake;
  logic tx_handshake;
  logic rx_handshake;
  logic beat_handshake;

  assign dispatch_handshake = sched_fetch_valid_i && fetch_sched_ready_o;
  assign tx_handshake = fetch_tx_job_valid_o && tx_fetch_job_ready_i;
  assign rx_handshake = fetch_rx_job_valid_o && rx_fetch_job_ready_i;
  assign beat_handshake = dma_fetch_rd_beat_valid_i && fetch_dma_rd_beat_ready_o;

  // CHECK ENABLE
  // Flops behind an internal reset net keep their random initial values until the first
  // clock edge, so no property is checked at that edge.
  bit checks_on;

  initial begin
    checks_on = 1'b0;
    @(posedge clk_i);
    @(negedge clk_i);
    checks_on = 1'b1;
  end

  // RESET WINDOW
  // Low in reset and in the first cycle after it.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // DISPATCH ORDER
  logic [    TRACK-1:0][TAG_W-1:0] tag_q;
  logic [TRACK_IDX_W:0]            wptr_q;
  logic [TRACK_IDX_W:0]            rptr_q;
  logic [    TAG_W-1:0]            oldest_tag;
  logic                            job_owed_q;  // an OK result whose job has not left
  logic [    TAG_W-1:0]            job_tag_q;
  logic [          2:0]            beat_q;
  logic [ NUM_TAGS-1:0]            kill_q;
  logic                            result_ok;
  logic [    TAG_W-1:0]            owed_tag;
  logic [    TAG_W-1:0]            offered_tag;

  assign oldest_tag = tag_q[rptr_q[TRACK_IDX_W-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q <= '0;
      rptr_q <= '0;
      job_owed_q <= 1'b0;
      beat_q <= '0;
      kill_q <= '0;
    end else begin
      kill_q <= job_kill_i;
      if (dispatch_handshake) wptr_q <= wptr_q + 1'b1;
      if (fetch_sched_result_valid_o) rptr_q <= rptr_q + 1'b1;
      if (beat_handshake) beat_q <= beat_q + 1'b1;
      if (result_ok || tx_handshake || rx_handshake) begin
        job_owed_q <= (result_ok || job_owed_q) && !(tx_handshake || rx_handshake);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dispatch_handshake) tag_q[wptr_q[TRACK_IDX_W-1:0]] <= sched_fetch_dispatch_i.tag;
    if (fetch_sched_result_valid_o) job_tag_q <= fetch_sched_result_o.tag;
  end

  a_quiet_in_reset :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    !active_q |-> !fetch_sched_ready_o && !fetch_dma_rd_beat_ready_o && !fetch_dma_rd_req_valid_o)
  else $error("descriptor fetch accepts or requests in reset");

  a_dispatch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    sched_fetch_valid_i && !fetch_sched_ready_o |=> sched_fetch_valid_i
                                                    && $stable(
      sched_fetch_dispatch_i
  ))
  else $error("dispatch changed before ready");

  a_dispatch_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    sched_fetch_valid_i |-> sched_fetch_dispatch_i.desc_addr[5:0] == '0)
  else $error("descriptor address not aligned to 64 bytes");

  a_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_dma_rd_req_valid_o && !dma_fetch_rd_req_ready_i |=> fetch_dma_rd_req_valid_o
                                                              && $stable(
      fetch_dma_rd_req_o
  ))
  else $error("descriptor read request changed before ready");

  a_request_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_dma_rd_req_valid_o |-> fetch_dma_rd_req_o.len == DMA_LEN_W'(DESC_BYTES))
  else $error("descriptor read of the wrong length");

  a_descriptor_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    beat_handshake |-> beat_last_i == (beat_q == 3'(DESC_BEATS - 1)))
  else $error("descriptor read not eight beats");

  a_result_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_sched_result_valid_o |-> wptr_q != rptr_q && fetch_sched_result_o.tag == oldest_tag)
  else $error("fetch result for tag %0d out of dispatch order", fetch_sched_result_o.tag);

  a_result_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_sched_result_valid_o |-> fetch_sched_result_o.status inside {STATUS_OK,
        STATUS_DESC_ERROR, STATUS_BUS_ERROR, STATUS_ABORTED})
  else $error("fetch result with status %0d", fetch_sched_result_o.status);

  a_bus_error_sw_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_sched_result_valid_o && fetch_sched_result_o.status == STATUS_BUS_ERROR
    |-> fetch_sched_result_o.sw_tag == '0)
  else $error("software tag given with a fetch bus error");

  // JOBS
  a_one_path :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !(fetch_tx_job_valid_o && fetch_rx_job_valid_o))
  else $error("job offered to both paths");

  // The job is offered from the cycle of its result on.
  assign result_ok = fetch_sched_result_valid_o && fetch_sched_result_o.status == STATUS_OK;
  assign owed_tag = fetch_sched_result_valid_o ? fetch_sched_result_o.tag : job_tag_q;
  assign offered_tag = fetch_tx_job_valid_o ? fetch_tx_job_o.tag : fetch_rx_job_o.tag;

  a_job_after_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_tx_job_valid_o || fetch_rx_job_valid_o |-> (job_owed_q || result_ok)
    && offered_tag == owed_tag)
  else $error("job offered without its OK result");

  a_one_job_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_sched_result_valid_o |-> !job_owed_q || tx_handshake || rx_handshake)
  else $error("result while a job waits for its path");

  a_tx_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_tx_job_valid_o && !tx_fetch_job_ready_i |=> fetch_tx_job_valid_o
                                                      && $stable(
      fetch_tx_job_o
  ))
  else $error("TX job changed before ready");

  a_rx_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_rx_job_valid_o && !rx_fetch_job_ready_i |=> fetch_rx_job_valid_o
                                                      && $stable(
      fetch_rx_job_o
  ))
  else $error("RX job changed before ready");

  a_tx_opcode :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_tx_job_valid_o |-> fetch_tx_job_o.opcode inside {OP_TURBO_ENC, OP_CC_ENC}
    && fetch_tx_job_o.e_switch <= fetch_tx_job_o.c)
  else $error("TX job with a decode opcode");

  a_rx_opcode :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_rx_job_valid_o |-> fetch_rx_job_o.opcode inside {OP_TURBO_DEC, OP_CC_DEC}
    && fetch_rx_job_o.e_switch <= fetch_rx_job_o.c)
  else $error("RX job with an encode opcode");

  // A job is offered from the cycle of its OK result, and the kill seen there is the one
  // sampled at the decision.
  a_no_killed_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    result_ok |-> !kill_q[fetch_sched_result_o.tag])
  else $error("job of a killed tag offered");

  // LOG-MAP TABLE
  // Every table register is sampled when a descriptor's first beat is taken, and the job
  // carries the one its flags select, so a later write must not reach it.
  kfec_logmap_table_t [NUM_LOGMAP_TABLES-1:0] logmap_at_copy_q;
  kfec_logmap_t                               rx_logmap_expected;

  always_ff @(posedge clk_i) begin
    if (beat_handshake && beat_q == '0) logmap_at_copy_q <= csr_fetch_logmap_i;
  end

  always_comb begin
    rx_logmap_expected = '0;
    if (fetch_rx_job_o.opcode == OP_TURBO_DEC) begin
      rx_logmap_expected.enable = desc_flags_i[FLAG_LOGMAP];
      rx_logmap_expected.correction = logmap_at_copy_q[desc_flags_i[FLAG_TABLE_LSB+:LOGMAP_SEL_W]];
    end
  end

  a_rx_logmap :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_rx_job_valid_o |-> fetch_rx_job_o.logmap == rx_logmap_expected)
  else
    $error(
        "RX job carries log-MAP mode %h, expected %h", fetch_rx_job_o.logmap, rx_logmap_expected
    );

  a_tx_logmap_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_tx_job_valid_o |-> fetch_tx_job_o.logmap == '0)
  else $error("TX job carries a log-MAP mode");

endmodule

bind kfec_desc_fetch kfec_desc_fetch_checker u_desc_fetch_checker (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .job_kill_i                (job_kill_i),
    .sched_fetch_valid_i       (sched_fetch_valid_i),
    .fetch_sched_ready_o       (fetch_sched_ready_o),
    .sched_fetch_dispatch_i    (sched_fetch_dispatch_i),
    .fetch_dma_rd_req_valid_o  (fetch_dma_rd_req_valid_o),
    .dma_fetch_rd_req_ready_i  (dma_fetch_rd_req_ready_i),
    .fetch_dma_rd_req_o        (fetch_dma_rd_req_o),
    .dma_fetch_rd_beat_valid_i (dma_fetch_rd_beat_valid_i),
    .fetch_dma_rd_beat_ready_o (fetch_dma_rd_beat_ready_o),
    .beat_last_i               (dma_fetch_rd_beat_i.last),
    .fetch_sched_result_valid_o(fetch_sched_result_valid_o),
    .fetch_sched_result_o      (fetch_sched_result_o),
    .fetch_tx_job_valid_o      (fetch_tx_job_valid_o),
    .tx_fetch_job_ready_i      (tx_fetch_job_ready_i),
    .fetch_tx_job_o            (fetch_tx_job_o),
    .fetch_rx_job_valid_o      (fetch_rx_job_valid_o),
    .rx_fetch_job_ready_i      (rx_fetch_job_ready_i),
    .fetch_rx_job_o            (fetch_rx_job_o),
    .csr_fetch_logmap_i        (csr_fetch_logmap_i),
    .desc_flags_i              (desc.flags)
);
