// Receive path: rate recovery, turbo, Viterbi or LDPC decoding and decode output of whole jobs.
module kfec_rx_path
  import kfec_pkg::*;
  import kfec_rx_pkg::*;
  import kfec_turbo_pkg::PAIR;
#(
    parameter  int unsigned MAX_K      = K_MAX,
    parameter  int unsigned MAX_E      = E_MAX,
    parameter  int unsigned LDPC_LANES = LDPC_Z_MAX,
    localparam int unsigned MAX_CC_K   = (MAX_K < CC_K_MAX) ? MAX_K : CC_K_MAX
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic              [    NUM_TAGS-1:0] job_kill_i,
    input  logic              [    NUM_TAGS-1:0] job_retire_i,
    // LDPC code tables from the descriptor fetch
    input  logic                                 fetch_ldpc_alloc_valid_i,
    output logic                                 ldpc_fetch_alloc_ready_o,
    input  logic              [       TAG_W-1:0] fetch_ldpc_alloc_tag_i,
    output logic              [LDPC_TABLE_W-1:0] ldpc_fetch_alloc_index_o,
    input  logic                                 fetch_ldpc_entry_wr_en_i,
    input  logic              [LDPC_TABLE_W-1:0] fetch_ldpc_entry_wr_table_i,
    input  logic              [ LDPC_CIRC_W-1:0] fetch_ldpc_entry_wr_index_i,
    input  kfec_ldpc_entry_t                     fetch_ldpc_entry_wr_i,
    input  logic                                 fetch_ldpc_free_i,
    input  logic              [LDPC_TABLE_W-1:0] fetch_ldpc_free_index_i,
    // jobs
    input  logic                                 fetch_rx_job_valid_i,
    output logic                                 rx_fetch_job_ready_o,
    input  kfec_job_t                            fetch_rx_job_i,
    // DMA read client 1, LLR gather
    output logic                                 rx_dma_llr_rd_req_valid_o,
    input  logic                                 dma_rx_llr_rd_req_ready_i,
    output kfec_dma_req_t                        rx_dma_llr_rd_req_o,
    input  logic                                 dma_rx_llr_rd_beat_valid_i,
    output logic                                 rx_dma_llr_rd_beat_ready_o,
    input  kfec_dma_rd_beat_t                    dma_rx_llr_rd_beat_i,
    // DMA read client 2, HARQ gather
    output logic                                 rx_dma_harq_rd_req_valid_o,
    input  logic                                 dma_rx_harq_rd_req_ready_i,
    output kfec_dma_req_t                        rx_dma_harq_rd_req_o,
    input  logic                                 dma_rx_harq_rd_beat_valid_i,
    output logic                                 rx_dma_harq_rd_beat_ready_o,
    input  kfec_dma_rd_beat_t                    dma_rx_harq_rd_beat_i,
    // DMA write client 0, HARQ write-back
    output logic                                 rx_dma_harq_wr_req_valid_o,
    input  logic                                 dma_rx_harq_wr_req_ready_i,
    output kfec_dma_req_t                        rx_dma_harq_wr_req_o,
    output logic                                 rx_dma_harq_wr_beat_valid_o,
    input  logic                                 dma_rx_harq_wr_beat_ready_i,
    output kfec_dma_wr_beat_t                    rx_dma_harq_wr_beat_o,
    input  logic                                 dma_rx_harq_wr_done_valid_i,
    input  kfec_dma_wr_done_t                    dma_rx_harq_wr_done_i,
    // DMA write client 1, hard bits
    output logic                                 rx_dma_hard_wr_req_valid_o,
    input  logic                                 dma_rx_hard_wr_req_ready_i,
    output kfec_dma_req_t                        rx_dma_hard_wr_req_o,
    output logic                                 rx_dma_hard_wr_beat_valid_o,
    input  logic                                 dma_rx_hard_wr_beat_ready_i,
    output kfec_dma_wr_beat_t                    rx_dma_hard_wr_beat_o,
    input  logic                                 dma_rx_hard_wr_done_valid_i,
    // The error flag reaches the scheduler from the DMA, so the path only
    // counts the pulse.
    // verilator lint_off UNUSEDSIGNAL
    input  kfec_dma_wr_done_t                    dma_rx_hard_wr_done_i,
    // verilator lint_on UNUSEDSIGNAL
    // results
    output logic                                 rx_sched_result_valid_o,
    output kfec_result_t                         rx_sched_result_o,
    output logic                                 rx_busy_o
);

  localparam int unsigned LOAD_WRITE_PORTS = 2 * LLR_BANKS + LLR_TAIL_PORTS;

  // LOADER TO LLR BUFFER
  kfec_llr_req_t                                              ldr_llr_req;
  kfec_llr_rsp_t                                              llr_ldr_rsp;
  // Read only by the bound clock-gate checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [LOAD_WRITE_PORTS-1:0]                   ldr_llr_wr_en;
  logic              [     2*LLR_BANKS-1:0]                   ldr_llr_rd_en;
  /* verilator lint_on UNUSEDSIGNAL */

  // LOADER TO DECODER AND OUTPUT
  logic                                                       ldr_dec_cb_valid;
  logic                                                       dec_ldr_cb_ready;
  kfec_cb_t                                                   ldr_dec_cb;
  logic                                                       ldr_out_job_valid;
  logic                                                       out_ldr_job_pop;
  kfec_rx_job_info_t                                          ldr_out_job;
  logic              [        NUM_TAGS-1:0]                   ldr_out_drop;
  logic              [        NUM_TAGS-1:0]                   ldr_out_harq_busy;
  logic                                                       ldr_busy;

  // DECODER SELECT
  logic                                                       cb_to_vit;
  logic                                                       cb_to_ldpc;
  logic                                                       ldr_turbo_cb_valid;
  logic                                                       turbo_ldr_cb_ready;
  logic                                                       ldr_vit_cb_valid;
  logic                                                       vit_ldr_cb_ready;
  logic                                                       ldr_ldpc_cb_valid;
  logic                                                       ldpc_ldr_cb_ready;
  logic                                                       turbo_open_q;  // block not handed out
  logic                                                       vit_open_q;
  logic                                                       ldpc_open_q;
  logic                                                       vit_sel_q;  // Viterbi has the buffer
  logic                                                       ldpc_sel_q;  // LDPC has the buffer

  // DECODERS TO LLR BUFFER
  logic                                                       turbo_llr_claim;
  logic                                                       turbo_llr_claim_half;
  logic                                                       turbo_llr_release;
  logic                                                       turbo_llr_release_half;
  logic                                                       turbo_llr_rd_en;
  logic                                                       turbo_llr_rd_half;
  logic              [            PAIR-1:0][LLR_OFFSET_W-1:0] turbo_llr_rd_sys_offset;
  logic              [    LLR_OFFSET_W-1:0]                   turbo_llr_rd_par_offset;
  logic                                                       vit_llr_claim;
  logic                                                       vit_llr_claim_half;
  logic                                                       vit_llr_release;
  logic                                                       vit_llr_release_half;
  logic                                                       vit_llr_rd_en;
  logic                                                       vit_llr_rd_half;
  logic              [            PAIR-1:0][LLR_OFFSET_W-1:0] vit_llr_rd_sys_offset;
  logic              [    LLR_OFFSET_W-1:0]                   vit_llr_rd_par_offset;
  logic                                                       ldpc_llr_claim;
  logic                                                       ldpc_llr_claim_half;
  logic                                                       ldpc_llr_release;
  logic                                                       ldpc_llr_release_half;
  logic                                                       ldpc_llr_rd_en;
  logic                                                       ldpc_llr_rd_half;
  logic              [            PAIR-1:0][LLR_OFFSET_W-1:0] ldpc_llr_rd_sys_offset;
  logic              [    LLR_OFFSET_W-1:0]                   ldpc_llr_rd_par_offset;
  logic                                                       dec_llr_claim;
  logic                                                       dec_llr_claim_half;
  logic                                                       dec_llr_release;
  logic                                                       dec_llr_release_half;
  logic                                                       dec_llr_rd_en;
  logic                                                       dec_llr_rd_half;
  logic              [            PAIR-1:0][LLR_OFFSET_W-1:0] dec_llr_rd_sys_offset;
  logic              [    LLR_OFFSET_W-1:0]                   dec_llr_rd_par_offset;
  logic              [       LLR_BANKS-1:0][       LLR_W-1:0] llr_dec_rd_sys_data;
  logic              [       LLR_BANKS-1:0][     2*LLR_W-1:0] llr_dec_rd_par_data;
  logic              [       TAIL_LLRS-1:0][       LLR_W-1:0] llr_dec_tail;

  // DECODER TO OUTPUT
  logic                                                       dec_out_valid;
  logic                                                       out_dec_ready;
  kfec_dec_out_t                                              dec_out_block;
  logic                                                       out_dec_hd_rd_en;
  logic                                                       out_dec_hd_rd_copy;
  logic              [       HD_ADDR_W-1:0]                   out_dec_hd_rd_addr;
  logic                                                       dec_out_hd_rd_valid;
  logic              [       HD_WORD_W-1:0]                   dec_out_hd_rd_data;
  logic                                                       out_dec_hd_release;
  logic                                                       dec_busy;
  logic                                                       vit_out_valid;
  logic                                                       out_vit_ready;
  kfec_dec_out_t                                              vit_out_block;
  logic                                                       out_vit_hd_rd_en;
  logic              [       HD_ADDR_W-1:0]                   out_vit_hd_rd_addr;
  logic                                                       vit_out_hd_rd_valid;
  logic              [       HD_WORD_W-1:0]                   vit_out_hd_rd_data;
  logic                                                       out_vit_hd_release;
  logic                                                       vit_busy;
  logic                                                       ldpc_out_valid;
  logic                                                       out_ldpc_ready;
  kfec_dec_out_t                                              ldpc_out_block;
  logic                                                       out_ldpc_hd_rd_en;
  logic                                                       out_ldpc_hd_rd_copy;
  logic              [       HD_ADDR_W-1:0]                   out_ldpc_hd_rd_addr;
  logic                                                       ldpc_out_hd_rd_valid;
  logic              [       HD_WORD_W-1:0]                   ldpc_out_hd_rd_data;
  logic                                                       out_ldpc_hd_release;
  logic                                                       ldpc_busy;
  logic                                                       out_busy;

  // UNIT CLOCKS
  logic                                                       kill_any;
  logic                                                       ldr_wake;
  logic                                                       ldr_clk;
  logic                                                       ldr_clk_en;
  logic                                                       turbo_wake;
  logic                                                       turbo_clk;
  logic                                                       turbo_clk_en;
  logic                                                       vit_wake;
  logic                                                       vit_clk;
  logic                                                       vit_clk_en;
  logic                                                       ldpc_wake;
  logic                                                       ldpc_clk;
  logic                                                       ldpc_clk_en;
  logic                                                       out_wake;
  logic                                                       out_clk;
  // Read only by the bound clock-gate checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                       out_clk_en;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                       llr_clk;
  logic                                                       llr_clk_en;

  // Each unit wakes on a request at its inputs, on its own busy flag, and on any kill, so
  // that it can drop a killed tag. The LLR buffer and the decoder select serve the loader
  // and the decoders, so they run whenever one of those runs. A decoder's clock also runs
  // while the output unit reads or releases its hard-decision memory, and the LDPC
  // decoder's while the fetch writes or frees a table or a job retires, since its table
  // buffers follow the jobs.
  assign kill_any = |job_kill_i;
  assign ldr_wake = ldr_busy || fetch_rx_job_valid_i || dma_rx_llr_rd_beat_valid_i
      || dma_rx_harq_rd_beat_valid_i || dma_rx_harq_wr_done_valid_i || kill_any;
  assign turbo_wake = dec_busy || ldr_turbo_cb_valid || out_dec_hd_rd_en || out_dec_hd_release
      || kill_any;
  assign vit_wake = vit_busy || ldr_vit_cb_valid || out_vit_hd_rd_en || out_vit_hd_release
      || kill_any;
  assign ldpc_wake = ldpc_busy || ldr_ldpc_cb_valid || out_ldpc_hd_rd_en || out_ldpc_hd_release
      || fetch_ldpc_alloc_valid_i || fetch_ldpc_entry_wr_en_i || fetch_ldpc_free_i
      || (|job_retire_i) || kill_any;
  assign out_wake = out_busy || dec_out_valid || vit_out_valid || ldpc_out_valid
      || dma_rx_hard_wr_done_valid_i || kill_any;

  kfec_unit_clock u_ldr_clock (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .wake_i  (ldr_wake),
      .clk_o   (ldr_clk),
      .clk_en_o(ldr_clk_en)
  );

  kfec_unit_clock u_turbo_clock (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .wake_i  (turbo_wake),
      .clk_o   (turbo_clk),
      .clk_en_o(turbo_clk_en)
  );

  kfec_unit_clock u_vit_clock (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .wake_i  (vit_wake),
      .clk_o   (vit_clk),
      .clk_en_o(vit_clk_en)
  );

  kfec_unit_clock u_ldpc_clock (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .wake_i  (ldpc_wake),
      .clk_o   (ldpc_clk),
      .clk_en_o(ldpc_clk_en)
  );

  kfec_unit_clock u_out_clock (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .wake_i  (out_wake),
      .clk_o   (out_clk),
      .clk_en_o(out_clk_en)
  );

  // The enables already carry their own hangover.
  assign llr_clk_en = ldr_clk_en || turbo_clk_en || vit_clk_en || ldpc_clk_en;

  kfec_clock_gate u_llr_clock_gate (
      .clk_i    (clk_i),
      .en_i     (llr_clk_en),
      .test_en_i(1'b0),        // the block has no scan port yet
      .clk_o    (llr_clk)
  );

  // RATE RECOVERY
  kfec_rate_recovery #(
      .MAX_E(MAX_E)
  ) u_loader (
      .clk_i                      (ldr_clk),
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
      .dma_rx_llr_rd_beat_i       (dma_rx_llr_rd_beat_i),
      .rx_dma_harq_rd_req_valid_o (rx_dma_harq_rd_req_valid_o),
      .dma_rx_harq_rd_req_ready_i (dma_rx_harq_rd_req_ready_i),
      .rx_dma_harq_rd_req_o       (rx_dma_harq_rd_req_o),
      .dma_rx_harq_rd_beat_valid_i(dma_rx_harq_rd_beat_valid_i),
      .rx_dma_harq_rd_beat_ready_o(rx_dma_harq_rd_beat_ready_o),
      .dma_rx_harq_rd_beat_i      (dma_rx_harq_rd_beat_i),
      .rx_dma_harq_wr_req_valid_o (rx_dma_harq_wr_req_valid_o),
      .dma_rx_harq_wr_req_ready_i (dma_rx_harq_wr_req_ready_i),
      .rx_dma_harq_wr_req_o       (rx_dma_harq_wr_req_o),
      .rx_dma_harq_wr_beat_valid_o(rx_dma_harq_wr_beat_valid_o),
      .dma_rx_harq_wr_beat_ready_i(dma_rx_harq_wr_beat_ready_i),
      .rx_dma_harq_wr_beat_o      (rx_dma_harq_wr_beat_o),
      .dma_rx_harq_wr_done_valid_i(dma_rx_harq_wr_done_valid_i),
      .dma_rx_harq_wr_done_i      (dma_rx_harq_wr_done_i),
      .ldr_llr_req_o              (ldr_llr_req),
      .llr_ldr_rsp_i              (llr_ldr_rsp),
      .ldr_dec_cb_valid_o         (ldr_dec_cb_valid),
      .dec_ldr_cb_ready_i         (dec_ldr_cb_ready),
      .ldr_dec_cb_o               (ldr_dec_cb),
      .ldr_out_job_valid_o        (ldr_out_job_valid),
      .out_ldr_job_pop_i          (out_ldr_job_pop),
      .ldr_out_job_o              (ldr_out_job),
      .ldr_out_drop_o             (ldr_out_drop),
      .ldr_out_harq_busy_o        (ldr_out_harq_busy),
      .ldr_busy_o                 (ldr_busy)
  );

  // LLR INPUT BUFFER
  assign ldr_llr_wr_en = {ldr_llr_req.tail_wr_en, ldr_llr_req.par_wr_en, ldr_llr_req.sys_wr_en};
  assign ldr_llr_rd_en = {ldr_llr_req.par_rd_en, ldr_llr_req.sys_rd_en};

  kfec_llr_buf #(
      .MAX_K(MAX_K)
  ) u_llr_buf (
      .clk_i                  (llr_clk),
      .rst_ni                 (rst_ni),
      .ldr_llr_req_i          (ldr_llr_req),
      .llr_ldr_rsp_o          (llr_ldr_rsp),
      .dec_llr_claim_i        (dec_llr_claim),
      .dec_llr_claim_half_i   (dec_llr_claim_half),
      .dec_llr_release_i      (dec_llr_release),
      .dec_llr_release_half_i (dec_llr_release_half),
      .dec_llr_rd_en_i        (dec_llr_rd_en),
      .dec_llr_rd_half_i      (dec_llr_rd_half),
      .dec_llr_rd_sys_offset_i(dec_llr_rd_sys_offset),
      .dec_llr_rd_par_offset_i(dec_llr_rd_par_offset),
      .llr_dec_rd_sys_data_o  (llr_dec_rd_sys_data),
      .llr_dec_rd_par_data_o  (llr_dec_rd_par_data),
      .llr_dec_tail_o         (llr_dec_tail)
  );

  // DECODER SELECT
  // The decoders share the decoder side of the LLR buffer, so only one of
  // them holds a block at a time: a record waits until every other decoder has
  // handed out its block, by which time that decoder has released its half
  // and read its last LLR.
  assign cb_to_vit = ldr_dec_cb.conv;
  assign cb_to_ldpc = ldr_dec_cb.ldpc;
  assign ldr_turbo_cb_valid = ldr_dec_cb_valid && !cb_to_vit && !cb_to_ldpc && !vit_open_q
      && !ldpc_open_q;
  assign ldr_vit_cb_valid = ldr_dec_cb_valid && cb_to_vit && !turbo_open_q && !ldpc_open_q;
  assign ldr_ldpc_cb_valid = ldr_dec_cb_valid && cb_to_ldpc && !turbo_open_q && !vit_open_q;
  assign dec_ldr_cb_ready = cb_to_vit ? (vit_ldr_cb_ready && !turbo_open_q && !ldpc_open_q)
      : cb_to_ldpc ? (ldpc_ldr_cb_ready && !turbo_open_q && !vit_open_q)
      : (turbo_ldr_cb_ready && !vit_open_q && !ldpc_open_q);

  always_ff @(posedge llr_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      turbo_open_q <= 1'b0;
      vit_open_q   <= 1'b0;
      ldpc_open_q  <= 1'b0;
      vit_sel_q    <= 1'b0;
      ldpc_sel_q   <= 1'b0;
    end else begin
      if (ldr_turbo_cb_valid && turbo_ldr_cb_ready) begin
        turbo_open_q <= 1'b1;
        vit_sel_q    <= 1'b0;
        ldpc_sel_q   <= 1'b0;
      end else if (dec_out_valid && out_dec_ready) begin
        turbo_open_q <= 1'b0;
      end
      if (ldr_vit_cb_valid && vit_ldr_cb_ready) begin
        vit_open_q <= 1'b1;
        vit_sel_q  <= 1'b1;
        ldpc_sel_q <= 1'b0;
      end else if (vit_out_valid && out_vit_ready) begin
        vit_open_q <= 1'b0;
      end
      if (ldr_ldpc_cb_valid && ldpc_ldr_cb_ready) begin
        ldpc_open_q <= 1'b1;
        vit_sel_q   <= 1'b0;
        ldpc_sel_q  <= 1'b1;
      end else if (ldpc_out_valid && out_ldpc_ready) begin
        ldpc_open_q <= 1'b0;
      end
    end
  end

  // LLR BUFFER, DECODER SIDE
  // Claims come in the cycle a decoder takes its record, and releases before
  // it hands the block out, so each has one source at a time. Reads and the
  // tail select follow the decoder that took the latest block.
  always_comb begin
    dec_llr_claim = turbo_llr_claim || vit_llr_claim || ldpc_llr_claim;
    dec_llr_claim_half = turbo_llr_claim_half;
    if (vit_llr_claim) dec_llr_claim_half = vit_llr_claim_half;
    if (ldpc_llr_claim) dec_llr_claim_half = ldpc_llr_claim_half;
    dec_llr_release = turbo_llr_release || vit_llr_release || ldpc_llr_release;
    dec_llr_release_half = turbo_llr_release_half;
    if (vit_llr_release) dec_llr_release_half = vit_llr_release_half;
    if (ldpc_llr_release) dec_llr_release_half = ldpc_llr_release_half;
    if (ldpc_sel_q) begin
      dec_llr_rd_en         = ldpc_llr_rd_en;
      dec_llr_rd_half       = ldpc_llr_rd_half;
      dec_llr_rd_sys_offset = ldpc_llr_rd_sys_offset;
      dec_llr_rd_par_offset = ldpc_llr_rd_par_offset;
    end else if (vit_sel_q) begin
      dec_llr_rd_en         = vit_llr_rd_en;
      dec_llr_rd_half       = vit_llr_rd_half;
      dec_llr_rd_sys_offset = vit_llr_rd_sys_offset;
      dec_llr_rd_par_offset = vit_llr_rd_par_offset;
    end else begin
      dec_llr_rd_en         = turbo_llr_rd_en;
      dec_llr_rd_half       = turbo_llr_rd_half;
      dec_llr_rd_sys_offset = turbo_llr_rd_sys_offset;
      dec_llr_rd_par_offset = turbo_llr_rd_par_offset;
    end
  end

  // TURBO DECODER
  kfec_turbo_dec #(
      .MAX_K(MAX_K)
  ) u_turbo_dec (
      .clk_i                  (turbo_clk),
      .rst_ni                 (rst_ni),
      .job_kill_i             (job_kill_i),
      .ldr_dec_cb_valid_i     (ldr_turbo_cb_valid),
      .dec_ldr_cb_ready_o     (turbo_ldr_cb_ready),
      .ldr_dec_cb_i           (ldr_dec_cb),
      .dec_out_valid_o        (dec_out_valid),
      .out_dec_ready_i        (out_dec_ready),
      .dec_out_block_o        (dec_out_block),
      .out_dec_hd_rd_en_i     (out_dec_hd_rd_en),
      .out_dec_hd_rd_copy_i   (out_dec_hd_rd_copy),
      .out_dec_hd_rd_addr_i   (out_dec_hd_rd_addr),
      .dec_out_hd_rd_valid_o  (dec_out_hd_rd_valid),
      .dec_out_hd_rd_data_o   (dec_out_hd_rd_data),
      .out_dec_hd_release_i   (out_dec_hd_release),
      .dec_busy_o             (dec_busy),
      .dec_llr_claim_o        (turbo_llr_claim),
      .dec_llr_claim_half_o   (turbo_llr_claim_half),
      .dec_llr_release_o      (turbo_llr_release),
      .dec_llr_release_half_o (turbo_llr_release_half),
      .dec_llr_rd_en_o        (turbo_llr_rd_en),
      .dec_llr_rd_half_o      (turbo_llr_rd_half),
      .dec_llr_rd_sys_offset_o(turbo_llr_rd_sys_offset),
      .dec_llr_rd_par_offset_o(turbo_llr_rd_par_offset),
      .llr_dec_rd_sys_data_i  (llr_dec_rd_sys_data),
      .llr_dec_rd_par_data_i  (llr_dec_rd_par_data),
      .llr_dec_tail_i         (llr_dec_tail)
  );

  // VITERBI DECODER
  kfec_viterbi #(
      .MAX_K(MAX_CC_K)
  ) u_viterbi (
      .clk_i                  (vit_clk),
      .rst_ni                 (rst_ni),
      .job_kill_i             (job_kill_i),
      .ldr_vit_cb_valid_i     (ldr_vit_cb_valid),
      .vit_ldr_cb_ready_o     (vit_ldr_cb_ready),
      .ldr_vit_cb_i           (ldr_dec_cb),
      .vit_llr_claim_o        (vit_llr_claim),
      .vit_llr_claim_half_o   (vit_llr_claim_half),
      .vit_llr_release_o      (vit_llr_release),
      .vit_llr_release_half_o (vit_llr_release_half),
      .vit_llr_rd_en_o        (vit_llr_rd_en),
      .vit_llr_rd_half_o      (vit_llr_rd_half),
      .vit_llr_rd_sys_offset_o(vit_llr_rd_sys_offset),
      .vit_llr_rd_par_offset_o(vit_llr_rd_par_offset),
      .llr_vit_rd_sys_data_i  (llr_dec_rd_sys_data),
      .llr_vit_rd_par_data_i  (llr_dec_rd_par_data),
      .vit_out_valid_o        (vit_out_valid),
      .out_vit_ready_i        (out_vit_ready),
      .vit_out_block_o        (vit_out_block),
      .out_vit_hd_rd_en_i     (out_vit_hd_rd_en),
      .out_vit_hd_rd_addr_i   (out_vit_hd_rd_addr),
      .vit_out_hd_rd_valid_o  (vit_out_hd_rd_valid),
      .vit_out_hd_rd_data_o   (vit_out_hd_rd_data),
      .out_vit_hd_release_i   (out_vit_hd_release),
      .vit_busy_o             (vit_busy)
  );

  // LDPC DECODER
  kfec_ldpc_dec #(
      .MAX_Z(LDPC_LANES)
  ) u_ldpc_dec (
      .clk_i                      (ldpc_clk),
      .rst_ni                     (rst_ni),
      .job_kill_i                 (job_kill_i),
      .job_retire_i               (job_retire_i),
      .fetch_ldpc_alloc_valid_i   (fetch_ldpc_alloc_valid_i),
      .ldpc_fetch_alloc_ready_o   (ldpc_fetch_alloc_ready_o),
      .fetch_ldpc_alloc_tag_i     (fetch_ldpc_alloc_tag_i),
      .ldpc_fetch_alloc_index_o   (ldpc_fetch_alloc_index_o),
      .fetch_ldpc_entry_wr_en_i   (fetch_ldpc_entry_wr_en_i),
      .fetch_ldpc_entry_wr_table_i(fetch_ldpc_entry_wr_table_i),
      .fetch_ldpc_entry_wr_index_i(fetch_ldpc_entry_wr_index_i),
      .fetch_ldpc_entry_wr_i      (fetch_ldpc_entry_wr_i),
      .fetch_ldpc_free_i          (fetch_ldpc_free_i),
      .fetch_ldpc_free_index_i    (fetch_ldpc_free_index_i),
      .ldr_dec_cb_valid_i         (ldr_ldpc_cb_valid),
      .dec_ldr_cb_ready_o         (ldpc_ldr_cb_ready),
      .ldr_dec_cb_i               (ldr_dec_cb),
      .dec_out_valid_o            (ldpc_out_valid),
      .out_dec_ready_i            (out_ldpc_ready),
      .dec_out_block_o            (ldpc_out_block),
      .out_dec_hd_rd_en_i         (out_ldpc_hd_rd_en),
      .out_dec_hd_rd_copy_i       (out_ldpc_hd_rd_copy),
      .out_dec_hd_rd_addr_i       (out_ldpc_hd_rd_addr),
      .dec_out_hd_rd_valid_o      (ldpc_out_hd_rd_valid),
      .dec_out_hd_rd_data_o       (ldpc_out_hd_rd_data),
      .out_dec_hd_release_i       (out_ldpc_hd_release),
      .dec_busy_o                 (ldpc_busy),
      .dec_llr_claim_o            (ldpc_llr_claim),
      .dec_llr_claim_half_o       (ldpc_llr_claim_half),
      .dec_llr_release_o          (ldpc_llr_release),
      .dec_llr_release_half_o     (ldpc_llr_release_half),
      .dec_llr_rd_en_o            (ldpc_llr_rd_en),
      .dec_llr_rd_half_o          (ldpc_llr_rd_half),
      .dec_llr_rd_sys_offset_o    (ldpc_llr_rd_sys_offset),
      .dec_llr_rd_par_offset_o    (ldpc_llr_rd_par_offset),
      .llr_dec_rd_sys_data_i      (llr_dec_rd_sys_data),
      .llr_dec_rd_par_data_i      (llr_dec_rd_par_data)
  );

  // DECODE OUTPUT
  kfec_rx_output u_output (
      .clk_i                      (out_clk),
      .rst_ni                     (rst_ni),
      .job_kill_i                 (job_kill_i),
      .ldr_out_job_valid_i        (ldr_out_job_valid),
      .out_ldr_job_pop_o          (out_ldr_job_pop),
      .ldr_out_job_i              (ldr_out_job),
      .ldr_out_drop_i             (ldr_out_drop),
      .ldr_out_harq_busy_i        (ldr_out_harq_busy),
      .dec_out_valid_i            (dec_out_valid),
      .out_dec_ready_o            (out_dec_ready),
      .dec_out_block_i            (dec_out_block),
      .out_dec_hd_rd_en_o         (out_dec_hd_rd_en),
      .out_dec_hd_rd_copy_o       (out_dec_hd_rd_copy),
      .out_dec_hd_rd_addr_o       (out_dec_hd_rd_addr),
      .dec_out_hd_rd_valid_i      (dec_out_hd_rd_valid),
      .dec_out_hd_rd_data_i       (dec_out_hd_rd_data),
      .out_dec_hd_release_o       (out_dec_hd_release),
      .vit_out_valid_i            (vit_out_valid),
      .out_vit_ready_o            (out_vit_ready),
      .vit_out_block_i            (vit_out_block),
      .out_vit_hd_rd_en_o         (out_vit_hd_rd_en),
      .out_vit_hd_rd_addr_o       (out_vit_hd_rd_addr),
      .vit_out_hd_rd_valid_i      (vit_out_hd_rd_valid),
      .vit_out_hd_rd_data_i       (vit_out_hd_rd_data),
      .out_vit_hd_release_o       (out_vit_hd_release),
      .ldpc_out_valid_i           (ldpc_out_valid),
      .out_ldpc_ready_o           (out_ldpc_ready),
      .ldpc_out_block_i           (ldpc_out_block),
      .out_ldpc_hd_rd_en_o        (out_ldpc_hd_rd_en),
      .out_ldpc_hd_rd_copy_o      (out_ldpc_hd_rd_copy),
      .out_ldpc_hd_rd_addr_o      (out_ldpc_hd_rd_addr),
      .ldpc_out_hd_rd_valid_i     (ldpc_out_hd_rd_valid),
      .ldpc_out_hd_rd_data_i      (ldpc_out_hd_rd_data),
      .out_ldpc_hd_release_o      (out_ldpc_hd_release),
      .rx_dma_hard_wr_req_valid_o (rx_dma_hard_wr_req_valid_o),
      .dma_rx_hard_wr_req_ready_i (dma_rx_hard_wr_req_ready_i),
      .rx_dma_hard_wr_req_o       (rx_dma_hard_wr_req_o),
      .rx_dma_hard_wr_beat_valid_o(rx_dma_hard_wr_beat_valid_o),
      .dma_rx_hard_wr_beat_ready_i(dma_rx_hard_wr_beat_ready_i),
      .rx_dma_hard_wr_beat_o      (rx_dma_hard_wr_beat_o),
      .dma_rx_hard_wr_done_valid_i(dma_rx_hard_wr_done_valid_i),
      .rx_sched_result_valid_o    (rx_sched_result_valid_o),
      .rx_sched_result_o          (rx_sched_result_o),
      .out_busy_o                 (out_busy)
  );

  assign rx_busy_o = ldr_busy || dec_busy || vit_busy || ldpc_busy || out_busy;

endmodule
