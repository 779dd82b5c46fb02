// Output unit of a SISO engine: a posteriori LLR, decision and scaled extrinsic of a step pair.
module kfec_siso_llr
  import kfec_pkg::*;
  import kfec_turbo_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic siso_llr_clear_i,
    input logic siso_llr_start_i,
    input kfec_logmap_t siso_llr_logmap_i,  // held for the block
    input logic bwd_llr_valid_i,
    input kfec_metric_rel_t bwd_llr_alpha_i,  // alpha[2k]
    input kfec_branch_t bwd_llr_gamma_i,  // branch metrics of step 2k
    input kfec_metric_vec_t bwd_llr_beta_i,  // beta[2k+2]
    input logic [PAIR-1:0][LSA_W-1:0] bwd_llr_lsa_i,
    input logic [PAIR-1:0][LLR_W-1:0] bwd_llr_lp_i,
    input kfec_siso_pos_t [PAIR-1:0] bwd_llr_pos_i,
    input kfec_metric_vec_t bwd_llr_beta_mid_i,  // beta[2k+1], with stage 4
    output logic llr_siso_out_valid_o,
    output kfec_siso_out_pair_t llr_siso_out_o,
    output logic llr_win_busy_o
);

  localparam int unsigned TREE_W = NUM_STATES / 4;  // candidates left after two levels

  typedef logic signed [METRIC_W-1:0] rel_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  kfec_logmap_t                                                              logmap_q;
  kfec_metric_vec_t                                                          alpha_even;
  kfec_metric_star_t   [NUM_STATES-1:0]                                      alpha_odd_star;
  kfec_metric_vec_t                                                          alpha_odd;

  // stage 4: alpha relative to state 0, beta as the backward unit gives it
  logic                                                                      valid_s4;
  rel_t                [      PAIR-1:0][NUM_STATES-1:0]                      rel_alpha_s4;
  kfec_metric_vec_t    [      PAIR-1:0]                                      beta_s4;
  kfec_metric_vec_t                                                          beta_after_s4;
  rel_t                [      PAIR-1:0][NUM_STATES-1:0]                      rel_beta;
  logic                [      PAIR-1:0][     LSA_W-1:0]                      lsa_s4;
  logic                [      PAIR-1:0][     LLR_W-1:0]                      lp_s4;
  kfec_siso_pos_t      [      PAIR-1:0]                                      pos_s4;

  // stage 5: path sums
  logic                                                                      valid_s5;
  sum_t                [      PAIR-1:0][           1:0][NUM_STATES-1:0]      path_sum_s5;
  logic                [      PAIR-1:0][     LSA_W-1:0]                      lsa_s5;
  kfec_siso_pos_t      [      PAIR-1:0]                                      pos_s5;

  // stage 6: two levels of the max trees
  logic                                                                      valid_s6;
  kfec_sum_star_t      [      PAIR-1:0][           1:0][    TREE_W-1:0][1:0] tree_level;
  kfec_sum_star_t      [      PAIR-1:0][           1:0][    TREE_W-1:0]      tree_top;
  sum_t                [      PAIR-1:0][           1:0][    TREE_W-1:0]      tree_s6;
  sum_t                [      PAIR-1:0][           1:0][    TREE_W-1:0]      tree_next;
  logic                [      PAIR-1:0][     LSA_W-1:0]                      lsa_s6;
  kfec_siso_pos_t      [      PAIR-1:0]                                      pos_s6;

  // stage 7: Q(0) and Q(1)
  kfec_sum_star_t      [      PAIR-1:0][           1:0]                      q_star;
  logic                                                                      valid_s7;
  sum_t                [      PAIR-1:0][           1:0]                      q_s7;
  logic                [      PAIR-1:0][     LSA_W-1:0]                      lsa_s7;
  kfec_siso_pos_t      [      PAIR-1:0]                                      pos_s7;

  // stage 8: outputs
  kfec_siso_out_pair_t                                                       out_next;
  logic                                                                      valid_s8;
  kfec_siso_out_pair_t                                                       out_s8;
  logic                                                                      busy_q;

  // DECODING MODE
  // Each unit copies the mode at the start, so that its compare trees read a local flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      logmap_q <= '0;
    end else if (siso_llr_start_i) begin
      logmap_q <= logmap_held(siso_llr_logmap_i);
    end
  end

  // PIPELINE VALID
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
    end else if (siso_llr_clear_i) begin
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
    end else begin
      valid_s4 <= bwd_llr_valid_i;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
      valid_s8 <= valid_s7;
    end
  end

  // BUSY
  // Formed a cycle ahead, so that the port leaves a flop. It follows the valid bits of
  // stages 4 to 8.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= !siso_llr_clear_i
          && (bwd_llr_valid_i || valid_s4 || valid_s5 || valid_s6 || valid_s7);
    end
  end

  // RELATIVE METRICS
  // The span bound of 384 makes each METRIC_W difference exact.
  assign alpha_even = {bwd_llr_alpha_i, METRIC_W'(0)};

  // Alpha one step on. This is the first level of the forward unit's compare tree, formed
  // again here so that the LIFO holds one alpha vector per pair.
  always_comb begin
    for (int unsigned sn = 0; sn < NUM_STATES; sn++) begin
      logic [1:0][METRIC_W-1:0] cand;
      for (int unsigned k = 0; k < 2; k++) begin
        logic [STATE_W-1:0] s;
        s = {sn[1], sn[0], k[0]};
        cand[k] = alpha_even[s] +
            gamma_ext(bwd_llr_gamma_i[branch_kind(s, trellis_input_into(STATE_W'(sn), s))]);
      end
      alpha_odd_star[sn] = metric_star(cand[0], cand[1], logmap_q);
      alpha_odd[sn] = metric_star_value(alpha_odd_star[sn], logmap_q.enable);
    end
  end

  always_ff @(posedge clk_i) begin
    if (bwd_llr_valid_i) begin
      for (int unsigned s = 0; s < NUM_STATES; s++) begin
        rel_alpha_s4[0][s] <= alpha_even[s];
        rel_alpha_s4[1][s] <= alpha_odd[s] - alpha_odd[0];
      end
      beta_after_s4 <= bwd_llr_beta_i;
      lsa_s4 <= bwd_llr_lsa_i;
      lp_s4 <= bwd_llr_lp_i;
      pos_s4 <= bwd_llr_pos_i;
    end
  end

  // The backward unit registers beta[2k+1] itself.
  assign beta_s4[0] = bwd_llr_beta_mid_i;
  assign beta_s4[1] = beta_after_s4;

  // Beta is taken relative to its state 0 behind the stage register, so that the
  // subtractions do not pass on the glitches of the backward recursion.
  always_comb begin
    for (int unsigned p = 0; p < PAIR; p++) begin
      for (int unsigned s = 0; s < NUM_STATES; s++) begin
        rel_beta[p][s] = beta_s4[p][s] - beta_s4[p][0];
      end
    end
  end

  // PATH SUMS
  always_ff @(posedge clk_i) begin
    if (valid_s4) begin
      for (int unsigned p = 0; p < PAIR; p++) begin
        for (int unsigned u = 0; u < 2; u++) begin
          for (int unsigned s = 0; s < NUM_STATES; s++) begin
            path_sum_s5[p][u][s] <= SUM_W'(rel_alpha_s4[p][s]) +
                SUM_W'(rel_beta[p][trellis_next(STATE_W'(s), u[0])]) +
                (trellis_parity(STATE_W'(s), u[0]) ? sum_t'(0) : SUM_W'($signed(lp_s4[p])));
          end
        end
      end
      lsa_s5 <= lsa_s4;
      pos_s5 <= pos_s4;
    end
  end

  // MAX* TREES
  // Q(u) is taken as ((0, 1), (2, 3)), ((4, 5), (6, 7)) by state, since max* with a
  // quantized table is not associative.
  always_comb begin
    for (int unsigned p = 0; p < PAIR; p++) begin
      for (int unsigned u = 0; u < 2; u++) begin
        for (int unsigned i = 0; i < TREE_W; i++) begin
          for (int unsigned j = 0; j < 2; j++) begin
            tree_level[p][u][i][j] =
                sum_star(path_sum_s5[p][u][4*i+2*j], path_sum_s5[p][u][4*i+2*j+1], logmap_q);
          end
          tree_top[p][u][i] =
              sum_star_folded(tree_level[p][u][i][0], tree_level[p][u][i][1], logmap_q);
          tree_next[p][u][i] = sum_star_value(tree_top[p][u][i], logmap_q.enable);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s5) begin
      tree_s6 <= tree_next;
      lsa_s6  <= lsa_s5;
      pos_s6  <= pos_s5;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < PAIR; p++) begin
      for (int unsigned u = 0; u < 2; u++) begin
        q_star[p][u] = sum_star(tree_s6[p][u][0], tree_s6[p][u][1], logmap_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s6) begin
      for (int unsigned p = 0; p < PAIR; p++) begin
        for (int unsigned u = 0; u < 2; u++) begin
          q_s7[p][u] <= sum_star_value(q_star[p][u], logmap_q.enable);
        end
      end
      lsa_s7 <= lsa_s6;
      pos_s7 <= pos_s6;
    end
  end

  // DECISION AND SCALING
  always_comb begin
    for (int unsigned p = 0; p < PAIR; p++) begin
      logic signed [ LRAW_W-1:0] llr_raw;
      logic signed [ LRAW_W-1:0] llr_app;
      logic signed [SCALE_W-1:0] llr_scaled;
      logic signed [SCALE_W-1:0] llr_unclamped;
      logic        [  EXT_W-1:0] llr_ext;
      logic                      llr_decision;
      llr_raw       = LRAW_W'(q_s7[p][0]) - LRAW_W'(q_s7[p][1]);
      llr_app       = LRAW_W'($signed(lsa_s7[p])) + llr_raw;
      llr_decision  = llr_app[LRAW_W-1];
      llr_scaled    = SCALE_W'(llr_raw) + (SCALE_W'(llr_raw) <<< 1) + SCALE_W'(2);
      // Log-MAP mode writes Lraw without the scaling
      llr_unclamped = logmap_q.enable ? SCALE_W'(llr_raw) : llr_scaled >>> 2;
      if (llr_unclamped > 127) begin
        llr_ext = EXT_W'(127);
      end else if (llr_unclamped < -128) begin
        llr_ext = EXT_W'(-128);
      end else begin
        llr_ext = llr_unclamped[EXT_W-1:0];
      end
      out_next[p] = '{
          half: pos_s7[p].half,
          offset: pos_s7[p].offset,
          ext: llr_ext,
          decision: llr_decision,
          changed: llr_decision ^ pos_s7[p].ref_bit
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s7) begin
      out_s8 <= out_next;
    end
  end

  // OUTPUTS
  assign llr_siso_out_valid_o = valid_s8;
  assign llr_siso_out_o       = out_s8;
  assign llr_win_busy_o       = busy_q;

endmodule
