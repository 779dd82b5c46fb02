// Range checks of the QPP address generator, bound into kfec_qpp_agen.
module kfec_qpp_agen_checker
  import kfec_pkg::*;
#(
    parameter int unsigned LANES = 1
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      start_i,
    input logic                      advance_i,
    input logic [  K_W-1:0]          k_i,
    input logic [  K_W-1:0]          f1_i,
    input logic [  K_W-1:0]          f2_i,
    input logic                      valid_o,
    input logic [LANES-1:0][K_W-1:0] index_o,
    input logic [  K_W-1:0]          agen_k_q,
    input logic [  K_W+1:0]          agen_step_q,
    input logic [  K_W+1:0]          agen_step_low_q,
    input logic [LANES-1:0][K_W+1:0] agen_g_q,
    input logic [LANES-1:0][K_W+1:0] agen_g_low_q
);

  // CHECK ENABLE
  bit checks_on;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  ()
  );

  a_start_inputs :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    start_i |-> (k_i != '0) && (f1_i < k_i) && (f2_i < k_i))
  else $error("QPP generator started with f1 or f2 not below K");

  localparam int unsigned SETUP_CYCLES = (LANES == 1) ? 1 : 4;

  a_valid_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    start_i ##1 !start_i [* SETUP_CYCLES] |=> valid_o)
  else $error("QPP generator not valid %0d cycles after start", SETUP_CYCLES + 1);

  a_first_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) $rose(
      valid_o
  ) |-> (index_o[0] == '0))
  else $error("QPP generator does not start at zero");

  a_step_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    valid_o |-> (agen_step_q < (K_W + 2)'(agen_k_q))
      && (agen_step_low_q == agen_step_q - (K_W + 2)'(agen_k_q)))
  else $error("QPP step out of range or step - K out of step");

  for (genvar l = 0; l < LANES; l++) begin : g_lane_range
    a_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      valid_o |-> (index_o[l] < agen_k_q) && (agen_g_q[l] < (K_W + 2)'(agen_k_q)))
    else $error("QPP lane %0d state out of range: index %0d, K %0d", l, index_o[l], agen_k_q);

    a_low_copies :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      valid_o |-> (agen_g_low_q[l] == agen_g_q[l] - (K_W + 2)'(agen_k_q)))
    else $error("QPP lane %0d g - K out of step", l);
  end

  // PAIR CHECK
  // Software owns the choice of f1 and f2, and a pair that gives no permutation must
  // still run to completion, so the permutation and bank checks below hold only for a
  // pair that this brute-force walk finds to be one.
  function automatic bit qpp_pair_permutes(int unsigned k, int unsigned f1, int unsigned f2);
    bit          seen     [K_MAX];
    int unsigned position;
    int unsigned gap;
    position = 0;
    gap      = (f1 + f2) % k;
    for (int unsigned x = 0; x < k; x++) begin
      if (seen[position]) return 1'b0;
      seen[position] = 1'b1;
      position       = (position + gap) % k;
      gap            = (gap + 2 * f2) % k;
    end
    return 1'b1;
  endfunction

  bit pair_permutes_q;
  bit pair_parity_q;  // f1 odd and f2 even, as the descriptor check demands

  always_ff @(posedge clk_i) begin
    if (start_i && (k_i != '0) && (int'(k_i) <= K_MAX)) begin
      pair_permutes_q <= qpp_pair_permutes(int'(k_i), int'(f1_i), int'(f2_i));
      pair_parity_q   <= f1_i[0] && !f2_i[0];
    end
  end

  // BLOCK SHADOW
  // Step t counts the positions given since the generator became valid. A position is
  // marked seen with the number of its block, so nothing has to be cleared at a start.
  localparam int unsigned HALF_MAX = K_MAX / 2;

  int unsigned           block_q;
  int unsigned           step_q;
  int unsigned           seen_block_q[   K_MAX];
  logic        [K_W-1:0] first_q     [HALF_MAX];
  logic        [K_W-1:0] half_k;

  assign half_k = agen_k_q >> 1;

  // A reset also moves to a fresh block number, so that no stamp from before it matches.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= block_q + 1;
      step_q  <= 0;
    end else if (start_i) begin
      block_q <= block_q + 1;
      step_q  <= 0;
    end else if (valid_o && advance_i && step_q < int'(agen_k_q)) begin
      step_q <= step_q + LANES;
      for (int unsigned l = 0; l < LANES; l++) begin
        if (int'(index_o[l]) < K_MAX) seen_block_q[index_o[l]] <= block_q;
        if (step_q + l < HALF_MAX) first_q[step_q+l] <= index_o[l];
      end
    end
  end

  // PERMUTATION AND BANKS
  // Engine 0 reads pi(t) and engine 1 pi(t) + M mod K in step t of a half-iteration, which
  // is right only if the generator's own pi(t + M) is that position.
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic           in_block;
    logic           second_half;
    logic [K_W-1:0] partner;
    logic [K_W-1:0] partner_moved;
    logic           seen_before;

    assign in_block = valid_o && (step_q + l < int'(agen_k_q));
    assign second_half = in_block && (step_q + l >= int'(half_k));
    assign partner = second_half ? first_q[step_q+l-int'(half_k)] : '0;
    assign partner_moved = (partner >= half_k) ? partner - half_k : partner + half_k;
    assign seen_before = (int'(index_o[l]) < K_MAX) && (seen_block_q[index_o[l]] == block_q);

    a_permutation :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      !(pair_permutes_q && in_block && seen_before))
    else $error("QPP position %0d addressed twice in one block", index_o[l]);

    a_bank_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      !(pair_permutes_q && second_half && (index_o[l] >= half_k) == (partner >= half_k)))
    else $error("QPP steps %0d and %0d hit one bank", step_q + l - int'(half_k), step_q + l);

    a_partner_offset :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      !(pair_permutes_q && second_half && index_o[l] != partner_moved))
    else $error("QPP pi(t + M) = %0d is not pi(t) + M mod K = %0d", index_o[l], partner_moved);
  end

  // LANE PARITY
  // pi(x) has the parity of x for f1 odd and f2 even, so lane l of the decoder always
  // addresses parity bank l, whether or not the pair permutes.
  for (genvar l = 0; l < LANES; l++) begin : g_parity
    logic in_block;

    assign in_block = valid_o && (step_q + l < int'(agen_k_q));

    a_lane_parity :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      in_block && pair_parity_q |-> index_o[l][0] == 1'((step_q + l) % 2))
    else $error("QPP position %0d at step %0d has the wrong parity", index_o[l], step_q + l);
  end

  if (LANES > 1) begin : g_lanes
    a_lanes_distinct :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      !(pair_permutes_q && valid_o && index_o[0] == index_o[1]))
    else $error("QPP lanes give one position %0d", index_o[0]);
  end

endmodule

bind kfec_qpp_agen kfec_qpp_agen_checker #(
    .LANES(LANES)
) u_qpp_agen_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (start_i),
    .advance_i      (advance_i),
    .k_i            (k_i),
    .f1_i           (f1_i),
    .f2_i           (f2_i),
    .valid_o        (valid_o),
    .index_o        (index_o),
    .agen_k_q       (agen_k_q[K_W-1:0]),
    .agen_step_q    (agen_step_q),
    .agen_step_low_q(agen_step_low_q),
    .agen_g_q       (agen_g_q),
    .agen_g_low_q   (agen_g_low_q)
);
