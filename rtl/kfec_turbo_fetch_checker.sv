// Interleaver readiness and bank checks of the pair issue, bound into kfec_turbo_fetch.
module kfec_turbo_fetch_checker
  import kfec_pkg::*;
  import kfec_turbo_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      issue_active_q,
    input logic                                      issue_go,
    input logic                                      ctrl_fetch_code_i,
    input logic [         K_W-1:0]                   ctrl_fetch_k_i,
    input logic [         M_W-1:0]                   ctrl_fetch_m_i,
    input logic [LLR_OFFSET_W-1:0]                   issue_k_q,
    input logic                                      agen_valid,
    input logic [        PAIR-1:0][         K_W-1:0] agen_index,
    input logic [        PAIR-1:0]                   issue_swap,
    input logic [        PAIR-1:0][LLR_OFFSET_W-1:0] issue_offset
);

  localparam int unsigned ENGINES = 2;
  localparam int unsigned READS = ENGINES * PAIR;

  // CHECK ENABLE
  bit checks_on;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  ()
  );

  // The generator is primed a whole half-iteration ahead, so an interleaved pair never waits.
  a_agen_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    issue_active_q && ctrl_fetch_code_i |-> agen_valid)
  else $error("interleaved pair waits for the address generator");

  a_segment_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    issue_active_q |-> (ctrl_fetch_m_i[1:0] == '0) && (K_W'(ctrl_fetch_m_i) == ctrl_fetch_k_i >> 1))
  else $error("segment length %0d is not K / 2 or not a multiple of 4", ctrl_fetch_m_i);

  // FOUR BANKS PER CYCLE
  // Engine 0 reads step 2k + b at position x_b (pi(2k + b) or 2k + b) and engine 1 reads
  // (x_b + M) mod K. The bank of a position is its segment half and its parity; the four
  // reads of a cycle must hit four banks, and each read must use the half and offset of
  // its own position.
  logic [READS-1:0][         K_W-1:0] read_position;
  logic [READS-1:0][             1:0] read_bank;
  logic [READS-1:0]                   read_half_used;
  logic [READS-1:0][LLR_OFFSET_W-1:0] read_offset;
  logic [READS-1:0]                   banks_seen;
  logic                               banks_distinct;
  logic                               positions_match;

  always_comb begin
    banks_seen      = '0;
    banks_distinct  = 1'b1;
    positions_match = 1'b1;
    for (int unsigned e = 0; e < ENGINES; e++) begin
      for (int unsigned b = 0; b < PAIR; b++) begin
        int unsigned index;
        int unsigned x;
        int unsigned m;
        int unsigned position;
        index                 = e * PAIR + b;
        m                     = int'(ctrl_fetch_m_i);
        x                     = ctrl_fetch_code_i ? int'(agen_index[b]) : 2 * int'(issue_k_q) + b;
        position              = (e == 0) ? x : ((x + m) % int'(ctrl_fetch_k_i));
        read_position[index]  = K_W'(position);
        read_bank[index]      = {position >= m, read_position[index][0]};
        read_half_used[index] = e[0] ^ issue_swap[b];
        read_offset[index]    = LLR_OFFSET_W'((position >= m ? position - m : position) >> 1);
        if (banks_seen[read_bank[index]]) banks_distinct = 1'b0;
        banks_seen[read_bank[index]] = 1'b1;
        if (read_bank[index] != {read_half_used[index], b[0]}
            || read_offset[index] != issue_offset[b]) begin
          positions_match = 1'b0;
        end
      end
    end
  end

  a_four_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    issue_go && ctrl_fetch_k_i != '0 |-> banks_distinct)
  else
    $error(
        "pair %0d reads positions %0d %0d %0d %0d, not four distinct banks",
        issue_k_q,
        read_position[0],
        read_position[1],
        read_position[2],
        read_position[3]
    );

  a_read_positions :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    issue_go && ctrl_fetch_k_i != '0 |-> positions_match)
  else $error("pair %0d: a read does not use the bank and offset of its position", issue_k_q);

endmodule

bind kfec_turbo_fetch kfec_turbo_fetch_checker u_fetch_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .issue_active_q   (issue_active_q),
    .issue_go         (issue_go),
    .ctrl_fetch_code_i(ctrl_fetch_code_i),
    .ctrl_fetch_k_i   (ctrl_fetch_k_i),
    .ctrl_fetch_m_i   (ctrl_fetch_m_i),
    .issue_k_q        (issue_k_q),
    .agen_valid       (agen_valid),
    .agen_index       (agen_index),
    .issue_swap       (issue_swap),
    .issue_offset     (issue_offset)
);
