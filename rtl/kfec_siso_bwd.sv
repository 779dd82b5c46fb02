// Backward unit of a SISO engine: the beta recursion of one window, two steps a cycle.
module kfec_siso_bwd
  import kfec_pkg::*;
  import kfec_turbo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic siso_bwd_clear_i,
    input logic siso_bwd_start_i,
    input kfec_logmap_t siso_bwd_logmap_i,  // held for the block
    // popped pair, registered
    input logic lifo_bwd_pop_valid_i,
    input kfec_siso_entry_t lifo_bwd_pop_entry_i,
    input logic lifo_bwd_pop_first_i,  // last pair of the window, processed first
    input logic lifo_bwd_pop_end_i,  // first pair of the window, processed last
    input logic [NW_W-1:0] lifo_bwd_pop_window_i,
    // start vector of the window, valid with lifo_bwd_pop_first_i
    input kfec_metric_vec_t win_bwd_beta_start_i,
    // pair outputs towards the LLR unit, steps 2k and 2k + 1
    output logic bwd_llr_valid_o,
    output kfec_metric_rel_t bwd_llr_alpha_o,  // alpha[2k]
    output kfec_branch_t bwd_llr_gamma_o,  // branch metrics of step 2k
    output kfec_metric_vec_t bwd_llr_beta_o,  // beta[2k+2]
    output logic [PAIR-1:0][LSA_W-1:0] bwd_llr_lsa_o,
    output logic [PAIR-1:0][LLR_W-1:0] bwd_llr_lp_o,
    output kfec_siso_pos_t [PAIR-1:0] bwd_llr_pos_o,
    output kfec_metric_vec_t bwd_llr_beta_mid_o,  // beta[2k+1], a cycle after the pair
    // beta at the window start
    output logic bwd_win_end_valid_o,
    output logic [NW_W-1:0] bwd_win_end_window_o,
    output kfec_metric_vec_t bwd_win_end_beta_o,
    output logic bwd_win_busy_o
);

  kfec_logmap_t logmap_q;
  kfec_branch_t [PAIR-1:0] pop_gamma;
  logic [1:0][METRIC_W-1:0] pop_offset;

  // stage 3: branch metrics, and the recursion
  logic pair_valid_s3;
  logic pair_end_s3;
  logic [NW_W-1:0] pair_window_s3;
  kfec_metric_rel_t pair_alpha_s3;
  kfec_branch_t pair_gamma_s3;  // step 2k
  kfec_branch_pair_t pair_sums_s3;
  logic [1:0][METRIC_W-1:0] pair_offset_s3;  // second step, by the parity of its u = 0 branch
  logic [PAIR-1:0][LSA_W-1:0] pair_lsa_s3;
  logic [PAIR-1:0][LLR_W-1:0] pair_lp_s3;
  kfec_siso_pos_t [PAIR-1:0] pair_pos_s3;

  kfec_metric_vec_t beta_q;
  kfec_metric_vec_t beta_copy_q;  // beta_q for the output unit
  logic beta_load;
  logic beta_en;
  kfec_metric_vec_t beta_update;
  kfec_metric_vec_t beta_next;
  kfec_metric_star_t [NUM_STATES-1:0][1:0] beta_level;  // [s][u1], through trellis_next(s, u1)
  kfec_metric_star_t [NUM_STATES-1:0] beta_top;
  kfec_metric_vec_t beta_mid;
  kfec_metric_vec_t beta_mid_s4;

  logic end_valid_s4;
  logic [NW_W-1:0] end_window_s4;
  kfec_metric_vec_t end_beta_s4;
  logic busy_q;

  // DECODING MODE
  // Each unit copies the mode at the start, so that its compare trees read a local flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      logmap_q <= '0;
    end else if (siso_bwd_start_i) begin
      logmap_q <= logmap_held(siso_bwd_logmap_i);
    end
  end

  // BRANCH METRICS
  always_comb begin
    for (int unsigned p = 0; p < PAIR; p++) begin
      pop_gamma[p] = branch_metrics(lifo_bwd_pop_entry_i.lsa[p], lifo_bwd_pop_entry_i.lp[p]);
    end
  end

  // The compare through s1 takes the second step's branch {0, p} against {1, !p}.
  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      pop_offset[p] = gamma_ext(pop_gamma[1][{1'b0, p[0]}]) -
          gamma_ext(pop_gamma[1][{1'b1, !p[0]}]);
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
      pair_end_s3    <= lifo_bwd_pop_end_i;
      pair_window_s3 <= lifo_bwd_pop_window_i;
      pair_alpha_s3  <= lifo_bwd_pop_entry_i.alpha;
      pair_gamma_s3  <= pop_gamma[0];
      pair_sums_s3   <= branch_pair(pop_gamma[0], pop_gamma[1]);
      pair_offset_s3 <= pop_offset;
      pair_lsa_s3    <= lifo_bwd_pop_entry_i.lsa;
      pair_lp_s3     <= lifo_bwd_pop_entry_i.lp;
      pair_pos_s3    <= lifo_bwd_pop_entry_i.pos;
    end
  end

  // BACKWARD RECURSION
  // Beta two steps back, grouped by the state between the steps as in the forward unit.
  // The first-level compare through s1 is the same for both states that lead to s1,
  // because the first step's branch metric cancels, so it is made once, as
  // beta[s2] - beta[s2'] plus the registered offset of the second step's branch metrics,
  // beside the candidate sums.
  always_comb begin
    logic [NUM_STATES-1:0][1:0][1:0][METRIC_W-1:0] cand;  // [s][u1][u2]
    kfec_star_pick_t [NUM_STATES-1:0] first;  // by s1
    for (int unsigned s = 0; s < NUM_STATES; s++) begin
      for (int unsigned u1 = 0; u1 < 2; u1++) begin
        logic [STATE_W-1:0] s1;
        logic [1:0] a;
        s1 = trellis_next(STATE_W'(s), u1[0]);
        a  = branch_kind(STATE_W'(s), u1[0]);
        for (int unsigned u2 = 0; u2 < 2; u2++) begin
          cand[s][u1][u2] = beta_q[trellis_next(s1, u2[0])] +
              path_ext(pair_sums_s3[a][branch_kind(s1, u2[0])]);
        end
      end
    end
    for (int unsigned s1 = 0; s1 < NUM_STATES; s1++) begin
      first[s1] = metric_compare_offset(
        beta_q[trellis_next(
          STATE_W'(s1), 1'b0
        )],
        beta_q[trellis_next(
          STATE_W'(s1), 1'b1
        )],
        pair_offset_s3[trellis_parity(
          STATE_W'(s1), 1'b0
        )],
        logmap_q
      );
    end
    for (int unsigned s = 0; s < NUM_STATES; s++) begin
      for (int unsigned u1 = 0; u1 < 2; u1++) begin
        logic [STATE_W-1:0] s1;
        s1 = trellis_next(STATE_W'(s), u1[0]);
        beta_level[s][u1] = metric_pick(cand[s][u1][0], cand[s][u1][1], first[s1], logmap_q.enable);
      end
      beta_top[s]  = metric_star_folded(beta_level[s][0], beta_level[s][1], logmap_q);
      beta_next[s] = metric_star_value(beta_top[s], logmap_q.enable);
    end
  end

  // The corrected first level through s1 is beta[2k+1](s1) plus the branch metric of step
  // 2k, so the odd-step vector costs a subtraction and no compare of its own.
  always_comb begin
    for (int unsigned s1 = 0; s1 < NUM_STATES; s1++) begin
      logic [STATE_W-1:0] s;
      logic u1;
      s = {s1[1], s1[0], 1'b0};
      u1 = s1[2] ^ s1[0];
      beta_mid[s1] = metric_star_value(beta_level[s][u1], logmap_q.enable) -
          gamma_ext(pair_gamma_s3[branch_kind(s, u1)]);
    end
  end

  // The start vector is loaded as the window's first pair enters stage 3, so no select
  // sits between the metric register and the compare trees.
  assign beta_load = lifo_bwd_pop_valid_i && lifo_bwd_pop_first_i;
  assign beta_en = beta_load || pair_valid_s3;
  assign beta_update = beta_load ? win_bwd_beta_start_i : beta_next;

  always_ff @(posedge clk_i) begin
    if (beta_en) begin
      beta_q <= beta_update;
    end
  end

  // BETA COPY
  // The output unit reads a copy loaded in parallel, so that beta_q drives the compare
  // trees and nothing else. The copy is reset and beta_q is not, which keeps synthesis
  // from merging the two.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beta_copy_q <= '0;
    end else if (beta_en) begin
      beta_copy_q <= beta_update;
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

  // Kept apart from beta_q, which takes the next window's start vector in the same cycle
  always_ff @(posedge clk_i) begin
    if (pair_valid_s3 && pair_end_s3) begin
      end_window_s4 <= pair_window_s3;
      end_beta_s4   <= beta_next;
    end
  end

  // ODD-STEP BETA
  // beta[2k+1] is formed inside the recursion, so it is registered here, beside the
  // stage-4 registers of the output unit, which take the rest of the pair.
  always_ff @(posedge clk_i) begin
    if (pair_valid_s3) begin
      beta_mid_s4 <= beta_mid;
    end
  end

  // BUSY
  // Formed a cycle ahead, so that the port leaves a flop. It follows
  // pair_valid_s3 || end_valid_s4.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= !siso_bwd_clear_i && (lifo_bwd_pop_valid_i || (pair_valid_s3 && pair_end_s3));
    end
  end

  // OUTPUTS
  assign bwd_llr_valid_o      = pair_valid_s3;
  assign bwd_llr_alpha_o      = pair_alpha_s3;
  assign bwd_llr_gamma_o      = pair_gamma_s3;
  assign bwd_llr_beta_o       = beta_copy_q;
  assign bwd_llr_lsa_o        = pair_lsa_s3;
  assign bwd_llr_lp_o         = pair_lp_s3;
  assign bwd_llr_pos_o        = pair_pos_s3;
  assign bwd_llr_beta_mid_o   = beta_mid_s4;
  assign bwd_win_end_valid_o  = end_valid_s4;
  assign bwd_win_end_window_o = end_window_s4;
  assign bwd_win_end_beta_o   = end_beta_s4;
  assign bwd_win_busy_o       = busy_q;

endmodule
