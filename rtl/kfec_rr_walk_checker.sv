// Read-modify-write, bank and address checks of the circular-buffer walk, bound into kfec_rr_walk.
// verilator lint_off UNUSEDSIGNAL
module kfec_rr_walk_checker
  import kfec_pkg::*;
  import kfec_rx_pkg::*;
#(
    parameter int unsigned STAGE_INDEX_W = 14,
    localparam int unsigned WORD_W = 2 + 2 + LLR_OFFSET_W  // select, bank, offset
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic           [    1:0]                    a_valid_q,
    input logic           [    1:0][       WORD_W-1:0] a_word,
    input logic           [    1:0]                    a_stage_bank,
    input logic           [    1:0][STAGE_INDEX_W-1:0] a_stage_index,
    input logic           [    1:0]                    a_lane,
    input logic           [    1:0]                    d_valid_q,
    input logic           [    1:0][       WORD_W-1:0] d_word,
    input logic           [    1:0]                    x_valid_q,
    input logic           [    1:0][       WORD_W-1:0] x_word,
    input logic           [    1:0]                    g1_valid_q,
    input logic           [K_W-1:0]                    half_k_q,
    input logic                                        ldpc,
    input kfec_rx_ldpc_t                               code,
    input kfec_ldpc_pos_t                              lpos_q,
    input kfec_ldpc_pos_t                              lpos_next,
    input logic           [F_W-1:0]                    filler,
    input logic           [    1:0]                    g2_valid_q,
    input logic           [    1:0]                    x_lane,
    input logic           [    1:0][        LLR_W-1:0] x_old,
    input logic           [    1:0][        LLR_W-1:0] x_new,
    input logic           [    1:0][        LLR_W-1:0] x_sum,
    input logic                                        run_start,
    input logic                                        gen_q,
    input logic           [E_W-1:0]                    e_count_q,
    input logic           [E_W-1:0]                    e_last_q,
    input logic                                        take_both,
    input logic                                        take_one,
    input logic                                        advance,
    input logic                                        stage_collide,
    input logic                                        walk_start_i,
    input logic                                        walk_busy_o
);

  // CHECK ENABLE
  bit   checks_on;
  logic check_q;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  (check_q)
  );

  // FIELDS
  function automatic kfec_llr_sel_e sel_of(logic [WORD_W-1:0] word);
    return kfec_llr_sel_e'(word[WORD_W-1-:2]);
  endfunction

  function automatic logic [1:0] bank_of(logic [WORD_W-1:0] word);
    return word[LLR_OFFSET_W+:2];
  endfunction

  function automatic logic [LLR_OFFSET_W-1:0] offset_of(logic [WORD_W-1:0] word);
    return word[LLR_OFFSET_W-1:0];
  endfunction

  logic [    1:0] a_pending;  // a read meets an older access to its word
  logic [    1:0] a_in_block;
  logic           a_banks_apart;
  logic           x_banks_apart;
  logic           a_stage_apart;
  logic           stage_in_range;
  logic [K_W-1:0] bank_depth;

  // An LDPC block fills nb W offsets of each bank.
  assign bank_depth = ldpc ? K_W'(code.nb) * K_W'(ldpc_width(code.z)) : (half_k_q + K_W'(1)) >> 1;

  always_comb begin
    for (int unsigned l = 0; l < 2; l++) begin
      a_pending[l] = 1'b0;
      for (int unsigned m = 0; m < 2; m++) begin
        if (d_valid_q[m] && (d_word[m] == a_word[l])) a_pending[l] = 1'b1;
        if (x_valid_q[m] && (x_word[m] == a_word[l])) a_pending[l] = 1'b1;
      end
      if (sel_of(a_word[l]) == LLR_SEL_TAIL) begin
        a_in_block[l] = offset_of(a_word[l]) < LLR_OFFSET_W'(TAIL_LLRS);
      end else begin
        a_in_block[l] = K_W'(offset_of(a_word[l])) < bank_depth;
      end
    end
    a_banks_apart = (a_word[0] != a_word[1]) &&
        ((sel_of(a_word[0]) == LLR_SEL_TAIL) || (sel_of(a_word[0]) != sel_of(a_word[1])) ||
         (bank_of(a_word[0]) != bank_of(a_word[1])));
    x_banks_apart = (x_word[0] != x_word[1]) &&
        ((sel_of(x_word[0]) == LLR_SEL_TAIL) || (sel_of(x_word[0]) != sel_of(x_word[1])) ||
         (bank_of(x_word[0]) != bank_of(x_word[1])));
    a_stage_apart = a_stage_bank[0] != a_stage_bank[1];
    stage_in_range = (a_stage_index[0] <= STAGE_INDEX_W'(e_last_q >> 1))
        && (!a_valid_q[1] || (a_stage_index[1] <= STAGE_INDEX_W'(e_last_q >> 1)));
  end

  // READ-MODIFY-WRITE ORDER
  // A word is read only after every older access to it has been written, so
  // no read returns a stale value and no RAM sees a read and a write of one
  // address in a cycle.
  a_no_stale_read :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    !(|(a_valid_q & a_pending)))
  else $error("walk reads an LLR word with a write pending");

  a_offset_range :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    !(|(a_valid_q & ~a_in_block)))
  else $error("walk offset out of the block");

  // PAIRS
  a_lane_order :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    !(g1_valid_q[1] && !g1_valid_q[0]) && !(a_valid_q[1] && !a_valid_q[0]))
  else $error("second pick without a first");

  a_pair_banks :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    a_valid_q[1] |-> a_banks_apart && a_stage_apart)
  else $error("the two picks of a cycle share a bank");

  // Each bank has one read and one write port, so a cycle's two writes also claim two banks.
  a_pair_write_banks :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    x_valid_q[1] |-> x_valid_q[0] && x_banks_apart)
  else $error("the two writes of a cycle share a bank");

  a_pair_no_collision :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    advance && take_both |-> !stage_collide)
  else $error("two picks taken across a staging-bank collision");

  a_stage_range :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    a_valid_q[0] |-> stage_in_range)
  else $error("staging read beyond the LLRs of its bank");

  // LDPC WALK
  // A position comes back no sooner than 16 cycles after its visit, since at least 33
  // positions lie on the circle, so the read of a revisit never meets the earlier write
  // and a_no_stale_read holds without a stall. The walker stays inside the codeword, and
  // its words lie in the systematic banks or the parity-1 field.
  a_ldpc_position :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    ldpc && gen_q && !run_start |-> (lpos_q.row < code.z) && (lpos_q.column < code.nb)
      && (lpos_q.base == LLR_OFFSET_W'(lpos_q.column) * LLR_OFFSET_W'(ldpc_width(
      code.z
  ))))
  else $error("LDPC walk at column %0d row %0d", lpos_q.column, lpos_q.row);

  a_ldpc_words :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    ldpc && a_valid_q[0] |-> (sel_of(
      a_word[0]
  ) != LLR_SEL_TAIL) && (!a_valid_q[1] || (sel_of(
      a_word[1]
  ) != LLR_SEL_TAIL)) && (a_lane == '0))
  else $error("LDPC walk reaches a tail or parity-2 word");

  // LDPC POSITIONS
  // The reference walk counts codeword positions p = c Z + r from max(k0, F), wraps from
  // N - 1 to F, and gives each taken position its word: bank r mod 8 at offset c W + r / 8,
  // banks 4 to 7 in the parity-1 field.
  int unsigned ldpc_ref_q;
  logic [WORD_W-1:0] ldpc_exp_pick[2];
  logic [WORD_W-1:0] ldpc_exp_g1_q[2];
  logic [WORD_W-1:0] ldpc_exp_g2_q[2];
  logic [WORD_W-1:0] ldpc_exp_a_q[2];
  int unsigned ldpc_ref_one;
  int unsigned ldpc_ref_two;
  int unsigned ldpc_lane_index[2];

  function automatic int unsigned ldpc_circle(int unsigned p);
    return (p + 1 == int'(code.n)) ? int'(filler) : p + 1;
  endfunction

  function automatic logic [WORD_W-1:0] ldpc_word(int unsigned p);
    int unsigned column;
    int unsigned row;
    int unsigned bank;
    int unsigned offset;
    if (code.z == '0) return '0;
    column = p / int'(code.z);
    row    = p % int'(code.z);
    bank   = row % 8;
    offset = column * int'(ldpc_width(code.z)) + row / 8;
    return {(bank >= 4) ? LLR_SEL_PAR : LLR_SEL_SYS, 2'(bank % 4), LLR_OFFSET_W'(offset)};
  endfunction

  assign ldpc_ref_one = ldpc_circle(ldpc_ref_q);
  assign ldpc_ref_two = ldpc_circle(ldpc_ref_one);
  assign ldpc_lane_index[0] = int'(lpos_q.column) * int'(code.z) + int'(lpos_q.row);
  assign ldpc_lane_index[1] = int'(lpos_next.column) * int'(code.z) + int'(lpos_next.row);
  assign ldpc_exp_pick[0] = ldpc_word(ldpc_ref_q);
  assign ldpc_exp_pick[1] = ldpc_word(ldpc_ref_one);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ldpc_ref_q <= 0;
    end else if (run_start) begin
      ldpc_ref_q <= (int'(code.k0) < int'(filler)) ? int'(filler) : int'(code.k0);
    end else if (advance && take_both) begin
      ldpc_ref_q <= ldpc_ref_two;
    end else if (advance && take_one) begin
      ldpc_ref_q <= ldpc_ref_one;
    end
  end

  // The expected words follow the picks with the pipeline's own enables.
  always @(posedge clk_i) begin
    if (advance && (take_both || take_one)) ldpc_exp_g1_q <= ldpc_exp_pick;
    if (advance && g1_valid_q[0]) ldpc_exp_g2_q <= ldpc_exp_g1_q;
    if (advance && g2_valid_q[0]) ldpc_exp_a_q <= ldpc_exp_g2_q;
  end

  a_ldpc_reference :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    ldpc && gen_q && !run_start |-> (ldpc_lane_index[0] == ldpc_ref_q)
      && (ldpc_lane_index[1] == ldpc_ref_one))
  else $error("LDPC walk at position %0d, expected %0d", ldpc_lane_index[0], ldpc_ref_q);

  // Filler positions of block 0 are NULL: the walk never selects them.
  a_ldpc_no_filler :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    ldpc && gen_q && !run_start && (take_both || take_one) |->
      (ldpc_lane_index[0] >= int'(filler)) && (!take_both || (ldpc_lane_index[1] >= int'(filler))))
  else $error("LDPC walk selects filler position %0d of F = %0d", ldpc_lane_index[0], filler);

  for (genvar l = 0; l < 2; l++) begin : g_ldpc_lane
    a_ldpc_word :
    assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
      ldpc && a_valid_q[l] |-> (a_word[l] == ldpc_exp_a_q[l]))
    else $error("LDPC lane %0d reads word %h, expected %h", l, a_word[l], ldpc_exp_a_q[l]);
  end

  // REVISITS AND SATURATION
  // A model holds each word the walk has written in this block. A read-modify-write of a
  // word written before must start from that value, and every sum saturates to [-32, +31].
  // Each entry carries the number of the walk that wrote it, so a new walk starts empty.
  localparam int unsigned KEY_W = WORD_W + 1;  // word and parity field

  logic        [LLR_W-1:0] written_value_q[2**KEY_W];
  int unsigned             written_walk_q [2**KEY_W];
  int unsigned             walk_number_q;
  logic        [      1:0] x_current;
  logic        [      1:0] x_saturated;

  always_comb begin
    for (int unsigned l = 0; l < 2; l++) begin
      int sum;
      x_current[l] = (written_walk_q[{x_word[l], x_lane[l]}] != walk_number_q)
          || (written_value_q[{x_word[l], x_lane[l]}] == x_old[l]);
      sum = int'($signed(x_old[l])) + int'($signed(x_new[l]));
      if (sum > 31) sum = 31;
      if (sum < -32) sum = -32;
      x_saturated[l] = (x_sum[l] == LLR_W'(sum));
    end
  end

  // A reset also starts a new number, since entries written before it no longer hold.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_number_q <= walk_number_q + 1;
    end else if (run_start) begin
      walk_number_q <= walk_number_q + 1;
    end
  end

  always @(posedge clk_i) begin
    for (int unsigned l = 0; l < 2; l++) begin
      if (x_valid_q[l] && !run_start) begin
        written_value_q[{x_word[l], x_lane[l]}] <= x_sum[l];
        written_walk_q[{x_word[l], x_lane[l]}]  <= walk_number_q;
      end
    end
  end

  a_revisit_current :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    !(|(x_valid_q & ~x_current)))
  else $error("walk adds to a stale value of a word it wrote before");

  a_sum_saturated :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    !(|(x_valid_q & ~x_saturated)))
  else $error("walk sum out of saturation");

  // OUTPUT COUNT
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    gen_q |-> e_count_q <= e_last_q)
  else $error("walk emitted more than E positions");

  a_one_take :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    !(take_both && take_one))
  else $error("walk takes one and two positions at once");

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    walk_start_i |-> !walk_busy_o)
  else $error("walk started while busy");

