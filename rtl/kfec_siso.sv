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

  // FORWARD AND LIFO
  logic                                         fwd_lifo_push_valid;
  kfec_siso_entry_t                             fwd_lifo_push_entry;
  kfec_metric_vec_t                             fwd_siso_alpha;
  logic                                         fwd_siso_busy;
  logic                                         lifo_siso_push_last;
  logic                                         lifo_siso_issue_first;
  logic             [      NW_W-1:0]            lifo_siso_issue_window;
  logic                                         lifo_siso_issue_last;
  logic                                         lifo_bwd_pop_valid;
  kfec_siso_entry_t                             lifo_bwd_pop_entry;
  logic                                         lifo_bwd_pop_first;
  logic                                         lifo_bwd_pop_end;
  logic             [      NW_W-1:0]            lifo_bwd_pop_window;
  logic                                         lifo_bwd_pop_last;
  logic                                         lifo_siso_busy;

  // BACKWARD AND OUTPUT
  kfec_metric_vec_t                             siso_bwd_beta_start;
  logic                                         bwd_llr_valid;
  kfec_metric_rel_t                             bwd_llr_alpha;
  kfec_branch_t                                 bwd_llr_gamma;
  kfec_metric_vec_t                             bwd_llr_beta_mid;
  kfec_metric_vec_t                             bwd_llr_beta;
  logic             [      PAIR-1:0][LSA_W-1:0] bwd_llr_lsa;
  logic             [      PAIR-1:0][LLR_W-1:0] bwd_llr_lp;
  kfec_siso_pos_t   [      PAIR-1:0]            bwd_llr_pos;
  logic                                         bwd_siso_end_valid;
  logic             [      NW_W-1:0]            bwd_siso_end_window;
  kfec_metric_vec_t                             bwd_siso_end_beta;
  logic                                         llr_siso_busy;

  // NII
  logic                                         nii_wr_en_q;
  logic             [NII_ADDR_W-1:0]            nii_wr_addr_q;
  kfec_nii_vec_t                                nii_wr_data_q;
  logic                                         beta_start_valid_q;
  kfec_nii_vec_t                                beta_start_q;
  logic                                         alpha_capture_q;
  logic                                         alpha_end_valid_q;
  kfec_nii_vec_t                                alpha_end_q;
  logic                                         siso_clear;
  kfec_nii_vec_t                                end_beta_nii;
  kfec_metric_vec_t                             end_alpha_held;

  // DECODING MODE
  kfec_logmap_t                                 logmap_q;

  assign siso_clear = ctrl_siso_clear_i;

  // The table is zeroed in max-log mode, so every max* adds nothing. A local copy keeps
  // the fanout of the table to the compare trees inside the engine.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      logmap_q <= '0;
    end else if (ctrl_siso_start_i) begin
      logmap_q.enable <= ctrl_siso_logmap_i.enable;
      logmap_q.correction.shift <= ctrl_siso_logmap_i.correction.shift;
      logmap_q.correction.entry <= ctrl_siso_logmap_i.enable
          ? ctrl_siso_logmap_i.correction.entry : '0;
    end
  end

  // FORWARD UNIT
  kfec_siso_fwd u_fwd (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .siso_fwd_clear_i     (siso_clear),
      .siso_fwd_start_i     (ctrl_siso_start_i),
      .siso_fwd_logmap_i    (logmap_q),
      .siso_fwd_alpha_init_i(ctrl_siso_alpha_init_i),
      .siso_fwd_pair_valid_i(fetch_siso_pair_valid_i),
      .siso_fwd_pair_i      (fetch_siso_pair_i),
      .fwd_lifo_push_valid_o(fwd_lifo_push_valid),
      .fwd_lifo_push_entry_o(fwd_lifo_push_entry),
      .fwd_siso_alpha_o     (fwd_siso_alpha),
      .fwd_siso_busy_o      (fwd_siso_busy)
  );

  // WINDOW LIFO
  kfec_siso_lifo u_lifo (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .siso_lifo_clear_i       (siso_clear),
      .siso_lifo_start_i       (ctrl_siso_start_i),
      .siso_lifo_m_i           (ctrl_siso_m_i),
      .fwd_lifo_push_valid_i   (fwd_lifo_push_valid),
      .fwd_lifo_push_entry_i   (fwd_lifo_push_entry),
      .lifo_siso_push_last_o   (lifo_siso_push_last),
      .lifo_siso_issue_first_o (lifo_siso_issue_first),
      .lifo_siso_issue_window_o(lifo_siso_issue_window),
      .lifo_siso_issue_last_o  (lifo_siso_issue_last),
      .lifo_bwd_pop_valid_o    (lifo_bwd_pop_valid),
      .lifo_bwd_pop_entry_o    (lifo_bwd_pop_entry),
      .lifo_bwd_pop_first_o    (lifo_bwd_pop_first),
      .lifo_bwd_pop_end_o      (lifo_bwd_pop_end),
      .lifo_bwd_pop_window_o   (lifo_bwd_pop_window),
      .lifo_bwd_pop_last_o     (lifo_bwd_pop_last),
      .lifo_siso_busy_o        (lifo_siso_busy)
  );

  // WINDOW START VECTOR
  // The NII read is issued with the window's first LIFO read, so its data arrives
  // together with the first popped entry.
  assign siso_mem_nii_rd_en_o = lifo_siso_issue_first && !lifo_siso_issue_last
      && ctrl_siso_nii_valid_i && !siso_clear;
  assign siso_mem_nii_rd_addr_o = {lifo_siso_issue_window, ctrl_siso_code_i};

  always_comb begin
    if (lifo_bwd_pop_last) begin
      siso_bwd_beta_start = ctrl_siso_beta_last_i;
    end else if (ctrl_siso_nii_valid_i) begin
      siso_bwd_beta_start = nii_expand(mem_siso_nii_rd_data_i);
    end else begin
      siso_bwd_beta_start = '0;
    end
  end

  // BACKWARD UNIT
  kfec_siso_bwd u_bwd (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .siso_bwd_clear_i     (siso_clear),
      .siso_bwd_logmap_i    (logmap_q),
      .lifo_bwd_pop_valid_i (lifo_bwd_pop_valid),
      .lifo_bwd_pop_entry_i (lifo_bwd_pop_entry),
      .lifo_bwd_pop_first_i (lifo_bwd_pop_first),
      .lifo_bwd_pop_end_i   (lifo_bwd_pop_end),
      .lifo_bwd_pop_window_i(lifo_bwd_pop_window),
      .siso_bwd_beta_start_i(siso_bwd_beta_start),
      .bwd_llr_valid_o      (bwd_llr_valid),
      .bwd_llr_alpha_o      (bwd_llr_alpha),
      .bwd_llr_gamma_o      (bwd_llr_gamma),
      .bwd_llr_beta_mid_o   (bwd_llr_beta_mid),
      .bwd_llr_beta_o       (bwd_llr_beta),
      .bwd_llr_lsa_o        (bwd_llr_lsa),
      .bwd_llr_lp_o         (bwd_llr_lp),
      .bwd_llr_pos_o        (bwd_llr_pos),
      .bwd_siso_end_valid_o (bwd_siso_end_valid),
      .bwd_siso_end_window_o(bwd_siso_end_window),
      .bwd_siso_end_beta_o  (bwd_siso_end_beta)
  );

  // OUTPUT UNIT
  kfec_siso_llr u_llr (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .siso_llr_clear_i    (siso_clear),
      .siso_llr_logmap_i   (logmap_q),
      .bwd_llr_valid_i     (bwd_llr_valid),
      .bwd_llr_alpha_i     (bwd_llr_alpha),
      .bwd_llr_gamma_i     (bwd_llr_gamma),
      .bwd_llr_beta_mid_i  (bwd_llr_beta_mid),
      .bwd_llr_beta_i      (bwd_llr_beta),
      .bwd_llr_lsa_i       (bwd_llr_lsa),
      .bwd_llr_lp_i        (bwd_llr_lp),
      .bwd_llr_pos_i       (bwd_llr_pos),
      .llr_siso_out_valid_o(siso_mem_out_valid_o),
      .llr_siso_out_o      (siso_mem_out_o),
      .llr_siso_busy_o     (llr_siso_busy)
  );

  // WINDOW NII STORE
  // Beta at the start of window w is the start vector of window w - 1 next time.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nii_wr_en_q        <= 1'b0;
      beta_start_valid_q <= 1'b0;
    end else if (siso_clear) begin
      nii_wr_en_q        <= 1'b0;
      beta_start_valid_q <= 1'b0;
    end else begin
      nii_wr_en_q        <= bwd_siso_end_valid && (bwd_siso_end_window != '0);
      beta_start_valid_q <= bwd_siso_end_valid && (bwd_siso_end_window == '0);
    end
  end

  assign end_beta_nii = nii_compress(bwd_siso_end_beta);

  always_ff @(posedge clk_i) begin
    if (bwd_siso_end_valid) begin
      nii_wr_addr_q <= {bwd_siso_end_window - NW_W'(1), ctrl_siso_code_i};
      nii_wr_data_q <= end_beta_nii;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bwd_siso_end_valid && (bwd_siso_end_window == '0)) begin
      beta_start_q <= end_beta_nii;
    end
  end

  // SEGMENT-END ALPHA
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alpha_capture_q   <= 1'b0;
      alpha_end_valid_q <= 1'b0;
    end else if (siso_clear) begin
      alpha_capture_q   <= 1'b0;
      alpha_end_valid_q <= 1'b0;
    end else begin
      alpha_capture_q   <= lifo_siso_push_last;
      alpha_end_valid_q <= alpha_capture_q;
    end
  end

  // Masked like the window-start beta, since alpha changes on every pair
  assign end_alpha_held = alpha_capture_q ? fwd_siso_alpha : '0;

  always_ff @(posedge clk_i) begin
    if (alpha_capture_q) begin
      alpha_end_q <= nii_compress(end_alpha_held);
    end
  end

  // OUTPUTS
  assign siso_mem_nii_wr_en_o = nii_wr_en_q;
  assign siso_mem_nii_wr_addr_o = nii_wr_addr_q;
  assign siso_mem_nii_wr_data_o = nii_wr_data_q;
  assign siso_mem_alpha_end_valid_o = alpha_end_valid_q;
  assign siso_mem_alpha_end_o = alpha_end_q;
  assign siso_mem_beta_start_valid_o = beta_start_valid_q;
  assign siso_mem_beta_start_o = beta_start_q;
  assign siso_ctrl_busy_o = fetch_siso_pair_valid_i || fwd_siso_busy || lifo_siso_busy
      || bwd_llr_valid || bwd_siso_end_valid || llr_siso_busy || nii_wr_en_q
      || beta_start_valid_q || alpha_capture_q || alpha_end_valid_q;

endmodule
