// Layered normalized min-sum LDPC decoder with its code-table buffers and decision copies.
module kfec_ldpc_dec
  import kfec_pkg::*;
  import kfec_ldpc_pkg::*;
#(
    parameter int unsigned MAX_Z = LDPC_Z_MAX
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic             [    NUM_TAGS-1:0]                   job_kill_i,
    input  logic             [    NUM_TAGS-1:0]                   job_retire_i,
    // table buffers, from the descriptor fetch
    input  logic                                                  fetch_ldpc_alloc_valid_i,
    output logic                                                  ldpc_fetch_alloc_ready_o,
    input  logic             [       TAG_W-1:0]                   fetch_ldpc_alloc_tag_i,
    output logic             [LDPC_TABLE_W-1:0]                   ldpc_fetch_alloc_index_o,
    input  logic                                                  fetch_ldpc_entry_wr_en_i,
    input  logic             [LDPC_TABLE_W-1:0]                   fetch_ldpc_entry_wr_table_i,
    input  logic             [ LDPC_CIRC_W-1:0]                   fetch_ldpc_entry_wr_index_i,
    input  kfec_ldpc_entry_t                                      fetch_ldpc_entry_wr_i,
    input  logic                                                  fetch_ldpc_free_i,
    input  logic             [LDPC_TABLE_W-1:0]                   fetch_ldpc_free_index_i,
    // code blocks from the loader
    input  logic                                                  ldr_dec_cb_valid_i,
    output logic                                                  dec_ldr_cb_ready_o,
    input  kfec_cb_t                                              ldr_dec_cb_i,
    // decoded blocks to the output unit
    output logic                                                  dec_out_valid_o,
    input  logic                                                  out_dec_ready_i,
    output kfec_dec_out_t                                         dec_out_block_o,
    input  logic                                                  out_dec_hd_rd_en_i,
    input  logic                                                  out_dec_hd_rd_copy_i,
    input  logic             [   HD_ADDR_W-1:0]                   out_dec_hd_rd_addr_i,
    output logic                                                  dec_out_hd_rd_valid_o,
    output logic             [   HD_WORD_W-1:0]                   dec_out_hd_rd_data_o,
    input  logic                                                  out_dec_hd_release_i,
    output logic                                                  dec_busy_o,
    // LLR input buffer
    output logic                                                  dec_llr_claim_o,
    output logic                                                  dec_llr_claim_half_o,
    output logic                                                  dec_llr_release_o,
    output logic                                                  dec_llr_release_half_o,
    output logic                                                  dec_llr_rd_en_o,
    output logic                                                  dec_llr_rd_half_o,
    output logic             [             1:0][LLR_OFFSET_W-1:0] dec_llr_rd_sys_offset_o,
    output logic             [LLR_OFFSET_W-1:0]                   dec_llr_rd_par_offset_o,
    input  logic             [   LLR_BANKS-1:0][       LLR_W-1:0] llr_dec_rd_sys_data_i,
    input  logic             [   LLR_BANKS-1:0][     2*LLR_W-1:0] llr_dec_rd_par_data_i
);

  localparam int unsigned FIFO_DEPTH = LDPC_FIFO_DEPTH;
  localparam int unsigned FIFO_AW = $clog2(FIFO_DEPTH);

  // CONTROL
  logic                                                   ctrl_busy;
  logic             [       LDPC_Z_W-1:0]                 ctrl_z;
  logic             [      LDPC_NB_W-1:0]                 ctrl_nb;
  logic             [    LDPC_CIRC_W-1:0]                 ctrl_count;
  logic             [      LDPC_NB_W-1:0]                 ctrl_kb;
  logic             [          MAX_Z-1:0]                 ctrl_lane_mask;
  logic             [   LDPC_TABLE_W-1:0]                 ctrl_table;
  logic                                                   ctrl_half;
  logic             [            K_W-1:0]                 ctrl_k;
  logic             [            F_W-1:0]                 ctrl_filler;
  logic             [          CRC_W-1:0]                 ctrl_crc_poly;
  logic                                                   ctrl_chan_start;
  logic                                                   chan_ctrl_done;
  logic                                                   ctrl_sched_start;
  logic                                                   ctrl_sched_flush;
  logic                                                   ctrl_first_iter;
  logic                                                   ctrl_copy;
  logic                                                   sched_ctrl_busy;
  logic                                                   hd_ctrl_busy;
  logic                                                   cnu_ctrl_parity_fail;
  logic                                                   cnu_ctrl_sign_change;
  logic                                                   ctrl_table_done;
  logic             [          TAG_W-1:0]                 ctrl_table_done_tag;

  // EARLY-TERMINATION CRC
  logic                                                   ctrl_crc_start;
  logic                                                   ctrl_crc_clear;
  logic                                                   ctrl_crc_copy;
  // The check's busy flag is for the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                   crc_ctrl_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                   crc_ctrl_done;
  logic                                                   crc_ctrl_pass;
  logic                                                   crc_hd_rd_en;
  logic                                                   crc_hd_rd_copy;
  logic             [      HD_ADDR_W-1:0]                 crc_hd_rd_addr;
  logic             [      HD_WORD_W-1:0]                 hd_crc_rd_data;
  logic                                                   hd_rd_busy;

  // TABLE
  logic                                                   sched_table_rd_en;
  logic             [    LDPC_CIRC_W-1:0]                 sched_table_rd_index;
  kfec_ldpc_entry_t                                       table_sched_entry;
  logic             [LDPC_NUM_TABLES-1:0]                 table_owned;

  // CHANNEL COPY
  logic                                                   chan_cnu_wr_en;
  logic             [      LDPC_NB_W-1:0]                 chan_cnu_wr_column;
  logic             [          MAX_Z-1:0][LDPC_APP_W-1:0] chan_cnu_wr_data;

  // LAYER PIPELINE
  logic                                                   sched_mem_rd_en;
  kfec_ldpc_edge_t                                        sched_mem_rd_edge;
  logic                                                   sched_cnu_advance;
  logic                                                   sched_cnu_s1_valid;
  kfec_ldpc_edge_t                                        sched_cnu_s1_edge;
  logic             [       LDPC_Z_W-1:0]                 sched_cnu_s1_amount;
  logic                                                   sched_cnu_s2_valid;
  kfec_ldpc_edge_t                                        sched_cnu_s2_edge;
  logic             [        FIFO_AW-1:0]                 sched_cnu_fifo_wr_ptr;
  logic                                                   sched_cnu_xfer;
  logic             [      LDPC_MB_W-1:0]                 sched_cnu_xfer_layer;
  logic                                                   sched_cnu_fifo_rd_en;
  logic             [        FIFO_AW-1:0]                 sched_cnu_fifo_rd_ptr;
  logic                                                   sched_cnu_wb_valid;
  kfec_ldpc_edge_t                                        sched_cnu_wb_edge;
  // The pending flags are for the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [    LDPC_NB_MAX-1:0]                 sched_pending;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [          MAX_Z-1:0]                 cnu_hd_signs;

  // BLOCK AND ITERATION CONTROL
  kfec_ldpc_ctrl #(
      .MAX_Z(MAX_Z)
  ) u_ctrl (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .job_kill_i            (job_kill_i),
      .ldr_dec_cb_valid_i    (ldr_dec_cb_valid_i),
      .dec_ldr_cb_ready_o    (dec_ldr_cb_ready_o),
      .ldr_dec_cb_i          (ldr_dec_cb_i),
      .dec_out_valid_o       (dec_out_valid_o),
      .out_dec_ready_i       (out_dec_ready_i),
      .dec_out_block_o       (dec_out_block_o),
      .out_dec_hd_release_i  (out_dec_hd_release_i),
      .ctrl_busy_o           (ctrl_busy),
      .dec_llr_claim_o       (dec_llr_claim_o),
      .dec_llr_claim_half_o  (dec_llr_claim_half_o),
      .dec_llr_release_o     (dec_llr_release_o),
      .dec_llr_release_half_o(dec_llr_release_half_o),
      .ctrl_z_o              (ctrl_z),
      .ctrl_nb_o             (ctrl_nb),
      .ctrl_count_o          (ctrl_count),
      .ctrl_kb_o             (ctrl_kb),
      .ctrl_lane_mask_o      (ctrl_lane_mask),
      .ctrl_table_o          (ctrl_table),
      .ctrl_half_o           (ctrl_half),
      .ctrl_k_o              (ctrl_k),
      .ctrl_filler_o         (ctrl_filler),
      .ctrl_crc_poly_o       (ctrl_crc_poly),
      .ctrl_chan_start_o     (ctrl_chan_start),
      .chan_ctrl_done_i      (chan_ctrl_done),
      .ctrl_sched_start_o    (ctrl_sched_start),
      .ctrl_sched_flush_o    (ctrl_sched_flush),
      .ctrl_first_iter_o     (ctrl_first_iter),
      .ctrl_copy_o           (ctrl_copy),
      .sched_ctrl_busy_i     (sched_ctrl_busy),
      .hd_ctrl_busy_i        (hd_ctrl_busy),
      .cnu_ctrl_parity_fail_i(cnu_ctrl_parity_fail),
      .cnu_ctrl_sign_change_i(cnu_ctrl_sign_change),
      .ctrl_crc_start_o      (ctrl_crc_start),
      .ctrl_crc_clear_o      (ctrl_crc_clear),
      .ctrl_crc_copy_o       (ctrl_crc_copy),
      .crc_ctrl_done_i       (crc_ctrl_done),
      .crc_ctrl_pass_i       (crc_ctrl_pass),
      .ctrl_table_done_o     (ctrl_table_done),
      .ctrl_table_done_tag_o (ctrl_table_done_tag)
  );

  // CODE TABLES
  kfec_ldpc_table u_table (
      .clk_i                      (clk_i),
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
      .ctrl_table_done_i          (ctrl_table_done),
      .ctrl_table_done_tag_i      (ctrl_table_done_tag),
      .ctrl_table_done_index_i    (ctrl_table),
      .sched_table_rd_en_i        (sched_table_rd_en),
      .ctrl_table_rd_table_i      (ctrl_table),
      .sched_table_rd_index_i     (sched_table_rd_index),
      .table_sched_entry_o        (table_sched_entry),
      .table_owned_o              (table_owned)
  );

  // CHANNEL COPY
  kfec_ldpc_chan #(
      .MAX_Z(MAX_Z)
  ) u_chan (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .ctrl_chan_start_i      (ctrl_chan_start),
      .ctrl_chan_half_i       (ctrl_half),
      .ctrl_chan_z_i          (ctrl_z),
      .ctrl_chan_nb_i         (ctrl_nb),
      .ctrl_chan_lane_mask_i  (ctrl_lane_mask),
      .chan_ctrl_done_o       (chan_ctrl_done),
      .dec_llr_rd_en_o        (dec_llr_rd_en_o),
      .dec_llr_rd_half_o      (dec_llr_rd_half_o),
      .dec_llr_rd_sys_offset_o(dec_llr_rd_sys_offset_o),
      .dec_llr_rd_par_offset_o(dec_llr_rd_par_offset_o),
      .llr_dec_rd_sys_data_i  (llr_dec_rd_sys_data_i),
      .llr_dec_rd_par_data_i  (llr_dec_rd_par_data_i),
      .chan_cnu_wr_en_o       (chan_cnu_wr_en),
      .chan_cnu_wr_column_o   (chan_cnu_wr_column),
      .chan_cnu_wr_data_o     (chan_cnu_wr_data)
  );

  // LAYER SCHEDULER
  kfec_ldpc_sched #(
      .MAX_NB    (LDPC_NB_MAX),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_sched (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .ctrl_sched_start_i     (ctrl_sched_start),
      .ctrl_sched_flush_i     (ctrl_sched_flush),
      .ctrl_sched_rot_clear_i (ctrl_chan_start),
      .ctrl_sched_z_i         (ctrl_z),
      .ctrl_sched_count_i     (ctrl_count),
      .sched_ctrl_busy_o      (sched_ctrl_busy),
      .sched_table_rd_en_o    (sched_table_rd_en),
      .sched_table_rd_index_o (sched_table_rd_index),
      .table_sched_entry_i    (table_sched_entry),
      .sched_mem_rd_en_o      (sched_mem_rd_en),
      .sched_mem_rd_edge_o    (sched_mem_rd_edge),
      .sched_cnu_advance_o    (sched_cnu_advance),
      .sched_cnu_s1_valid_o   (sched_cnu_s1_valid),
      .sched_cnu_s1_edge_o    (sched_cnu_s1_edge),
      .sched_cnu_s1_amount_o  (sched_cnu_s1_amount),
      .sched_cnu_s2_valid_o   (sched_cnu_s2_valid),
      .sched_cnu_s2_edge_o    (sched_cnu_s2_edge),
      .sched_cnu_fifo_wr_ptr_o(sched_cnu_fifo_wr_ptr),
      .sched_cnu_xfer_o       (sched_cnu_xfer),
      .sched_cnu_xfer_layer_o (sched_cnu_xfer_layer),
      .sched_cnu_fifo_rd_en_o (sched_cnu_fifo_rd_en),
      .sched_cnu_fifo_rd_ptr_o(sched_cnu_fifo_rd_ptr),
      .sched_cnu_wb_valid_o   (sched_cnu_wb_valid),
      .sched_cnu_wb_edge_o    (sched_cnu_wb_edge),
      .sched_pending_o        (sched_pending)
  );

  // CHECK-NODE LANES AND MEMORIES
  kfec_ldpc_cnu #(
      .MAX_Z     (MAX_Z),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_cnu (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .sched_table_rd_en_i    (sched_table_rd_en),
      .sched_table_rd_index_i (sched_table_rd_index),
      .ctrl_cnu_z_i           (ctrl_z),
      .ctrl_cnu_lane_mask_i   (ctrl_lane_mask),
      .ctrl_cnu_first_iter_i  (ctrl_first_iter),
      .chan_cnu_wr_en_i       (chan_cnu_wr_en),
      .chan_cnu_wr_column_i   (chan_cnu_wr_column),
      .chan_cnu_wr_data_i     (chan_cnu_wr_data),
      .sched_mem_rd_en_i      (sched_mem_rd_en),
      .sched_mem_rd_edge_i    (sched_mem_rd_edge),
      .sched_cnu_advance_i    (sched_cnu_advance),
      .sched_cnu_s1_valid_i   (sched_cnu_s1_valid),
      .sched_cnu_s1_edge_i    (sched_cnu_s1_edge),
      .sched_cnu_s1_amount_i  (sched_cnu_s1_amount),
      .sched_cnu_s2_valid_i   (sched_cnu_s2_valid),
      .sched_cnu_s2_edge_i    (sched_cnu_s2_edge),
      .sched_cnu_fifo_wr_ptr_i(sched_cnu_fifo_wr_ptr),
      .sched_cnu_xfer_i       (sched_cnu_xfer),
      .sched_cnu_xfer_layer_i (sched_cnu_xfer_layer),
      .sched_cnu_fifo_rd_en_i (sched_cnu_fifo_rd_en),
      .sched_cnu_fifo_rd_ptr_i(sched_cnu_fifo_rd_ptr),
      .sched_cnu_wb_valid_i   (sched_cnu_wb_valid),
      .sched_cnu_wb_edge_i    (sched_cnu_wb_edge),
      .cnu_ctrl_parity_fail_o (cnu_ctrl_parity_fail),
      .cnu_ctrl_sign_change_o (cnu_ctrl_sign_change),
      .cnu_hd_signs_o         (cnu_hd_signs)
  );

  // DECISION COPIES
  kfec_ldpc_hd #(
      .MAX_Z(MAX_Z)
  ) u_hd (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .ctrl_hd_z_i          (ctrl_z),
      .ctrl_hd_kb_i         (ctrl_kb),
      .ctrl_hd_lane_mask_i  (ctrl_lane_mask),
      .ctrl_hd_copy_i       (ctrl_copy),
      .ctrl_hd_flush_i      (ctrl_sched_flush),
      .sched_hd_wb_valid_i  (sched_cnu_wb_valid),
      .sched_hd_wb_edge_i   (sched_cnu_wb_edge),
      .cnu_hd_signs_i       (cnu_hd_signs),
      .hd_ctrl_busy_o       (hd_ctrl_busy),
      .crc_hd_rd_en_i       (crc_hd_rd_en),
      .crc_hd_rd_copy_i     (crc_hd_rd_copy),
      .crc_hd_rd_addr_i     (crc_hd_rd_addr),
      .out_dec_hd_rd_en_i   (out_dec_hd_rd_en_i),
      .out_dec_hd_rd_copy_i (out_dec_hd_rd_copy_i),
      .out_dec_hd_rd_addr_i (out_dec_hd_rd_addr_i),
      .dec_out_hd_rd_valid_o(dec_out_hd_rd_valid_o),
      .dec_out_hd_rd_data_o (dec_out_hd_rd_data_o),
      .hd_crc_rd_data_o     (hd_crc_rd_data),
      .hd_rd_busy_o         (hd_rd_busy)
  );

  // EARLY-TERMINATION CRC
  kfec_ldpc_crc_chk u_crc_chk (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ctrl_crc_start_i    (ctrl_crc_start),
      .ctrl_crc_clear_i    (ctrl_crc_clear),
      .ctrl_crc_copy_i     (ctrl_crc_copy),
      .ctrl_crc_k_i        (ctrl_k),
      .ctrl_crc_filler_i   (ctrl_filler),
      .ctrl_crc_poly_i     (ctrl_crc_poly),
      .out_dec_hd_rd_en_i  (out_dec_hd_rd_en_i),
      .crc_mem_hd_rd_en_o  (crc_hd_rd_en),
      .crc_mem_hd_rd_copy_o(crc_hd_rd_copy),
      .crc_mem_hd_rd_addr_o(crc_hd_rd_addr),
      .mem_crc_hd_rd_data_i(hd_crc_rd_data),
      .crc_ctrl_busy_o     (crc_ctrl_busy),
      .crc_ctrl_done_o     (crc_ctrl_done),
      .crc_ctrl_pass_o     (crc_ctrl_pass)
  );

  // A held table buffer keeps the clock running, so that the kill or retirement of its tag
  // is seen. Hard-decision reads of the output unit run on after the hand-off.
  assign dec_busy_o = ctrl_busy || hd_rd_busy || (|table_owned);

endmodule
