// Ordering and handshake rules of the descriptor fetch, bound into kfec_desc_fetch.
module kfec_desc_fetch_checker
  import kfec_pkg::*;
#(
    parameter int unsigned LDPC_LANES = LDPC_Z_MAX
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_TAGS-1:0] job_kill_i,
    input logic sched_fetch_valid_i,
    input logic fetch_sched_ready_o,
    input kfec_dispatch_t sched_fetch_dispatch_i,
    input logic fetch_dma_rd_req_valid_o,
    input logic dma_fetch_rd_req_ready_i,
    input kfec_dma_req_t fetch_dma_rd_req_o,
    input logic fetch_dma_rd_beat_ready_o,
    input logic desc_beat_i,  // a descriptor beat taken
    input logic table_req_i,  // the request is a table read
    input logic beat_last_i,
    input logic fetch_sched_result_valid_o,
    input kfec_fetch_result_t fetch_sched_result_o,
    input logic fetch_tx_job_valid_o,
    input logic tx_fetch_job_ready_i,
    input kfec_job_t fetch_tx_job_o,
    input logic fetch_rx_job_valid_o,
    input logic rx_fetch_job_ready_i,
    input kfec_job_t fetch_rx_job_o,

    input kfec_logmap_table_t [NUM_LOGMAP_TABLES-1:0] csr_fetch_logmap_i,
    input logic               [                  7:0] desc_flags_i,        // of the job offered

    input logic                    fetch_ldpc_alloc_valid_o,
    input logic                    ldpc_fetch_alloc_ready_i,
    input logic [       TAG_W-1:0] fetch_ldpc_alloc_tag_o,
    input logic [LDPC_TABLE_W-1:0] ldpc_fetch_alloc_index_i,
    input logic                    fetch_ldpc_entry_wr_en_o,
    input logic [LDPC_TABLE_W-1:0] fetch_ldpc_entry_wr_table_o,
    input logic [ LDPC_CIRC_W-1:0] fetch_ldpc_entry_wr_index_o,
    input logic                    fetch_ldpc_free_o,
    input logic [LDPC_TABLE_W-1:0] fetch_ldpc_free_index_o,
    input logic                    hdr_start_i,                  // code-table header check started
    input logic                    hdr_done_i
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
  assign beat_handshake = desc_beat_i;

  // CHECK ENABLE
  bit   checks_on;
  logic active_q;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  (active_q)
  );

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
    fetch_dma_rd_req_valid_o && !table_req_i |-> fetch_dma_rd_req_o.len == DMA_LEN_W'(DESC_BYTES))
  else $error("descriptor read of the wrong length");

  // A code table is read as its header, then its entries, at most the specification's table.
  a_table_request_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_dma_rd_req_valid_o && table_req_i |-> fetch_dma_rd_req_o.len != '0
    && fetch_dma_rd_req_o.len[0] == 1'b0
    && fetch_dma_rd_req_o.len <= DMA_LEN_W'(LDPC_ENTRY_BYTES * LDPC_CIRC_MAX)
    && fetch_dma_rd_req_o.addr[2:0] == '0)
  else
    $error("code-table read of %0d bytes at %h", fetch_dma_rd_req_o.len, fetch_dma_rd_req_o.addr);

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
    fetch_rx_job_valid_o |-> fetch_rx_job_o.opcode inside {OP_TURBO_DEC, OP_CC_DEC, OP_LDPC_DEC}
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

  // LDPC TABLE BUFFERS
  // The fetch holds at most one claimed buffer, from its claim to its free or to the hand-over
  // of its job.
  logic                    claim;
  logic                    ldpc_handover;
  logic                    claimed_q;
  logic [LDPC_TABLE_W-1:0] claimed_index_q;
  logic [       TAG_W-1:0] claimed_tag_q;
  logic [   LDPC_CIRC_W:0] writes_q;

  assign claim = fetch_ldpc_alloc_valid_o && ldpc_fetch_alloc_ready_i;
  assign ldpc_handover = rx_handshake && fetch_rx_job_o.opcode == OP_LDPC_DEC;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claimed_q <= 1'b0;
      claimed_index_q <= '0;
      claimed_tag_q <= '0;
      writes_q <= '0;
    end else begin
      if (claim) begin
        claimed_q <= 1'b1;
        claimed_index_q <= ldpc_fetch_alloc_index_i;
        claimed_tag_q <= fetch_ldpc_alloc_tag_o;
        writes_q <= '0;
      end else if (fetch_ldpc_free_o || ldpc_handover) begin
        claimed_q <= 1'b0;
      end
      if (fetch_ldpc_entry_wr_en_o) writes_q <= writes_q + 1'b1;
    end
  end

  a_alloc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_ldpc_alloc_valid_o && !ldpc_fetch_alloc_ready_i |=> fetch_ldpc_alloc_valid_o
                                                              && $stable(
      fetch_ldpc_alloc_tag_o
  ))
  else $error("table buffer claim withdrawn or changed before it was granted");

  a_alloc_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_ldpc_alloc_valid_o |-> !claimed_q && fetch_ldpc_alloc_tag_o == oldest_tag
    && wptr_q != rptr_q)
  else $error("table buffer claimed while one is held, or not for the oldest dispatch");

  a_free_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_ldpc_free_o |-> claimed_q && fetch_ldpc_free_index_o == claimed_index_q)
  else $error("table buffer %0d freed without its claim", fetch_ldpc_free_index_o);

  a_entry_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_ldpc_entry_wr_en_o |-> claimed_q && fetch_ldpc_entry_wr_table_o == claimed_index_q
    && LDPC_CIRC_W'(writes_q) == fetch_ldpc_entry_wr_index_o
    && writes_q < (LDPC_CIRC_W + 1)'(LDPC_CIRC_MAX))
  else
    $error(
        "entry %0d written to table buffer %0d outside its claim",
        fetch_ldpc_entry_wr_index_o,
        fetch_ldpc_entry_wr_table_o
    );

  // A failed or dropped job frees its buffer with its result, and an LDPC job leaves with the
  // buffer claimed for it, every entry written.
  a_failed_table_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_sched_result_valid_o && fetch_sched_result_o.status != STATUS_OK && claimed_q
    |-> fetch_ldpc_free_o)
  else $error("table buffer %0d kept by a job that failed in fetch", claimed_index_q);

  a_ldpc_job_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_rx_job_valid_o && fetch_rx_job_o.opcode == OP_LDPC_DEC |-> claimed_q
    && fetch_rx_job_o.ldpc.table_index == claimed_index_q && claimed_tag_q == fetch_rx_job_o.tag
    && writes_q == (LDPC_CIRC_W + 1)'(fetch_rx_job_o.ldpc.code.circulants))
  else $error("LDPC job of tag %0d without its written table buffer", fetch_rx_job_o.tag);

  a_ldpc_job_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_rx_job_valid_o && fetch_rx_job_o.opcode == OP_LDPC_DEC |->
    fetch_rx_job_o.ldpc.code.z >= LDPC_Z_W'(LDPC_Z_MIN)
    && fetch_rx_job_o.ldpc.code.z <= LDPC_Z_W'(LDPC_LANES)
    && fetch_rx_job_o.ldpc.code.mb >= LDPC_MB_W'(LDPC_MB_MIN)
    && fetch_rx_job_o.ldpc.code.mb <= LDPC_MB_W'(LDPC_MB_MAX)
    && fetch_rx_job_o.ldpc.code.nb <= LDPC_NB_W'(LDPC_NB_MAX)
    && LDPC_NB_W'(fetch_rx_job_o.ldpc.code.mb) < fetch_rx_job_o.ldpc.code.nb
    && fetch_rx_job_o.ldpc.code.circulants != '0
    && fetch_rx_job_o.ldpc.code.circulants <= LDPC_CIRC_W'(LDPC_CIRC_MAX)
    && fetch_rx_job_o.c_minus == '0
    && fetch_rx_job_o.k_plus == K_W'(fetch_rx_job_o.ldpc.code.nb - LDPC_NB_W'(fetch_rx_job_o.ldpc.code.mb))
                                * K_W'(fetch_rx_job_o.ldpc.code.z)
    && 16'(fetch_rx_job_o.ldpc.k0) < 16'(fetch_rx_job_o.ldpc.code.nb) * 16'(fetch_rx_job_o.ldpc.code.z))
  else $error("LDPC job of tag %0d outside the code-table rules", fetch_rx_job_o.tag);

  // The header check answers exactly two cycles after its start, and never on its own.
  a_header_check_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) hdr_done_i == $past(
      hdr_start_i, 2
  ))
  else $error("code-table header check answered without a start two cycles before");

  a_other_job_no_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_tx_job_valid_o || (fetch_rx_job_valid_o && fetch_rx_job_o.opcode != OP_LDPC_DEC)
    |-> !claimed_q && !fetch_ldpc_alloc_valid_o)
  else $error("job other than LDPC offered with a table buffer claimed");

