// TURBO DECODER
class kfec_ref_turbo_dec;

  localparam int STATES = 8;
  localparam int WINDOW = 32;
  localparam int KNOWN_OTHER = -128;  // KNOWN vector, states other than 0
  localparam int NII_CLAMP = 64;
  localparam int LSA_MAX = 95;
  localparam int LSA_MAX_LOGMAP = 88;
  localparam int SPAN_MAX = 384;
  localparam int PAIR_LIMIT = 512;
  localparam int ET_OFF = 0;
  localparam int ET_CRC = 1;
  localparam int ET_HARD = 2;
  localparam int CRC_SEL_NONE = 0;
  localparam int CRC_SEL_CB = 1;
  localparam int CRC_SEL_TB = 2;
  localparam int LOGMAP_ENTRIES = 8;
  localparam bit [31:0] LOGMAP_TABLE_RESET = 32'h0100_0253;

  // CODE BLOCK
  int unsigned k;
  int unsigned f1;
  int unsigned f2;
  int unsigned filler;
  int crc_sel;
  bit [23:0] crc_poly;  // used for CRC_SEL_TB
  int et_mode;
  int max_iter;
  kfec_ref_logmap_t logmap;  // enable 0 for max-log

  // SOFT INPUT, DECODER ORDER
  int ls[];
  int lp1[];
  int lp2[];
  int tail[12];

  // RESULT
  int half_iters;
  bit et_crc_pass;
  bit decisions[];  // output copy

  // TRACE, INDEX h - 1
  bit keep_trace = 1'b1;
  int trace_extrinsic[][];
  bit trace_decision[][];
  bit trace_crc_pass[];
  int trace_lapp[][];  // Lapp of each position

  // BOUND CHECKS
  int unsigned bound_errors;
  string bound_messages[$];
  int max_span;
  int max_pair;
  int max_lsa;  // largest |Lsa| of the block

  // TRELLIS
  protected int next_state[STATES][2];
  protected int parity[STATES][2];
  protected int pred_state[STATES][2];
  protected int pred_input[STATES][2];

  // NII STORE, INDEX code - 1
  protected bit nii_a_valid[2];
  protected int nii_a[2][STATES];
  protected bit nii_s_valid[2];
  protected int nii_s[2][STATES];
  protected bit nii_w_valid[2][2][];
  protected int nii_w[2][2][][STATES];

  protected int qpp[];
  protected int extrinsic[];
  protected int half_iteration;
  protected int engine;

  // Next state and parity of every transition, by state and input
  static function void trellis(output int next_of[STATES][2], output int parity_of[STATES][2]);
    for (int s = 0; s < STATES; s++) begin
      for (int u = 0; u < 2; u++) begin
        int s1 = (s >> 2) & 1;
        int s2 = (s >> 1) & 1;
        int s3 = s & 1;
        int a = u ^ s2 ^ s3;
        next_of[s][u]   = 4 * a + 2 * s1 + s2;
        parity_of[s][u] = a ^ s1 ^ s3;
      end
    end
  endfunction

  function new();
    int count[STATES];
    trellis(next_state, parity);
    foreach (count[s]) count[s] = 0;
    for (int s = 0; s < STATES; s++) begin
      for (int u = 0; u < 2; u++) begin
        int n = next_state[s][u];
        pred_state[n][count[n]] = s;
        pred_input[n][count[n]] = u;
        count[n]++;
      end
    end
  endfunction

  function void set_block(int unsigned k, int unsigned f1, int unsigned f2, int unsigned filler,
                          int crc_sel, bit [23:0] crc_poly, int et_mode, int max_iter);
    this.k = k;
    this.f1 = f1;
    this.f2 = f2;
    this.filler = filler;
    this.crc_sel = crc_sel;
    this.crc_poly = crc_poly;
    this.et_mode = et_mode;
    this.max_iter = max_iter;
    ls = new[k];
    lp1 = new[k];
    lp2 = new[k];
    foreach (tail[i]) tail[i] = 0;
  endfunction

  // Mode from the descriptor's log-MAP flag and the selected table register
  static function kfec_ref_logmap_t logmap_mode(bit enable, bit [31:0] table_register);
    kfec_ref_logmap_t mode;
    mode.enable = enable;
    for (int i = 0; i < LOGMAP_ENTRIES; i++) mode.entry[i] = table_register[3*i+:3];
    mode.shift = table_register[25:24];
    return mode;
  endfunction

  function void set_logmap(kfec_ref_logmap_t mode);
    logmap = mode;
  endfunction

  // MAX-STAR
  // The index is the exact difference shifted right and capped at the last entry.
  static function int unsigned table_index(int diff, kfec_ref_logmap_t mode);
    int unsigned index = ((diff < 0) ? -diff : diff) >> mode.shift;
    return (index > LOGMAP_ENTRIES - 1) ? LOGMAP_ENTRIES - 1 : index;
  endfunction

  static function int correction(int diff, kfec_ref_logmap_t mode);
    if (!mode.enable) return 0;
    return int'(mode.entry[table_index(diff, mode)]);
  endfunction

  static function int max_star(int x, int y, kfec_ref_logmap_t mode);
    return ((x > y) ? x : y) + correction(x - y, mode);
  endfunction

  // Eight-way max-star of the output, always this tree by state index, because max-star
  // with a quantized table is not associative.
  function int output_tree(const ref int value[STATES]);
    int low = max_star(
        max_star(value[0], value[1], logmap), max_star(value[2], value[3], logmap), logmap
    );
    int high = max_star(
        max_star(value[4], value[5], logmap), max_star(value[6], value[7], logmap), logmap
    );
    return max_star(low, high, logmap);
  endfunction

  // BOUND ASSERTIONS
  protected function void bound_error(string text);
    bound_errors++;
    if (bound_messages.size() < 16) begin
      bound_messages.push_back($sformatf("h=%0d engine=%0d %s", half_iteration, engine, text));
    end
  endfunction

  protected function void check_vector(const ref int x[STATES], input string what, input int t);
    int low = x[0];
    int high = x[0];
    for (int s = 1; s < STATES; s++) begin
      if (x[s] < low) low = x[s];
      if (x[s] > high) high = x[s];
    end
    if (high - low > max_span) max_span = high - low;
    if (high - low > SPAN_MAX) begin
      bound_error($sformatf("%s at t=%0d spans %0d > %0d", what, t, high - low, SPAN_MAX));
    end
  endfunction

  protected function void check_pair(int first, int second, string what, int t);
    int distance = (first > second) ? first - second : second - first;
    if (distance > max_pair) max_pair = distance;
    if (distance >= PAIR_LIMIT) begin
      bound_error($sformatf("%s ACS at t=%0d candidates %0d apart", what, t, distance));
    end
  endfunction

  // VECTORS
  protected function void known_vector(output int v[STATES]);
    foreach (v[s]) v[s] = (s == 0) ? 0 : KNOWN_OTHER;
  endfunction

  protected function void equal_vector(output int v[STATES]);
    foreach (v[s]) v[s] = 0;
  endfunction

  protected function void nii_value(const ref int x[STATES], output int v[STATES]);
    foreach (v[s]) v[s] = kfec_ref_util::sat(x[s] - x[0], -NII_CLAMP, NII_CLAMP);
  endfunction

  static function int gamma(int u, int p, int lsa, int lp);
    return ((u == 0) ? lsa : 0) + ((p == 0) ? lp : 0);
  endfunction

  // Backward through the three tail steps of one code, from KNOWN at K + 3.
  function void tail_vector(int code, output int beta[STATES]);
    int x[3];
    int z[3];
    int next_beta[STATES];
    if (code == 1) begin
      x = '{tail[0], tail[8], tail[5]};
      z = '{tail[4], tail[1], tail[9]};
    end else begin
      x = '{tail[2], tail[10], tail[7]};
      z = '{tail[6], tail[3], tail[11]};
    end
    known_vector(beta);
    for (int i = 2; i >= 0; i--) begin
      for (int s = 0; s < STATES; s++) begin
        int u = ((s >> 1) & 1) ^ (s & 1);
        next_beta[s] = beta[next_state[s][u]] + gamma(u, parity[s][u], x[i], z[i]);
      end
      beta = next_beta;
      check_vector(beta, "tail beta", int'(k) + i);
    end
  endfunction

  // ONE HALF-ITERATION
  protected function void run_half(int h, ref int extrinsic_new[], ref bit decision[],
                                   ref int lapp_out[]);
    int code = (h % 2 == 1) ? 1 : 2;
    int lsa_limit = logmap.enable ? LSA_MAX_LOGMAP : LSA_MAX;
    int m = int'(k) / 2;
    int windows = (m + WINDOW - 1) / WINDOW;
    int lsa[];
    int lp[];
    int pos[];
    int alpha[];
    bit a_valid_next;
    int a_next[STATES];
    bit s_valid_next;
    int s_next[STATES];
    bit w_valid_next[2][];
    int w_next[2][][STATES];

    lsa = new[m];
    lp = new[m];
    pos = new[m];
    alpha = new[(m + 1) * STATES];
    a_valid_next = 1'b0;
    s_valid_next = 1'b0;
    for (int e = 0; e < 2; e++) begin
      w_valid_next[e] = new[windows];
      w_next[e] = new[windows];
    end

    for (int e = 0; e < 2; e++) begin
      int start[STATES];
      engine = e;

      // STEP INPUTS
      for (int t = 0; t < m; t++) begin
        int j = e * m + t;
        int p = (code == 1) ? j : qpp[j];
        int la = (h == 1) ? 0 : extrinsic[p];
        pos[t] = p;
        lsa[t] = kfec_ref_util::sat(ls[p] + la, -lsa_limit, lsa_limit);
        if (lsa[t] > max_lsa) max_lsa = lsa[t];
        if (-lsa[t] > max_lsa) max_lsa = -lsa[t];
        lp[t] = (code == 1) ? lp1[j] : lp2[j];
      end

      // FORWARD RECURSION
      if (e == 0) known_vector(start);
      else if (nii_a_valid[code-1]) start = nii_a[code-1];
      else equal_vector(start);
      for (int s = 0; s < STATES; s++) alpha[s] = start[s];
      check_vector(start, "alpha start", 0);
      for (int t = 0; t < m; t++) begin
        int next_alpha[STATES];
        for (int n = 0; n < STATES; n++) begin
          int c[2];
          for (int i = 0; i < 2; i++) begin
            int s = pred_state[n][i];
            int u = pred_input[n][i];
            c[i] = alpha[t*STATES+s] + gamma(u, parity[s][u], lsa[t], lp[t]);
          end
          check_pair(c[0], c[1], "alpha", t + 1);
          next_alpha[n] = max_star(c[0], c[1], logmap);
          alpha[(t+1)*STATES+n] = next_alpha[n];
        end
        check_vector(next_alpha, "alpha", t + 1);
      end
      if (e == 0) begin
        int last[STATES];
        for (int s = 0; s < STATES; s++) last[s] = alpha[m*STATES+s];
        nii_value(last, a_next);
        a_valid_next = 1'b1;
      end

      // BACKWARD RECURSION PER WINDOW
      for (int w = 0; w < windows; w++) begin
        int t_begin = WINDOW * w;
        int t_end = (WINDOW * (w + 1) < m) ? WINDOW * (w + 1) : m;
        int beta[STATES];
        if (w == windows - 1) begin
          if (e == 1) tail_vector(code, beta);
          else if (nii_s_valid[code-1]) beta = nii_s[code-1];
          else equal_vector(beta);
        end else begin
          if (nii_w_valid[code-1][e][w]) beta = nii_w[code-1][e][w];
          else equal_vector(beta);
        end
        check_vector(beta, "beta start", t_end);

        for (int t = t_end - 1; t >= t_begin; t--) begin
          int q[2];
          int lraw;
          int lapp;
          int next_beta[STATES];

          // OUTPUT
          for (int u = 0; u < 2; u++) begin
            int value[STATES];
            for (int s = 0; s < STATES; s++) begin
              int a = alpha[t*STATES+s] - alpha[t*STATES];
              int b = beta[next_state[s][u]] - beta[0];
              value[s] = a + ((parity[s][u] == 0) ? lp[t] : 0) + b;
            end
            q[u] = output_tree(value);
          end
          lraw = q[0] - q[1];
          lapp = lsa[t] + lraw;
          decision[pos[t]] = (lapp < 0);
          lapp_out[pos[t]] = lapp;
          if (logmap.enable) extrinsic_new[pos[t]] = kfec_ref_util::sat(lraw, -128, 127);
          else extrinsic_new[pos[t]] = kfec_ref_util::sat((3 * lraw + 2) >>> 2, -128, 127);

          // BETA STEP
          for (int s = 0; s < STATES; s++) begin
            int c[2];
            for (int u = 0; u < 2; u++) begin
              c[u] = beta[next_state[s][u]] + gamma(u, parity[s][u], lsa[t], lp[t]);
            end
            check_pair(c[0], c[1], "beta", t);
            next_beta[s] = max_star(c[0], c[1], logmap);
          end
          beta = next_beta;
          check_vector(beta, "beta", t);
        end

        // NII OF THE WINDOW START
        if (w > 0) begin
          nii_value(beta, w_next[e][w-1]);
          w_valid_next[e][w-1] = 1'b1;
        end else if (e == 1) begin
          nii_value(beta, s_next);
          s_valid_next = 1'b1;
        end
      end
    end

    // NII FOR THE NEXT HALF-ITERATION OF THIS CODE
    nii_a_valid[code-1] = a_valid_next;
    nii_a[code-1] = a_next;
    nii_s_valid[code-1] = s_valid_next;
    nii_s[code-1] = s_next;
    for (int e = 0; e < 2; e++) begin
      for (int w = 0; w < windows; w++) begin
        nii_w_valid[code-1][e][w] = w_valid_next[e][w];
        nii_w[code-1][e][w] = w_next[e][w];
      end
    end
  endfunction

  function bit crc_passes(const ref bit decision[]);
    kfec_ref_bits_t bits;
    bit [23:0] poly;
    if (crc_sel == CRC_SEL_NONE) return 1'b0;
    poly = (crc_sel == CRC_SEL_CB) ? KFEC_REF_CRC24B : crc_poly;
    for (int unsigned i = filler; i < k; i++) bits.push_back(decision[i]);
    return kfec_ref_crc::check(bits, 24, poly);
  endfunction

  // WHOLE CODE BLOCK
  function void run();
    int m = int'(k) / 2;
    int windows = (m + WINDOW - 1) / WINDOW;
    int last_half = 2 * max_iter;
    int extrinsic_new[];
    int lapp[];
    bit decision[];
    bit history[][];

    qpp = kfec_ref_qpp::addresses(k, f1, f2);
    extrinsic = new[k];
    foreach (extrinsic[i]) extrinsic[i] = 0;
    for (int c = 0; c < 2; c++) begin
      nii_a_valid[c] = 1'b0;
      nii_s_valid[c] = 1'b0;
      for (int e = 0; e < 2; e++) begin
        nii_w_valid[c][e] = new[windows];
        nii_w[c][e] = new[windows];
        foreach (nii_w_valid[c][e][w]) nii_w_valid[c][e][w] = 1'b0;
      end
    end
    bound_errors = 0;
    bound_messages.delete();
    max_span = 0;
    max_pair = 0;
    max_lsa = 0;
    trace_extrinsic = new[keep_trace ? last_half : 0];
    trace_decision = new[keep_trace ? last_half : 0];
    trace_crc_pass = new[last_half];
    trace_lapp = new[keep_trace ? last_half : 0];
    history = new[last_half + 1];
    half_iters = last_half;
    et_crc_pass = 1'b0;

    for (int h = 1; h <= last_half; h++) begin
      bit stop = 1'b0;
      half_iteration = h;
      extrinsic_new = new[k];
      decision = new[k];
      lapp = new[k];
      run_half(h, extrinsic_new, decision, lapp);
      extrinsic = extrinsic_new;
      history[h] = decision;
      trace_crc_pass[h-1] = crc_passes(decision);
      if (keep_trace) begin
        trace_extrinsic[h-1] = extrinsic_new;
        trace_decision[h-1] = decision;
        trace_lapp[h-1] = lapp;
      end

      // EARLY TERMINATION
      if (et_mode == ET_CRC && trace_crc_pass[h-1]) begin
        et_crc_pass = 1'b1;
        stop = 1'b1;
      end
      if (et_mode == ET_HARD && h % 2 == 0 && h >= 4 && first_difference(
              history[h], history[h-2]
          ) < 0) begin
        stop = 1'b1;
      end
      if (stop || h == last_half) begin
        half_iters = h;
        decisions  = decision;
        break;
      end
    end
  endfunction

  // First position where two decision arrays differ, -1 for none.
  static function int first_difference(bit expected[], bit seen[]);
    if (expected.size() != seen.size()) return 0;
    foreach (expected[i]) if (seen[i] != expected[i]) return i;
    return -1;
  endfunction

endclass
