// Formal harness of the decoder's pair-per-cycle QPP generator and its four banks.
module kfec_qpp_pair_formal
  import kfec_pkg::*;
#(
    parameter int unsigned K  = 40,
    parameter int unsigned F1 = 3,
    parameter int unsigned F2 = 10
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic advance_i
);

  localparam int unsigned M = K / 2;
  localparam int unsigned PAIRS = K / 2;  // pairs of a block
  localparam int unsigned LANES = 2;
  localparam int unsigned STEP_W = $clog2(K) + 1;
  localparam int unsigned WIDE_W = K_W + 2;

  // RESET
  // Reset is held in the first cycle and released for good after it.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
  end

  // UNIT
  logic                      valid;
  logic [LANES-1:0][K_W-1:0] index;

  kfec_qpp_agen #(
      .LANES(LANES)
  ) u_agen (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (start_i),
      .k_i      (K_W'(K)),
      .f1_i     (K_W'(F1)),
      .f2_i     (K_W'(F2)),
      .advance_i(advance_i),
      .valid_o  (valid),
      .index_o  (index)
  );

  // SHADOW OF THE BLOCK
  // Pair s is the number of advances taken since the generator became valid, counted
  // modulo K / 2; lane l of pair s is position x = 2 s + l. Two free positions x1 < x2 and
  // a free pair s3 in the first segment half stand for every choice, so a proof for them
  // holds for all.
  logic                       step_en;
  logic [STEP_W-1:0]          pair_q;
  logic                       block_done_q;  // K / 2 advances taken
  logic [STEP_W-1:0]          first_x_q;
  logic [STEP_W-1:0]          second_x_q;
  logic [STEP_W-1:0]          half_pair_q;
  logic [   K_W-1:0]          first_index_q;  // pi(x1)
  logic [ LANES-1:0][K_W-1:0] half_index_q;  // pi(2 s3), pi(2 s3 + 1)
  logic                       in_block;

  assign step_en  = valid && advance_i && !start_i;
  assign in_block = valid && !block_done_q;

  always_ff @(posedge clk_i) begin
    first_x_q   <= first_x_q;
    second_x_q  <= second_x_q;
    half_pair_q <= half_pair_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q       <= '0;
      block_done_q <= 1'b0;
    end else if (start_i) begin
      pair_q       <= '0;
      block_done_q <= 1'b0;
    end else if (step_en) begin
      pair_q <= (pair_q == STEP_W'(PAIRS - 1)) ? '0 : pair_q + 1'b1;
      if (pair_q == STEP_W'(PAIRS - 1)) block_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid && pair_q == first_x_q >> 1) first_index_q <= index[first_x_q[0]];
    if (valid && pair_q == half_pair_q) half_index_q <= index;
  end

  always_comb begin
    assume (first_x_q < second_x_q && second_x_q < STEP_W'(K));
    assume (half_pair_q < STEP_W'(M / 2));
  end

  // CLOSED FORM
  // After s advances lane l holds pi(x) = (f1 x + f2 x^2) mod K for x = 2 s + l and
  // g(x) = pi(x + 2) - pi(x) = (2 f1 + 4 f2 (x + 1)) mod K, with the step 8 f2 mod K.
  // These helper assertions, one per setup cycle and one for the run, make the
  // properties inductive, so k-induction proves them for every s.
  localparam int unsigned STATE_SETUP = 1;
  localparam int unsigned STATE_RUN = 2;

  function automatic logic [K_W-1:0] pi_at(input int unsigned x);
    return K_W'((F1 * x + F2 * x * x) % K);
  endfunction

  function automatic logic [K_W-1:0] g_at(input int unsigned x);
    return K_W'((2 * F1 + 4 * F2 * (x + 1)) % K);
  endfunction

  function automatic logic [WIDE_W-1:0] low(input int unsigned value);
    return WIDE_W'(value) - WIDE_W'(K);
  endfunction

  logic setup;
  logic run;
  logic [1:0] phase;

  assign setup = int'(u_agen.agen_state_q) == STATE_SETUP;
  assign run   = int'(u_agen.agen_state_q) == STATE_RUN;
  assign phase = u_agen.agen_phase_q;

  always_comb begin
    if (rst_ni) begin
      a_loaded :
      assert (!((setup || run) && (u_agen.agen_k_q != WIDE_W'(K)
          || u_agen.agen_sum_q != WIDE_W'(F1 + F2) || u_agen.agen_double_q != WIDE_W'(2 * F2))));
      a_setup_start : assert (!(setup && (pair_q != '0 || block_done_q)));
      a_setup_f1 :
      assert (!(setup && phase != 2'd0 && u_agen.g_pair.twice_f1_q != WIDE_W'((2 * F1) % K)));
      a_setup_pi :
      assert (!((setup && phase != 2'd0) && (u_agen.agen_pi_q[0] != '0
          || u_agen.agen_pi_q[1] != WIDE_W'((F1 + F2) % K))));
      a_setup_step_1 :
      assert (!(setup && phase == 2'd1
          && (u_agen.agen_step_q != WIDE_W'((2 * F2) % K)
          || u_agen.agen_step_low_q != low(
          (2 * F2) % K
      ))));
      a_setup_step_2 :
      assert (!(setup && phase == 2'd2
          && (u_agen.agen_step_q != WIDE_W'((4 * F2) % K)
          || u_agen.agen_step_low_q != low(
          (4 * F2) % K
      ))));
      a_setup_step_3 :
      assert (!(setup && phase == 2'd3
          && (u_agen.agen_step_q != WIDE_W'((8 * F2) % K)
          || u_agen.agen_step_low_q != low(
          (8 * F2) % K
      ) || u_agen.agen_g_q[0] != WIDE_W'(g_at(
          0
      )) || u_agen.agen_g_low_q[0] != low(
          g_at(0)
      ))));
      a_run_step :
      assert (!(run && (u_agen.agen_step_q != WIDE_W'((8 * F2) % K)
          || u_agen.agen_step_low_q != low(
          (8 * F2) % K
      ))));
      a_run_lane_0 :
      assert (!(run && (u_agen.agen_pi_q[0] != WIDE_W'(pi_at(
          2 * pair_q
      )) || u_agen.agen_g_q[0] != WIDE_W'(g_at(
          2 * pair_q
      )) || u_agen.agen_g_low_q[0] != low(
          g_at(2 * pair_q)
      ))));
      a_run_lane_1 :
      assert (!(run && (u_agen.agen_pi_q[1] != WIDE_W'(pi_at(
          2 * pair_q + 1
      )) || u_agen.agen_g_q[1] != WIDE_W'(g_at(
          2 * pair_q + 1
      )) || u_agen.agen_g_low_q[1] != low(
          g_at(2 * pair_q + 1)
      ))));
      a_first_kept :
      assert (!(in_block && pair_q > first_x_q >> 1 && first_index_q != pi_at(first_x_q)));
      a_half_kept :
      assert (!(in_block && pair_q > half_pair_q && (half_index_q[0] != pi_at(
          2 * half_pair_q
      ) || half_index_q[1] != pi_at(
          2 * half_pair_q + 1
      ))));
      a_pair_range : assert (!(pair_q >= STEP_W'(PAIRS)));
    end
  end

  // ENGINE 1 PARTNER AND BANKS
  // In pair s3 engine 0 reads pi(2 s3 + l) and engine 1 pi(2 s3 + l + M), which the
  // generator gives in lane l of pair s3 + M / 2. The bank of position x is its segment
  // half and its parity, and the offset (x mod M) >> 1.
  logic                      partner_pair;
  logic                      second_pair;
  logic [LANES-1:0][K_W-1:0] partner_moved;
  logic [LANES-1:0][    1:0] bank_engine0;
  logic [LANES-1:0][    1:0] bank_engine1;
  logic [LANES-1:0][K_W-1:0] offset_engine0;
  logic [LANES-1:0][K_W-1:0] offset_engine1;
  logic [  K_W-1:0]          earlier_index;

  assign partner_pair  = in_block && pair_q == half_pair_q + STEP_W'(M / 2);
  assign second_pair   = in_block && pair_q == second_x_q >> 1;
  assign earlier_index = (first_x_q >> 1 == second_x_q >> 1) ? index[0] : first_index_q;

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      partner_moved[l] = (half_index_q[l] >= K_W'(M)) ? half_index_q[l] - K_W'(M)
          : half_index_q[l] + K_W'(M);
      bank_engine0[l] = {half_index_q[l] >= K_W'(M), half_index_q[l][0]};
      bank_engine1[l] = {index[l] >= K_W'(M), index[l][0]};
      offset_engine0[l] = ((half_index_q[l] >= K_W'(M)) ? half_index_q[l] - K_W'(M)
          : half_index_q[l]) >> 1;
      offset_engine1[l] = ((index[l] >= K_W'(M)) ? index[l] - K_W'(M) : index[l]) >> 1;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      a_range : assert (!(in_block && (index[0] >= K_W'(K) || index[1] >= K_W'(K))));
      a_lane_parity : assert (!(in_block && (index[0][0] || !index[1][0])));
      a_permutation : assert (!(second_pair && index[second_x_q[0]] == earlier_index));
      a_partner_offset :
      assert (!(partner_pair && (index[0] != partner_moved[0] || index[1] != partner_moved[1])));
      a_four_banks :
      assert (!(partner_pair && (bank_engine0[0] == bank_engine0[1]
          || bank_engine0[0] == bank_engine1[0] || bank_engine0[0] == bank_engine1[1]
          || bank_engine0[1] == bank_engine1[0] || bank_engine0[1] == bank_engine1[1]
          || bank_engine1[0] == bank_engine1[1])));
      a_same_offset :
      assert (!(partner_pair && (offset_engine0[0] != offset_engine1[0]
          || offset_engine0[1] != offset_engine1[1])));
      c_block_end : cover (valid && block_done_q);
    end
  end

endmodule
