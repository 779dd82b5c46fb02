// Ownership, ordering and staging checks of the loader, bound into kfec_rate_recovery.
// The records are passed whole, and only some of their fields are checked.
// verilator lint_off UNUSEDSIGNAL
module kfec_rate_recovery_checker
  import kfec_pkg::*;
  import kfec_rx_pkg::*;
#(
    parameter int unsigned STAGE_INDEX_W = 11,
    parameter int unsigned JOB_PTR_W = 3,
    localparam int unsigned WB_COUNT_W = 5
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input kfec_llr_req_t                                       ldr_llr_req_o,
    input kfec_llr_rsp_t                                       llr_ldr_rsp_i,
    input logic                                                ldr_dec_cb_valid_o,
    input logic                                                dec_ldr_cb_ready_i,
    input kfec_cb_t                                            ldr_dec_cb_o,
    input logic           [  JOB_PTR_W-1:0]                    job_wr_ptr_q,
    input logic           [  JOB_PTR_W-1:0]                    job_rd_ptr_q,
    input logic                                                rx_dma_harq_rd_req_valid_o,
    input logic                                                rx_dma_harq_wr_req_valid_o,
    input logic                                                dma_rx_harq_wr_req_ready_i,
    input logic                                                dma_rx_harq_wr_done_valid_i,
    input logic                                                ldr_out_job_valid_o,
    input logic                                                out_ldr_job_pop_i,
    input logic           [ WB_COUNT_W-1:0]                    wb_pending_q,
    input kfec_rx_block_t                                      blk_q,
    input logic                                                blk_empty_q,
    input logic                                                walk_busy,
    input logic                                                harq_busy,
    input kfec_llr_req_t                                       walk_llr_req,
    input kfec_llr_req_t                                       harq_llr_req,
    input logic                                                gather_stage_wr_valid,
    input logic           [STAGE_BANKS-1:0]                    walk_stage_rd_en,
    input logic           [STAGE_BANKS-1:0][STAGE_INDEX_W-1:0] walk_stage_rd_index,
    input logic                                                staging_full_q,
    input logic                                                gather_busy
);

  logic check_q;
  logic [K_W-1:0] blk_offsets;  // ceil(M/2), M = ceil(K/2) of the block in the buffer
  logic [K_W-1:0] empty_offsets;
  logic [K_W-1:0] wr_offsets;
  logic ldr_llr_wr_any;
  logic ldr_llr_rd_any;
  logic walk_llr_any;
  logic harq_llr_any;

  assign blk_offsets = blk_q.ldpc ? K_W'(blk_q.code.nb) * K_W'(ldpc_width(
      blk_q.code.z
  )) : (((blk_q.k + K_W'(1)) >> 1) + K_W'(1)) >> 1;
  assign empty_offsets = K_W'(EMPTY_K / 4);
  assign wr_offsets = blk_empty_q ? empty_offsets : blk_offsets;
  assign ldr_llr_wr_any = (|ldr_llr_req_o.sys_wr_en) || (|ldr_llr_req_o.par_wr_en)
      || (|ldr_llr_req_o.tail_wr_en);
  assign ldr_llr_rd_any = (|ldr_llr_req_o.sys_rd_en) || (|ldr_llr_req_o.par_rd_en);
  assign walk_llr_any = (|walk_llr_req.sys_wr_en) || (|walk_llr_req.sys_rd_en)
      || (|walk_llr_req.par_wr_en) || (|walk_llr_req.par_rd_en) || (|walk_llr_req.tail_wr_en);
  assign harq_llr_any = (|harq_llr_req.sys_wr_en) || (|harq_llr_req.sys_rd_en)
      || (|harq_llr_req.par_wr_en) || (|harq_llr_req.par_rd_en) || (|harq_llr_req.tail_wr_en);

  // CHECK ENABLE
  bit checks_on;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  (check_q)
  );

  // HALF OWNERSHIP
  // The loader touches only a half that the decoder has neither claimed nor
  // been offered.
  a_write_own_half :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    ldr_llr_wr_any |-> llr_ldr_rsp_i.free[ldr_llr_req_o.half]
      && !(ldr_dec_cb_valid_o && (ldr_dec_cb_o.half == ldr_llr_req_o.half)))
  else $error("loader writes LLR half %0d that it does not own", ldr_llr_req_o.half);

  a_read_own_half :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    ldr_llr_rd_any |-> llr_ldr_rsp_i.free[ldr_llr_req_o.half]
      && !(ldr_dec_cb_valid_o && (ldr_dec_cb_o.half == ldr_llr_req_o.half)))
  else $error("loader reads LLR half %0d that it does not own", ldr_llr_req_o.half);

  a_offer_own_half :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    ldr_dec_cb_valid_o |-> llr_ldr_rsp_i.free[ldr_dec_cb_o.half])
  else $error("code block offered on LLR half %0d held by the decoder", ldr_dec_cb_o.half);

  a_one_user :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    !(walk_busy && harq_busy) && !(walk_llr_any && harq_llr_any))
  else $error("walk and HARQ unit use the LLR buffer at once");

  // BUFFER ADDRESSES
  // Each bank holds ceil(M/2) offsets of a turbo or convolutional block and nb W offsets of
  // an LDPC block; a dropped block is cleared as K = 40.
  for (genvar j = 0; j < LLR_BANKS; j++) begin : g_bank
    a_write_offset :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
      (!ldr_llr_req_o.sys_wr_en[j] || K_W'(ldr_llr_req_o.sys_wr_offset[j]) < wr_offsets)
        && (!ldr_llr_req_o.par_wr_en[j] || K_W'(ldr_llr_req_o.par_wr_offset[j]) < wr_offsets))
    else $error("loader write of bank %0d out of the block", j);

    a_read_offset :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
      (!ldr_llr_req_o.sys_rd_en[j] || K_W'(ldr_llr_req_o.sys_rd_offset[j]) < blk_offsets)
        && (!ldr_llr_req_o.par_rd_en[j] || K_W'(ldr_llr_req_o.par_rd_offset[j]) < blk_offsets))
    else $error("loader read of bank %0d out of the block", j);
  end

  // HARQ ORDER
  // AXI4 does not order a read behind a write, so a HARQ gather waits until
  // every earlier write-back has its done.
  a_gather_after_write_back :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    rx_dma_harq_rd_req_valid_o |-> (wb_pending_q == '0) && !rx_dma_harq_wr_req_valid_o)
  else $error("HARQ gather issued with %0d write-backs outstanding", wb_pending_q);

  a_write_back_count :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    (dma_rx_harq_wr_done_valid_i -> (wb_pending_q != '0)
      || (rx_dma_harq_wr_req_valid_o && dma_rx_harq_wr_req_ready_i))
      && (wb_pending_q != '1))
  else $error("HARQ write-back count out of range");

  // The same order counted at the ports, apart from the unit's own count.
  logic [WB_COUNT_W-1:0] wb_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_open_q <= '0;
    end else begin
      wb_open_q <= wb_open_q
          + WB_COUNT_W'(rx_dma_harq_wr_req_valid_o && dma_rx_harq_wr_req_ready_i)
          - WB_COUNT_W'(dma_rx_harq_wr_done_valid_i);
    end
  end

  a_gather_behind_responses :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    !(rx_dma_harq_rd_req_valid_o && wb_open_q != '0))
  else $error("HARQ gather requested with %0d write-backs awaiting their response", wb_open_q);

  // STAGING RAM
  // The gather writes only an empty staging RAM; the walk reads only a full one, within the
  // block. Consecutive channel positions of one row lie in opposite banks and a row of an
  // even column count splits evenly, so a bank holds at most ceil(E/2) LLRs of the block.
  a_stage_write_empty :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    gather_stage_wr_valid |-> !staging_full_q && gather_busy)
  else $error("staging write while the RAM is full");

  for (genvar s = 0; s < STAGE_BANKS; s++) begin : g_stage_bank
    a_stage_read_full :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
      walk_stage_rd_en[s] |-> staging_full_q
        && (E_W'(walk_stage_rd_index[s]) < ((blk_q.e + E_W'(1)) >> 1)))
    else
      $error("staging read of bank %0d at index %0d beyond the block", s, walk_stage_rd_index[s]);
  end

  // LLR BUFFER MODEL
  // Every loader write is kept per half, bank, offset and parity field. A loader read
  // returns two cycles later what the model held when the read was issued, so no read of
  // the walk or the write-back sees a stale value. Words not written since reset are not
  // checked.
  localparam int unsigned MODEL_KEY_W = 1 + 1 + 2 + LLR_OFFSET_W + 1;  // half, memory, bank, offset, field

  logic        [    LLR_W-1:0]                   model_value_q                     [2**MODEL_KEY_W];
  int unsigned                                   model_stamp_q                     [2**MODEL_KEY_W];
  int unsigned                                   model_epoch_q;
  logic        [LLR_BANKS-1:0][1:0]              sys_rd_known_q;  // per read stage
  logic        [LLR_BANKS-1:0][1:0][        1:0] par_rd_known_q;
  logic        [LLR_BANKS-1:0][1:0][  LLR_W-1:0] sys_rd_expect_q;
  logic        [LLR_BANKS-1:0][1:0][2*LLR_W-1:0] par_rd_expect_q;
  logic        [LLR_BANKS-1:0]                   sys_rd_current;
  logic        [LLR_BANKS-1:0]                   par_rd_current;

  function automatic logic [MODEL_KEY_W-1:0] model_key(logic half, logic parity, int unsigned bank,
                                                       logic [LLR_OFFSET_W-1:0] offset,
                                                       int unsigned field);
    return {half, parity, 2'(bank), offset, 1'(field)};
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_epoch_q  <= model_epoch_q + 1;
      sys_rd_known_q <= '0;
      par_rd_known_q <= '0;
    end else begin
      for (int unsigned j = 0; j < LLR_BANKS; j++) begin
        logic [MODEL_KEY_W-1:0] key;
        if (ldr_llr_req_o.sys_wr_en[j]) begin
          key = model_key(ldr_llr_req_o.half, 1'b0, j, ldr_llr_req_o.sys_wr_offset[j], 0);
          model_value_q[key] <= ldr_llr_req_o.sys_wr_data[j];
          model_stamp_q[key] <= model_epoch_q;
        end
        for (int unsigned f = 0; f < 2; f++) begin
          if (ldr_llr_req_o.par_wr_en[j] && ldr_llr_req_o.par_wr_mask[j][f]) begin
            key = model_key(ldr_llr_req_o.half, 1'b1, j, ldr_llr_req_o.par_wr_offset[j], f);
            model_value_q[key] <= ldr_llr_req_o.par_wr_data[j][f*LLR_W+:LLR_W];
            model_stamp_q[key] <= model_epoch_q;
          end
        end

        // read stages
        key = model_key(ldr_llr_req_o.half, 1'b0, j, ldr_llr_req_o.sys_rd_offset[j], 0);
        sys_rd_known_q[j][0] <= ldr_llr_req_o.sys_rd_en[j] && (model_stamp_q[key] == model_epoch_q);
        sys_rd_expect_q[j][0] <= model_value_q[key];
        sys_rd_known_q[j][1] <= sys_rd_known_q[j][0];
        sys_rd_expect_q[j][1] <= sys_rd_expect_q[j][0];
        for (int unsigned f = 0; f < 2; f++) begin
          key = model_key(ldr_llr_req_o.half, 1'b1, j, ldr_llr_req_o.par_rd_offset[j], f);
          par_rd_known_q[j][0][f] <= ldr_llr_req_o.par_rd_en[j]
              && (model_stamp_q[key] == model_epoch_q);
          par_rd_expect_q[j][0][f*LLR_W+:LLR_W] <= model_value_q[key];
        end
        par_rd_known_q[j][1]  <= par_rd_known_q[j][0];
        par_rd_expect_q[j][1] <= par_rd_expect_q[j][0];
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < LLR_BANKS; j++) begin
      sys_rd_current[j] = !sys_rd_known_q[j][1]
          || (llr_ldr_rsp_i.sys_rd_data[j] == sys_rd_expect_q[j][1]);
      par_rd_current[j] = 1'b1;
      for (int unsigned f = 0; f < 2; f++) begin
        if (par_rd_known_q[j][1][f] && (llr_ldr_rsp_i.par_rd_data[j][f*LLR_W+:LLR_W]
            != par_rd_expect_q[j][1][f*LLR_W+:LLR_W])) begin
          par_rd_current[j] = 1'b0;
        end
      end
    end
  end

  a_read_current :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    (&sys_rd_current) && (&par_rd_current))
  else $error("loader read of the LLR buffer returns a value other than the last one written");

  // RECORDS
  a_cb_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    ldr_dec_cb_valid_o && !dec_ldr_cb_ready_i |=> ldr_dec_cb_valid_o && $stable(
      ldr_dec_cb_o
  ))
  else $error("code-block record changed before it was taken");

  a_cb_fields :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    ldr_dec_cb_valid_o && !ldr_dec_cb_o.conv && !ldr_dec_cb_o.ldpc |-> (ldr_dec_cb_o.k[2:0] == '0)
      && (ldr_dec_cb_o.k >= K_W'(K_MIN)) && (ldr_dec_cb_o.max_iter != '0)
      && (K_W'(ldr_dec_cb_o.filler) + ((ldr_dec_cb_o.crc_sel == CRC_SEL_CB) ? K_W'(24) : '0)
          < ldr_dec_cb_o.k)
      && (ldr_dec_cb_o.first == (ldr_dec_cb_o.cb_index == '0)))
  else $error("code-block record out of range");

  // An LDPC record carries its code and table and no turbo fields; K = kb Z.
  a_ldpc_cb_fields :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    ldr_dec_cb_valid_o && ldr_dec_cb_o.ldpc |-> !ldr_dec_cb_o.conv
      && (ldr_dec_cb_o.k == K_W'(ldr_dec_cb_o.ldpc_code.nb - LDPC_NB_W'(ldr_dec_cb_o.ldpc_code.mb))
          * K_W'(ldr_dec_cb_o.ldpc_code.z))
      && (ldr_dec_cb_o.f1 == '0) && (ldr_dec_cb_o.f2 == '0) && !ldr_dec_cb_o.logmap.enable
      && (ldr_dec_cb_o.max_iter != '0)
      && (K_W'(ldr_dec_cb_o.filler) + ((ldr_dec_cb_o.crc_sel == CRC_SEL_CB) ? K_W'(24) : '0)
          < ldr_dec_cb_o.k)
      && (ldr_dec_cb_o.first == (ldr_dec_cb_o.cb_index == '0)))
  else $error("LDPC code-block record out of range");

  a_cc_cb_fields :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    ldr_dec_cb_valid_o && ldr_dec_cb_o.conv |-> (ldr_dec_cb_o.k >= K_W'(CC_K_MIN))
      && (ldr_dec_cb_o.k <= K_W'(CC_K_MAX)) && (ldr_dec_cb_o.filler == '0)
      && (ldr_dec_cb_o.crc_sel == CRC_SEL_NONE) && (ldr_dec_cb_o.cb_index == '0)
      && ldr_dec_cb_o.first && ldr_dec_cb_o.last)
  else $error("convolutional code-block record out of range");

  // A convolutional block has no HARQ region.
  a_cc_no_harq :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    blk_q.conv && (harq_busy || walk_busy) |-> !rx_dma_harq_rd_req_valid_o
      && !rx_dma_harq_wr_req_valid_o)
  else $error("HARQ transfer for a convolutional block");

  a_job_fifo_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    (job_wr_ptr_q - job_rd_ptr_q) <= JOB_PTR_W'(NUM_TAGS))
  else $error("job FIFO holds %0d entries", job_wr_ptr_q - job_rd_ptr_q);

  a_job_fifo_pop :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    out_ldr_job_pop_i |-> ldr_out_job_valid_o)
  else $error("job information taken from an empty FIFO");

endmodule

bind kfec_rate_recovery kfec_rate_recovery_checker #(
    .STAGE_INDEX_W(STAGE_INDEX_W),
    .JOB_PTR_W    (JOB_PTR_W)
) u_rate_recovery_checker (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .ldr_llr_req_o              (ldr_llr_req_o),
    .llr_ldr_rsp_i              (llr_ldr_rsp_i),
    .ldr_dec_cb_valid_o         (ldr_dec_cb_valid_o),
    .dec_ldr_cb_ready_i         (dec_ldr_cb_ready_i),
    .ldr_dec_cb_o               (ldr_dec_cb_o),
    .job_wr_ptr_q               (job_wr_ptr_q),
    .job_rd_ptr_q               (job_rd_ptr_q),
    .rx_dma_harq_rd_req_valid_o (rx_dma_harq_rd_req_valid_o),
    .rx_dma_harq_wr_req_valid_o (rx_dma_harq_wr_req_valid_o),
    .dma_rx_harq_wr_req_ready_i (dma_rx_harq_wr_req_ready_i),
    .dma_rx_harq_wr_done_valid_i(dma_rx_harq_wr_done_valid_i),
    .ldr_out_job_valid_o        (ldr_out_job_valid_o),
    .out_ldr_job_pop_i          (out_ldr_job_pop_i),
    .wb_pending_q               (wb_pending_q),
    .blk_q                      (blk_q),
    .blk_empty_q                (blk_empty_q),
    .walk_busy                  (walk_busy),
    .harq_busy                  (harq_busy),
    .walk_llr_req               (walk_llr_req),
    .harq_llr_req               (harq_llr_req),
    .gather_stage_wr_valid      (gather_stage_wr_valid),
    .walk_stage_rd_en           (walk_stage_rd_en),
    .walk_stage_rd_index        (walk_stage_rd_index),
    .staging_full_q             (staging_full_q),
    .gather_busy                (gather_busy)
);