endmodule

bind kfec_rr_walk kfec_rr_walk_checker #(
    .STAGE_INDEX_W(STAGE_INDEX_W)
) u_rr_walk_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .a_valid_q    (a_valid_q),
    .a_word       ({a_q[1].word, a_q[0].word}),
    .a_stage_bank ({a_q[1].stage_bank, a_q[0].stage_bank}),
    .a_stage_index({a_q[1].stage_index, a_q[0].stage_index}),
    .a_lane       ({a_q[1].lane, a_q[0].lane}),
    .d_valid_q    (d_valid_q),
    .d_word       ({d_q[1].word, d_q[0].word}),
    .x_valid_q    (x_valid_q),
    .x_word       ({x_q[1].word, x_q[0].word}),
    .g1_valid_q   (g1_valid_q),
    .half_k_q     (half_k_q),
    .ldpc         (block_i.ldpc),
    .code         (block_i.code),
    .lpos_q       (ldpc_pos[0]),
    .lpos_next    (ldpc_pos[1]),
    .filler       (block_i.filler),
    .g2_valid_q   (g2_valid_q),
    .x_lane       ({x_q[1].lane, x_q[0].lane}),
    .x_old        (x_old),
    .x_new        (x_new),
    .x_sum        (x_sum),
    .run_start    (run_start),
    .gen_q        (gen_q),
    .e_count_q    (e_count_q),
    .e_last_q     (e_last_q),
    .take_both    (take_both),
    .take_one     (take_one),
    .advance      (advance),
    .stage_collide(stage_collide),
    .walk_start_i (walk_start_i),
    .walk_busy_o  (walk_busy_o)
);
