// Internal types, sizes and trellis helpers of the turbo decoder.
package kfec_turbo_pkg;

  import kfec_pkg::*;

  // The constants serve several modules, so a build of only some of them leaves some unused.
  /* verilator lint_off UNUSEDPARAM */

  // TRELLIS
  localparam int unsigned NUM_STATES = 8;
  localparam int unsigned STATE_W = 3;

  // FIXED POINT
  localparam int unsigned LSA_W = 8;  // sat(Ls + La) in [-95, +95]
  localparam int signed LSA_LIMIT = 95;
  localparam int signed LSA_LIMIT_LOGMAP = 88;
  localparam int unsigned GAMMA_W = 8;  // Lsa + Lp in [-127, +126]
  localparam int unsigned BRANCH_KINDS = 4;  // branch metric index {u, p}
  localparam int unsigned PATH_W = GAMMA_W + 1;  // branch metrics of two steps
  localparam int unsigned NII_ELEM_W = 8;  // stored vector element in [-64, +64]
  localparam int signed NII_LIMIT = 64;
  localparam logic signed [METRIC_W-1:0] NII_HIGH = METRIC_W'(NII_LIMIT);
  localparam logic signed [METRIC_W-1:0] NII_LOW = METRIC_W'(-NII_LIMIT);
  localparam int signed KNOWN_OTHER = -128;  // KNOWN vector, states other than 0
  localparam int unsigned SUM_W = 12;  // a(s) + b(s') + Lp
  localparam int unsigned LRAW_W = 13;  // Q(0) - Q(1) and Lsa + Lraw
  localparam int unsigned SCALE_W = 15;  // 3 Lraw + 2
  localparam int unsigned SPAN_MAX = 384;
  localparam int unsigned DISTANCE_W = SUM_W;  // |x - y| of a max*, as wide as an output sum
  localparam int unsigned LOGMAP_INDEX_W = $clog2(LOGMAP_ENTRIES);
  localparam int unsigned LOGMAP_MAX_SHIFT = 2 ** LOGMAP_SHIFT_W - 1;
  localparam int unsigned LOGMAP_REACH_W = LOGMAP_INDEX_W + LOGMAP_MAX_SHIFT;  // |d| under the cap

  // WINDOWS
  localparam int unsigned WIN_PAIRS = WINDOW / 2;  // step pairs in a full window
  localparam int unsigned WIN_W = 4;  // pair within a window
  localparam int unsigned PAIR_W = M_W - 1;  // pair within a segment
  localparam int unsigned LIFO_ADDR_W = WIN_W + 1;  // two windows
  localparam int unsigned LIFO_DEPTH = 2 * WIN_PAIRS;
  localparam int unsigned NW_W = 7;  // window index within a segment
  localparam int unsigned NII_ADDR_W = NW_W + 1;  // {window, code}

  // HARD-DECISION COPIES
  localparam int unsigned HD_BIT_W = 4;  // bit within a HD_WORD_W word

  // EXTRINSIC WORD
  localparam int unsigned EXT_WORD_W = EXT_W + 2;
  localparam int unsigned EXT_BIT_D1 = EXT_W;  // decision of code 1
  localparam int unsigned EXT_BIT_D2 = EXT_W + 1;  // decision of code 2, the unchanged reference

  typedef logic [NUM_STATES-1:0][METRIC_W-1:0] kfec_metric_vec_t;
  typedef logic [NUM_STATES-1:1][NII_ELEM_W-1:0] kfec_nii_vec_t;  // state 0 is zero

  // RADIX-4
  // An engine takes two trellis steps per cycle, steps 2k and 2k + 1 of its segment. Index p
  // of a pair is the step parity, which is also the parity bank of its position.
  localparam int unsigned PAIR = 2;

  // Write position of a step, carried from the read to the extrinsic write. The parity
  // bank is the step's index in its pair.
  typedef struct packed {
    logic                    ref_bit;  // code-2 decision of the previous even half-iteration
    logic                    half;     // segment half of the position
    logic [LLR_OFFSET_W-1:0] offset;   // (position mod M) >> 1
  } kfec_siso_pos_t;

  // One trellis step as read from the memories.
  typedef struct packed {
    logic [LLR_W-1:0] ls;
    logic [EXT_W-1:0] la;
    logic [LLR_W-1:0] lp;
    kfec_siso_pos_t   pos;
  } kfec_siso_step_t;

  typedef kfec_siso_step_t [PAIR-1:0] kfec_siso_pair_t;

  // Window LIFO entry, one per pair. Alpha is kept relative to its state 0, which the span
  // bound makes exact in METRIC_W bits, so that the entry stays under the flop limit of the
  // RAM wrapper. Alpha of the odd step is formed again behind the LIFO.
  typedef logic [NUM_STATES-1:1][METRIC_W-1:0] kfec_metric_rel_t;  // state 0 is zero

  typedef struct packed {
    kfec_metric_rel_t           alpha;  // alpha[2k]
    logic [PAIR-1:0][LSA_W-1:0] lsa;
    logic [PAIR-1:0][LLR_W-1:0] lp;
    kfec_siso_pos_t [PAIR-1:0]  pos;
  } kfec_siso_entry_t;

  localparam int unsigned LIFO_W = $bits(kfec_siso_entry_t);

  // Branch metrics of one step by {u, p}, and their sums over two steps by the two indices.
  typedef logic [BRANCH_KINDS-1:0][GAMMA_W-1:0] kfec_branch_t;
  typedef logic [BRANCH_KINDS-1:0][BRANCH_KINDS-1:0][PATH_W-1:0] kfec_branch_pair_t;

  // Extrinsic and decision of one step.
  typedef struct packed {
    logic                    half;
    logic [LLR_OFFSET_W-1:0] offset;
    logic [EXT_W-1:0]        ext;
    logic                    decision;
    logic                    changed;   // decision differs from the reference bit
  } kfec_siso_out_t;

  typedef kfec_siso_out_t [PAIR-1:0] kfec_siso_out_pair_t;

  // State s = 4 s1 + 2 s2 + s3, so s[2] = s1, s[1] = s2, s[0] = s3. The helpers take whole
  // states and use only the bits their equation needs.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [STATE_W-1:0] trellis_next(input logic [STATE_W-1:0] s, input logic u);
    logic a;
    a = u ^ s[1] ^ s[0];
    return {a, s[2], s[1]};
  endfunction

  function automatic logic trellis_parity(input logic [STATE_W-1:0] s, input logic u);
    logic a;
    a = u ^ s[1] ^ s[0];
    return a ^ s[2] ^ s[0];
  endfunction

  // Input of the transition from predecessor s into s_next.
  function automatic logic trellis_input_into(input logic [STATE_W-1:0] s_next,
                                              input logic [STATE_W-1:0] s);
    return s_next[2] ^ s[1] ^ s[0];
  endfunction

  // Tail steps drive a = 0.
  function automatic logic tail_input(input logic [STATE_W-1:0] s);
    return s[1] ^ s[0];
  endfunction

  function automatic logic tail_parity(input logic [STATE_W-1:0] s);
    return s[2] ^ s[0];
  endfunction

  function automatic logic [STATE_W-1:0] tail_next(input logic [STATE_W-1:0] s);
    return {1'b0, s[2], s[1]};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // MAX*
  // max*(x, y) = max(x, y) + T[min(|x - y| >> S, 7)]. Each max* keeps two winners: the
  // plain maximum, which max-log mode takes, and a copy for the correction terms, which is
  // zero in max-log mode. Every adder, compare and select that serves only the correction
  // works on the copy and the corrections, so all of it holds still in max-log mode, where
  // the table is zeroed as well.
  typedef logic [LOGMAP_ENTRY_W-1:0] kfec_correction_t;

  // Winners of a max* and its correction, not yet added
  typedef struct packed {
    logic [METRIC_W-1:0] larger;
    logic [METRIC_W-1:0] larger_logmap;  // zero in max-log mode
    kfec_correction_t    correction;
  } kfec_metric_star_t;

  typedef struct packed {
    logic [SUM_W-1:0] larger;
    logic [SUM_W-1:0] larger_logmap;  // zero in max-log mode
    kfec_correction_t correction;
  } kfec_sum_star_t;

  // Compare of a max*: the second input is the larger, and the correction
  typedef struct packed {
    logic             second;
    kfec_correction_t correction;
  } kfec_star_pick_t;

  // Decoding mode as each engine unit holds it, with the table zeroed in max-log mode, so
  // that every max* there adds nothing
  function automatic kfec_logmap_t logmap_held(input kfec_logmap_t mode);
    kfec_logmap_t held;
    held = mode;
    if (!mode.enable) begin
      held.correction.entry = '0;
    end
    return held;
  endfunction

  // Index min(m >> S, 7) of a magnitude m, raised by a carry from below
  function automatic logic [LOGMAP_INDEX_W-1:0] logmap_index(
      input logic [DISTANCE_W-1:0] m, input logic [LOGMAP_SHIFT_W-1:0] shift, input logic carry);
    logic [LOGMAP_REACH_W-1:0] near;
    logic                      capped;
    near   = m[LOGMAP_REACH_W-1:0] >> shift;
    capped = (|m[DISTANCE_W-1:LOGMAP_REACH_W]) || (|near[LOGMAP_REACH_W-1:LOGMAP_INDEX_W]);
    if (capped || (carry && (&near[LOGMAP_INDEX_W-1:0]))) begin
      return '1;
    end
    return near[LOGMAP_INDEX_W-1:0] + LOGMAP_INDEX_W'(carry);
  endfunction

  // Correction of a max* from the difference d = x - y alone, sign-extended or exact in
  // DISTANCE_W bits. The bits of a non-negative d are |d|. Those of a negative d, inverted,
  // are |d| - 1, so its index steps up by one when the S inverted bits below the index are
  // all one. Both lookups run beside the carry chain, and the sign only picks one.
  // In max-log mode the difference and its sign are masked to zero before the lookup, so
  // that the index logic holds still while the zeroed table gives a zero correction. The
  // mask sits on this branch only and leaves the compare and select untouched.
  function automatic kfec_correction_t logmap_correction(
      input logic negative, input logic [DISTANCE_W-1:0] low, input kfec_logmap_t logmap);
    kfec_correction_t                        from_positive;
    kfec_correction_t                        from_negative;
    logic                                    quiet_negative;
    logic             [      DISTANCE_W-1:0] quiet_low;
    logic             [      DISTANCE_W-1:0] inverted;
    logic             [LOGMAP_MAX_SHIFT-1:0] below;
    logic                                    carry;
    quiet_negative = negative && logmap.enable;
    quiet_low = low & {DISTANCE_W{logmap.enable}};
    inverted = ~quiet_low;
    below = LOGMAP_MAX_SHIFT'((LOGMAP_MAX_SHIFT + 1)'(1) << logmap.correction.shift) -
        LOGMAP_MAX_SHIFT'(1);
    carry = (inverted[LOGMAP_MAX_SHIFT-1:0] & below) == below;
    from_positive = logmap.correction.entry[logmap_index(quiet_low, logmap.correction.shift, 1'b0)];
    from_negative = logmap.correction.entry[logmap_index(inverted, logmap.correction.shift, carry)];
    return quiet_negative ? from_negative : from_positive;
  endfunction

  // Difference of two corrections, sign-extended by the caller
  function automatic logic [LOGMAP_ENTRY_W:0] correction_delta(input kfec_correction_t a,
                                                               input kfec_correction_t b);
    return {1'b0, a} - {1'b0, b};
  endfunction

  // max* of two modulo metrics, compared by the sign of their difference
  function automatic kfec_star_pick_t metric_compare(
      input logic [METRIC_W-1:0] a, input logic [METRIC_W-1:0] b, input kfec_logmap_t logmap);
    kfec_star_pick_t                result;
    logic            [METRIC_W-1:0] forward;
    forward = a - b;
    result.second = forward[METRIC_W-1];
    result.correction =
        logmap_correction(forward[METRIC_W-1], DISTANCE_W'($signed(forward)), logmap);
    return result;
  endfunction

  // max* compare of the candidates a + c and b + d, given the offset c - d. The offset is
  // formed ahead of a recursion loop, so the compare waits for one sum instead of two.
  function automatic kfec_star_pick_t metric_compare_offset(
      input logic [METRIC_W-1:0] a, input logic [METRIC_W-1:0] b, input logic [METRIC_W-1:0] offset,
      input kfec_logmap_t logmap);
    kfec_star_pick_t                result;
    logic            [METRIC_W-1:0] forward;
    forward = a - b + offset;
    result.second = forward[METRIC_W-1];
    result.correction =
        logmap_correction(forward[METRIC_W-1], DISTANCE_W'($signed(forward)), logmap);
    return result;
  endfunction

  // The log-MAP copy is masked on both inputs, beside the compare, so that the mask does
  // not follow the select.
  function automatic kfec_metric_star_t metric_pick(
      input logic [METRIC_W-1:0] a, input logic [METRIC_W-1:0] b, input kfec_star_pick_t pick,
      input logic logmap_enable);
    kfec_metric_star_t result;
    result.larger = pick.second ? b : a;
    result.larger_logmap = pick.second ? b & {METRIC_W{logmap_enable}} :
        a & {METRIC_W{logmap_enable}};
    result.correction = pick.correction;
    return result;
  endfunction

  function automatic kfec_metric_star_t metric_star(
      input logic [METRIC_W-1:0] a, input logic [METRIC_W-1:0] b, input kfec_logmap_t logmap);
    return metric_pick(a, b, metric_compare(a, b, logmap), logmap.enable);
  endfunction

  function automatic logic [METRIC_W-1:0] metric_star_corrected(
      input logic [METRIC_W-1:0] larger_logmap, input kfec_correction_t correction);
    return larger_logmap + METRIC_W'(correction);
  endfunction

  // The mode select is static for a block, and the adder before it holds still in max-log
  // mode.
  function automatic logic [METRIC_W-1:0] metric_star_value(input kfec_metric_star_t x,
                                                            input logic logmap_enable);
    return logmap_enable ? metric_star_corrected(x.larger_logmap, x.correction) : x.larger;
  endfunction

  // max* of two max* results. Max-log mode compares the plain winners. Log-MAP mode takes
  // the difference of both corrections into its compare sum, so the corrected inputs are
  // formed beside it and only the selected one waits for them.
  function automatic kfec_metric_star_t metric_star_folded(
      input kfec_metric_star_t a, input kfec_metric_star_t b, input kfec_logmap_t logmap);
    kfec_metric_star_t                result;
    logic              [METRIC_W-1:0] forward;
    logic              [METRIC_W-1:0] forward_logmap;
    forward = a.larger - b.larger;
    forward_logmap = a.larger_logmap - b.larger_logmap +
        METRIC_W'($signed(correction_delta(a.correction, b.correction)));
    result.larger = forward[METRIC_W-1] ? b.larger : a.larger;
    result.larger_logmap = forward_logmap[METRIC_W-1] ? metric_star_corrected(
        b.larger_logmap, b.correction) : metric_star_corrected(a.larger_logmap, a.correction);
    result.correction =
        logmap_correction(forward_logmap[METRIC_W-1], DISTANCE_W'($signed(forward_logmap)), logmap);
    return result;
  endfunction

  // max* of two exact output sums. The difference takes one more bit, so it is exact for
  // any two sums.
  function automatic kfec_sum_star_t sum_star(input logic [SUM_W-1:0] a, input logic [SUM_W-1:0] b,
                                              input kfec_logmap_t logmap);
    kfec_sum_star_t           result;
    logic           [SUM_W:0] forward;
    forward = {a[SUM_W-1], a} - {b[SUM_W-1], b};
    result.larger = forward[SUM_W] ? b : a;
    result.larger_logmap = result.larger & {SUM_W{logmap.enable}};
    result.correction = logmap_correction(forward[SUM_W], forward[DISTANCE_W-1:0], logmap);
    return result;
  endfunction

  function automatic logic [SUM_W-1:0] sum_star_corrected(input logic [SUM_W-1:0] larger_logmap,
                                                          input kfec_correction_t correction);
    return larger_logmap + SUM_W'(correction);
  endfunction

  function automatic logic [SUM_W-1:0] sum_star_value(input kfec_sum_star_t x,
                                                      input logic logmap_enable);
    return logmap_enable ? sum_star_corrected(x.larger_logmap, x.correction) : x.larger;
  endfunction

  function automatic kfec_sum_star_t sum_star_folded(
      input kfec_sum_star_t a, input kfec_sum_star_t b, input kfec_logmap_t logmap);
    kfec_sum_star_t           result;
    logic           [SUM_W:0] forward;
    logic           [SUM_W:0] forward_logmap;
    forward = {a.larger[SUM_W-1], a.larger} - {b.larger[SUM_W-1], b.larger};
    forward_logmap = {a.larger_logmap[SUM_W-1], a.larger_logmap} -
        {b.larger_logmap[SUM_W-1], b.larger_logmap} +
        (SUM_W + 1)'($signed(correction_delta(a.correction, b.correction)));
    result.larger = forward[SUM_W] ? b.larger : a.larger;
    result.larger_logmap = forward_logmap[SUM_W] ? sum_star_corrected(
        b.larger_logmap, b.correction) : sum_star_corrected(a.larger_logmap, a.correction);
    result.correction =
        logmap_correction(forward_logmap[SUM_W], forward_logmap[DISTANCE_W-1:0], logmap);
    return result;
  endfunction

  // Branch metrics of one step: gamma(u, p) = (u == 0 ? Lsa : 0) + (p == 0 ? Lp : 0).
  function automatic kfec_branch_t branch_metrics(input logic [LSA_W-1:0] lsa,
                                                  input logic [LLR_W-1:0] lp);
    kfec_branch_t               g;
    logic         [GAMMA_W-1:0] lp_ext;
    lp_ext   = {{(GAMMA_W - LLR_W) {lp[LLR_W-1]}}, lp};
    g[2'b00] = lsa + lp_ext;
    g[2'b01] = lsa;
    g[2'b10] = lp_ext;
    g[2'b11] = '0;
    return g;
  endfunction

  // Branch metrics of every path over two steps, first step index first.
  function automatic kfec_branch_pair_t branch_pair(input kfec_branch_t first,
                                                    input kfec_branch_t second);
    kfec_branch_pair_t sums;
    for (int unsigned a = 0; a < BRANCH_KINDS; a++) begin
      for (int unsigned b = 0; b < BRANCH_KINDS; b++) begin
        sums[a][b] = PATH_W'($signed(first[a])) + PATH_W'($signed(second[b]));
      end
    end
    return sums;
  endfunction

  // Index of the branch metric of a transition.
  function automatic logic [1:0] branch_kind(input logic [STATE_W-1:0] s, input logic u);
    return {u, trellis_parity(s, u)};
  endfunction

  function automatic logic [METRIC_W-1:0] gamma_ext(input logic [GAMMA_W-1:0] g);
    return {{(METRIC_W - GAMMA_W) {g[GAMMA_W-1]}}, g};
  endfunction

  function automatic logic [METRIC_W-1:0] path_ext(input logic [PATH_W-1:0] g);
    return {{(METRIC_W - PATH_W) {g[PATH_W-1]}}, g};
  endfunction

  // Compare offsets of the first level of a radix-4 tree. The two paths through one
  // intermediate state take, in the step where they differ, branch metrics of opposite
  // index x and ~x, so their compare needs gamma(x) - gamma(~x) alone.
  typedef logic [BRANCH_KINDS-1:0][METRIC_W-1:0] kfec_branch_offset_t;

  function automatic kfec_branch_offset_t branch_offsets(input kfec_branch_t g);
    kfec_branch_offset_t offsets;
    for (int unsigned x = 0; x < BRANCH_KINDS; x++) begin
      offsets[x] = gamma_ext(g[x]) - gamma_ext(g[BRANCH_KINDS-1-x]);
    end
    return offsets;
  endfunction

  // Stored NII vector: metrics relative to state 0, saturated.
  function automatic kfec_nii_vec_t nii_compress(input kfec_metric_vec_t x);
    kfec_nii_vec_t                v;
    logic          [METRIC_W-1:0] diff;
    for (int unsigned s = 1; s < NUM_STATES; s++) begin
      diff = x[s] - x[0];
      if ($signed(diff) > NII_HIGH) begin
        v[s] = NII_ELEM_W'(NII_LIMIT);
      end else if ($signed(diff) < NII_LOW) begin
        v[s] = NII_ELEM_W'(-NII_LIMIT);
      end else begin
        v[s] = diff[NII_ELEM_W-1:0];
      end
    end
    return v;
  endfunction

  function automatic kfec_metric_vec_t nii_expand(input kfec_nii_vec_t v);
    kfec_metric_vec_t x;
    x[0] = '0;
    for (int unsigned s = 1; s < NUM_STATES; s++) begin
      x[s] = {{(METRIC_W - NII_ELEM_W) {v[s][NII_ELEM_W-1]}}, v[s]};
    end
    return x;
  endfunction

  function automatic kfec_metric_vec_t known_vec();
    kfec_metric_vec_t x;
    x[0] = '0;
    for (int unsigned s = 1; s < NUM_STATES; s++) begin
      x[s] = METRIC_W'(KNOWN_OTHER);
    end
    return x;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
