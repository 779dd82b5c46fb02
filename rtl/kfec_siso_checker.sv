// Metric-span, busy, schedule and decoding-mode checks of a SISO engine, bound into kfec_siso.
module kfec_siso_checker
  import kfec_pkg::*;
  import kfec_turbo_pkg::*;
(
    input logic                                                           clk_i,
    input logic                                                           rst_ni,
    input logic                                                           ctrl_siso_start_i,
    input logic                                                           ctrl_siso_clear_i,
    input logic              [       M_W-1:0]                             ctrl_siso_m_i,
    input kfec_logmap_t                                                   ctrl_siso_logmap_i,
    input kfec_logmap_t                                                   fwd_logmap_q,
    input kfec_logmap_t                                                   bwd_logmap_q,
    input kfec_logmap_t                                                   llr_logmap_q,
    input logic                                                           fetch_siso_pair_valid_i,
    input logic                                                           siso_mem_out_valid_o,
    input logic                                                           siso_ctrl_busy_o,
    // forward recursion
    input logic                                                           alpha_en,
    input kfec_metric_vec_t                                               alpha_update,
    input kfec_metric_vec_t                                               alpha_q,
    input kfec_metric_vec_t                                               alpha_copy_q,
    input logic                                                           alpha_capture_q,
    input kfec_metric_vec_t                                               fwd_win_alpha,
    // backward recursion and the odd-step vectors behind it
    input logic                                                           bwd_llr_valid,
    input logic                                                           beta_en,
    input kfec_metric_vec_t                                               beta_q,
    input kfec_metric_vec_t                                               beta_copy_q,
    input kfec_metric_vec_t                                               beta_in,
    input kfec_metric_vec_t                                               beta_next,
    input kfec_metric_vec_t                                               beta_mid,
    input kfec_metric_vec_t                                               alpha_odd,
    // max* results of the recursions and the output unit
    input kfec_metric_star_t [NUM_STATES-1:0][1:0]                        alpha_level,
    input kfec_metric_star_t [NUM_STATES-1:0]                             alpha_top,
    input kfec_metric_star_t [NUM_STATES-1:0][1:0]                        beta_level,
    input kfec_metric_star_t [NUM_STATES-1:0]                             beta_top,
    input kfec_metric_star_t [NUM_STATES-1:0]                             alpha_odd_star,
    input kfec_sum_star_t    [      PAIR-1:0][1:0][NUM_STATES/4-1:0][1:0] tree_level,
    input kfec_sum_star_t    [      PAIR-1:0][1:0][NUM_STATES/4-1:0]      tree_top,
    input kfec_sum_star_t    [      PAIR-1:0][1:0]                        q_star,
    // busy flops of the units and the stages that they stand for
    input logic                                                           fwd_win_busy,
    input logic                                                           fwd_stages,
    input logic                                                           bwd_win_busy,
    input logic                                                           bwd_stages,
    input logic                                                           llr_win_busy,
    input logic                                                           llr_stages,
    // window start vector
    input logic                                                           ctrl_siso_code_i,
    input logic                                                           ctrl_siso_nii_valid_i,
    input kfec_metric_vec_t                                               ctrl_siso_beta_last_i,
    input logic                                                           siso_mem_nii_rd_en_o,
    input logic              [NII_ADDR_W-1:0]                             siso_mem_nii_rd_addr_o,
    input kfec_nii_vec_t                                                  mem_siso_nii_rd_data_i,
    input logic                                                           issue_first,
    input logic                                                           issue_last,
    input logic              [      NW_W-1:0]                             issue_window,
    input logic                                                           beta_load,
    input kfec_metric_vec_t                                               win_bwd_beta_start
);

  localparam int unsigned COUNT_W = M_W;

  // CHECK ENABLE
  bit                 checks_on;

  logic [COUNT_W-1:0] pairs_in_q;
  logic [COUNT_W-1:0] pairs_out_q;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  ()
  );

  // Spread of a metric vector as modulo differences to state 0.
  function automatic int unsigned metric_span(input kfec_metric_vec_t x);
    int signed high;
    int signed low;
    high = 0;
    low  = 0;
    for (int unsigned s = 1; s < NUM_STATES; s++) begin
      logic signed [METRIC_W-1:0] rel;
      rel = x[s] - x[0];
      if (int'(rel) > high) high = int'(rel);
      if (int'(rel) < low) low = int'(rel);
    end
    return int'(high - low);
  endfunction

  // METRIC SPAN
  // A span of at most 384 keeps every compared pair of either level of the four-way
  // compare, and of the output trees, less than 512 apart.
  a_alpha_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) alpha_en |-> metric_span(
      alpha_update
  ) <= SPAN_MAX)
  else $error("alpha vector spans %0d", metric_span(alpha_update));

  a_alpha_end_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    alpha_capture_q |-> metric_span(
      fwd_win_alpha
  ) <= SPAN_MAX)
  else $error("alpha vector at the segment end spans %0d", metric_span(fwd_win_alpha));

  a_alpha_odd_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    bwd_llr_valid |-> metric_span(
      alpha_odd
  ) <= SPAN_MAX)
  else $error("alpha vector of an odd step spans %0d", metric_span(alpha_odd));

  a_beta_in_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    bwd_llr_valid |-> metric_span(
      beta_in
  ) <= SPAN_MAX)
  else $error("beta vector spans %0d", metric_span(beta_in));

  a_beta_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    bwd_llr_valid |-> metric_span(
      beta_next
  ) <= SPAN_MAX)
  else $error("beta vector spans %0d", metric_span(beta_next));

  a_beta_mid_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    bwd_llr_valid |-> metric_span(
      beta_mid
  ) <= SPAN_MAX)
  else $error("beta vector of an odd step spans %0d", metric_span(beta_mid));

  // RECURSION COPIES
  // Each copy is loaded with its recursion register and must hold the same vector from
  // the first load on.
  logic alpha_loaded_q;
  logic beta_loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alpha_loaded_q <= 1'b0;
      beta_loaded_q  <= 1'b0;
    end else begin
      alpha_loaded_q <= alpha_loaded_q || alpha_en;
      beta_loaded_q  <= beta_loaded_q || beta_en;
    end
  end

  a_alpha_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    alpha_loaded_q |-> alpha_copy_q == alpha_q)
  else $error("alpha copy differs from the recursion register");

  a_beta_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    beta_loaded_q |-> beta_copy_q == beta_q)
  else $error("beta copy differs from the recursion register");

  // UNIT BUSY
  // Each unit forms its busy flop a cycle ahead from the valid bits of its stages.
  a_fwd_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) fwd_win_busy == fwd_stages)
  else $error("forward unit busy flop is %0d with its stages %0d", fwd_win_busy, fwd_stages);

  a_bwd_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) bwd_win_busy == bwd_stages)
  else $error("backward unit busy flop is %0d with its stages %0d", bwd_win_busy, bwd_stages);

  a_llr_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) llr_win_busy == llr_stages)
  else $error("output unit busy flop is %0d with its stages %0d", llr_win_busy, llr_stages);

  // WINDOW START
  // The NII read of a window goes out a cycle before its first LIFO read, and the
  // registered vector reaches the backward unit with the first popped entry.
  logic                              read_q;  // NII read in the previous cycle
  logic                              read_before_q;  // NII read two cycles back
  logic             [NII_ADDR_W-1:0] read_addr_q;
  kfec_metric_vec_t                  read_vector_q;  // NII data of the previous cycle
  logic                              last_issued_q;  // last window's first read, previous cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q        <= 1'b0;
      read_before_q <= 1'b0;
      last_issued_q <= 1'b0;
    end else begin
      read_q        <= siso_mem_nii_rd_en_o;
      read_before_q <= read_q;
      last_issued_q <= issue_first && issue_last;
    end
  end

  always_ff @(posedge clk_i) begin
    read_addr_q   <= siso_mem_nii_rd_addr_o;
    read_vector_q <= nii_expand(mem_siso_nii_rd_data_i);
  end

  a_nii_read_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    read_q |-> issue_first && !issue_last && read_addr_q == {issue_window, ctrl_siso_code_i})
  else $error("NII read not followed by the first read of its window");

  a_nii_read_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    issue_first && !issue_last && ctrl_siso_nii_valid_i |-> read_q)
  else $error("window %0d starts without its NII read", issue_window);

  a_window_start_nii :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    beta_load && read_before_q |-> win_bwd_beta_start == read_vector_q)
  else $error("window start vector is not the NII vector read for it");

  a_window_start_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    beta_load && last_issued_q |-> win_bwd_beta_start == ctrl_siso_beta_last_i)
  else $error("last window starts from another vector than the one given");

  // PAIRS IN FLIGHT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pairs_in_q  <= '0;
      pairs_out_q <= '0;
    end else if (ctrl_siso_start_i || ctrl_siso_clear_i) begin
      pairs_in_q  <= '0;
      pairs_out_q <= '0;
    end else begin
      pairs_in_q  <= pairs_in_q + COUNT_W'(fetch_siso_pair_valid_i);
      pairs_out_q <= pairs_out_q + COUNT_W'(siso_mem_out_valid_o);
    end
  end

  a_busy_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (pairs_in_q != pairs_out_q) |-> siso_ctrl_busy_o)
  else $error("engine idle with %0d pairs in flight", pairs_in_q - pairs_out_q);

  a_out_after_in :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    siso_mem_out_valid_o && !ctrl_siso_clear_i |-> pairs_out_q < pairs_in_q)
  else $error("output pair without an input pair");

  a_pairs_in_segment :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_siso_pair_valid_i |-> pairs_in_q < COUNT_W'(ctrl_siso_m_i >> 1))
  else $error("more pairs than the segment holds");

  a_clear_drains :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ctrl_siso_clear_i |=> !siso_ctrl_busy_o || fetch_siso_pair_valid_i)
  else $error("engine busy after a clear");

  // DECODING MODE
  // A segment is open from its start until every pair has come out and the engine is
  // idle, or until a clear.
  logic         segment_open_q;
  kfec_logmap_t logmap_expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segment_open_q <= 1'b0;
    end else if (ctrl_siso_start_i) begin
      segment_open_q <= 1'b1;
    end else if (ctrl_siso_clear_i
        || ((pairs_out_q == COUNT_W'(ctrl_siso_m_i >> 1)) && !siso_ctrl_busy_o)) begin
      segment_open_q <= 1'b0;
    end
  end

  always_comb begin
    logmap_expected = ctrl_siso_logmap_i;
    if (!ctrl_siso_logmap_i.enable) begin
      logmap_expected.correction.entry = '0;
    end
  end

  a_logmap_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) segment_open_q |-> $stable(
      ctrl_siso_logmap_i
  ))
  else $error("decoding mode changed within a segment");

  a_logmap_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    segment_open_q |-> fwd_logmap_q == logmap_expected && bwd_logmap_q == logmap_expected
        && llr_logmap_q == logmap_expected)
  else $error("engine runs a segment in another mode than the one given");

  a_logmap_idle_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !$stable(
      ctrl_siso_logmap_i
  ) |-> !siso_ctrl_busy_o)
  else $error("decoding mode changed while the engine holds work");

  // MAX-LOG HOLD
  // In max-log mode the winner copies and corrections of every max*, the operands of
  // the logic that serves only the correction, are held at zero.
  logic logmap_terms_quiet;

  function automatic logic star_quiet(input logic [SUM_W-1:0] larger_logmap,
                                      input kfec_correction_t correction);
    return (larger_logmap == '0) && (correction == '0);
  endfunction

  always_comb begin
    logmap_terms_quiet = 1'b1;
    for (int unsigned s = 0; s < NUM_STATES; s++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        logmap_terms_quiet &= star_quiet(
            SUM_W'(alpha_level[s][k].larger_logmap), alpha_level[s][k].correction
        );
        logmap_terms_quiet &= star_quiet(
            SUM_W'(beta_level[s][k].larger_logmap), beta_level[s][k].correction
        );
      end
      logmap_terms_quiet &= star_quiet(SUM_W'(alpha_top[s].larger_logmap), alpha_top[s].correction);
      logmap_terms_quiet &= star_quiet(SUM_W'(beta_top[s].larger_logmap), beta_top[s].correction);
      logmap_terms_quiet &= star_quiet(
          SUM_W'(alpha_odd_star[s].larger_logmap), alpha_odd_star[s].correction
      );
    end
    for (int unsigned p = 0; p < PAIR; p++) begin
      for (int unsigned u = 0; u < 2; u++) begin
        for (int unsigned i = 0; i < NUM_STATES / 4; i++) begin
          logmap_terms_quiet &= star_quiet(
              SUM_W'(tree_level[p][u][i][0].larger_logmap), tree_level[p][u][i][0].correction
          );
          logmap_terms_quiet &= star_quiet(
              SUM_W'(tree_level[p][u][i][1].larger_logmap), tree_level[p][u][i][1].correction
          );
          logmap_terms_quiet &= star_quiet(
              SUM_W'(tree_top[p][u][i].larger_logmap), tree_top[p][u][i].correction
          );
        end
        logmap_terms_quiet &= star_quiet(
            SUM_W'(q_star[p][u].larger_logmap), q_star[p][u].correction
        );
      end
    end
  end

  a_maxlog_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !(fwd_logmap_q.enable || bwd_logmap_q.enable || llr_logmap_q.enable) |-> logmap_terms_quiet)
  else $error("log-MAP correction operands move in max-log mode");

  // HALF-ITERATION ORDER
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ctrl_siso_start_i |-> !siso_ctrl_busy_o)
  else $error("engine started while it holds work");

  a_pair_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ctrl_siso_start_i |-> !fetch_siso_pair_valid_i)
  else $error("pair in the start cycle");

