// Forward unit of a SISO engine: branch metrics and the alpha recursion, two steps a cycle.
module kfec_siso_fwd
  import kfec_pkg::*;
  import kfec_turbo_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   siso_fwd_clear_i,
    input  logic                                   siso_fwd_start_i,
    input  kfec_logmap_t                           siso_fwd_logmap_i,      // held for the block
    input  kfec_metric_vec_t                       siso_fwd_alpha_init_i,
    input  logic                                   siso_fwd_pair_valid_i,
    input  kfec_siso_pair_t                        siso_fwd_pair_i,
    // pair into the window LIFO, with alpha[2k] on fwd_win_alpha_o
    output logic                                   fwd_win_push_valid_o,
    output logic             [PAIR-1:0][LSA_W-1:0] fwd_win_push_lsa_o,
    output logic             [PAIR-1:0][LLR_W-1:0] fwd_win_push_lp_o,
    output kfec_siso_pos_t   [PAIR-1:0]            fwd_win_push_pos_o,
    output kfec_metric_vec_t                       fwd_win_alpha_o,
    output logic                                   fwd_win_busy_o
);

  localparam logic signed [EXT_W:0] LSA_HIGH = (EXT_W + 1)'(LSA_LIMIT);
  localparam logic signed [EXT_W:0] LSA_LOW = (EXT_W + 1)'(-LSA_LIMIT);
  localparam logic signed [EXT_W:0] LSA_HIGH_LOGMAP = (EXT_W + 1)'(LSA_LIMIT_LOGMAP);
  localparam logic signed [EXT_W:0] LSA_LOW_LOGMAP = (EXT_W + 1)'(-LSA_LIMIT_LOGMAP);

  kfec_logmap_t                                    logmap_q;
  logic signed         [       EXT_W:0]            lsa_high;
  logic signed         [       EXT_W:0]            lsa_low;
  logic                [      PAIR-1:0][LSA_W-1:0] step_lsa;

  // stage 1: branch metrics of each step
  logic                                            branch_valid_s1;
  kfec_branch_t        [      PAIR-1:0]            branch_gamma_s1;
  logic                [      PAIR-1:0][LSA_W-1:0] branch_lsa_s1;
  logic                [      PAIR-1:0][LLR_W-1:0] branch_lp_s1;
  kfec_siso_pos_t      [      PAIR-1:0]            branch_pos_s1;

  // stage 2: branch metrics of the two-step paths, and the recursion
  logic                                            path_valid_s2;
  kfec_branch_pair_t                               path_sums_s2;
  kfec_branch_offset_t                             path_offset_s2;  // first step
  logic                [      PAIR-1:0][LSA_W-1:0] path_lsa_s2;
  logic                [      PAIR-1:0][LLR_W-1:0] path_lp_s2;
  kfec_siso_pos_t      [      PAIR-1:0]            path_pos_s2;

  kfec_metric_vec_t                                alpha_q;
  kfec_metric_vec_t                                alpha_copy_q;  // alpha_q for loads off the loop
  kfec_metric_star_t   [NUM_STATES-1:0][      1:0] alpha_level;  // [s2][k2], through {s2[1:0], k2}
  kfec_metric_star_t   [NUM_STATES-1:0]            alpha_top;
  kfec_metric_vec_t                                alpha_next;
  logic                                            alpha_en;
  kfec_metric_vec_t                                alpha_update;
  logic                                            busy_q;

  // DECODING MODE
  // Each unit copies the mode at the start, so that its compare trees read a local flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      logmap_q <= '0;
    end else if (siso_fwd_start_i) begin
      logmap_q <= logmap_held(siso_fwd_logmap_i);
    end
  end

  // BRANCH METRICS
  // The a-priori value is already zero in the first half-iteration.
  assign lsa_high = logmap_q.enable ? LSA_HIGH_LOGMAP : LSA_HIGH;
  assign lsa_low  = logmap_q.enable ? LSA_LOW_LOGMAP : LSA_LOW;

  always_comb begin
    for (int unsigned p = 0; p < PAIR; p++) begin
      logic [EXT_W:0] sum;  // Ls + La
      sum = {{(EXT_W - LLR_W + 1) {siso_fwd_pair_i[p].ls[LLR_W-1]}}, siso_fwd_pair_i[p].ls}
          + {siso_fwd_pair_i[p].la[EXT_W-1], siso_fwd_pair_i[p].la};
      if ($signed(sum) > lsa_high) begin
        step_lsa[p] = LSA_W'(lsa_high);
      end else if ($signed(sum) < lsa_low) begin
        step_lsa[p] = LSA_W'(lsa_low);
      end else begin
        step_lsa[p] = sum[LSA_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      branch_valid_s1 <= 1'b0;
      path_valid_s2   <= 1'b0;
    end else if (siso_fwd_clear_i) begin
      branch_valid_s1 <= 1'b0;
      path_valid_s2   <= 1'b0;
    end else begin
      branch_valid_s1 <= siso_fwd_pair_valid_i;
      path_valid_s2   <= branch_valid_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (siso_fwd_pair_valid_i) begin
      for (int unsigned p = 0; p < PAIR; p++) begin
        branch_gamma_s1[p] <= branch_metrics(step_lsa[p], siso_fwd_pair_i[p].lp);
        branch_lsa_s1[p]   <= step_lsa[p];
        branch_lp_s1[p]    <= siso_fwd_pair_i[p].lp;
        branch_pos_s1[p]   <= siso_fwd_pair_i[p].pos;
      end
    end
  end

  // PATH METRICS
  always_ff @(posedge clk_i) begin
    if (branch_valid_s1) begin
      path_sums_s2 <= branch_pair(branch_gamma_s1[0], branch_gamma_s1[1]);
      path_offset_s2 <= branch_offsets(branch_gamma_s1[0]);
      path_lsa_s2 <= branch_lsa_s1;
      path_lp_s2 <= branch_lp_s1;
      path_pos_s2 <= branch_pos_s1;
    end
  end

  // FORWARD RECURSION
  // Alpha two steps on. The four paths into a state are compared in two levels grouped by
  // the state between the steps, so each comparison is one a radix-2 step makes and stays
  // exact in METRIC_W bits. A flat four-way compare would not be, and with max* its
  // corrections would differ as well. The first-level compare through s1 is the same for
  // both states that s1 leads to, because the second step's branch metric cancels, so it
  // is made once, as alpha[s0] - alpha[s0'] plus the registered offset of the first step's
  // branch metrics, beside the candidate sums.
  always_comb begin
    logic [NUM_STATES-1:0][1:0][1:0][METRIC_W-1:0] cand;  // [s2][k2][k1]
    kfec_star_pick_t [NUM_STATES-1:0] first;  // by s1
    for (int unsigned s2 = 0; s2 < NUM_STATES; s2++) begin
      for (int unsigned k2 = 0; k2 < 2; k2++) begin
        logic [STATE_W-1:0] s1;
        logic [1:0] b;
        s1 = {s2[1], s2[0], k2[0]};
        b  = branch_kind(s1, trellis_input_into(STATE_W'(s2), s1));
        for (int unsigned k1 = 0; k1 < 2; k1++) begin
          logic [STATE_W-1:0] s0;
          logic [1:0] a;
          s0 = {s1[1], s1[0], k1[0]};
          a = branch_kind(s0, trellis_input_into(s1, s0));
          cand[s2][k2][k1] = alpha_q[s0] + path_ext(path_sums_s2[a][b]);
        end
      end
    end
    for (int unsigned s1 = 0; s1 < NUM_STATES; s1++) begin
      logic [STATE_W-1:0] s0;
      logic [STATE_W-1:0] s0_other;
      logic [1:0] a;
      s0 = {s1[1], s1[0], 1'b0};
      s0_other = {s1[1], s1[0], 1'b1};
      a = branch_kind(s0, trellis_input_into(STATE_W'(s1), s0));
      first[s1] =
          metric_compare_offset(alpha_q[s0], alpha_q[s0_other], path_offset_s2[a], logmap_q);
    end
    for (int unsigned s2 = 0; s2 < NUM_STATES; s2++) begin
      for (int unsigned k2 = 0; k2 < 2; k2++) begin
        alpha_level[s2][k2] = metric_pick(cand[s2][k2][0], cand[s2][k2][1],
                                          first[{s2[1], s2[0], k2[0]}], logmap_q.enable);
      end
      alpha_top[s2]  = metric_star_folded(alpha_level[s2][0], alpha_level[s2][1], logmap_q);
      alpha_next[s2] = metric_star_value(alpha_top[s2], logmap_q.enable);
    end
  end

  assign alpha_en = siso_fwd_start_i || path_valid_s2;
  assign alpha_update = siso_fwd_start_i ? siso_fwd_alpha_init_i : alpha_next;

  always_ff @(posedge clk_i) begin
    if (alpha_en) begin
      alpha_q <= alpha_update;
    end
  end

  // ALPHA COPY
  // The LIFO push and the segment-end capture read a copy loaded in parallel, so that
  // alpha_q drives the compare trees and nothing else. The copy is reset and alpha_q is
  // not, which keeps synthesis from merging the two.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alpha_copy_q <= '0;
    end else if (alpha_en) begin
      alpha_copy_q <= alpha_update;
    end
  end

  // BUSY
  // Formed a cycle ahead, so that the port leaves a flop. It follows
  // branch_valid_s1 || path_valid_s2.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= !siso_fwd_clear_i && (siso_fwd_pair_valid_i || branch_valid_s1);
    end
  end

  // OUTPUTS
  assign fwd_win_push_valid_o = path_valid_s2;
  assign fwd_win_push_lsa_o   = path_lsa_s2;
  assign fwd_win_push_lp_o    = path_lp_s2;
  assign fwd_win_push_pos_o   = path_pos_s2;
  assign fwd_win_alpha_o      = alpha_copy_q;
  assign fwd_win_busy_o       = busy_q;

endmodule
