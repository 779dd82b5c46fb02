// Bit-true model of one SISO engine over one segment, one trellis step at a time.
package tb_siso_pkg;

  import kfec_ref_pkg::*;

  localparam int STATES = 8;
  localparam int WINDOW = 32;
  localparam int LSA_MAX = 95;
  localparam int NII_CLAMP = 64;
  localparam int NII_ADDRESSES = 256;

  typedef int vector_t[STATES];

  class tb_siso_model;

    // SEGMENT
    int m;
    int code;
    bit nii_valid;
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

    protected int next_state[STATES][2];
    protected int parity[STATES][2];

    function new();
      for (int s = 0; s < STATES; s++) begin
        for (int u = 0; u < 2; u++) begin
          int s1 = (s >> 2) & 1;
          int s2 = (s >> 1) & 1;
          int s3 = s & 1;
          int a = u ^ s2 ^ s3;
          next_state[s][u] = 4 * a + 2 * s1 + s2;
          parity[s][u] = a ^ s1 ^ s3;
        end
      end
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
          int lsa = choice[0] ? -LSA_MAX : LSA_MAX;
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

      for (int t = 0; t < m; t++) lsa[t] = kfec_ref_util::sat(ls[t] + la[t], -LSA_MAX, LSA_MAX);

      // FORWARD
      alpha[0] = alpha_init;
      track_span(alpha[0]);
      for (int t = 0; t < m; t++) begin
        for (int n = 0; n < STATES; n++) alpha[t+1][n] = -(1 << 30);
        for (int s = 0; s < STATES; s++) begin
          for (int u = 0; u < 2; u++) begin
            int n = next_state[s][u];
            int c = alpha[t][s] + kfec_ref_turbo_dec::gamma(u, parity[s][u], lsa[t], lp[t]);
            if (c > alpha[t+1][n]) alpha[t+1][n] = c;
          end
        end
        track_span(alpha[t+1]);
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
            for (int s = 0; s < STATES; s++) begin
              int value = alpha[t][s] - alpha[t][0] + ((parity[s][u] == 0) ? lp[t] : 0)
                  + beta[next_state[s][u]] - beta[0];
              if (s == 0 || value > q[u]) q[u] = value;
            end
          end
          lraw = q[0] - q[1];
          lapp = lsa[t] + lraw;
          decision[t] = (lapp < 0);
          ext[t] = kfec_ref_util::sat((3 * lraw + 2) >>> 2, -128, 127);

          for (int s = 0; s < STATES; s++) begin
            int c[2];
            for (int u = 0; u < 2; u++) begin
              c[u] = beta[next_state[s][u]] +
                  kfec_ref_turbo_dec::gamma(u, parity[s][u], lsa[t], lp[t]);
            end
            next_beta[s] = (c[0] > c[1]) ? c[0] : c[1];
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

endpackage
