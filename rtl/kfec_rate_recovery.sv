// Rate recovery and HARQ combining: loads each code block of a decode job into the LLR buffer.
module kfec_rate_recovery
  import kfec_pkg::*;
  import kfec_rx_pkg::*;
#(
    parameter  int unsigned MAX_E            = E_MAX,
    localparam int unsigned STAGE_BANK_DEPTH = ((MAX_E + 1) / 2 + STAGE_LLRS - 1) / STAGE_LLRS,
    localparam int unsigned STAGE_INDEX_W    = $clog2(STAGE_BANK_DEPTH * STAGE_LLRS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_TAGS-1:0] job_kill_i,
    // jobs
    input logic fetch_rx_job_valid_i,
    output logic rx_fetch_job_ready_o,
    input kfec_job_t fetch_rx_job_i,
    // DMA read client 1, LLR gather
    output logic rx_dma_llr_rd_req_valid_o,
    input logic dma_rx_llr_rd_req_ready_i,
    output kfec_dma_req_t rx_dma_llr_rd_req_o,
    input logic dma_rx_llr_rd_beat_valid_i,
    output logic rx_dma_llr_rd_beat_ready_o,
    input kfec_dma_rd_beat_t dma_rx_llr_rd_beat_i,
    // DMA read client 2, HARQ gather
    output logic rx_dma_harq_rd_req_valid_o,
    input logic dma_rx_harq_rd_req_ready_i,
    output kfec_dma_req_t rx_dma_harq_rd_req_o,
    input logic dma_rx_harq_rd_beat_valid_i,
    output logic rx_dma_harq_rd_beat_ready_o,
    input kfec_dma_rd_beat_t dma_rx_harq_rd_beat_i,
    // DMA write client 0, HARQ write-back
    output logic rx_dma_harq_wr_req_valid_o,
    input logic dma_rx_harq_wr_req_ready_i,
    output kfec_dma_req_t rx_dma_harq_wr_req_o,
    output logic rx_dma_harq_wr_beat_valid_o,
    input logic dma_rx_harq_wr_beat_ready_i,
    output kfec_dma_wr_beat_t rx_dma_harq_wr_beat_o,
    input logic dma_rx_harq_wr_done_valid_i,
    // The error flag reaches the scheduler from the DMA; only the tag is counted here.
    // verilator lint_off UNUSEDSIGNAL
    input kfec_dma_wr_done_t dma_rx_harq_wr_done_i,
    // verilator lint_on UNUSEDSIGNAL
    // LLR buffer, loader side
    output kfec_llr_req_t ldr_llr_req_o,
    input kfec_llr_rsp_t llr_ldr_rsp_i,
    // code blocks to the decoder
    output logic ldr_dec_cb_valid_o,
    input logic dec_ldr_cb_ready_i,
    output kfec_cb_t ldr_dec_cb_o,
    // jobs to the output unit
    output logic ldr_out_job_valid_o,
    input logic out_ldr_job_pop_i,
    output kfec_rx_job_info_t ldr_out_job_o,
    output logic [NUM_TAGS-1:0] ldr_out_drop_o,  // tag's work is dropped
    output logic [NUM_TAGS-1:0] ldr_out_harq_busy_o,  // tag has write-backs open
    output logic ldr_busy_o
);

  localparam int unsigned JOB_DEPTH = NUM_TAGS;
  localparam int unsigned JOB_PTR_W = $clog2(JOB_DEPTH) + 1;
  localparam int unsigned WB_COUNT_W = 5;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  typedef enum logic [2:0] {
    BLK_IDLE,
    BLK_SETUP,
    BLK_HALF,
    BLK_INIT,
    BLK_TOKEN,
    BLK_WALK,
    BLK_WB,
    BLK_RECORD
  } blk_state_e;

  // DROPPED TAGS
  logic              [   NUM_TAGS-1:0]                    drop_q;

  // JOB INTAKE
  logic                                                   job_ready_q;
  logic                                                   job_accept;
  kfec_rx_job_info_t [  JOB_DEPTH-1:0]                    job_fifo_q;
  logic              [  JOB_PTR_W-1:0]                    job_wr_ptr_q;
  logic              [  JOB_PTR_W-1:0]                    job_rd_ptr_q;
  logic              [  JOB_PTR_W-1:0]                    job_count_d;
  logic                                                   job_pop;

  // GATHER CONTEXT
  kfec_job_t                                              gth_job_q;
  logic                                                   gth_valid_q;
  logic                                                   gth_valid_d;
  logic                                                   gth_taken_q;
  logic                                                   gth_all_q;  // every block gathered
  logic                                                   gth_wait_q;  // a gather runs
  logic              [        C_W-1:0]                    gth_index_q;
  logic              [     ADDR_W-1:0]                    gth_offset_q;
  logic              [        E_W-1:0]                    gth_e;
  logic                                                   gth_drop;
  logic                                                   gth_release;
  logic                                                   gth_cmd_valid;
  logic                                                   gth_cmd_ready;
  kfec_rx_gather_t                                        gth_cmd;
  logic                                                   gather_done;
  logic                                                   gather_done_err;
  logic                                                   gather_busy;
  logic                                                   staging_full_q;
  logic                                                   staging_release;

  // STAGING RAM
  logic                                                   gather_stage_wr_valid;
  logic              [ STAGE_LLRS-1:0][        LLR_W-1:0] gather_stage_wr_data;
  logic              [ STAGE_LLRS-1:0]                    gather_stage_wr_bank;
  logic              [ STAGE_LLRS-1:0]                    gather_stage_wr_keep;
  logic                                                   gather_stage_wr_last;
  logic                                                   stage_gather_wr_done;
  logic              [STAGE_BANKS-1:0]                    walk_stage_rd_en;
  logic              [STAGE_BANKS-1:0][STAGE_INDEX_W-1:0] walk_stage_rd_index;
  logic              [STAGE_BANKS-1:0][        LLR_W-1:0] stage_walk_rd_data;

  // BLOCK SEQUENCE
  blk_state_e                                             blk_state_q;
  blk_state_e                                             blk_state_d;
  // The block sequence copies the job whole and uses its decode fields.
  // verilator lint_off UNUSEDSIGNAL
  kfec_job_t                                              blk_job_q;
  // verilator lint_on UNUSEDSIGNAL
  logic              [        C_W-1:0]                    blk_index_q;
  logic              [     ADDR_W-1:0]                    blk_harq_off_q;
  logic                                                   blk_half_q;
  logic                                                   blk_empty_q;
  kfec_rx_block_t                                         blk_q;
  logic              [        K_W-1:0]                    blk_f1_q;
  logic              [        K_W-1:0]                    blk_f2_q;
  logic                                                   blk_take;
  logic                                                   blk_drop;
  logic                                                   blk_last;
  logic                                                   half_ready;
  logic                                                   use_empty;
  kfec_rx_block_t                                         empty_block;
  kfec_rx_block_t                                         harq_block;
  logic              [ HARQ_LEN_W-1:0]                    blk_harq_len;
  logic                                                   record_push;

  // UNIT HANDSHAKES
  logic                                                   init_start;
  logic                                                   init_done;
  logic                                                   init_err;
  logic                                                   wb_start;
  logic                                                   wb_done;
  logic                                                   harq_busy;
  logic                                                   walk_start;
  logic                                                   walk_done;
  logic                                                   walk_busy;

  // LLR BUFFER PORTS OF THE UNITS
  kfec_llr_req_t                                          walk_llr_req;
  kfec_llr_req_t                                          harq_llr_req;

  // RECORD
  logic                                                   cb_valid_q;
  kfec_cb_t                                               cb_q;

  // WRITE-BACKS IN FLIGHT
  logic                                                   wb_req_accept;
  logic              [ WB_COUNT_W-1:0]                    wb_pending_q;
  logic              [   NUM_TAGS-1:0][   WB_COUNT_W-1:0] tag_wb_pending_q;

  // JOB INTAKE
  assign job_accept  = fetch_rx_job_valid_i && rx_fetch_job_ready_o;
  assign job_pop     = out_ldr_job_pop_i && ldr_out_job_valid_o;
  assign job_count_d = job_wr_ptr_q - job_rd_ptr_q + JOB_PTR_W'(job_accept) - JOB_PTR_W'(job_pop);
  assign gth_release = gth_valid_q && gth_taken_q && gth_all_q;
  assign gth_valid_d = job_accept || (gth_valid_q && !gth_release);

  // Registered, so that no job is taken in reset or in the cycle it ends.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_ready_q <= 1'b0;
    end else begin
      job_ready_q <= !gth_valid_d && (job_count_d != JOB_PTR_W'(JOB_DEPTH));
    end
  end

  assign rx_fetch_job_ready_o = job_ready_q;

  // JOB FIFO TO THE OUTPUT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_wr_ptr_q <= '0;
      job_rd_ptr_q <= '0;
    end else begin
      if (job_accept) job_wr_ptr_q <= job_wr_ptr_q + JOB_PTR_W'(1);
      if (job_pop) job_rd_ptr_q <= job_rd_ptr_q + JOB_PTR_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_accept) begin
      job_fifo_q[job_wr_ptr_q[JOB_PTR_W-2:0]] <= '{
          tag: fetch_rx_job_i.tag,
          conv: (fetch_rx_job_i.opcode == OP_CC_DEC),
          ldpc: (fetch_rx_job_i.opcode == OP_LDPC_DEC),
          tb_size: fetch_rx_job_i.tb_size,
          tb_crc_poly: fetch_rx_job_i.tb_crc_poly,
          tb_crc_len: fetch_rx_job_i.tb_crc_len,
          c: fetch_rx_job_i.c,
          output_addr: fetch_rx_job_i.output_addr
      };
    end
  end

  assign ldr_out_job_valid_o = (job_wr_ptr_q != job_rd_ptr_q);
  assign ldr_out_job_o       = job_fifo_q[job_rd_ptr_q[JOB_PTR_W-2:0]];

  // DROPPED TAGS
  // A tag's work is dropped after a kill or a failed read, until the tag
  // comes back with a new job.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        if (job_accept && (fetch_rx_job_i.tag == TAG_W'(t))) begin
          drop_q[t] <= job_kill_i[t];
        end else if (job_kill_i[t]
            || (gather_done && gather_done_err && (gth_job_q.tag == TAG_W'(t)))
            || (init_done && init_err && (blk_job_q.tag == TAG_W'(t)))) begin
          drop_q[t] <= 1'b1;
        end
      end
    end
  end

  assign ldr_out_drop_o = drop_q;

  // GATHER CONTEXT
  // The LLR gather runs up to one block ahead of the block sequence, also into
  // the next job, so the context holds its own copy of the job.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gth_valid_q <= 1'b0;
    end else begin
      gth_valid_q <= gth_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gth_job_q <= '0;
    end else if (job_accept) begin
      gth_job_q <= fetch_rx_job_i;
    end
  end

  assign gth_e    = (gth_index_q < gth_job_q.e_switch) ? gth_job_q.e0 : gth_job_q.e1;
  assign gth_drop = drop_q[gth_job_q.tag] || job_kill_i[gth_job_q.tag];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gth_taken_q  <= 1'b0;
      gth_all_q    <= 1'b0;
      gth_wait_q   <= 1'b0;
      gth_index_q  <= '0;
      gth_offset_q <= '0;
    end else if (job_accept) begin
      gth_taken_q  <= 1'b0;
      gth_all_q    <= 1'b0;
      gth_wait_q   <= 1'b0;
      gth_index_q  <= '0;
      gth_offset_q <= '0;
    end else begin
      if (blk_take) gth_taken_q <= 1'b1;
      if (gth_cmd_valid && gth_cmd_ready) gth_wait_q <= 1'b1;
      if (gather_done) begin
        gth_wait_q   <= 1'b0;
        gth_all_q    <= (gth_index_q == gth_job_q.c - C_W'(1));
        gth_index_q  <= gth_index_q + C_W'(1);
        gth_offset_q <= gth_offset_q + ADDR_W'(gth_e);
      end
    end
  end

  assign gth_cmd_valid = gth_valid_q && !gth_all_q && !gth_wait_q && !staging_full_q;
  assign gth_cmd.tag   = gth_job_q.tag;
  assign gth_cmd.addr  = gth_job_q.input_addr + gth_offset_q;
  assign gth_cmd.len   = gth_e;
  assign gth_cmd.cols  = gth_job_q.cols;
  assign gth_cmd.skip  = gth_drop;

  kfec_rr_gather u_gather (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .cmd_valid_i               (gth_cmd_valid),
      .cmd_ready_o               (gth_cmd_ready),
      .cmd_i                     (gth_cmd),
      .gather_done_o             (gather_done),
      .gather_done_err_o         (gather_done_err),
      .gather_busy_o             (gather_busy),
      .rx_dma_llr_rd_req_valid_o (rx_dma_llr_rd_req_valid_o),
      .dma_rx_llr_rd_req_ready_i (dma_rx_llr_rd_req_ready_i),
      .rx_dma_llr_rd_req_o       (rx_dma_llr_rd_req_o),
      .dma_rx_llr_rd_beat_valid_i(dma_rx_llr_rd_beat_valid_i),
      .rx_dma_llr_rd_beat_ready_o(rx_dma_llr_rd_beat_ready_o),
      .dma_rx_llr_rd_beat_i      (dma_rx_llr_rd_beat_i),
      .gather_stage_wr_valid_o   (gather_stage_wr_valid),
      .gather_stage_wr_data_o    (gather_stage_wr_data),
      .gather_stage_wr_bank_o    (gather_stage_wr_bank),
      .gather_stage_wr_keep_o    (gather_stage_wr_keep),
      .gather_stage_wr_last_o    (gather_stage_wr_last),
      .stage_gather_wr_done_i    (stage_gather_wr_done)
  );

  // STAGING RAM
  // One block at a time: the gather fills it while it is empty and the walk
  // reads it while it is full.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_full_q <= 1'b0;
    end else if (gather_done || staging_release) begin
      staging_full_q <= gather_done;
    end
  end

  kfec_rr_stage #(
      .MAX_E(MAX_E)
  ) u_stage (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .gather_stage_wr_valid_i(gather_stage_wr_valid),
      .gather_stage_wr_data_i (gather_stage_wr_data),
      .gather_stage_wr_bank_i (gather_stage_wr_bank),
      .gather_stage_wr_keep_i (gather_stage_wr_keep),
      .gather_stage_wr_last_i (gather_stage_wr_last),
      .stage_gather_wr_done_o (stage_gather_wr_done),
      .walk_stage_rd_en_i     (walk_stage_rd_en),
      .walk_stage_rd_index_i  (walk_stage_rd_index),
      .stage_walk_rd_data_o   (stage_walk_rd_data)
  );

  // BLOCK SEQUENCE
  assign blk_take   = (blk_state_q == BLK_IDLE) && gth_valid_q && !gth_taken_q;
  assign blk_drop   = drop_q[blk_job_q.tag] || job_kill_i[blk_job_q.tag];
  assign blk_last   = (blk_index_q == blk_job_q.c - C_W'(1));
  assign half_ready = llr_ldr_rsp_i.free[blk_half_q] && !(cb_valid_q && (cb_q.half == blk_half_q));

  always_comb begin
    blk_state_d     = blk_state_q;
    init_start      = 1'b0;
    walk_start      = 1'b0;
    wb_start        = 1'b0;
    staging_release = 1'b0;
    record_push     = 1'b0;
    unique case (blk_state_q)
      BLK_IDLE: begin
        if (blk_take) blk_state_d = BLK_SETUP;
      end
      BLK_SETUP: blk_state_d = BLK_HALF;
      BLK_HALF: begin
        if (half_ready) begin
          init_start  = 1'b1;
          blk_state_d = BLK_INIT;
        end
      end
      BLK_INIT: begin
        // A block dropped before its start is complete gets the empty start.
        if (init_done) begin
          blk_state_d = (!blk_empty_q && (blk_drop || init_err)) ? BLK_HALF : BLK_TOKEN;
        end
      end
      BLK_TOKEN: begin
        if (staging_full_q) begin
          if (blk_empty_q || blk_drop) begin
            staging_release = 1'b1;
            blk_state_d     = BLK_RECORD;
          end else begin
            walk_start  = 1'b1;
            blk_state_d = BLK_WALK;
          end
        end
      end
      BLK_WALK: begin
        // A convolutional block has no HARQ buffer, so it skips the write-back.
        if (walk_done) begin
          staging_release = 1'b1;
          if (blk_drop || blk_q.conv) begin
            blk_state_d = BLK_RECORD;
          end else begin
            wb_start    = 1'b1;
            blk_state_d = BLK_WB;
          end
        end
      end
      BLK_WB: begin
        if (wb_done) blk_state_d = BLK_RECORD;
      end
      BLK_RECORD: begin
        if (!cb_valid_q) begin
          record_push = 1'b1;
          blk_state_d = blk_last ? BLK_IDLE : BLK_SETUP;
        end
      end
      default:   blk_state_d = BLK_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_state_q <= BLK_IDLE;
    end else begin
      blk_state_q <= blk_state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_job_q <= '0;
    end else if (blk_take) begin
      blk_job_q <= gth_job_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_index_q    <= '0;
      blk_harq_off_q <= '0;
      blk_half_q     <= 1'b0;
      blk_empty_q    <= 1'b0;
    end else begin
      if (blk_take) begin
        blk_index_q    <= '0;
        blk_harq_off_q <= '0;
      end else if (record_push) begin
        blk_index_q    <= blk_index_q + C_W'(1);
        blk_harq_off_q <= blk_harq_off_q + ADDR_W'(blk_harq_len);
      end
      if (record_push) blk_half_q <= !blk_half_q;
      if (blk_state_q == BLK_SETUP) begin
        blk_empty_q <= 1'b0;
      end else if (init_start) begin
        blk_empty_q <= blk_drop;
      end else if ((blk_state_q == BLK_TOKEN) && staging_full_q) begin
        blk_empty_q <= blk_empty_q || blk_drop;
      end else if (walk_done || wb_done) begin
        blk_empty_q <= blk_drop;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_q    <= '0;
      blk_f1_q <= '0;
      blk_f2_q <= '0;
    end else if (blk_state_q == BLK_SETUP) begin
      if (blk_index_q < blk_job_q.c_minus) begin
        blk_q.k  <= blk_job_q.k_minus;
        blk_f1_q <= blk_job_q.f1_minus;
        blk_f2_q <= blk_job_q.f2_minus;
      end else begin
        blk_q.k  <= blk_job_q.k_plus;
        blk_f1_q <= blk_job_q.f1_plus;
        blk_f2_q <= blk_job_q.f2_plus;
      end
      blk_q.tag  <= blk_job_q.tag;
      blk_q.half <= blk_half_q;
      blk_q.conv <= (blk_job_q.opcode == OP_CC_DEC);
      blk_q.ldpc <= (blk_job_q.opcode == OP_LDPC_DEC);
      blk_q.code <= '0;
      if (blk_job_q.opcode == OP_LDPC_DEC) begin
        blk_f1_q      <= '0;
        blk_f2_q      <= '0;
        blk_q.code.z  <= blk_job_q.ldpc.code.z;
        blk_q.code.nb <= blk_job_q.ldpc.code.nb;
        blk_q.code.n  <= LDPC_N_W'(blk_job_q.ldpc.code.nb) * LDPC_N_W'(blk_job_q.ldpc.code.z);
        blk_q.code.k0 <= blk_job_q.ldpc.k0;
      end
      blk_q.filler    <= (blk_index_q == '0) ? blk_job_q.filler : '0;
      blk_q.e         <= (blk_index_q < blk_job_q.e_switch) ? blk_job_q.e0 : blk_job_q.e1;
      blk_q.rv        <= blk_job_q.rv;
      blk_q.cols      <= blk_job_q.cols;
      blk_q.combine   <= blk_job_q.combine && (blk_job_q.opcode != OP_CC_DEC);
      blk_q.harq_addr <= blk_job_q.harq_addr + blk_harq_off_q;
    end
  end

  // Each block's HARQ region is padded to whole beats. An LDPC region holds the codeword.
  assign blk_harq_len = blk_q.ldpc
      ? (HARQ_LEN_W'(blk_q.code.n) + HARQ_LEN_W'(BEAT_BYTES - 1)) & ~HARQ_LEN_W'(BEAT_BYTES - 1)
      : (HARQ_LEN_W'(blk_q.k) + HARQ_LEN_W'({blk_q.k, 1'b0})
      + HARQ_LEN_W'(TAIL_LLRS + BEAT_BYTES - 1)) & ~HARQ_LEN_W'(BEAT_BYTES - 1);

  // EMPTY BLOCK
  // A dropped job still hands every block to its decoder, as a 40-bit block
  // over a cleared half, so that each block comes out exactly once.
  always_comb begin
    empty_block      = '0;
    empty_block.tag  = blk_q.tag;
    empty_block.half = blk_q.half;
    empty_block.conv = blk_q.conv;
    empty_block.k    = K_W'(EMPTY_K);
    empty_block.cols = COLS_W'(1);
  end

  assign use_empty  = (blk_state_q == BLK_HALF) ? blk_drop : blk_empty_q;
  assign harq_block = use_empty ? empty_block : blk_q;

  // UNITS
  kfec_rr_harq u_harq (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .init_start_i               (init_start),
      .wb_start_i                 (wb_start),
      .block_i                    (harq_block),
      .drop_i                     (blk_drop && !use_empty),
      .harq_wr_idle_i             (wb_pending_q == '0),
      .init_done_o                (init_done),
      .init_err_o                 (init_err),
      .wb_done_o                  (wb_done),
      .harq_busy_o                (harq_busy),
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
      .harq_llr_req_o             (harq_llr_req),
      .llr_harq_rsp_i             (llr_ldr_rsp_i)
  );

  kfec_rr_walk #(
      .MAX_E(MAX_E)
  ) u_walk (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .walk_prepare_i       (init_start),
      .walk_start_i         (walk_start),
      .block_i              (blk_q),
      .drop_i               (blk_drop),
      .walk_done_o          (walk_done),
      .walk_busy_o          (walk_busy),
      .walk_stage_rd_en_o   (walk_stage_rd_en),
      .walk_stage_rd_index_o(walk_stage_rd_index),
      .stage_walk_rd_data_i (stage_walk_rd_data),
      .walk_llr_req_o       (walk_llr_req),
      .llr_walk_rsp_i       (llr_ldr_rsp_i)
  );

  // LLR BUFFER PORTS
  // The walk and the HARQ unit never run at once, so each bank's enables select. The
  // half comes from the block sequence.
  always_comb begin
    ldr_llr_req_o      = walk_llr_req;
    ldr_llr_req_o.half = blk_half_q;
    for (int unsigned j = 0; j < LLR_BANKS; j++) begin
      ldr_llr_req_o.sys_wr_en[j] = walk_llr_req.sys_wr_en[j] || harq_llr_req.sys_wr_en[j];
      if (!walk_llr_req.sys_wr_en[j]) begin
        ldr_llr_req_o.sys_wr_offset[j] = harq_llr_req.sys_wr_offset[j];
        ldr_llr_req_o.sys_wr_data[j]   = harq_llr_req.sys_wr_data[j];
      end
      ldr_llr_req_o.sys_rd_en[j] = walk_llr_req.sys_rd_en[j] || harq_llr_req.sys_rd_en[j];
      if (!walk_llr_req.sys_rd_en[j]) begin
        ldr_llr_req_o.sys_rd_offset[j] = harq_llr_req.sys_rd_offset[j];
      end
      ldr_llr_req_o.par_wr_en[j] = walk_llr_req.par_wr_en[j] || harq_llr_req.par_wr_en[j];
      if (!walk_llr_req.par_wr_en[j]) begin
        ldr_llr_req_o.par_wr_offset[j] = harq_llr_req.par_wr_offset[j];
        ldr_llr_req_o.par_wr_data[j]   = harq_llr_req.par_wr_data[j];
        ldr_llr_req_o.par_wr_mask[j]   = harq_llr_req.par_wr_mask[j];
      end
      ldr_llr_req_o.par_rd_en[j] = walk_llr_req.par_rd_en[j] || harq_llr_req.par_rd_en[j];
      if (!walk_llr_req.par_rd_en[j]) begin
        ldr_llr_req_o.par_rd_offset[j] = harq_llr_req.par_rd_offset[j];
      end
    end
    for (int unsigned p = 0; p < LLR_TAIL_PORTS; p++) begin
      ldr_llr_req_o.tail_wr_en[p] = walk_llr_req.tail_wr_en[p] || harq_llr_req.tail_wr_en[p];
      if (!walk_llr_req.tail_wr_en[p]) begin
        ldr_llr_req_o.tail_wr_index[p] = harq_llr_req.tail_wr_index[p];
        ldr_llr_req_o.tail_wr_data[p]  = harq_llr_req.tail_wr_data[p];
      end
    end
  end

  // CODE-BLOCK RECORD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_valid_q <= 1'b0;
    end else if (record_push || dec_ldr_cb_ready_i) begin
      cb_valid_q <= record_push;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_q <= '0;
    end else if (record_push) begin
      cb_q          <= '0;
      cb_q.tag      <= blk_q.tag;
      cb_q.half     <= blk_q.half;
      cb_q.conv     <= blk_q.conv;
      cb_q.ldpc     <= blk_q.ldpc;
      cb_q.cb_index <= blk_index_q;
      cb_q.first    <= (blk_index_q == '0);
      cb_q.last     <= blk_last;
      if (blk_q.ldpc) begin
        cb_q.ldpc_code  <= blk_job_q.ldpc.code;
        cb_q.ldpc_table <= blk_job_q.ldpc.table_index;
      end
      // A dropped LDPC block keeps its code and goes to the LDPC decoder, which the output
      // unit expects it from.
      if ((blk_empty_q || blk_drop) && blk_q.ldpc) begin
        cb_q.k        <= blk_q.k;
        cb_q.et_mode  <= ET_OFF;
        cb_q.max_iter <= ITER_W'(1);
        cb_q.crc_sel  <= CRC_SEL_NONE;
      end else if (blk_empty_q || blk_drop) begin
        cb_q.k        <= K_W'(EMPTY_K);
        cb_q.f1       <= K_W'(EMPTY_F1);
        cb_q.f2       <= K_W'(EMPTY_F2);
        cb_q.et_mode  <= ET_OFF;
        cb_q.max_iter <= ITER_W'(1);
        cb_q.crc_sel  <= CRC_SEL_NONE;
      end else if (blk_q.conv) begin
        cb_q.k        <= blk_q.k;
        cb_q.et_mode  <= ET_OFF;
        cb_q.max_iter <= ITER_W'(1);
        cb_q.crc_sel  <= CRC_SEL_NONE;
      end else begin
        cb_q.k        <= blk_q.k;
        cb_q.f1       <= blk_f1_q;
        cb_q.f2       <= blk_f2_q;
        cb_q.filler   <= blk_q.filler;
        cb_q.et_mode  <= blk_job_q.et_mode;
        cb_q.logmap   <= blk_q.ldpc ? '0 : blk_job_q.logmap;
        cb_q.max_iter <= blk_job_q.max_iter;
        if (blk_job_q.c > C_W'(1)) begin
          cb_q.crc_sel  <= CRC_SEL_CB;
          cb_q.crc_poly <= CRC24B_POLY;
        end else if ((blk_job_q.tb_crc_len == CRC_LEN_W'(CB_CRC_LEN))
            && (blk_job_q.et_mode == ET_CRC)) begin
          cb_q.crc_sel  <= CRC_SEL_TB;
          cb_q.crc_poly <= blk_job_q.tb_crc_poly;
        end else begin
          cb_q.crc_sel <= CRC_SEL_NONE;
        end
      end
    end
  end

  assign ldr_dec_cb_valid_o = cb_valid_q;
  assign ldr_dec_cb_o       = cb_q;

  // WRITE-BACKS IN FLIGHT
  // A HARQ gather waits for every write-back before it, because AXI4 does not
  // order a read behind a write to the same address.
  assign wb_req_accept      = rx_dma_harq_wr_req_valid_o && dma_rx_harq_wr_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_pending_q     <= '0;
      tag_wb_pending_q <= '0;
    end else begin
      wb_pending_q <= wb_pending_q + WB_COUNT_W'(wb_req_accept)
          - WB_COUNT_W'(dma_rx_harq_wr_done_valid_i);
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        tag_wb_pending_q[t] <= tag_wb_pending_q[t]
            + WB_COUNT_W'(wb_req_accept && (rx_dma_harq_wr_req_o.tag == TAG_W'(t)))
            - WB_COUNT_W'(dma_rx_harq_wr_done_valid_i && (dma_rx_harq_wr_done_i.tag == TAG_W'(t)));
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      ldr_out_harq_busy_o[t] = (tag_wb_pending_q[t] != '0);
    end
  end

  assign ldr_busy_o = gth_valid_q || (blk_state_q != BLK_IDLE) || cb_valid_q || gather_busy
      || walk_busy || harq_busy || (wb_pending_q != '0) || ldr_out_job_valid_o;

endmodule
