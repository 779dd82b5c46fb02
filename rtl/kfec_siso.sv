// Radix-4 SISO engine over one segment, max-log-MAP or log-MAP, windows of 32 steps with NII.
module kfec_siso
  import kfec_pkg::*;
  import kfec_turbo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // half-iteration control
    input logic ctrl_siso_start_i,  // pulse, before the first pair
    input logic ctrl_siso_clear_i,  // abandon all work in flight
    input logic [M_W-1:0] ctrl_siso_m_i,  // segment length in steps, a multiple of 4, held
    input logic ctrl_siso_code_i,  // 0: code 1, 1: code 2, held
    input logic ctrl_siso_nii_valid_i,  // stored NII vectors are valid, held
    input kfec_logmap_t ctrl_siso_logmap_i,  // decoding mode and table, held for the block
    input kfec_metric_vec_t ctrl_siso_alpha_init_i,  // sampled with ctrl_siso_start_i
    input kfec_metric_vec_t ctrl_siso_beta_last_i,  // start of the last window, held
    // step pairs, [0] is step 2k and [1] step 2k + 1
    input logic fetch_siso_pair_valid_i,
    input kfec_siso_pair_t fetch_siso_pair_i,
    // extrinsics and decisions, [p] of the step of parity p
    output logic siso_mem_out_valid_o,
    output kfec_siso_out_pair_t siso_mem_out_o,
    // window NII memory
    output logic siso_mem_nii_rd_en_o,
    output logic [NII_ADDR_W-1:0] siso_mem_nii_rd_addr_o,
    input kfec_nii_vec_t mem_siso_nii_rd_data_i,  // the cycle after the read
    output logic siso_mem_nii_wr_en_o,
    output logic [NII_ADDR_W-1:0] siso_mem_nii_wr_addr_o,
    output kfec_nii_vec_t siso_mem_nii_wr_data_o,
    // segment-boundary NII vectors
    output logic siso_mem_alpha_end_valid_o,  // alpha at t = M
    output kfec_nii_vec_t siso_mem_alpha_end_o,
    output logic siso_mem_beta_start_valid_o,  // beta at t = 0
    output kfec_nii_vec_t siso_mem_beta_start_o,
    output logic siso_ctrl_busy_o
);

  // from the forward unit
  logic                                   fwd_win_push_valid;
  logic             [PAIR-1:0][LSA_W-1:0] fwd_win_push_lsa;
  logic             [PAIR-1:0][LLR_W-1:0] fwd_win_push_lp;
  kfec_siso_pos_t   [PAIR-1:0]            fwd_win_push_pos;
  kfec_metric_vec_t                       fwd_win_alpha;
  logic                                   fwd_win_busy;

  // from the window unit
  logic                                   lifo_bwd_pop_valid;
  kfec_siso_entry_t                       lifo_bwd_pop_entry;
  logic                                   lifo_bwd_pop_first;
  logic                                   lifo_bwd_pop_end;
  logic             [NW_W-1:0]            lifo_bwd_pop_window;
  kfec_metric_vec_t                       win_bwd_beta_start;

  // from the backward unit
  logic                                   bwd_llr_valid;
  kfec_metric_rel_t                       bwd_llr_alpha;
  kfec_branch_t                           bwd_llr_gamma;
  kfec_metric_vec_t                       bwd_llr_beta;
  logic             [PAIR-1:0][LSA_W-1:0] bwd_llr_lsa;
  logic             [PAIR-1:0][LLR_W-1:0] bwd_llr_lp;
  kfec_siso_pos_t   [PAIR-1:0]            bwd_llr_pos;
  kfec_metric_vec_t                       bwd_llr_beta_mid;
  logic                                   bwd_win_end_valid;
  logic             [NW_W-1:0]            bwd_win_end_window;
  kfec_metric_vec_t                       bwd_win_end_beta;
  logic                                   bwd_win_busy;

  // from the output unit
  logic                                   llr_win_busy;

  // FORWARD UNIT
  // Every signal between two units leaves its unit from a flop, so that each unit can be
  // laid out alone with port delays that stand for the wires between them.
  kfec_siso_fwd u_fwd (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .siso_fwd_clear_i     (ctrl_siso_clear_i),
      .siso_fwd_start_i     (ctrl_siso_start_i),
      .siso_fwd_logmap_i    (ctrl_siso_logmap_i),
      .siso_fwd_alpha_init_i(ctrl_siso_alpha_init_i),
      .siso_fwd_pair_valid_i(fetch_siso_pair_valid_i),
      .siso_fwd_pair_i      (fetch_siso_pair_i),
      .fwd_win_push_valid_o (fwd_win_push_valid),
      .fwd_win_push_lsa_o   (fwd_win_push_lsa),
      .fwd_win_push_lp_o    (fwd_win_push_lp),
      .fwd_win_push_pos_o   (fwd_win_push_pos),
      .fwd_win_alpha_o      (fwd_win_alpha),
      .fwd_win_busy_o       (fwd_win_busy)
  );

  // WINDOW UNIT
  kfec_siso_win u_win (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .ctrl_siso_start_i          (ctrl_siso_start_i),
      .ctrl_siso_clear_i          (ctrl_siso_clear_i),
      .ctrl_siso_m_i              (ctrl_siso_m_i),
      .ctrl_siso_code_i           (ctrl_siso_code_i),
      .ctrl_siso_nii_valid_i      (ctrl_siso_nii_valid_i),
      .ctrl_siso_beta_last_i      (ctrl_siso_beta_last_i),
      .fetch_siso_pair_valid_i    (fetch_siso_pair_valid_i),
      .fwd_win_push_valid_i       (fwd_win_push_valid),
      .fwd_win_push_lsa_i         (fwd_win_push_lsa),
      .fwd_win_push_lp_i          (fwd_win_push_lp),
      .fwd_win_push_pos_i         (fwd_win_push_pos),
      .fwd_win_alpha_i            (fwd_win_alpha),
      .fwd_win_busy_i             (fwd_win_busy),
      .lifo_bwd_pop_valid_o       (lifo_bwd_pop_valid),
      .lifo_bwd_pop_entry_o       (lifo_bwd_pop_entry),
      .lifo_bwd_pop_first_o       (lifo_bwd_pop_first),
      .lifo_bwd_pop_end_o         (lifo_bwd_pop_end),
      .lifo_bwd_pop_window_o      (lifo_bwd_pop_window),
      .win_bwd_beta_start_o       (win_bwd_beta_start),
      .bwd_win_end_valid_i        (bwd_win_end_valid),
      .bwd_win_end_window_i       (bwd_win_end_window),
      .bwd_win_end_beta_i         (bwd_win_end_beta),
      .bwd_win_busy_i             (bwd_win_busy),
      .llr_win_busy_i             (llr_win_busy),
      .siso_mem_nii_rd_en_o       (siso_mem_nii_rd_en_o),
      .siso_mem_nii_rd_addr_o     (siso_mem_nii_rd_addr_o),
      .mem_siso_nii_rd_data_i     (mem_siso_nii_rd_data_i),
      .siso_mem_nii_wr_en_o       (siso_mem_nii_wr_en_o),
      .siso_mem_nii_wr_addr_o     (siso_mem_nii_wr_addr_o),
      .siso_mem_nii_wr_data_o     (siso_mem_nii_wr_data_o),
      .siso_mem_alpha_end_valid_o (siso_mem_alpha_end_valid_o),
      .siso_mem_alpha_end_o       (siso_mem_alpha_end_o),
      .siso_mem_beta_start_valid_o(siso_mem_beta_start_valid_o),
      .siso_mem_beta_start_o      (siso_mem_beta_start_o),
      .siso_ctrl_busy_o           (siso_ctrl_busy_o)
  );

  // BACKWARD UNIT
  kfec_siso_bwd u_bwd (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .siso_bwd_clear_i     (ctrl_siso_clear_i),
      .siso_bwd_start_i     (ctrl_siso_start_i),
      .siso_bwd_logmap_i    (ctrl_siso_logmap_i),
      .lifo_bwd_pop_valid_i (lifo_bwd_pop_valid),
      .lifo_bwd_pop_entry_i (lifo_bwd_pop_entry),
      .lifo_bwd_pop_first_i (lifo_bwd_pop_first),
      .lifo_bwd_pop_end_i   (lifo_bwd_pop_end),
      .lifo_bwd_pop_window_i(lifo_bwd_pop_window),
      .win_bwd_beta_start_i (win_bwd_beta_start),
      .bwd_llr_valid_o      (bwd_llr_valid),
      .bwd_llr_alpha_o      (bwd_llr_alpha),
      .bwd_llr_gamma_o      (bwd_llr_gamma),
      .bwd_llr_beta_o       (bwd_llr_beta),
      .bwd_llr_lsa_o        (bwd_llr_lsa),
      .bwd_llr_lp_o         (bwd_llr_lp),
      .bwd_llr_pos_o        (bwd_llr_pos),
      .bwd_llr_beta_mid_o   (bwd_llr_beta_mid),
      .bwd_win_end_valid_o  (bwd_win_end_valid),
      .bwd_win_end_window_o (bwd_win_end_window),
      .bwd_win_end_beta_o   (bwd_win_end_beta),
      .bwd_win_busy_o       (bwd_win_busy)
  );

  // OUTPUT UNIT
  kfec_siso_llr u_llr (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .siso_llr_clear_i    (ctrl_siso_clear_i),
      .siso_llr_start_i    (ctrl_siso_start_i),
      .siso_llr_logmap_i   (ctrl_siso_logmap_i),
      .bwd_llr_valid_i     (bwd_llr_valid),
      .bwd_llr_alpha_i     (bwd_llr_alpha),
      .bwd_llr_gamma_i     (bwd_llr_gamma),
      .bwd_llr_beta_i      (bwd_llr_beta),
      .bwd_llr_lsa_i       (bwd_llr_lsa),
      .bwd_llr_lp_i        (bwd_llr_lp),
      .bwd_llr_pos_i       (bwd_llr_pos),
      .bwd_llr_beta_mid_i  (bwd_llr_beta_mid),
      .llr_siso_out_valid_o(siso_mem_out_valid_o),
      .llr_siso_out_o      (siso_mem_out_o),
      .llr_win_busy_o      (llr_win_busy)
  );

endmodule
