// Recursive QPP interleaver address generator, one or two addresses per cycle.
module kfec_qpp_agen
  import kfec_pkg::*;
#(
    parameter int unsigned LANES = 1  // 1: pi(t) per advance, 2: pi(2k) and pi(2k + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  logic [  K_W-1:0]          k_i,
    input  logic [  K_W-1:0]          f1_i,
    input  logic [  K_W-1:0]          f2_i,
    input  logic                      advance_i,
    output logic                      valid_o,
    output logic [LANES-1:0][K_W-1:0] index_o     // [l] is pi(LANES t + l)
);

  localparam int unsigned WIDE_W = K_W + 2;  // two's complement, down to -2K
  localparam int unsigned SETUP_CYCLES = (LANES == 1) ? 1 : 4;
  localparam int unsigned PHASE_W = 2;

  typedef enum logic [1:0] {
    AGEN_IDLE,
    AGEN_SETUP,
    AGEN_RUN
  } agen_state_e;

  agen_state_e                           agen_state_q;
  agen_state_e                           agen_state_d;
  logic        [PHASE_W-1:0]             agen_phase_q;  // setup cycle
  logic                                  agen_setup_last;
  logic                                  agen_load_en;
  logic                                  agen_setup_en;
  logic                                  agen_advance_en;
  logic        [ WIDE_W-1:0]             agen_k_q;
  logic        [ WIDE_W-1:0]             agen_sum_q;  // f1 + f2, not yet reduced
  logic        [ WIDE_W-1:0]             agen_double_q;  // 2 f2, not yet reduced
  logic        [ WIDE_W-1:0]             agen_step_q;  // g increment mod K
  logic        [ WIDE_W-1:0]             agen_step_low_q;  // increment - K
  logic        [  LANES-1:0][WIDE_W-1:0] agen_pi_q;
  logic        [  LANES-1:0][WIDE_W-1:0] agen_g_q;
  logic        [  LANES-1:0][WIDE_W-1:0] agen_g_low_q;  // g - K

  // Reduce x < 2K once, and also give the reduced value minus K. Both
  // differences come straight from x, so the two subtractions run side by side.
  function automatic logic [2*WIDE_W-1:0] reduce_once(input logic [WIDE_W-1:0] x,
                                                      input logic [WIDE_W-1:0] k);
    logic [WIDE_W-1:0] minus_once;
    logic [WIDE_W-1:0] minus_twice;
    minus_once  = x - k;
    minus_twice = x - {k[WIDE_W-2:0], 1'b0};
    if (minus_once[WIDE_W-1]) return {x, minus_once};
    return {minus_once, minus_twice};
  endfunction

  // CONTROL
  assign agen_setup_last = (agen_phase_q == PHASE_W'(SETUP_CYCLES - 1));

  always_comb begin
    agen_state_d = agen_state_q;
    if (start_i) begin
      agen_state_d = AGEN_SETUP;
    end else if (agen_state_q == AGEN_SETUP && agen_setup_last) begin
      agen_state_d = AGEN_RUN;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agen_state_q <= AGEN_IDLE;
      agen_phase_q <= '0;
    end else begin
      agen_state_q <= agen_state_d;
      if (start_i) begin
        agen_phase_q <= '0;
      end else if (agen_state_q == AGEN_SETUP) begin
        agen_phase_q <= agen_phase_q + PHASE_W'(1);
      end
    end
  end

  assign agen_load_en    = start_i;
  assign agen_setup_en   = (agen_state_q == AGEN_SETUP) && !start_i;
  assign agen_advance_en = (agen_state_q == AGEN_RUN) && advance_i && !start_i;

  // START: RAW SUMS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agen_k_q      <= '0;
      agen_sum_q    <= '0;
      agen_double_q <= '0;
    end else if (agen_load_en) begin
      agen_k_q      <= WIDE_W'(k_i);
      agen_sum_q    <= WIDE_W'(f1_i) + WIDE_W'(f2_i);
      agen_double_q <= WIDE_W'({f2_i, 1'b0});
    end
  end

  // SETUP VALUES
  // Each mode names the flops that its setup cycles write and their values before the
  // reduction, and both modes share the step and lane registers below.
  logic                          step_load;
  logic [WIDE_W-1:0]             step_raw;
  logic [WIDE_W-1:0]             step_reduced;
  logic [WIDE_W-1:0]             step_reduced_low;
  logic [ LANES-1:0]             pi_load;
  logic [ LANES-1:0][WIDE_W-1:0] pi_start;
  logic [ LANES-1:0]             g_load;
  logic [WIDE_W-1:0]             g_raw;
  logic [WIDE_W-1:0]             g_start;
  logic [WIDE_W-1:0]             g_start_low;

  if (LANES == 1) begin : g_single

    // g(0) = f1 + f2, step 2 f2, in the one setup cycle
    assign step_load = 1'b1;
    assign step_raw  = agen_double_q;
    assign pi_load   = 1'b1;
    assign pi_start  = '0;
    assign g_load    = 1'b1;
    assign g_raw     = agen_sum_q;

  end else begin : g_pair

    // Lane l runs x = 2k + l with g(x) = 2 f1 + 4 f2 (x + 1) and the step 8 f2, all mod K.
    // The step register doubles 2 f2 twice, and each lane's g is added to 2 f1 once, so
    // no sum in the four setup cycles exceeds 2K.
    logic [WIDE_W-1:0] twice_f1_q;  // 2 f1 mod K
    logic [WIDE_W-1:0] twice_f1_reduced;
    logic [WIDE_W-1:0] twice_f1_low;
    logic [WIDE_W-1:0] twice_f1_raw;
    logic [WIDE_W-1:0] sum_reduced;
    logic [WIDE_W-1:0] sum_reduced_low;

    assign twice_f1_raw = {agen_sum_q[WIDE_W-2:0], 1'b0} - agen_double_q;
    assign {twice_f1_reduced, twice_f1_low} = reduce_once(twice_f1_raw, agen_k_q);
    assign {sum_reduced, sum_reduced_low} = reduce_once(agen_sum_q, agen_k_q);

    // 2 f1 = 2 (f1 + f2) - 2 f2 is formed from the load flops, so f1 needs no flop of its own.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        twice_f1_q <= '0;
      end else if (agen_setup_en && agen_phase_q == PHASE_W'(0)) begin
        twice_f1_q <= twice_f1_reduced;
      end
    end

    // Phase 0 loads pi and 2 f2, phases 1 and 2 double the step, and phases 2 and 3
    // start g of lanes 0 and 1.
    assign step_load = (agen_phase_q != PHASE_W'(3));
    assign step_raw = (agen_phase_q == PHASE_W'(0)) ? agen_double_q
        : {agen_step_q[WIDE_W-2:0], 1'b0};
    assign pi_load = {LANES{agen_phase_q == PHASE_W'(0)}};
    assign pi_start = {sum_reduced, WIDE_W'(0)};
    assign g_load = {agen_phase_q == PHASE_W'(3), agen_phase_q == PHASE_W'(2)};
    assign g_raw = twice_f1_q + agen_step_q;

    // Only the reduced value of 2 f1 and of f1 + f2 is kept.
    logic unused_low;
    assign unused_low = ^{twice_f1_low, sum_reduced_low};

  end

  assign {step_reduced, step_reduced_low} = reduce_once(step_raw, agen_k_q);
  assign {g_start, g_start_low} = reduce_once(g_raw, agen_k_q);

  // STEP
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agen_step_q     <= '0;
      agen_step_low_q <= '0;
    end else if (agen_setup_en && step_load) begin
      agen_step_q     <= step_reduced;
      agen_step_low_q <= step_reduced_low;
    end
  end

  // RECURSION
  // pi(t+L) = pi + g wrapped by one K, g(t+L) = g + step wrapped by one K, per lane.
  // Keeping g - K and step - K beside g and step makes every sum of a step
  // come straight from flops, so a step is one add and a select.
  logic [LANES-1:0][WIDE_W-1:0] pi_next;
  logic [LANES-1:0][WIDE_W-1:0] g_next;
  logic [LANES-1:0][WIDE_W-1:0] g_low_next;

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      logic [WIDE_W-1:0] pi_sum;
      logic [WIDE_W-1:0] pi_wrapped;
      logic [WIDE_W-1:0] g_sum;
      logic [WIDE_W-1:0] g_wrapped;
      logic [WIDE_W-1:0] g_wrapped_low;
      pi_sum        = agen_pi_q[l] + agen_g_q[l];
      pi_wrapped    = agen_pi_q[l] + agen_g_low_q[l];
      g_sum         = agen_g_q[l] + agen_step_q;
      g_wrapped     = agen_g_q[l] + agen_step_low_q;
      g_wrapped_low = agen_g_low_q[l] + agen_step_low_q;
      pi_next[l]    = pi_wrapped[WIDE_W-1] ? pi_sum : pi_wrapped;
      g_next[l]     = !g_wrapped[WIDE_W-1] ? g_wrapped : g_sum;
      g_low_next[l] = !g_wrapped[WIDE_W-1] ? g_wrapped_low : g_wrapped;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agen_pi_q    <= '0;
      agen_g_q     <= '0;
      agen_g_low_q <= '0;
    end else if (agen_setup_en) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        if (pi_load[l]) agen_pi_q[l] <= pi_start[l];
        if (g_load[l]) begin
          agen_g_q[l]     <= g_start;
          agen_g_low_q[l] <= g_start_low;
        end
      end
    end else if (agen_advance_en) begin
      agen_pi_q    <= pi_next;
      agen_g_q     <= g_next;
      agen_g_low_q <= g_low_next;
    end
  end

  // OUTPUTS
  assign valid_o = (agen_state_q == AGEN_RUN);

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      index_o[l] = agen_pi_q[l][K_W-1:0];
    end
  end

endmodule