endmodule

bind kfec_desc_fetch kfec_desc_fetch_checker #(
    .LDPC_LANES(LDPC_LANES)
) u_desc_fetch_checker (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .job_kill_i                 (job_kill_i),
    .sched_fetch_valid_i        (sched_fetch_valid_i),
    .fetch_sched_ready_o        (fetch_sched_ready_o),
    .sched_fetch_dispatch_i     (sched_fetch_dispatch_i),
    .fetch_dma_rd_req_valid_o   (fetch_dma_rd_req_valid_o),
    .dma_fetch_rd_req_ready_i   (dma_fetch_rd_req_ready_i),
    .fetch_dma_rd_req_o         (fetch_dma_rd_req_o),
    .fetch_dma_rd_beat_ready_o  (fetch_dma_rd_beat_ready_o),
    .desc_beat_i                (beat_handshake),
    .table_req_i                (table_req_shown),
    .beat_last_i                (dma_fetch_rd_beat_i.last),
    .fetch_sched_result_valid_o (fetch_sched_result_valid_o),
    .fetch_sched_result_o       (fetch_sched_result_o),
    .fetch_tx_job_valid_o       (fetch_tx_job_valid_o),
    .tx_fetch_job_ready_i       (tx_fetch_job_ready_i),
    .fetch_tx_job_o             (fetch_tx_job_o),
    .fetch_rx_job_valid_o       (fetch_rx_job_valid_o),
    .rx_fetch_job_ready_i       (rx_fetch_job_ready_i),
    .fetch_rx_job_o             (fetch_rx_job_o),
    .csr_fetch_logmap_i         (csr_fetch_logmap_i),
    .desc_flags_i               (desc.flags),
    .fetch_ldpc_alloc_valid_o   (fetch_ldpc_alloc_valid_o),
    .ldpc_fetch_alloc_ready_i   (ldpc_fetch_alloc_ready_i),
    .fetch_ldpc_alloc_tag_o     (fetch_ldpc_alloc_tag_o),
    .ldpc_fetch_alloc_index_i   (ldpc_fetch_alloc_index_i),
    .fetch_ldpc_entry_wr_en_o   (fetch_ldpc_entry_wr_en_o),
    .fetch_ldpc_entry_wr_table_o(fetch_ldpc_entry_wr_table_o),
    .fetch_ldpc_entry_wr_index_o(fetch_ldpc_entry_wr_index_o),
    .fetch_ldpc_free_o          (fetch_ldpc_free_o),
    .fetch_ldpc_free_index_o    (fetch_ldpc_free_index_o),
    .hdr_start_i                (hdr_start),
    .hdr_done_i                 (hdr_done)
);
