// Bit-true model of one SISO engine over one segment, one trellis step at a time.
package tb_siso_pkg;

  import kfec_ref_pkg::*;

  localparam int STATES = 8;
  localparam int WINDOW = 32;
  localparam int LSA_MAX = 95;
  localparam int LSA_MAX_LOGMAP = 88;
  localparam int NII_CLAMP = 64;
  localparam int NII_ADDRESSES = 256;
  localparam int TABLE_ENTRIES = kfec_ref_turbo_dec::LOGMAP_ENTRIES;

  typedef int vector_t[STATES];

  // Where a max* is taken, the output tree by level
  typedef enum int {
    STAR_FORWARD,
    STAR_BACKWARD,
    STAR_OUTPUT_PAIR,
    STAR_OUTPUT_HALF,
    STAR_OUTPUT_ROOT
  } star_place_e;
  localparam int STAR_PLACES = STAR_OUTPUT_ROOT + 1;

  typedef int unsigned index_count_t[STAR_PLACES][TABLE_ENTRIES];

  class tb_siso_model;

    // SEGMENT
    int m;
    int code;
    bit nii_valid;
    kfec_ref_logmap_t mode;  // enable 0 for max-log
    vector_t alpha_init;
    vector_t beta_last;
    int ls[];
    int la[];
    int lp[];

    // NII memory of the engine, {window, code}; element 0 of each vector is zero
    vector_t nii_ram[NII_ADDRESSES];

    // EXPECTED RESULTS
    int ext[];
    bit decision[];
    bit nii_write_valid[NII_ADDRESSES];
    vector_t nii_write[NII_ADDRESSES];
    vector_t beta_start;
    vector_t alpha_end;
    int max_span;
    int max_pair;  // largest distance of two compared recursion candidates
    int max_flat;  // largest distance of two alpha candidates through different middle states
    index_count_t index_count;  // log-MAP max* evaluations by place and table index

    protected int next_state[STATES][2];
    protected int parity[STATES][2];

    function new();
      kfec_ref_turbo_dec::trellis(next_state, parity);
      foreach (nii_ram[address]) foreach (nii_ram[address][s]) nii_ram[address][s] = 0;
    endfunction

    function void set_segment(int m, int code, bit nii_valid);
      this.m = m;
      this.code = code;
      this.nii_valid = nii_valid;
      ls = new[m];
      la = new[m];
      lp = new[m];
    endfunction

    static function void nii_value(const ref vector_t x, output vector_t v);
      foreach (v[s]) v[s] = kfec_ref_util::sat(x[s] - x[0], -NII_CLAMP, NII_CLAMP);
    endfunction

    function int lsa_limit();
      return mode.enable ? LSA_MAX_LOGMAP : LSA_MAX;
    endfunction

    protected function int counted_star(star_place_e place, int x, int y);
      if (mode.enable) index_count[place][kfec_ref_turbo_dec::table_index(x-y, mode)]++;
      return kfec_ref_turbo_dec::max_star(x, y, mode);
    endfunction

    protected function int star(star_place_e place, int x, int y);
      int distance = (x > y) ? x - y : y - x;
      if (distance > max_pair) max_pair = distance;
      return counted_star(place, x, y);
    endfunction

    protected function void track_span(const ref vector_t x);
      int low = x[0];
      int high = x[0];
      foreach (x[s]) begin
        if (x[s] < low) low = x[s];
        if (x[s] > high) high = x[s];
      end
      if (high - low > max_span) max_span = high - low;
    endfunction

    // Inputs at full scale chosen step by step to widen the alpha vector the most, so that
    // the spans come near the bound that makes the modulo compare exact.
    function void spread_inputs(int explore_pct);
      vector_t alpha = alpha_init;
      for (int t = 0; t < m; t++) begin
        int best_span = -1;
        int best_choice = 0;
        vector_t best_alpha;
        for (int choice = 0; choice < 4; choice++) begin
          int lsa = choice[0] ? -lsa_limit() : lsa_limit();
          int lp_value = choice[1] ? -32 : 31;
          int low;
          int high;
          vector_t next;
          foreach (next[n]) next[n] = -(1 << 30);
          for (int s = 0; s < STATES; s++) begin
            for (int u = 0; u < 2; u++) begin
              int c = alpha[s] + kfec_ref_turbo_dec::gamma(u, parity[s][u], lsa, lp_value);
              if (c > next[next_state[s][u]]) next[next_state[s][u]] = c;
            end
          end
          low  = next[0];
          high = next[0];
          foreach (next[n]) begin
            if (next[n] < low) low = next[n];
            if (next[n] > high) high = next[n];
          end
          if (high - low > best_span || $urandom_range(99) < explore_pct) begin
            best_span   = high - low;
            best_choice = choice;
            best_alpha  = next;
          end
        end
        alpha = best_alpha;
        ls[t] = best_choice[0] ? -32 : 31;
        la[t] = best_choice[0] ? -128 : 127;
        lp[t] = best_choice[1] ? -32 : 31;
      end
    endfunction

    // Q(u) as the fixed tree ((0, 1), (2, 3)), ((4, 5), (6, 7)) by state. The output sums
    // are not modulo values, so their distances are not tracked.
    protected function int output_tree(const ref int value[STATES]);
      int half[2];
      for (int i = 0; i < 2; i++) begin
        int a = counted_star(STAR_OUTPUT_PAIR, value[4*i], value[4*i+1]);
        int b = counted_star(STAR_OUTPUT_PAIR, value[4*i+2], value[4*i+3]);
        half[i] = counted_star(STAR_OUTPUT_HALF, a, b);
      end
      return counted_star(STAR_OUTPUT_ROOT, half[0], half[1]);
    endfunction

    // Distance of the two-step alpha candidates of one state that pass through different
    // middle states. The engine never compares them, and a flat four-way compare would.
    protected function void track_flat(vector_t alpha, int lsa0, int lp0, int lsa1, int lp1);
      for (int n = 0; n < STATES; n++) begin
        int low[2];
        int high[2];
        int middle = 0;
        for (int s1 = 0; s1 < STATES; s1++) begin
          for (int u1 = 0; u1 < 2; u1++) begin
            if (next_state[s1][u1] == n) begin
              int second = kfec_ref_turbo_dec::gamma(u1, parity[s1][u1], lsa1, lp1);
              bit first = 1'b1;
              for (int s0 = 0; s0 < STATES; s0++) begin
                for (int u0 = 0; u0 < 2; u0++) begin
                  if (next_state[s0][u0] == s1) begin
                    int c = alpha[s0] + kfec_ref_turbo_dec::gamma(
                        u0, parity[s0][u0], lsa0, lp0
                    ) + second;
                    if (first || c < low[middle]) low[middle] = c;
                    if (first || c > high[middle]) high[middle] = c;
                    first = 1'b0;
                  end
                end
              end
              middle++;
            end
          end
        end
        if (high[0] - low[1] > max_flat) max_flat = high[0] - low[1];
        if (high[1] - low[0] > max_flat) max_flat = high[1] - low[0];
      end
    endfunction

    // WHOLE SEGMENT
    // Unbounded integers throughout, so the result does not depend on the modulo arithmetic.
    function void run();
      int windows = (m + WINDOW - 1) / WINDOW;
      int lsa[] = new[m];
      int alpha[][STATES] = new[m + 1];

      ext = new[m];
      decision = new[m];
      foreach (nii_write_valid[address]) nii_write_valid[address] = 1'b0;
      max_span = 0;
      max_pair = 0;
      max_flat = 0;
      foreach (index_count[place, index]) index_count[place][index] = 0;

      for (int t = 0; t < m; t++) begin
        lsa[t] = kfec_ref_util::sat(ls[t] + la[t], -lsa_limit(), lsa_limit());
      end

      // FORWARD
      // The two predecessors of a state are taken in increasing order; max* is symmetric.
      alpha[0] = alpha_init;
      track_span(alpha[0]);
      for (int t = 0; t < m; t++) begin
        int c[STATES][2];
        int count[STATES];
        foreach (count[n]) count[n] = 0;
        for (int s = 0; s < STATES; s++) begin
          for (int u = 0; u < 2; u++) begin
            int n = next_state[s][u];
            c[n][count[n]] = alpha[t][s] +
                kfec_ref_turbo_dec::gamma(u, parity[s][u], lsa[t], lp[t]);
            count[n]++;
          end
        end
        for (int n = 0; n < STATES; n++) alpha[t+1][n] = star(STAR_FORWARD, c[n][0], c[n][1]);
        track_span(alpha[t+1]);
        if (t % 2 == 1) track_flat(alpha[t-1], lsa[t-1], lp[t-1], lsa[t], lp[t]);
      end
      nii_value(alpha[m], alpha_end);

      // BACKWARD BY WINDOW
      for (int w = 0; w < windows; w++) begin
        int t_begin = WINDOW * w;
        int t_end = (WINDOW * (w + 1) < m) ? WINDOW * (w + 1) : m;
        vector_t beta;
        if (w == windows - 1) beta = beta_last;
        else if (nii_valid) beta = nii_ram[2*w+code];
        else foreach (beta[s]) beta[s] = 0;
        track_span(beta);

        for (int t = t_end - 1; t >= t_begin; t--) begin
          int q[2];
          int lraw;
          int lapp;
          vector_t next_beta;
          for (int u = 0; u < 2; u++) begin
            int value[STATES];
            for (int s = 0; s < STATES; s++) begin
              value[s] = alpha[t][s] - alpha[t][0] + ((parity[s][u] == 0) ? lp[t] : 0)
                  + beta[next_state[s][u]] - beta[0];
            end
            q[u] = output_tree(value);
          end
          lraw = q[0] - q[1];
          lapp = lsa[t] + lraw;
          decision[t] = (lapp < 0);
          if (mode.enable) ext[t] = kfec_ref_util::sat(lraw, -128, 127);
          else ext[t] = kfec_ref_util::sat((3 * lraw + 2) >>> 2, -128, 127);

          for (int s = 0; s < STATES; s++) begin
            int c[2];
            for (int u = 0; u < 2; u++) begin
              c[u] = beta[next_state[s][u]] +
                  kfec_ref_turbo_dec::gamma(u, parity[s][u], lsa[t], lp[t]);
            end
            next_beta[s] = star(STAR_BACKWARD, c[0], c[1]);
          end
          beta = next_beta;
          track_span(beta);
        end

        if (w > 0) begin
          nii_value(beta, nii_write[2*(w-1)+code]);
          nii_write_valid[2*(w-1)+code] = 1'b1;
        end else begin
          nii_value(beta, beta_start);
        end
      end
    endfunction

  endclass

  // SPREAD SEARCH
  // A beam search over full-scale step inputs for the start vector and input sequence that
  // drive two compared recursion candidates furthest apart, forward from alpha start
  // vectors or backward from beta start vectors. With flat set, the forward objective is
  // instead the distance of two candidates through different middle states of a step pair.
  class tb_spread_node;
    vector_t metric;
    vector_t metric_even;  // at the last even step, for the flat objective
    int start;
    int best;
    int span;
    int lsa[$];
    int lp[$];
  endclass

  class tb_spread_search;

    localparam int CHOICES = 9;

    kfec_ref_logmap_t mode;
    bit backward;
    bit flat;
    int beam_width = 64;
    int lsa_limit;

    // RESULT
    int best;
    int start;
    int lsa[$];
    int lp[$];

    protected int next_state[STATES][2];
    protected int parity[STATES][2];

    function new();
      kfec_ref_turbo_dec::trellis(next_state, parity);
    endfunction

    protected function int span_of(vector_t x);
      int low = x[0];
      int high = x[0];
      foreach (x[s]) begin
        if (x[s] < low) low = x[s];
        if (x[s] > high) high = x[s];
      end
      return high - low;
    endfunction

    // One step of the recursion, returning the largest compared distance.
    protected function int step(vector_t x, int lsa_value, int lp_value, output vector_t y);
      int widest = 0;
      if (backward) begin
        for (int s = 0; s < STATES; s++) begin
          int c[2];
          for (int u = 0; u < 2; u++) begin
            c[u] = x[next_state[s][u]] +
                kfec_ref_turbo_dec::gamma(u, parity[s][u], lsa_value, lp_value);
          end
          if (c[0] - c[1] > widest) widest = c[0] - c[1];
          if (c[1] - c[0] > widest) widest = c[1] - c[0];
          y[s] = kfec_ref_turbo_dec::max_star(c[0], c[1], mode);
        end
      end else begin
        int c[STATES][2];
        int count[STATES];
        foreach (count[n]) count[n] = 0;
        for (int s = 0; s < STATES; s++) begin
          for (int u = 0; u < 2; u++) begin
            int n = next_state[s][u];
            c[n][count[n]] = x[s] + kfec_ref_turbo_dec::gamma(u, parity[s][u], lsa_value, lp_value);
            count[n]++;
          end
        end
        for (int n = 0; n < STATES; n++) begin
          if (c[n][0] - c[n][1] > widest) widest = c[n][0] - c[n][1];
          if (c[n][1] - c[n][0] > widest) widest = c[n][1] - c[n][0];
          y[n] = kfec_ref_turbo_dec::max_star(c[n][0], c[n][1], mode);
        end
      end
      return widest;
    endfunction

    // Largest distance of two-step candidates of one state through different middle states.
    protected function int flat_distance(vector_t x, int lsa0, int lp0, int lsa1, int lp1);
      int widest = 0;
      for (int n = 0; n < STATES; n++) begin
        int value[2][2];
        int middle = 0;
        for (int s1 = 0; s1 < STATES; s1++) begin
          for (int u1 = 0; u1 < 2; u1++) begin
            if (next_state[s1][u1] == n) begin
              int index = 0;
              for (int s0 = 0; s0 < STATES; s0++) begin
                for (int u0 = 0; u0 < 2; u0++) begin
                  if (next_state[s0][u0] == s1) begin
                    value[middle][index] = x[s0] +
                        kfec_ref_turbo_dec::gamma(u0, parity[s0][u0], lsa0, lp0) +
                        kfec_ref_turbo_dec::gamma(u1, parity[s1][u1], lsa1, lp1);
                    index++;
                  end
                end
              end
              middle++;
            end
          end
        end
        for (int i = 0; i < 2; i++) begin
          for (int j = 0; j < 2; j++) begin
            int distance = value[0][i] - value[1][j];
            if (distance < 0) distance = -distance;
            if (distance > widest) widest = distance;
          end
        end
      end
      return widest;
    endfunction

    function void run(const ref vector_t starts[$], input int steps);
      tb_spread_node beam[$];
      foreach (starts[i]) begin
        tb_spread_node node = new();
        node.metric = starts[i];
        node.metric_even = starts[i];
        node.start = i;
        node.best = 0;
        node.span = span_of(starts[i]);
        beam.push_back(node);
      end
      for (int t = 0; t < steps; t++) begin
        tb_spread_node children[$];
        tb_spread_node kept[$];
        bit taken[];
        for (int b = 0; b < beam.size(); b++) begin
          for (int choice = 0; choice < CHOICES; choice++) begin
            int lsa_value = (choice % 3 - 1) * lsa_limit;
            int lp_value = (choice / 3 == 0) ? -32 : (choice / 3 == 1) ? 0 : 31;
            tb_spread_node child = new();
            int widest;
            widest = step(beam[b].metric, lsa_value, lp_value, child.metric);
            child.start = beam[b].start;
            child.lsa = beam[b].lsa;
            child.lp = beam[b].lp;
            child.lsa.push_back(lsa_value);
            child.lp.push_back(lp_value);
            child.metric_even = beam[b].metric_even;
            child.best = beam[b].best;
            if (flat) begin
              if (t % 2 == 1) begin
                widest = flat_distance(beam[b].metric_even, child.lsa[t-1], child.lp[t-1],
                                       lsa_value, lp_value);
                child.metric_even = child.metric;
              end else begin
                widest = 0;
              end
            end
            if (widest > child.best) child.best = widest;
            child.span = span_of(child.metric);
            children.push_back(child);
          end
        end
        taken = new[children.size()];
        while (kept.size() < beam_width && kept.size() < children.size()) begin
          int pick = -1;
          for (int i = 0; i < children.size(); i++) begin
            if (!taken[i] && (pick < 0 || children[i].best > children[pick].best
                || (children[i].best == children[pick].best
                    && children[i].span > children[pick].span))) begin
              pick = i;
            end
          end
          taken[pick] = 1'b1;
          kept.push_back(children[pick]);
        end
        beam = kept;
      end
      best  = beam[0].best;
      start = beam[0].start;
      lsa   = beam[0].lsa;
      lp    = beam[0].lp;
      foreach (beam[i]) begin
        if (beam[i].best > best) begin
          best  = beam[i].best;
          start = beam[i].start;
          lsa   = beam[i].lsa;
          lp    = beam[i].lp;
        end
      end
    endfunction

  endclass

  // FLAT COMPARE BOUND
  // Largest distance of two alpha candidates of one state through different middle states,
  // at the step pair that starts history steps after the vector v. In max-log mode each
  // alpha there is the largest of v(y) plus a path sum from some y, so a candidate along a
  // path A from x exceeds the candidate along any path B from any y, into the other middle
  // state, by at most v(x) - v(y) plus the largest branch distances of A and B. Those are the
  // Lsa limit where the inputs of a step differ and 32 where the parities do. Log-MAP mode
  // adds at most 7 per recursion step on the side of A.
  typedef enum int {
    START_ANY,  // nothing known of v, so B starts where A does
    START_KNOWN,
    START_EQUAL,
    START_NII  // any stored NII vector
  } start_kind_e;

  class tb_flat_bound;

    localparam int CORRECTION_MAX = 7;
    localparam int LP_DISTANCE = 32;
    localparam int NO_BOUND = 1 << 30;

    protected int next_state[STATES][2];
    protected int parity[STATES][2];

    function new();
      kfec_ref_turbo_dec::trellis(next_state, parity);
    endfunction

    // Largest v(x) - v(y) over the start vectors of one kind
    protected function int start_distance(start_kind_e start, int x, int y);
      if (x == y) return 0;
      case (start)
        START_ANY: return NO_BOUND;
        START_KNOWN: return (x == 0) ? 128 : (y == 0) ? -128 : 0;
        START_EQUAL: return 0;
        default: return (x == 0 || y == 0) ? NII_CLAMP : 2 * NII_CLAMP;
      endcase
    endfunction

    // States and branches {u, p} of the path from x with inputs taken from the bits of word,
    // the first step from bit 0
    protected function void path(int x, int word, int steps, output int state[],
                                 output int branch[]);
      state = new[steps + 1];
      branch = new[steps];
      state[0] = x;
      for (int k = 0; k < steps; k++) begin
        int u = (word >> k) & 1;
        branch[k]  = 2 * u + parity[state[k]][u];
        state[k+1] = next_state[state[k]][u];
      end
    endfunction

    function int bound(int lsa_limit, bit logmap, start_kind_e start, int history);
      int steps = history + 2;
      int paths = 1 << steps;
      int widest = 0;
      for (int xa = 0; xa < STATES; xa++) begin
        for (int wa = 0; wa < paths; wa++) begin
          int state_a[];
          int branch_a[];
          int least[STATES];
          path(xa, wa, steps, state_a, branch_a);
          foreach (least[s]) least[s] = NO_BOUND;

          // closest path B into the other middle state, for each state before it
          for (int y = 0; y < STATES; y++) begin
            for (int wb = 0; wb < paths; wb++) begin
              int state_b[];
              int branch_b[];
              int distance = start_distance(start, xa, y);
              path(y, wb, steps, state_b, branch_b);
              if (distance == NO_BOUND || state_b[steps] != state_a[steps]
                  || state_b[steps-1] == state_a[steps-1]) begin
                continue;
              end
              for (int k = 0; k < steps; k++) begin
                if (branch_a[k][1] != branch_b[k][1]) distance += lsa_limit;
                if (branch_a[k][0] != branch_b[k][0]) distance += LP_DISTANCE;
              end
              if (distance < least[state_b[history]]) least[state_b[history]] = distance;
            end
          end

          // A state before the other middle state that no path B reaches leaves no bound
          for (int s = 0; s < STATES; s++) begin
            for (int u = 0; u < 2; u++) begin
              int middle = next_state[s][u];
              if (middle != state_a[steps-1] && (next_state[middle][0] == state_a[steps]
                  || next_state[middle][1] == state_a[steps])) begin
                if (least[s] > widest) widest = least[s];
              end
            end
          end
          if (widest == NO_BOUND) return NO_BOUND;
        end
      end
      return widest + (logmap ? history * CORRECTION_MAX : 0);
    endfunction

  endclass

endpackage
