// Transmit path: segmentation, turbo or convolutional encoding and rate matching of whole jobs.
module kfec_tx_path
  import kfec_pkg::*;
  import kfec_tx_pkg::*;
#(
    parameter  int unsigned MAX_K     = K_MAX,
    parameter  int unsigned MAX_E     = E_MAX,
    localparam int unsigned IN_DEPTH  = MAX_K / TX_WORD_W,
    localparam int unsigned IN_ADDR_W = $clog2(IN_DEPTH)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic              [NUM_TAGS-1:0] job_kill_i,
    input  logic                             fetch_tx_job_valid_i,
    output logic                             tx_fetch_job_ready_o,
    input  kfec_job_t                        fetch_tx_job_i,
    output logic                             tx_dma_rd_req_valid_o,
    input  logic                             dma_tx_rd_req_ready_i,
    output kfec_dma_req_t                    tx_dma_rd_req_o,
    input  logic                             dma_tx_rd_beat_valid_i,
    output logic                             tx_dma_rd_beat_ready_o,
    input  kfec_dma_rd_beat_t                dma_tx_rd_beat_i,
    output logic                             tx_dma_wr_req_valid_o,
    input  logic                             dma_tx_wr_req_ready_i,
    output kfec_dma_req_t                    tx_dma_wr_req_o,
    output logic                             tx_dma_wr_beat_valid_o,
    input  logic                             dma_tx_wr_beat_ready_i,
    output kfec_dma_wr_beat_t                tx_dma_wr_beat_o,
    input  logic                             dma_tx_wr_done_valid_i,
    // The error flag reaches the scheduler from the DMA, and the bound checker
    // compares the tag, so the path itself only counts the pulse.
    // verilator lint_off UNUSEDSIGNAL
    input  kfec_dma_wr_done_t                dma_tx_wr_done_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                             tx_sched_result_valid_o,
    output kfec_result_t                     tx_sched_result_o,
    output logic                             tx_busy_o
);

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_SETUP,
    JOB_LAUNCH,
    JOB_START,
    JOB_RUN,
    JOB_WAIT_DONE,
    JOB_RESULT
  } job_state_e;

  // JOB CONTROL
  job_state_e                        job_state_q;
  job_state_e                        job_state_d;
  logic                              job_ready_q;
  kfec_job_t                         job_q;
  logic                              job_accept;
  logic                              job_killed_q;
  logic                              job_kill_now;
  logic                              job_drop;
  logic                              job_start;
  logic          [          C_W-1:0] setup_index_q;
  logic          [ TOTAL_BITS_W-1:0] setup_bits_q;
  logic                              setup_last;
  logic          [ TOTAL_BITS_W-1:0] total_bytes_ext;
  logic          [TOTAL_BEATS_W-1:0] total_beats;
  logic                              wr_req_valid_q;
  kfec_dma_req_t                     wr_req_q;
  logic                              wr_req_accept;
  logic                              wr_done_seen_q;
  logic          [          C_W-1:0] cb_done_q;  // blocks rate matched before a drop
  logic                              seg_done;
  logic                              seg_rd_error;
  logic                              turbo_busy;
  logic                              cc_busy;
  logic                              rm_done;
  logic                              rm_busy;
  logic                              path_idle;

  assign tx_fetch_job_ready_o = job_ready_q;
  assign job_accept = fetch_tx_job_valid_i && tx_fetch_job_ready_o;
  assign job_kill_now = job_killed_q || job_kill_i[job_q.tag];
  assign job_drop = job_killed_q || seg_rd_error;
  assign setup_last = (job_state_q == JOB_SETUP) && (setup_index_q == job_q.c - C_W'(1));
  // The start is decided in the launch cycle with the kill taken live, because a
  // job started in the cycle its kill rises would load the stages and give its
  // result without their work. The stages see it a cycle later from the state
  // register, so the kill decode stays off their paths, and a kill that rises in
  // the start cycle is an ordinary drop.
  assign job_start = (job_state_q == JOB_START);
  assign wr_req_accept = wr_req_valid_q && dma_tx_wr_req_ready_i;
  assign path_idle = seg_done && !turbo_busy && !cc_busy && !rm_busy && rm_done && !wr_req_valid_q;

  always_comb begin
    job_state_d = job_state_q;
    unique case (job_state_q)
      JOB_IDLE: begin
        if (job_accept) job_state_d = JOB_SETUP;
      end
      JOB_SETUP: begin
        if (setup_last) job_state_d = JOB_LAUNCH;
      end
      JOB_LAUNCH: job_state_d = job_kill_now ? JOB_RESULT : JOB_START;
      JOB_START: job_state_d = JOB_RUN;
      JOB_RUN: begin
        if (path_idle) job_state_d = wr_done_seen_q ? JOB_RESULT : JOB_WAIT_DONE;
      end
      JOB_WAIT_DONE: begin
        if (wr_done_seen_q) job_state_d = JOB_RESULT;
      end
      JOB_RESULT: job_state_d = JOB_IDLE;
      default: job_state_d = JOB_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_state_q <= JOB_IDLE;
    end else begin
      job_state_q <= job_state_d;
    end
  end

  // Registered, so that no job is taken in reset or in the cycle it ends.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_ready_q <= 1'b0;
    end else begin
      job_ready_q <= (job_state_d == JOB_IDLE);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else if (job_accept) begin
      job_q <= fetch_tx_job_i;
    end
  end

  // A kill is latched for the rest of the job, whether it is held or pulsed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_killed_q <= 1'b0;
    end else if (job_accept) begin
      job_killed_q <= job_kill_i[fetch_tx_job_i.tag];
    end else if ((job_state_q != JOB_IDLE) && job_kill_i[job_q.tag]) begin
      job_killed_q <= 1'b1;
    end
  end

  // SETUP
  // The coded length of the job, summed over its blocks one per cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_index_q <= '0;
      setup_bits_q  <= '0;
    end else if (job_accept) begin
      setup_index_q <= '0;
      setup_bits_q  <= '0;
    end else if (job_state_q == JOB_SETUP) begin
      setup_index_q <= setup_index_q + C_W'(1);
      setup_bits_q <= setup_bits_q
          + TOTAL_BITS_W'((setup_index_q < job_q.e_switch) ? job_q.e0 : job_q.e1);
    end
  end

  assign total_bytes_ext = (setup_bits_q + TOTAL_BITS_W'(7)) >> 3;
  assign total_beats = TOTAL_BEATS_W'((setup_bits_q + TOTAL_BITS_W'(63)) >> 6);

  // CODED-BIT WRITE REQUEST
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_req_valid_q <= 1'b0;
    end else if (job_start || wr_req_accept) begin
      wr_req_valid_q <= job_start;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_req_q <= '0;
    end else if (job_start) begin
      wr_req_q.tag  <= job_q.tag;
      wr_req_q.addr <= job_q.output_addr;
      wr_req_q.len  <= DMA_LEN_W'(total_bytes_ext);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_done_seen_q <= 1'b0;
    end else if (job_accept || dma_tx_wr_done_valid_i) begin
      wr_done_seen_q <= !job_accept;
    end
  end

  assign tx_dma_wr_req_valid_o = wr_req_valid_q;
  assign tx_dma_wr_req_o       = wr_req_q;

  // RESULT
  always_comb begin
    tx_sched_result_o                = '0;
    tx_sched_result_o.tag            = job_q.tag;
    tx_sched_result_o.status         = STATUS_OK;
    tx_sched_result_o.tb_crc_checked = 1'b0;
    tx_sched_result_o.tb_crc_pass    = 1'b0;
    tx_sched_result_o.cb_crc_fail    = '0;
    tx_sched_result_o.half_iters     = '0;
    tx_sched_result_o.cb_count       = 8'(cb_done_q);
  end

  assign tx_sched_result_valid_o = (job_state_q == JOB_RESULT);
  assign tx_busy_o = (job_state_q != JOB_IDLE);

  // SEGMENTATION
  logic                         seg_in_wr_en;
  logic         [IN_ADDR_W-1:0] seg_in_wr_addr;
  logic         [TX_WORD_W-1:0] seg_in_wr_data;
  logic                         seg_enc_blk_valid;
  logic                         enc_seg_blk_ready;
  kfec_tx_blk_t                 seg_enc_blk;
  logic                         enc_seg_release;

  kfec_tx_seg #(
      .MAX_K(MAX_K)
  ) u_seg (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .job_start_i           (job_start),
      .job_i                 (job_q),
      .job_drop_i            (job_drop),
      .seg_done_o            (seg_done),
      .seg_rd_error_o        (seg_rd_error),
      .tx_dma_rd_req_valid_o (tx_dma_rd_req_valid_o),
      .dma_tx_rd_req_ready_i (dma_tx_rd_req_ready_i),
      .tx_dma_rd_req_o       (tx_dma_rd_req_o),
      .dma_tx_rd_beat_valid_i(dma_tx_rd_beat_valid_i),
      .tx_dma_rd_beat_ready_o(tx_dma_rd_beat_ready_o),
      .dma_tx_rd_beat_i      (dma_tx_rd_beat_i),
      .seg_in_wr_en_o        (seg_in_wr_en),
      .seg_in_wr_addr_o      (seg_in_wr_addr),
      .seg_in_wr_data_o      (seg_in_wr_data),
      .enc_seg_release_i     (enc_seg_release),
      .seg_enc_blk_valid_o   (seg_enc_blk_valid),
      .enc_seg_blk_ready_i   (enc_seg_blk_ready),
      .seg_enc_blk_o         (seg_enc_blk)
  );

  // INPUT BIT MEMORY
  logic                 enc_in_rd_en;
  logic [IN_ADDR_W-1:0] enc_in_rd_addr;
  logic [TX_WORD_W-1:0] in_enc_rd_data;

  kfec_ram_2p #(
      .DEPTH(IN_DEPTH),
      .WIDTH(TX_WORD_W)
  ) u_in_ram (
      .clk_i    (clk_i),
      .rd_en_i  (enc_in_rd_en),
      .rd_addr_i(enc_in_rd_addr),
      .rd_data_o(in_enc_rd_data),
      .wr_en_i  (seg_in_wr_en),
      .wr_addr_i(seg_in_wr_addr),
      .wr_data_i(seg_in_wr_data),
      .wr_mask_i({TX_WORD_W{1'b1}})
  );

  // ENCODERS
  // The coded memory is taken when an encoder accepts a block and given back
  // when the walk of that block ends.
  logic                           coded_busy_q;
  logic                           seg_conv;
  logic                           seg_turbo_valid;
  logic                           seg_cc_valid;
  logic                           turbo_seg_ready;
  logic                           cc_seg_ready;
  logic                           enc_accept;
  logic                           rm_coded_release;
  logic                           turbo_in_rd_en;
  logic           [IN_ADDR_W-1:0] turbo_in_rd_addr;
  logic                           cc_in_rd_en;
  logic           [IN_ADDR_W-1:0] cc_in_rd_addr;
  logic                           turbo_coded_wr_en;
  logic           [IN_ADDR_W-1:0] turbo_coded_wr_addr;
  logic           [  CODED_W-1:0] turbo_coded_wr_data;
  logic           [  CODED_W-1:0] turbo_coded_wr_mask;
  logic                           cc_coded_wr_en;
  logic           [IN_ADDR_W-1:0] cc_coded_wr_addr;
  logic           [  CODED_W-1:0] cc_coded_wr_data;
  logic           [  CODED_W-1:0] cc_coded_wr_mask;
  logic                           turbo_seg_release;
  logic                           cc_seg_release;
  logic                           turbo_rm_valid;
  logic                           cc_rm_valid;
  kfec_tx_coded_t                 turbo_rm_coded;
  kfec_tx_coded_t                 cc_rm_coded;
  logic                           rm_enc_ready;
  logic                           enc_coded_wr_en;
  logic           [IN_ADDR_W-1:0] enc_coded_wr_addr;
  logic           [  CODED_W-1:0] enc_coded_wr_data;
  logic           [  CODED_W-1:0] enc_coded_wr_mask;
  logic                           enc_rm_valid;
  kfec_tx_coded_t                 enc_rm_coded;

  assign seg_conv          = seg_enc_blk.conv;
  assign seg_turbo_valid   = seg_enc_blk_valid && !seg_conv;
  assign seg_cc_valid      = seg_enc_blk_valid && seg_conv;
  assign enc_seg_blk_ready = seg_conv ? cc_seg_ready : turbo_seg_ready;
  assign enc_accept        = seg_enc_blk_valid && enc_seg_blk_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coded_busy_q <= 1'b0;
    end else if (job_start || job_drop || enc_accept || rm_coded_release) begin
      coded_busy_q <= enc_accept && !job_drop;
    end
  end

  kfec_turbo_enc #(
      .MAX_K(MAX_K)
  ) u_turbo_enc (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .job_drop_i          (job_drop),
      .coded_free_i        (!coded_busy_q),
      .seg_enc_blk_valid_i (seg_turbo_valid),
      .enc_seg_blk_ready_o (turbo_seg_ready),
      .seg_enc_blk_i       (seg_enc_blk),
      .enc_in_rd_en_o      (turbo_in_rd_en),
      .enc_in_rd_addr_o    (turbo_in_rd_addr),
      .in_enc_rd_data_i    (in_enc_rd_data),
      .enc_coded_wr_en_o   (turbo_coded_wr_en),
      .enc_coded_wr_addr_o (turbo_coded_wr_addr),
      .enc_coded_wr_data_o (turbo_coded_wr_data),
      .enc_coded_wr_mask_o (turbo_coded_wr_mask),
      .enc_seg_release_o   (turbo_seg_release),
      .enc_rm_coded_valid_o(turbo_rm_valid),
      .rm_enc_coded_ready_i(rm_enc_ready),
      .enc_rm_coded_o      (turbo_rm_coded),
      .enc_busy_o          (turbo_busy)
  );

  kfec_cc_enc #(
      .MAX_K(MAX_K)
  ) u_cc_enc (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .job_drop_i          (job_drop),
      .coded_free_i        (!coded_busy_q),
      .seg_enc_blk_valid_i (seg_cc_valid),
      .enc_seg_blk_ready_o (cc_seg_ready),
      .seg_enc_blk_i       (seg_enc_blk),
      .enc_in_rd_en_o      (cc_in_rd_en),
      .enc_in_rd_addr_o    (cc_in_rd_addr),
      .in_enc_rd_data_i    (in_enc_rd_data),
      .enc_coded_wr_en_o   (cc_coded_wr_en),
      .enc_coded_wr_addr_o (cc_coded_wr_addr),
      .enc_coded_wr_data_o (cc_coded_wr_data),
      .enc_coded_wr_mask_o (cc_coded_wr_mask),
      .enc_seg_release_o   (cc_seg_release),
      .enc_rm_coded_valid_o(cc_rm_valid),
      .rm_enc_coded_ready_i(rm_enc_ready),
      .enc_rm_coded_o      (cc_rm_coded),
      .enc_busy_o          (cc_busy)
  );

  // Only one encoder holds a block at a time, so their ports merge.
  assign enc_in_rd_en      = turbo_in_rd_en || cc_in_rd_en;
  assign enc_in_rd_addr    = turbo_in_rd_en ? turbo_in_rd_addr : cc_in_rd_addr;
  assign enc_coded_wr_en   = turbo_coded_wr_en || cc_coded_wr_en;
  assign enc_coded_wr_addr = turbo_coded_wr_en ? turbo_coded_wr_addr : cc_coded_wr_addr;
  assign enc_coded_wr_data = turbo_coded_wr_en ? turbo_coded_wr_data : cc_coded_wr_data;
  assign enc_coded_wr_mask = turbo_coded_wr_en ? turbo_coded_wr_mask : cc_coded_wr_mask;
  assign enc_seg_release   = turbo_seg_release || cc_seg_release;
  assign enc_rm_valid      = turbo_rm_valid || cc_rm_valid;
  assign enc_rm_coded      = turbo_rm_valid ? turbo_rm_coded : cc_rm_coded;

  // CODED BIT MEMORY
  logic                 rm_coded_rd_en;
  logic [IN_ADDR_W-1:0] rm_coded_rd_addr;
  logic [  CODED_W-1:0] coded_rm_rd_data;

  kfec_ram_2p #(
      .DEPTH(IN_DEPTH),
      .WIDTH(CODED_W)
  ) u_coded_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rm_coded_rd_en),
      .rd_addr_i(rm_coded_rd_addr),
      .rd_data_o(coded_rm_rd_data),
      .wr_en_i  (enc_coded_wr_en),
      .wr_addr_i(enc_coded_wr_addr),
      .wr_data_i(enc_coded_wr_data),
      .wr_mask_i(enc_coded_wr_mask)
  );

  // RATE MATCHING
  kfec_rate_match #(
      .MAX_K(MAX_K),
      .MAX_E(MAX_E)
  ) u_rate_match (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .job_drop_i            (job_drop),
      .job_start_i           (job_start),
      .job_total_beats_i     (total_beats),
      .enc_rm_coded_valid_i  (enc_rm_valid),
      .rm_enc_coded_ready_o  (rm_enc_ready),
      .enc_rm_coded_i        (enc_rm_coded),
      .rm_coded_rd_en_o      (rm_coded_rd_en),
      .rm_coded_rd_addr_o    (rm_coded_rd_addr),
      .coded_rm_rd_data_i    (coded_rm_rd_data),
      .rm_coded_release_o    (rm_coded_release),
      .tx_dma_wr_beat_valid_o(tx_dma_wr_beat_valid_o),
      .dma_tx_wr_beat_ready_i(dma_tx_wr_beat_ready_i),
      .tx_dma_wr_beat_o      (tx_dma_wr_beat_o),
      .rm_done_o             (rm_done),
      .rm_busy_o             (rm_busy)
  );

  // FINISHED BLOCKS
  // A block counts once its walk has put the last of its E bits in the output memory.
  // The walk ends without that pulse once the job is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_done_q <= '0;
    end else if (job_accept) begin
      cb_done_q <= '0;
    end else if (rm_coded_release) begin
      cb_done_q <= cb_done_q + C_W'(1);
    end
  end

endmodule
