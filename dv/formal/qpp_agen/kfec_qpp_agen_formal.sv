// Formal harness of the QPP address generator over one block of fixed K, f1 and f2.
module kfec_qpp_agen_formal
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
  localparam int unsigned STEP_W = $clog2(K) + 1;

  // RESET
  // Reset is held in the first cycle and released for good after it.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
  end

  // UNIT
  logic           valid;
  logic [K_W-1:0] index;

  kfec_qpp_agen u_agen (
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
  // Step t is the number of advances taken since the generator became valid, counted
  // modulo K. Two free steps t1 < t2 and a free step t3 below M stand for every choice, so
  // a proof for them holds for all pairs.
  logic              step_en;
  logic [STEP_W-1:0] step_q;
  logic              block_done_q;  // K advances taken
  logic [STEP_W-1:0] first_step_q;
  logic [STEP_W-1:0] second_step_q;
  logic [STEP_W-1:0] half_step_q;
  logic [   K_W-1:0] first_index_q;  // pi(t1)
  logic [   K_W-1:0] half_index_q;  // pi(t3)

  assign step_en = valid && advance_i && !start_i;

  always_ff @(posedge clk_i) begin
    first_step_q  <= first_step_q;
    second_step_q <= second_step_q;
    half_step_q   <= half_step_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q       <= '0;
      block_done_q <= 1'b0;
    end else if (start_i) begin
      step_q       <= '0;
      block_done_q <= 1'b0;
    end else if (step_en) begin
      step_q <= (step_q == STEP_W'(K - 1)) ? '0 : step_q + 1'b1;
      if (step_q == STEP_W'(K - 1)) block_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid && step_q == first_step_q) first_index_q <= index;
    if (valid && step_q == half_step_q) half_index_q <= index;
  end

  // ENGINE 1 PARTNER
  // In step t3 engine 0 reads pi(t3) and engine 1 reads pi(t3 + M), which the generator
  // gives at step t3 + M.
  logic           in_block;
  logic           partner_step;
  logic [K_W-1:0] partner_moved;

  assign in_block = valid && !block_done_q;
  assign partner_step = in_block && step_q == half_step_q + STEP_W'(M);
  assign partner_moved = (half_index_q >= K_W'(M)) ? half_index_q - K_W'(M)
      : half_index_q + K_W'(M);

  always_comb begin
    assume (first_step_q < second_step_q && second_step_q < STEP_W'(K));
    assume (half_step_q < STEP_W'(M));
  end

  // CLOSED FORM
  // After t advances the generator holds pi(t) = (f1 t + f2 t^2) mod K and
  // g(t) = (f1 + f2 (2t + 1)) mod K. These helper assertions make the properties
  // inductive, so k-induction proves them for every t.
  localparam int unsigned STATE_SETUP = 1;
  localparam int unsigned STATE_RUN = 2;

  function automatic logic [K_W-1:0] pi_at(input logic [STEP_W-1:0] t);
    return K_W'((F1 * 32'(t) + F2 * 32'(t) * 32'(t)) % K);
  endfunction

  function automatic logic [K_W-1:0] g_at(input logic [STEP_W-1:0] t);
    return K_W'((F1 + F2 * (2 * 32'(t) + 1)) % K);
  endfunction

  logic           setup;
  logic           run;
  logic [K_W+1:0] pi_wide;

  assign setup = int'(u_agen.agen_state_q) == STATE_SETUP;
  assign run = int'(u_agen.agen_state_q) == STATE_RUN;
  assign pi_wide = u_agen.agen_pi_q;

  always_comb begin
    if (rst_ni) begin
      a_setup_state : assert (!(setup && (step_q != '0 || block_done_q
          || u_agen.agen_k_q != (K_W + 2)'(K) || u_agen.agen_sum_q != (K_W + 2)'(F1 + F2)
          || u_agen.agen_double_q != (K_W + 2)'(2 * F2))));
      a_run_constants : assert (!(run && (u_agen.agen_k_q != (K_W + 2)'(K)
          || u_agen.agen_step_q != (K_W + 2)'((2 * F2) % K)
          || u_agen.agen_step_low_q != (K_W + 2)'((2 * F2) % K) - (K_W + 2)'(K))));
      a_run_recursion : assert (!(run && (pi_wide != (K_W + 2)'(pi_at(step_q))
          || u_agen.agen_g_q != (K_W + 2)'(g_at(step_q))
          || u_agen.agen_g_low_q != (K_W + 2)'(g_at(step_q)) - (K_W + 2)'(K))));
      a_first_kept : assert (!(in_block && step_q > first_step_q
          && first_index_q != pi_at(first_step_q)));
      a_half_kept : assert (!(in_block && step_q > half_step_q
          && half_index_q != pi_at(half_step_q)));
      a_step_range : assert (!(step_q >= STEP_W'(K)));
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      a_range : assert (!(in_block && index >= K_W'(K)));
      a_permutation : assert (!(in_block && step_q == second_step_q && index == first_index_q));
      a_bank_apart : assert (!(partner_step && (index >= K_W'(M)) == (half_index_q >= K_W'(M))));
      a_partner_offset : assert (!(partner_step && index != partner_moved));
      c_block_end : cover (valid && block_done_q);
    end
  end

endmodule
