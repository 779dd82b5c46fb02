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

  // Larger of two modulo metrics, by the sign of their difference.
  function automatic logic [METRIC_W-1:0] metric_max(input logic [METRIC_W-1:0] a,
                                                     input logic [METRIC_W-1:0] b);
    logic [METRIC_W-1:0] diff;
    diff = a - b;
    return diff[METRIC_W-1] ? b : a;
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
