// Window unit of a SISO engine: the window LIFO, NII vectors and the engine's control.
module kfec_siso_win
  import kfec_pkg::*;
  import kfec_turbo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // half-iteration control
    input logic ctrl_siso_start_i,
    input logic ctrl_siso_clear_i,
    input logic [M_W-1:0] ctrl_siso_m_i,
    input logic ctrl_siso_code_i,
    input logic ctrl_siso_nii_valid_i,
    input kfec_metric_vec_t ctrl_siso_beta_last_i,
    input logic fetch_siso_pair_valid_i,
    // forward unit
    input logic fwd_win_push_valid_i,
    input logic [PAIR-1:0][LSA_W-1:0] fwd_win_push_lsa_i,
    input logic [PAIR-1:0][LLR_W-1:0] fwd_win_push_lp_i,
    input kfec_siso_pos_t [PAIR-1:0] fwd_win_push_pos_i,
    input kfec_metric_vec_t fwd_win_alpha_i,
    input logic fwd_win_busy_i,
    // backward unit
    output logic lifo_bwd_pop_valid_o,
    output kfec_siso_entry_t lifo_bwd_pop_entry_o,
    output logic lifo_bwd_pop_first_o,
    output logic lifo_bwd_pop_end_o,
    output logic [NW_W-1:0] lifo_bwd_pop_window_o,
    output kfec_metric_vec_t win_bwd_beta_start_o,  // valid with lifo_bwd_pop_first_o
    input logic bwd_win_end_valid_i,
    input logic [NW_W-1:0] bwd_win_end_window_i,
    input kfec_metric_vec_t bwd_win_end_beta_i,
    input logic bwd_win_busy_i,
    // output unit
    input logic llr_win_busy_i,
    // window NII memory
    output logic siso_mem_nii_rd_en_o,
    output logic [NII_ADDR_W-1:0] siso_mem_nii_rd_addr_o,
    input kfec_nii_vec_t mem_siso_nii_rd_data_i,  // the cycle after the read
    output logic siso_mem_nii_wr_en_o,
    output logic [NII_ADDR_W-1:0] siso_mem_nii_wr_addr_o,
    output kfec_nii_vec_t siso_mem_nii_wr_data_o,
    // segment-boundary NII vectors
    output logic siso_mem_alpha_end_valid_o,
    output kfec_nii_vec_t siso_mem_alpha_end_o,
    output logic siso_mem_beta_start_valid_o,
    output kfec_nii_vec_t siso_mem_beta_start_o,
    output logic siso_ctrl_busy_o
);

  // WINDOW LIFO
  kfec_siso_entry_t                  push_entry;
  logic                              lifo_siso_push_last;
  logic                              lifo_siso_load;
  logic             [      NW_W-1:0] lifo_siso_load_window;
  logic                              lifo_siso_load_last;
  logic                              lifo_siso_issue_first;
  logic                              lifo_siso_issue_last;
  logic                              lifo_siso_busy;

  // WINDOW START VECTOR
  kfec_metric_vec_t                  window_start;
  kfec_metric_vec_t                  window_start_q;

  // NII
  logic                              siso_clear;
  logic                              nii_wr_en_q;
  logic             [NII_ADDR_W-1:0] nii_wr_addr_q;
  kfec_nii_vec_t                     nii_wr_data_q;
  logic                              beta_start_valid_q;
  kfec_nii_vec_t                     beta_start_q;
  logic                              alpha_capture_q;
  logic                              alpha_end_valid_q;
  kfec_nii_vec_t                     alpha_end_q;
  kfec_nii_vec_t                     end_beta_nii;
  kfec_metric_vec_t                  end_alpha_held;

  assign siso_clear = ctrl_siso_clear_i;

  // WINDOW LIFO
  // Alpha is stored relative to its state 0, formed here from the forward unit's copy
  always_comb begin
    for (int unsigned s = 1; s < NUM_STATES; s++) begin
      push_entry.alpha[s] = fwd_win_alpha_i[s] - fwd_win_alpha_i[0];
    end
    push_entry.lsa = fwd_win_push_lsa_i;
    push_entry.lp  = fwd_win_push_lp_i;
    push_entry.pos = fwd_win_push_pos_i;
  end

  kfec_siso_lifo u_lifo (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .siso_lifo_clear_i      (siso_clear),
      .siso_lifo_start_i      (ctrl_siso_start_i),
      .siso_lifo_m_i          (ctrl_siso_m_i),
      .fwd_lifo_push_valid_i  (fwd_win_push_valid_i),
      .fwd_lifo_push_entry_i  (push_entry),
      .lifo_siso_push_last_o  (lifo_siso_push_last),
      .lifo_siso_load_o       (lifo_siso_load),
      .lifo_siso_load_window_o(lifo_siso_load_window),
      .lifo_siso_load_last_o  (lifo_siso_load_last),
      .lifo_siso_issue_first_o(lifo_siso_issue_first),
      .lifo_siso_issue_last_o (lifo_siso_issue_last),
      .lifo_bwd_pop_valid_o   (lifo_bwd_pop_valid_o),
      .lifo_bwd_pop_entry_o   (lifo_bwd_pop_entry_o),
      .lifo_bwd_pop_first_o   (lifo_bwd_pop_first_o),
      .lifo_bwd_pop_end_o     (lifo_bwd_pop_end_o),
      .lifo_bwd_pop_window_o  (lifo_bwd_pop_window_o),
      .lifo_siso_busy_o       (lifo_siso_busy)
  );

  // WINDOW START VECTOR
  // The NII read is issued as the pop side takes the window, a cycle before its first
  // LIFO read, so that the selected vector is registered here and still reaches the
  // backward unit with the first popped entry.
  assign siso_mem_nii_rd_en_o = lifo_siso_load && !lifo_siso_load_last && ctrl_siso_nii_valid_i
      && !siso_clear;
  assign siso_mem_nii_rd_addr_o = {lifo_siso_load_window, ctrl_siso_code_i};

  always_comb begin
    if (lifo_siso_issue_last) begin
      window_start = ctrl_siso_beta_last_i;
    end else if (ctrl_siso_nii_valid_i) begin
      window_start = nii_expand(mem_siso_nii_rd_data_i);
    end else begin
      window_start = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lifo_siso_issue_first) begin
      window_start_q <= window_start;
    end
  end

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
      nii_wr_en_q        <= bwd_win_end_valid_i && (bwd_win_end_window_i != '0);
      beta_start_valid_q <= bwd_win_end_valid_i && (bwd_win_end_window_i == '0);
    end
  end

  assign end_beta_nii = nii_compress(bwd_win_end_beta_i);

  always_ff @(posedge clk_i) begin
    if (bwd_win_end_valid_i) begin
      nii_wr_addr_q <= {bwd_win_end_window_i - NW_W'(1), ctrl_siso_code_i};
      nii_wr_data_q <= end_beta_nii;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bwd_win_end_valid_i && (bwd_win_end_window_i == '0)) begin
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
  assign end_alpha_held = alpha_capture_q ? fwd_win_alpha_i : '0;

  always_ff @(posedge clk_i) begin
    if (alpha_capture_q) begin
      alpha_end_q <= nii_compress(end_alpha_held);
    end
  end

  // OUTPUTS
  assign win_bwd_beta_start_o = window_start_q;
  assign siso_mem_nii_wr_en_o = nii_wr_en_q;
  assign siso_mem_nii_wr_addr_o = nii_wr_addr_q;
  assign siso_mem_nii_wr_data_o = nii_wr_data_q;
  assign siso_mem_alpha_end_valid_o = alpha_end_valid_q;
  assign siso_mem_alpha_end_o = alpha_end_q;
  assign siso_mem_beta_start_valid_o = beta_start_valid_q;
  assign siso_mem_beta_start_o = beta_start_q;
  assign siso_ctrl_busy_o = fetch_siso_pair_valid_i || fwd_win_busy_i || lifo_siso_busy
      || bwd_win_busy_i || llr_win_busy_i || nii_wr_en_q || beta_start_valid_q || alpha_capture_q
      || alpha_end_valid_q;

endmodule