endmodule

bind kfec_siso kfec_siso_checker u_siso_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .ctrl_siso_start_i(ctrl_siso_start_i),
    .ctrl_siso_clear_i(ctrl_siso_clear_i),
    .ctrl_siso_m_i(ctrl_siso_m_i),
    .ctrl_siso_logmap_i(ctrl_siso_logmap_i),
    .fwd_logmap_q(u_fwd.logmap_q),
    .bwd_logmap_q(u_bwd.logmap_q),
    .llr_logmap_q(u_llr.logmap_q),
    .fetch_siso_pair_valid_i(fetch_siso_pair_valid_i),
    .siso_mem_out_valid_o(siso_mem_out_valid_o),
    .siso_ctrl_busy_o(siso_ctrl_busy_o),
    .alpha_en(u_fwd.alpha_en),
    .alpha_update(u_fwd.alpha_update),
    .alpha_q(u_fwd.alpha_q),
    .alpha_copy_q(u_fwd.alpha_copy_q),
    .alpha_capture_q(u_win.alpha_capture_q),
    .fwd_win_alpha(fwd_win_alpha),
    .bwd_llr_valid(bwd_llr_valid),
    .beta_en(u_bwd.beta_en),
    .beta_q(u_bwd.beta_q),
    .beta_copy_q(u_bwd.beta_copy_q),
    .beta_in(bwd_llr_beta),
    .beta_next(u_bwd.beta_next),
    .beta_mid(u_bwd.beta_mid),
    .alpha_odd(u_llr.alpha_odd),
    .alpha_level(u_fwd.alpha_level),
    .alpha_top(u_fwd.alpha_top),
    .beta_level(u_bwd.beta_level),
    .beta_top(u_bwd.beta_top),
    .alpha_odd_star(u_llr.alpha_odd_star),
    .tree_level(u_llr.tree_level),
    .tree_top(u_llr.tree_top),
    .q_star(u_llr.q_star),
    .fwd_win_busy(fwd_win_busy),
    .fwd_stages(u_fwd.branch_valid_s1 || u_fwd.path_valid_s2),
    .bwd_win_busy(bwd_win_busy),
    .bwd_stages(u_bwd.pair_valid_s3 || u_bwd.end_valid_s4),
    .llr_win_busy(llr_win_busy),
    .llr_stages             (u_llr.valid_s4 || u_llr.valid_s5 || u_llr.valid_s6 || u_llr.valid_s7
        || u_llr.valid_s8),
    .ctrl_siso_code_i(ctrl_siso_code_i),
    .ctrl_siso_nii_valid_i(ctrl_siso_nii_valid_i),
    .ctrl_siso_beta_last_i(ctrl_siso_beta_last_i),
    .siso_mem_nii_rd_en_o(siso_mem_nii_rd_en_o),
    .siso_mem_nii_rd_addr_o(siso_mem_nii_rd_addr_o),
    .mem_siso_nii_rd_data_i(mem_siso_nii_rd_data_i),
    .issue_first(u_win.lifo_siso_issue_first),
    .issue_last(u_win.lifo_siso_issue_last),
    .issue_window(u_win.u_lifo.pop_number_q),
    .beta_load(u_bwd.beta_load),
    .win_bwd_beta_start(win_bwd_beta_start)
);
