// Turbo decoder core: two lock-step radix-4 SISO engines, their memories and the iteration control.
module kfec_turbo_dec
  import kfec_pkg::*;
  import kfec_turbo_pkg::*;
#(
    parameter int unsigned MAX_K = K_MAX
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic          [    NUM_TAGS-1:0]                   job_kill_i,
    // code blocks from the loader
    input  logic                                               ldr_dec_cb_valid_i,
    output logic                                               dec_ldr_cb_ready_o,
    input  kfec_cb_t                                           ldr_dec_cb_i,
    // decoded blocks to the output unit
    output logic                                               dec_out_valid_o,
    input  logic                                               out_dec_ready_i,
    output kfec_dec_out_t                                      dec_out_block_o,
    input  logic                                               out_dec_hd_rd_en_i,
    input  logic                                               out_dec_hd_rd_copy_i,
    input  logic          [   HD_ADDR_W-1:0]                   out_dec_hd_rd_addr_i,
    output logic                                               dec_out_hd_rd_valid_o,
    output logic          [   HD_WORD_W-1:0]                   dec_out_hd_rd_data_o,
    input  logic                                               out_dec_hd_release_i,
    output logic                                               dec_busy_o,
    // LLR input buffer
    output logic                                               dec_llr_claim_o,
    output logic                                               dec_llr_claim_half_o,
    output logic                                               dec_llr_release_o,
    output logic                                               dec_llr_release_half_o,
    output logic                                               dec_llr_rd_en_o,
    output logic                                               dec_llr_rd_half_o,
    output logic          [        PAIR-1:0][LLR_OFFSET_W-1:0] dec_llr_rd_sys_offset_o,
    output logic          [LLR_OFFSET_W-1:0]                   dec_llr_rd_par_offset_o,
    input  logic          [   LLR_BANKS-1:0][       LLR_W-1:0] llr_dec_rd_sys_data_i,
    input  logic          [   LLR_BANKS-1:0][     2*LLR_W-1:0] llr_dec_rd_par_data_i,
    input  logic          [   TAIL_LLRS-1:0][       LLR_W-1:0] llr_dec_tail_i
);

  // CONTROL
  logic ctrl_busy;
  logic mem_hd_rd_busy;
  logic [K_W-1:0] ctrl_dec_k;
  logic [K_W-1:0] ctrl_dec_f1;
  logic [K_W-1:0] ctrl_dec_f2;
  logic ctrl_dec_half;
  logic [F_W-1:0] ctrl_dec_filler;
  logic [CRC_W-1:0] ctrl_dec_crc_poly;
  kfec_logmap_t ctrl_dec_logmap;
  logic ctrl_dec_start;
  logic ctrl_dec_clear;
  logic ctrl_dec_code;
  logic ctrl_dec_first;
  logic ctrl_dec_nii_valid;
  logic ctrl_dec_copy;
  logic ctrl_dec_copy_load_q;
  logic dec_ctrl_busy;
  logic dec_ctrl_changed;
  logic [M_W-1:0] block_m;

  // EARLY-TERMINATION CRC
  logic ctrl_crc_start;
  logic ctrl_crc_clear;
  logic ctrl_crc_copy;
  logic crc_ctrl_busy;
  logic crc_ctrl_done;
  logic crc_ctrl_pass;
  logic crc_mem_hd_rd_en;
  logic crc_mem_hd_rd_copy;
  logic [HD_ADDR_W-1:0] crc_mem_hd_rd_addr;
  logic [HD_WORD_W-1:0] mem_crc_hd_rd_data;

  // FETCH
  logic fetch_mem_ext_rd_en;
  logic [PAIR-1:0][LLR_OFFSET_W-1:0] fetch_mem_ext_rd_offset;
  logic [LLR_BANKS-1:0][EXT_WORD_W-1:0] mem_fetch_ext_rd_data;
  logic fetch_siso_pair_valid;
  kfec_siso_pair_t [1:0] fetch_siso_pair;
  logic fetch_ctrl_busy;

  // ENGINES
  kfec_metric_vec_t [1:0] ctrl_siso_alpha_init;
  kfec_metric_vec_t [1:0] ctrl_siso_beta_last;
  kfec_metric_vec_t tail_siso_beta;
  logic tail_ctrl_ready;
  kfec_nii_vec_t nii_beta_start_q;  // engine 1's beta[0], previous time
  kfec_nii_vec_t mem_ctrl_nii_alpha;
  kfec_nii_vec_t mem_ctrl_nii_beta;
  logic [1:0] siso_mem_out_valid;
  kfec_siso_out_pair_t [1:0] siso_mem_out;
  logic [1:0] siso_mem_nii_rd_en;
  logic [1:0][NII_ADDR_W-1:0] siso_mem_nii_rd_addr;
  kfec_nii_vec_t [1:0] mem_siso_nii_rd_data;
  logic [1:0] siso_mem_nii_wr_en;
  logic [1:0][NII_ADDR_W-1:0] siso_mem_nii_wr_addr;
  kfec_nii_vec_t [1:0] siso_mem_nii_wr_data;
  // Both engines produce both boundary vectors; the NII store takes alpha at t = M from
  // engine 0 and beta at t = 0 from engine 1.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] siso_mem_alpha_end_valid;
  kfec_nii_vec_t [1:0] siso_mem_alpha_end;
  logic [1:0] siso_mem_beta_start_valid;
  kfec_nii_vec_t [1:0] siso_mem_beta_start;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] siso_ctrl_busy;

  // ITERATION CONTROL
  kfec_iter_ctrl u_ctrl (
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
      .dec_busy_o            (ctrl_busy),
      .dec_llr_claim_o       (dec_llr_claim_o),
      .dec_llr_claim_half_o  (dec_llr_claim_half_o),
      .dec_llr_release_o     (dec_llr_release_o),
      .dec_llr_release_half_o(dec_llr_release_half_o),
      .ctrl_dec_k_o          (ctrl_dec_k),
      .ctrl_dec_f1_o         (ctrl_dec_f1),
      .ctrl_dec_f2_o         (ctrl_dec_f2),
      .ctrl_dec_half_o       (ctrl_dec_half),
      .ctrl_dec_filler_o     (ctrl_dec_filler),
      .ctrl_dec_crc_poly_o   (ctrl_dec_crc_poly),
      .ctrl_dec_logmap_o     (ctrl_dec_logmap),
      .ctrl_dec_start_o      (ctrl_dec_start),
      .ctrl_dec_clear_o      (ctrl_dec_clear),
      .ctrl_dec_code_o       (ctrl_dec_code),
      .ctrl_dec_first_o      (ctrl_dec_first),
      .ctrl_dec_nii_valid_o  (ctrl_dec_nii_valid),
      .ctrl_dec_copy_o       (ctrl_dec_copy),
      .dec_ctrl_busy_i       (dec_ctrl_busy),
      .dec_ctrl_changed_i    (dec_ctrl_changed),
      .ctrl_crc_start_o      (ctrl_crc_start),
      .ctrl_crc_clear_o      (ctrl_crc_clear),
      .ctrl_crc_copy_o       (ctrl_crc_copy),
      .crc_ctrl_done_i       (crc_ctrl_done),
      .crc_ctrl_pass_i       (crc_ctrl_pass)
  );

  assign block_m = M_W'(ctrl_dec_k >> 1);

  // The copy of a half-iteration is selected with its start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_dec_copy_load_q <= 1'b0;
    end else begin
      ctrl_dec_copy_load_q <= ctrl_dec_start;
    end
  end
  assign dec_ctrl_busy = fetch_ctrl_busy || (|siso_ctrl_busy);
  always_comb begin
    dec_ctrl_changed = 1'b0;
    for (int unsigned e = 0; e < 2; e++) begin
      for (int unsigned p = 0; p < PAIR; p++) begin
        dec_ctrl_changed |= siso_mem_out_valid[e] && siso_mem_out[e][p].changed;
      end
    end
  end

  // EARLY-TERMINATION CRC
  kfec_turbo_crc_chk u_crc_chk (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ctrl_crc_start_i    (ctrl_crc_start),
      .ctrl_crc_clear_i    (ctrl_crc_clear),
      .ctrl_crc_copy_i     (ctrl_crc_copy),
      .ctrl_crc_k_i        (ctrl_dec_k),
      .ctrl_crc_filler_i   (ctrl_dec_filler),
      .ctrl_crc_poly_i     (ctrl_dec_crc_poly),
      .out_dec_hd_rd_en_i  (out_dec_hd_rd_en_i),
      .crc_mem_hd_rd_en_o  (crc_mem_hd_rd_en),
      .crc_mem_hd_rd_copy_o(crc_mem_hd_rd_copy),
      .crc_mem_hd_rd_addr_o(crc_mem_hd_rd_addr),
      .mem_crc_hd_rd_data_i(mem_crc_hd_rd_data),
      .crc_ctrl_busy_o     (crc_ctrl_busy),
      .crc_ctrl_done_o     (crc_ctrl_done),
      .crc_ctrl_pass_o     (crc_ctrl_pass)
  );

  // PAIR ISSUE
  kfec_turbo_fetch u_fetch (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .ctrl_fetch_start_i       (ctrl_dec_start),
      .ctrl_fetch_clear_i       (ctrl_dec_clear),
      .ctrl_fetch_k_i           (ctrl_dec_k),
      .ctrl_fetch_f1_i          (ctrl_dec_f1),
      .ctrl_fetch_f2_i          (ctrl_dec_f2),
      .ctrl_fetch_m_i           (block_m),
      .ctrl_fetch_half_i        (ctrl_dec_half),
      .ctrl_fetch_code_i        (ctrl_dec_code),
      .ctrl_fetch_first_i       (ctrl_dec_first),
      .dec_llr_rd_en_o          (dec_llr_rd_en_o),
      .dec_llr_rd_half_o        (dec_llr_rd_half_o),
      .dec_llr_rd_sys_offset_o  (dec_llr_rd_sys_offset_o),
      .dec_llr_rd_par_offset_o  (dec_llr_rd_par_offset_o),
      .llr_dec_rd_sys_data_i    (llr_dec_rd_sys_data_i),
      .llr_dec_rd_par_data_i    (llr_dec_rd_par_data_i),
      .fetch_mem_ext_rd_en_o    (fetch_mem_ext_rd_en),
      .fetch_mem_ext_rd_offset_o(fetch_mem_ext_rd_offset),
      .mem_fetch_ext_rd_data_i  (mem_fetch_ext_rd_data),
      .fetch_siso_pair_valid_o  (fetch_siso_pair_valid),
      .fetch_siso_pair_o        (fetch_siso_pair),
      .fetch_ctrl_busy_o        (fetch_ctrl_busy)
  );

  // TAIL START VECTOR
  kfec_turbo_tail u_tail (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ctrl_tail_start_i(ctrl_dec_start),
      .ctrl_tail_code_i (ctrl_dec_code),
      .llr_dec_tail_i   (llr_dec_tail_i),
      .tail_ctrl_ready_o(tail_ctrl_ready),
      .tail_siso_beta_o (tail_siso_beta)
  );

  // START VECTORS
  // Engine 1 overwrites the stored beta[0] early in the half-iteration, so engine 0's
  // copy of the previous one is taken at the start.
  always_ff @(posedge clk_i) begin
    if (ctrl_dec_start) begin
      nii_beta_start_q <= mem_ctrl_nii_beta;
    end
  end

  assign ctrl_siso_alpha_init[0] = known_vec();
  assign ctrl_siso_alpha_init[1] = ctrl_dec_nii_valid ? nii_expand(mem_ctrl_nii_alpha) : '0;
  assign ctrl_siso_beta_last[0]  = ctrl_dec_nii_valid ? nii_expand(nii_beta_start_q) : '0;
  assign ctrl_siso_beta_last[1]  = tail_siso_beta;

  // ENGINES
  for (genvar e = 0; e < 2; e++) begin : g_siso
    kfec_siso u_siso (
        .clk_i                      (clk_i),
        .rst_ni                     (rst_ni),
        .ctrl_siso_start_i          (ctrl_dec_start),
        .ctrl_siso_clear_i          (ctrl_dec_clear),
        .ctrl_siso_m_i              (block_m),
        .ctrl_siso_code_i           (ctrl_dec_code),
        .ctrl_siso_nii_valid_i      (ctrl_dec_nii_valid),
        .ctrl_siso_logmap_i         (ctrl_dec_logmap),
        .ctrl_siso_alpha_init_i     (ctrl_siso_alpha_init[e]),
        .ctrl_siso_beta_last_i      (ctrl_siso_beta_last[e]),
        .fetch_siso_pair_valid_i    (fetch_siso_pair_valid),
        .fetch_siso_pair_i          (fetch_siso_pair[e]),
        .siso_mem_out_valid_o       (siso_mem_out_valid[e]),
        .siso_mem_out_o             (siso_mem_out[e]),
        .siso_mem_nii_rd_en_o       (siso_mem_nii_rd_en[e]),
        .siso_mem_nii_rd_addr_o     (siso_mem_nii_rd_addr[e]),
        .mem_siso_nii_rd_data_i     (mem_siso_nii_rd_data[e]),
        .siso_mem_nii_wr_en_o       (siso_mem_nii_wr_en[e]),
        .siso_mem_nii_wr_addr_o     (siso_mem_nii_wr_addr[e]),
        .siso_mem_nii_wr_data_o     (siso_mem_nii_wr_data[e]),
        .siso_mem_alpha_end_valid_o (siso_mem_alpha_end_valid[e]),
        .siso_mem_alpha_end_o       (siso_mem_alpha_end[e]),
        .siso_mem_beta_start_valid_o(siso_mem_beta_start_valid[e]),
        .siso_mem_beta_start_o      (siso_mem_beta_start[e]),
        .siso_ctrl_busy_o           (siso_ctrl_busy[e])
    );
  end

  // MEMORIES
  kfec_turbo_mem #(
      .MAX_K(MAX_K)
  ) u_mem (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .ctrl_mem_k_i               (ctrl_dec_k),
      .ctrl_mem_code_i            (ctrl_dec_code),
      .ctrl_mem_copy_i            (ctrl_dec_copy),
      .ctrl_mem_copy_load_i       (ctrl_dec_copy_load_q),
      .fetch_mem_ext_rd_en_i      (fetch_mem_ext_rd_en),
      .fetch_mem_ext_rd_offset_i  (fetch_mem_ext_rd_offset),
      .mem_fetch_ext_rd_data_o    (mem_fetch_ext_rd_data),
      .siso_mem_out_valid_i       (siso_mem_out_valid),
      .siso_mem_out_i             (siso_mem_out),
      .siso_mem_nii_rd_en_i       (siso_mem_nii_rd_en),
      .siso_mem_nii_rd_addr_i     (siso_mem_nii_rd_addr),
      .mem_siso_nii_rd_data_o     (mem_siso_nii_rd_data),
      .siso_mem_nii_wr_en_i       (siso_mem_nii_wr_en),
      .siso_mem_nii_wr_addr_i     (siso_mem_nii_wr_addr),
      .siso_mem_nii_wr_data_i     (siso_mem_nii_wr_data),
      .siso_mem_alpha_end_valid_i (siso_mem_alpha_end_valid[0]),
      .siso_mem_alpha_end_i       (siso_mem_alpha_end[0]),
      .siso_mem_beta_start_valid_i(siso_mem_beta_start_valid[1]),
      .siso_mem_beta_start_i      (siso_mem_beta_start[1]),
      .mem_ctrl_nii_alpha_o       (mem_ctrl_nii_alpha),
      .mem_ctrl_nii_beta_o        (mem_ctrl_nii_beta),
      .ctrl_mem_hd_rd_en_i        (crc_mem_hd_rd_en),
      .ctrl_mem_hd_rd_copy_i      (crc_mem_hd_rd_copy),
      .ctrl_mem_hd_rd_addr_i      (crc_mem_hd_rd_addr),
      .mem_ctrl_hd_rd_data_o      (mem_crc_hd_rd_data),
      .out_dec_hd_rd_en_i         (out_dec_hd_rd_en_i),
      .out_dec_hd_rd_copy_i       (out_dec_hd_rd_copy_i),
      .out_dec_hd_rd_addr_i       (out_dec_hd_rd_addr_i),
      .dec_out_hd_rd_valid_o      (dec_out_hd_rd_valid_o),
      .dec_out_hd_rd_data_o       (dec_out_hd_rd_data_o),
      .mem_hd_rd_busy_o           (mem_hd_rd_busy)
  );

  // Hard-decision reads of the output unit run on after the hand-off.
  assign dec_busy_o = ctrl_busy || mem_hd_rd_busy;

endmodule
