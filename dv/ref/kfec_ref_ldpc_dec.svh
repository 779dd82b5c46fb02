// LDPC DECODER, LAYERED NORMALIZED MIN-SUM
class kfec_ref_ldpc_dec;

  localparam int APP_MAX = 127;
  localparam int MAG_MAX = 31;
  localparam int ET_OFF = 0;
  localparam int ET_CRC = 1;
  localparam int ET_SYNDROME = 2;
  localparam int CRC_SEL_NONE = 0;
  localparam int CRC_SEL_CB = 1;
  localparam int CRC_SEL_TB = 2;

  // CODE BLOCK
  kfec_ref_ldpc_code code;
  int unsigned filler;
  int crc_sel;
  bit [23:0] crc_poly;  // used for CRC_SEL_TB
  int et_mode;
  int max_iter;

  // CHANNEL VALUES, CODEWORD ORDER
  int lambda[];

  // RESULT
  int iterations;
  bit et_crc_pass;
  bit decisions[];  // output copy, K bits

  // TRACE, INDEX t - 1
  bit keep_trace = 1'b1;
  bit trace_decision[][];
  int trace_app[][];
  bit trace_crc_pass[];
  bit trace_checks_held[];  // every layer's checks held on the values it read
  bit trace_signs_kept[];  // no APP write changed a sign
  int app[];  // APP at the end of the last iteration run

  // SATURATION COUNTS, FOR COVERAGE
  int unsigned q_saturated;  // Q values clamped to +-127
  int unsigned app_saturated;  // APP writes clamped to +-127
  int unsigned magnitude_capped;  // scaled magnitudes capped at 31

  function void set_block(kfec_ref_ldpc_code code, int unsigned filler, int crc_sel,
                          bit [23:0] crc_poly, int et_mode, int max_iter);
    this.code = code;
    this.filler = filler;
    this.crc_sel = crc_sel;
    this.crc_poly = crc_poly;
    this.et_mode = et_mode;
    this.max_iter = max_iter;
    lambda = new[code.n()];
    foreach (lambda[p]) lambda[p] = 0;
  endfunction

  static function int sat(int x);
    return kfec_ref_util::sat(x, -APP_MAX, APP_MAX);
  endfunction

  // 0.75 rounded half up, then saturated to five bits
  static function int scaled(int magnitude);
    int value = (3 * magnitude + 2) >> 2;
    return (value > MAG_MAX) ? MAG_MAX : value;
  endfunction

  function bit crc_passes(const ref bit decision[]);
    kfec_ref_bits_t bits;
    bit [23:0] poly;
    if (crc_sel == CRC_SEL_NONE) return 1'b0;
    poly = (crc_sel == CRC_SEL_CB) ? KFEC_REF_CRC24B : crc_poly;
    for (int unsigned i = filler; i < decision.size(); i++) bits.push_back(decision[i]);
    return kfec_ref_crc::check(bits, 24, poly);
  endfunction

  // ONE LAYER
  // Reads of one layer never meet its own writes, since a layer holds a block column once.
  protected function void run_layer(int first, int weight, ref int message[], ref bit checks_held,
                                    ref bit signs_kept);
    int unsigned z = code.z;
    int position[];
    int v[];
    int q[];
    position = new[weight];
    v = new[weight];
    q = new[weight];
    for (int unsigned r = 0; r < z; r++) begin
      int min1 = APP_MAX + 1;
      int min2 = APP_MAX + 1;
      int index = 0;
      bit sign_product = 1'b0;
      bit check_sum = 1'b0;

      // Q VALUES AND MINIMA
      for (int k = 0; k < weight; k++) begin
        int e = first + k;
        int magnitude;
        position[k] = code.column[e] * z + (r + code.shift[e]) % z;
        v[k] = app[position[k]];
        q[k] = sat(v[k] - message[e*z+r]);
        if (q[k] != v[k] - message[e*z+r]) q_saturated++;
        magnitude = (q[k] < 0) ? -q[k] : q[k];
        sign_product ^= (q[k] < 0);
        check_sum ^= (v[k] < 0);
        if (magnitude < min1) begin
          min2  = min1;
          min1  = magnitude;
          index = k;
        end else if (magnitude < min2) begin
          min2 = magnitude;
        end
      end
      if (check_sum) checks_held = 1'b0;

      // NEW MESSAGES AND APP
      for (int k = 0; k < weight; k++) begin
        int e = first + k;
        int magnitude = scaled((k == index) ? min2 : min1);
        bit negative = sign_product ^ (q[k] < 0);
        int updated;
        if (((3 * ((k == index) ? min2 : min1) + 2) >> 2) > MAG_MAX) magnitude_capped++;
        message[e*z+r] = negative ? -magnitude : magnitude;
        updated = sat(q[k] + message[e*z+r]);
        if (updated != q[k] + message[e*z+r]) app_saturated++;
        if ((updated < 0) != (v[k] < 0)) signs_kept = 1'b0;
        app[position[k]] = updated;
      end
    end
  endfunction

  // WHOLE CODE BLOCK
  function void run();
    kfec_ref_ints_t first;
    kfec_ref_ints_t weight;
    int message[];
    int unsigned k = code.k();

    code.rows(first, weight);
    app = new[code.n()];
    foreach (app[p]) app[p] = lambda[p];
    message = new[code.count() * code.z];
    foreach (message[i]) message[i] = 0;
    trace_decision = new[keep_trace ? max_iter : 0];
    trace_app = new[keep_trace ? max_iter : 0];
    trace_crc_pass = new[max_iter];
    trace_checks_held = new[max_iter];
    trace_signs_kept = new[max_iter];
    iterations = max_iter;
    et_crc_pass = 1'b0;
    q_saturated = 0;
    app_saturated = 0;
    magnitude_capped = 0;

    for (int t = 1; t <= max_iter; t++) begin
      bit checks_held = 1'b1;
      bit signs_kept = 1'b1;
      bit decision[];
      bit stop = 1'b0;
      foreach (first[i]) run_layer(first[i], weight[i], message, checks_held, signs_kept);

      decision = new[k];
      foreach (decision[p]) decision[p] = (app[p] < 0);
      trace_crc_pass[t-1] = crc_passes(decision);
      trace_checks_held[t-1] = checks_held;
      trace_signs_kept[t-1] = signs_kept;
      if (keep_trace) begin
        trace_decision[t-1] = decision;
        trace_app[t-1] = app;
      end

      // EARLY TERMINATION
      if (et_mode == ET_CRC && trace_crc_pass[t-1]) begin
        et_crc_pass = 1'b1;
        stop = 1'b1;
      end
      if (et_mode == ET_SYNDROME && checks_held && signs_kept) stop = 1'b1;
      if (stop || t == max_iter) begin
        iterations = t;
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
