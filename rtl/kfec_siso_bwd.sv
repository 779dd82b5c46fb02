// Backward unit of a SISO engine: the beta recursion of one window, two steps a cycle.
module kfec_siso_bwd
  import kfec_pkg::*;
  import kfec_turbo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic siso_bwd_clear_i,
    // popped pair, registered
    input logic lifo_bwd_pop_valid_i,
    input kfec_siso_entry_t lifo_bwd_pop_entry_i,
    input logic lifo_bwd_pop_first_i,  // last pair of the window, processed first
    input logic lifo_bwd_pop_end_i,  // first pair of the window, processed last
    input logic [NW_W-1:0] lifo_bwd_pop_window_i,
    // start vector of the window, valid from the cycle after lifo_bwd_pop_first_i
    input kfec_metric_vec_t siso_bwd_beta_start_i,
    // pair outputs towards the LLR unit, steps 2k and 2k + 1
    output logic bwd_llr_valid_o,
    output kfec_metric_rel_t bwd_llr_alpha_o,  // alpha[2k]
    output kfec_branch_t bwd_llr_gamma_o,  // branch metrics of step 2k
    output kfec_metric_vec_t bwd_llr_beta_mid_o,  // beta[2k+1]
    output kfec_metric_vec_t bwd_llr_beta_o,  // beta[2k+2]
    output logic [PAIR-1:0][LSA_W-1:0] bwd_llr_lsa_o,
    output logic [PAIR-1:0][LLR_W-1:0] bwd_llr_lp_o,
    output kfec_siso_pos_t [PAIR-1:0] bwd_llr_pos_o,
    // beta at the window start
    output logic bwd_siso_end_valid_o,
    output logic [NW_W-1:0] bwd_siso_end_window_o,
    output kfec_metric_vec_t bwd_siso_end_beta_o
);

  kfec_branch_t      [PAIR-1:0]            pop_gamma;

  // stage 3: branch metrics, and the recursion
  logic                                    pair_valid_s3;
  logic                                    pair_first_s3;
  logic                                    pair_end_s3;
  logic              [NW_W-1:0]            pair_window_s3;
  kfec_metric_rel_t                        pair_alpha_s3;
  kfec_branch_t      [PAIR-1:0]            pair_gamma_s3;
  kfec_branch_pair_t                       pair_sums_s3;
  logic              [PAIR-1:0][LSA_W-1:0] pair_lsa_s3;
  logic              [PAIR-1:0][LLR_W-1:0] pair_lp_s3;
  kfec_siso_pos_t    [PAIR-1:0]            pair_pos_s3;

  kfec_metric_vec_t                        beta_q;
  kfec_metric_vec_t                        beta_in;
  kfec_metric_vec_t                        beta_next;
  kfec_metric_vec_t                        beta_mid;

  logic                                    end_valid_s4;
  logic              [NW_W-1:0]            end_window_s4;

  // Beta two steps back, grouped by the state between the steps as in the forward unit.
  function automatic kfec_metric_vec_t beta_pair_step(input kfec_metric_vec_t beta,
                                                      input kfec_branch_pair_t sums);
    kfec_metric_vec_t next;
    for (int unsigned s = 0; s < NUM_STATES; s++) begin
      logic [METRIC_W-1:0] level[2];
      for (int unsigned u1 = 0; u1 < 2; u1++) begin
        logic [STATE_W-1:0] s1;
        logic [1:0] a;
        logic [METRIC_W-1:0] cand[2];
        s1 = trellis_next(STATE_W'(s), u1[0]);
        a  = branch_kind(STATE_W'(s), u1[0]);
        for (int unsigned u2 = 0; u2 < 2; u2++) begin
          cand[u2] = beta[trellis_next(s1, u2[0])] + path_ext(sums[a][branch_kind(s1, u2[0])]);
        end
        level[u1] = metric_max(cand[0], cand[1]);
      end
      next[s] = metric_max(level[0], level[1]);
    end
    return next;
  endfunction

  // Beta one step back.
  function automatic kfec_metric_vec_t beta_step(input kfec_metric_vec_t beta,
                                                 input kfec_branch_t gamma);
    kfec_metric_vec_t next;
    for (int unsigned s = 0; s < NUM_STATES; s++) begin
      logic [METRIC_W-1:0] cand[2];
      for (int unsigned u = 0; u < 2; u++) begin
        cand[u] = beta[trellis_next(STATE_W'(s), u[0])] +
            gamma_ext(gamma[branch_kind(STATE_W'(s), u[0])]);
      end
      next[s] = metric_max(cand[0], cand[1]);
    end
    return next;
  endfunction

  // BRANCH METRICS
  always_comb begin
    for (int unsigned p = 0; p < PAIR; p++) begin
      pop_gamma[p] = branch_metrics(lifo_bwd_pop_entry_i.lsa[p], lifo_bwd_pop_entry_i.lp[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_s3 <= 1'b0;
    end else begin
      pair_valid_s3 <= lifo_bwd_pop_valid_i && !siso_bwd_clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lifo_bwd_pop_valid_i) begin
      pair_first_s3  <= lifo_bwd_pop_first_i;
      pair_end_s3    <= lifo_bwd_pop_end_i;
      pair_window_s3 <= lifo_bwd_pop_window_i;
      pair_alpha_s3  <= lifo_bwd_pop_entry_i.alpha;
      pair_gamma_s3  <= pop_gamma;
      pair_sums_s3   <= branch_pair(pop_gamma[0], pop_gamma[1]);
      pair_lsa_s3    <= lifo_bwd_pop_entry_i.lsa;
      pair_lp_s3     <= lifo_bwd_pop_entry_i.lp;
      pair_pos_s3    <= lifo_bwd_pop_entry_i.pos;
    end
  end

  // BACKWARD RECURSION
  assign beta_in   = pair_first_s3 ? siso_bwd_beta_start_i : beta_q;
  assign beta_next = beta_pair_step(beta_in, pair_sums_s3);
  assign beta_mid  = beta_step(beta_in, pair_gamma_s3[1]);

  always_ff @(posedge clk_i) begin
    if (pair_valid_s3) begin
      beta_q <= beta_next;
    end
  end

  // WINDOW START
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_s4 <= 1'b0;
    end else begin
      end_valid_s4 <= pair_valid_s3 && pair_end_s3 && !siso_bwd_clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_valid_s3 && pair_end_s3) begin
      end_window_s4 <= pair_window_s3;
    end
  end

  // OUTPUTS
  assign bwd_llr_valid_o       = pair_valid_s3;
  assign bwd_llr_alpha_o       = pair_alpha_s3;
  assign bwd_llr_gamma_o       = pair_gamma_s3[0];
  assign bwd_llr_beta_mid_o    = beta_mid;
  assign bwd_llr_beta_o        = beta_in;
  assign bwd_llr_lsa_o         = pair_lsa_s3;
  assign bwd_llr_lp_o          = pair_lp_s3;
  assign bwd_llr_pos_o         = pair_pos_s3;
  assign bwd_siso_end_valid_o  = end_valid_s4;
  assign bwd_siso_end_window_o = end_window_s4;
  assign bwd_siso_end_beta_o   = beta_q;

endmodule
