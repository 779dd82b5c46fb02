// Stream and job checks at the ports of the receive path, bound into kfec_rx_path.
// The records are passed whole, and only some of their fields are checked.
// verilator lint_off UNUSEDSIGNAL
module kfec_rx_checker
  import kfec_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic              [NUM_TAGS-1:0] job_kill_i,
    input logic                             fetch_rx_job_valid_i,
    input logic                             rx_fetch_job_ready_o,
    input kfec_job_t                        fetch_rx_job_i,
    input logic                             rx_dma_llr_rd_req_valid_o,
    input logic                             dma_rx_llr_rd_req_ready_i,
    input kfec_dma_req_t                    rx_dma_llr_rd_req_o,
    input logic                             dma_rx_llr_rd_beat_valid_i,
    input logic                             rx_dma_llr_rd_beat_ready_o,
    input logic                             rx_dma_harq_rd_req_valid_o,
    input logic                             dma_rx_harq_rd_req_ready_i,
    input kfec_dma_req_t                    rx_dma_harq_rd_req_o,
    input logic                             dma_rx_harq_rd_beat_valid_i,
    input logic                             rx_dma_harq_rd_beat_ready_o,
    input logic                             rx_dma_harq_wr_req_valid_o,
    input logic                             dma_rx_harq_wr_req_ready_i,
    input kfec_dma_req_t                    rx_dma_harq_wr_req_o,
    input logic                             rx_dma_harq_wr_beat_valid_o,
    input logic                             dma_rx_harq_wr_beat_ready_i,
    input kfec_dma_wr_beat_t                rx_dma_harq_wr_beat_o,
    input logic                             dma_rx_harq_wr_done_valid_i,
    input logic                             rx_dma_hard_wr_req_valid_o,
    input logic                             dma_rx_hard_wr_req_ready_i,
    input kfec_dma_req_t                    rx_dma_hard_wr_req_o,
    input logic                             rx_dma_hard_wr_beat_valid_o,
    input logic                             dma_rx_hard_wr_beat_ready_i,
    input kfec_dma_wr_beat_t                rx_dma_hard_wr_beat_o,
    input logic                             dma_rx_hard_wr_done_valid_i,
    input logic                             rx_sched_result_valid_o,
    input kfec_result_t                     rx_sched_result_o,
    input logic                             rx_busy_o,
    // decoder select
    input logic                             ldr_turbo_cb_valid,
    input logic                             turbo_ldr_cb_ready,
    input logic                             ldr_vit_cb_valid,
    input logic                             vit_ldr_cb_ready,
    input logic                             turbo_open_q,
    input logic                             vit_open_q,
    input logic                             vit_sel_q,
    input logic                             ldr_ldpc_cb_valid,
    input logic                             ldpc_ldr_cb_ready,
    input logic                             ldpc_open_q,
    input logic                             ldpc_sel_q,
    input logic                             ldpc_llr_claim,
    input logic                             ldpc_llr_release,
    input logic                             ldpc_llr_rd_en,
    input logic                             ldpc_out_valid,
    input logic                             out_ldpc_ready,
    input logic                             turbo_llr_claim,
    input logic                             turbo_llr_release,
    input logic                             turbo_llr_rd_en,
    input logic                             vit_llr_claim,
    input logic                             vit_llr_release,
    input logic                             vit_llr_rd_en,
    input logic                             dec_out_valid,
    input logic                             out_dec_ready,
    input logic                             vit_out_valid,
    input logic                             out_vit_ready
);

  localparam int unsigned JOBS_W = $clog2(NUM_TAGS) + 1;
  localparam int unsigned WR_OPEN_W = 6;

  // CHECK ENABLE
  bit   checks_on;
  logic check_q;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  (check_q)
  );

  // VALID AND READY
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    fetch_rx_job_valid_i && !rx_fetch_job_ready_o |=>
      fetch_rx_job_valid_i && $stable(
      fetch_rx_job_i
  ))
  else $error("job offer changed before it was taken");

  a_llr_req_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    rx_dma_llr_rd_req_valid_o && !dma_rx_llr_rd_req_ready_i |=>
      rx_dma_llr_rd_req_valid_o && $stable(
      rx_dma_llr_rd_req_o
  ))
  else $error("LLR read request changed before it was taken");

  a_harq_rd_req_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    rx_dma_harq_rd_req_valid_o && !dma_rx_harq_rd_req_ready_i |=>
      rx_dma_harq_rd_req_valid_o && $stable(
      rx_dma_harq_rd_req_o
  ))
  else $error("HARQ read request changed before it was taken");

  a_harq_wr_req_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    rx_dma_harq_wr_req_valid_o && !dma_rx_harq_wr_req_ready_i |=>
      rx_dma_harq_wr_req_valid_o && $stable(
      rx_dma_harq_wr_req_o
  ))
  else $error("HARQ write request changed before it was taken");

  a_harq_wr_beat_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    rx_dma_harq_wr_beat_valid_o && !dma_rx_harq_wr_beat_ready_i |=>
      rx_dma_harq_wr_beat_valid_o && $stable(
      rx_dma_harq_wr_beat_o
  ))
  else $error("HARQ write beat changed before it was taken");

  a_hard_wr_req_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    rx_dma_hard_wr_req_valid_o && !dma_rx_hard_wr_req_ready_i |=>
      rx_dma_hard_wr_req_valid_o && $stable(
      rx_dma_hard_wr_req_o
  ))
  else $error("hard-bit write request changed before it was taken");

  a_hard_wr_beat_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    rx_dma_hard_wr_beat_valid_o && !dma_rx_hard_wr_beat_ready_i |=>
      rx_dma_hard_wr_beat_valid_o && $stable(
      rx_dma_hard_wr_beat_o
  ))
  else $error("hard-bit write beat changed before it was taken");

  a_request_lengths :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    (rx_dma_llr_rd_req_valid_o -> rx_dma_llr_rd_req_o.len != '0)
      && (rx_dma_harq_rd_req_valid_o -> rx_dma_harq_rd_req_o.len != '0)
      && (rx_dma_harq_wr_req_valid_o -> rx_dma_harq_wr_req_o.len[2:0] == '0)
      && (rx_dma_hard_wr_req_valid_o -> rx_dma_hard_wr_req_o.len != '0))
  else $error("DMA request of a bad length");

  // JOBS
  a_decode_only :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    fetch_rx_job_valid_i |-> fetch_rx_job_i.opcode inside {OP_TURBO_DEC, OP_CC_DEC, OP_LDPC_DEC})
  else $error("receive path offered opcode %0d", fetch_rx_job_i.opcode);

  // The descriptor check leaves a convolutional job one block without filler
  // and without HARQ combining.
  a_cc_job :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    fetch_rx_job_valid_i && (fetch_rx_job_i.opcode == OP_CC_DEC) |-> (fetch_rx_job_i.c == C_W'(1))
      && (fetch_rx_job_i.c_minus == '0) && (fetch_rx_job_i.filler == '0)
      && !fetch_rx_job_i.combine && (fetch_rx_job_i.k_plus >= K_W'(CC_K_MIN))
      && (fetch_rx_job_i.k_plus <= K_W'(CC_K_MAX))
      && (K_W'(fetch_rx_job_i.tb_size) + K_W'(fetch_rx_job_i.tb_crc_len)
          == fetch_rx_job_i.k_plus))
  else $error("convolutional job outside the descriptor rules");

  a_known_controls :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q) !$isunknown(
      {
        rx_fetch_job_ready_o,
        rx_dma_llr_rd_req_valid_o,
        rx_dma_llr_rd_beat_ready_o,
        rx_dma_harq_rd_req_valid_o,
        rx_dma_harq_rd_beat_ready_o,
        rx_dma_harq_wr_req_valid_o,
        rx_dma_harq_wr_beat_valid_o,
        rx_dma_hard_wr_req_valid_o,
        rx_dma_hard_wr_beat_valid_o,
        rx_sched_result_valid_o,
        rx_busy_o
      }
  ))
  else $error("receive path control output is unknown");

  // ONE RESULT PER JOB, IN ORDER
  logic [NUM_TAGS-1:0][TAG_W-1:0] order_q;  // tags of accepted jobs, oldest first
  logic [  JOBS_W-1:0]            order_count_q;
  logic                           job_accept;

  assign job_accept = fetch_rx_job_valid_i && rx_fetch_job_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q       <= '0;
      order_count_q <= '0;
    end else begin
      logic [NUM_TAGS-1:0][TAG_W-1:0] order_d;
      logic [JOBS_W-1:0] count_d;
      order_d = order_q;
      count_d = order_count_q;
      if (rx_sched_result_valid_o && (count_d != '0)) begin
        for (int unsigned i = 0; i + 1 < NUM_TAGS; i++) order_d[i] = order_d[i+1];
        count_d = count_d - JOBS_W'(1);
      end
      if (job_accept && (count_d != JOBS_W'(NUM_TAGS))) begin
        order_d[count_d[JOBS_W-2:0]] = fetch_rx_job_i.tag;
        count_d = count_d + JOBS_W'(1);
      end
      order_q       <= order_d;
      order_count_q <= count_d;
    end
  end

  a_jobs_in_flight :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    job_accept |-> (order_count_q != JOBS_W'(NUM_TAGS)) || rx_sched_result_valid_o)
  else $error("more than %0d jobs in the receive path", NUM_TAGS);

  a_result_has_job :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    rx_sched_result_valid_o |-> order_count_q != '0)
  else $error("result without a job");

  a_result_in_order :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    rx_sched_result_valid_o |-> rx_sched_result_o.tag == order_q[0])
  else $error("result of tag %0d out of order, expected %0d", rx_sched_result_o.tag, order_q[0]);

  a_result_status :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    rx_sched_result_valid_o |-> rx_sched_result_o.status inside {STATUS_OK, STATUS_CRC_FAIL}
      && (rx_sched_result_o.tb_crc_pass -> rx_sched_result_o.tb_crc_checked))
  else $error("result status or CRC flags out of range");

  a_idle_without_jobs :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    (order_count_q != '0) |-> rx_busy_o)
  else $error("receive path idle with a job in flight");

  // DECODER SELECT
  // One decoder at a time holds a block, so no two share the decoder side of
  // the LLR buffer.
  logic turbo_accept;
  logic vit_accept;
  logic ldpc_accept;

  assign turbo_accept = ldr_turbo_cb_valid && turbo_ldr_cb_ready;
  assign vit_accept   = ldr_vit_cb_valid && vit_ldr_cb_ready;
  assign ldpc_accept  = ldr_ldpc_cb_valid && ldpc_ldr_cb_ready;

  a_one_decoder :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q) ($countones(
      {turbo_open_q || turbo_accept, vit_open_q || vit_accept, ldpc_open_q || ldpc_accept}
  ) <= 1) && ($countones(
      {turbo_accept, vit_accept, ldpc_accept}
  ) <= 1) && !(vit_sel_q && ldpc_sel_q))
  else $error("two decoders hold a code block");

  a_llr_claims :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    (turbo_llr_claim == turbo_accept) && (vit_llr_claim == vit_accept)
      && (ldpc_llr_claim == ldpc_accept))
  else $error("LLR half claim without its record");

  a_turbo_llr_use :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    turbo_llr_rd_en || turbo_llr_release |-> turbo_open_q && !vit_sel_q && !ldpc_sel_q)
  else $error("turbo decoder uses the LLR buffer while another decoder has it");

  a_vit_llr_use :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    vit_llr_rd_en || vit_llr_release |-> vit_open_q && vit_sel_q)
  else $error("Viterbi decoder uses the LLR buffer while another decoder has it");

  a_ldpc_llr_use :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    ldpc_llr_rd_en || ldpc_llr_release |-> ldpc_open_q && ldpc_sel_q)
  else $error("LDPC decoder uses the LLR buffer while another decoder has it");

  a_hand_out_open :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    ((dec_out_valid && out_dec_ready) -> turbo_open_q)
      && ((vit_out_valid && out_vit_ready) -> vit_open_q)
      && ((ldpc_out_valid && out_ldpc_ready) -> ldpc_open_q)
      && ($countones(
      {out_dec_ready, out_vit_ready, out_ldpc_ready}
  ) <= 1))
  else $error("decoded block handed out by a decoder without a block");

  // WRITE BEATS PER REQUEST
  // Each write request gets exactly ceil(len / 8) beats, the last one marked.
  logic [DMA_LEN_W-1:0] harq_beats_left_q;
  logic [DMA_LEN_W-1:0] hard_beats_left_q;
  logic [WR_OPEN_W-1:0] harq_open_q;
  logic [WR_OPEN_W-1:0] hard_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      harq_beats_left_q <= '0;
      hard_beats_left_q <= '0;
      harq_open_q       <= '0;
      hard_open_q       <= '0;
    end else begin
      harq_beats_left_q <= harq_beats_left_q
          + ((rx_dma_harq_wr_req_valid_o && dma_rx_harq_wr_req_ready_i)
             ? (rx_dma_harq_wr_req_o.len + DMA_LEN_W'(7)) >> 3 : '0)
          - DMA_LEN_W'(rx_dma_harq_wr_beat_valid_o && dma_rx_harq_wr_beat_ready_i);
      hard_beats_left_q <= hard_beats_left_q
          + ((rx_dma_hard_wr_req_valid_o && dma_rx_hard_wr_req_ready_i)
             ? (rx_dma_hard_wr_req_o.len + DMA_LEN_W'(7)) >> 3 : '0)
          - DMA_LEN_W'(rx_dma_hard_wr_beat_valid_o && dma_rx_hard_wr_beat_ready_i);
      harq_open_q <= harq_open_q
          + WR_OPEN_W'(rx_dma_harq_wr_req_valid_o && dma_rx_harq_wr_req_ready_i)
          - WR_OPEN_W'(dma_rx_harq_wr_done_valid_i);
      hard_open_q <= hard_open_q
          + WR_OPEN_W'(rx_dma_hard_wr_req_valid_o && dma_rx_hard_wr_req_ready_i)
          - WR_OPEN_W'(dma_rx_hard_wr_done_valid_i);
    end
  end

  a_harq_beat_owed :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    rx_dma_harq_wr_beat_valid_o |-> (harq_beats_left_q != '0)
      && (rx_dma_harq_wr_beat_o.last == (harq_beats_left_q == DMA_LEN_W'(1))))
  else $error("HARQ write beat not owed, or its last flag is wrong");

  a_hard_beat_owed :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    rx_dma_hard_wr_beat_valid_o |-> (hard_beats_left_q != '0)
      && (rx_dma_hard_wr_beat_o.last == (hard_beats_left_q == DMA_LEN_W'(1))))
  else $error("hard-bit write beat not owed, or its last flag is wrong");

  a_done_owed :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    (dma_rx_harq_wr_done_valid_i -> harq_open_q != '0)
      && (dma_rx_hard_wr_done_valid_i -> hard_open_q != '0))
  else $error("write done without an open request");

endmodule

bind kfec_rx_path kfec_rx_checker u_rx_checker (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .job_kill_i                 (job_kill_i),
    .fetch_rx_job_valid_i       (fetch_rx_job_valid_i),
    .rx_fetch_job_ready_o       (rx_fetch_job_ready_o),
    .fetch_rx_job_i             (fetch_rx_job_i),
    .rx_dma_llr_rd_req_valid_o  (rx_dma_llr_rd_req_valid_o),
    .dma_rx_llr_rd_req_ready_i  (dma_rx_llr_rd_req_ready_i),
    .rx_dma_llr_rd_req_o        (rx_dma_llr_rd_req_o),
    .dma_rx_llr_rd_beat_valid_i (dma_rx_llr_rd_beat_valid_i),
    .rx_dma_llr_rd_beat_ready_o (rx_dma_llr_rd_beat_ready_o),
    .rx_dma_harq_rd_req_valid_o (rx_dma_harq_rd_req_valid_o),
    .dma_rx_harq_rd_req_ready_i (dma_rx_harq_rd_req_ready_i),
    .rx_dma_harq_rd_req_o       (rx_dma_harq_rd_req_o),
    .dma_rx_harq_rd_beat_valid_i(dma_rx_harq_rd_beat_valid_i),
    .rx_dma_harq_rd_beat_ready_o(rx_dma_harq_rd_beat_ready_o),
    .rx_dma_harq_wr_req_valid_o (rx_dma_harq_wr_req_valid_o),
    .dma_rx_harq_wr_req_ready_i (dma_rx_harq_wr_req_ready_i),
    .rx_dma_harq_wr_req_o       (rx_dma_harq_wr_req_o),
    .rx_dma_harq_wr_beat_valid_o(rx_dma_harq_wr_beat_valid_o),
    .dma_rx_harq_wr_beat_ready_i(dma_rx_harq_wr_beat_ready_i),
    .rx_dma_harq_wr_beat_o      (rx_dma_harq_wr_beat_o),
    .dma_rx_harq_wr_done_valid_i(dma_rx_harq_wr_done_valid_i),
    .rx_dma_hard_wr_req_valid_o (rx_dma_hard_wr_req_valid_o),
    .dma_rx_hard_wr_req_ready_i (dma_rx_hard_wr_req_ready_i),
    .rx_dma_hard_wr_req_o       (rx_dma_hard_wr_req_o),
    .rx_dma_hard_wr_beat_valid_o(rx_dma_hard_wr_beat_valid_o),
    .dma_rx_hard_wr_beat_ready_i(dma_rx_hard_wr_beat_ready_i),
    .rx_dma_hard_wr_beat_o      (rx_dma_hard_wr_beat_o),
    .dma_rx_hard_wr_done_valid_i(dma_rx_hard_wr_done_valid_i),
    .rx_sched_result_valid_o    (rx_sched_result_valid_o),
    .rx_sched_result_o          (rx_sched_result_o),
    .rx_busy_o                  (rx_busy_o),
    .ldr_turbo_cb_valid         (ldr_turbo_cb_valid),
    .turbo_ldr_cb_ready         (turbo_ldr_cb_ready),
    .ldr_vit_cb_valid           (ldr_vit_cb_valid),
    .vit_ldr_cb_ready           (vit_ldr_cb_ready),
    .turbo_open_q               (turbo_open_q),
    .vit_open_q                 (vit_open_q),
    .vit_sel_q                  (vit_sel_q),
    .ldr_ldpc_cb_valid          (ldr_ldpc_cb_valid),
    .ldpc_ldr_cb_ready          (ldpc_ldr_cb_ready),
    .ldpc_open_q                (ldpc_open_q),
    .ldpc_sel_q                 (ldpc_sel_q),
    .ldpc_llr_claim             (ldpc_llr_claim),
    .ldpc_llr_release           (ldpc_llr_release),
    .ldpc_llr_rd_en             (ldpc_llr_rd_en),
    .ldpc_out_valid             (ldpc_out_valid),
    .out_ldpc_ready             (out_ldpc_ready),
    .turbo_llr_claim            (turbo_llr_claim),
    .turbo_llr_release          (turbo_llr_release),
    .turbo_llr_rd_en            (turbo_llr_rd_en),
    .vit_llr_claim              (vit_llr_claim),
    .vit_llr_release            (vit_llr_release),
    .vit_llr_rd_en              (vit_llr_rd_en),
    .dec_out_valid              (dec_out_valid),
    .out_dec_ready              (out_dec_ready),
    .vit_out_valid              (vit_out_valid),
    .out_vit_ready              (out_vit_ready)
);
