// Stream, copy-ownership and bank checks of the turbo decoder, bound into kfec_turbo_dec.
module kfec_turbo_dec_checker
  import kfec_pkg::*;
  import kfec_turbo_pkg::*;
#(
    parameter int unsigned MAX_K = K_MAX
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      ldr_dec_cb_valid_i,
    input logic                      dec_ldr_cb_ready_o,
    input kfec_cb_t                  ldr_dec_cb_i,
    input logic                      dec_out_valid_o,
    input logic                      out_dec_ready_i,
    input kfec_dec_out_t             dec_out_block_o,
    input logic                      out_dec_hd_rd_en_i,
    input logic                      out_dec_hd_rd_copy_i,
    input logic                      dec_out_hd_rd_valid_o,
    input logic                      out_dec_hd_release_i,
    input logic                      dec_busy_o,
    input logic                      dec_llr_claim_o,
    input logic                      dec_llr_release_o,
    input logic                      ctrl_dec_start,
    input logic                      ctrl_dec_copy,
    input logic                      dec_ctrl_busy,
    input logic                      ctrl_crc_start,
    input logic                      crc_ctrl_busy,
    input logic                      crc_mem_hd_rd_en,
    input logic                      crc_mem_hd_rd_copy,
    input logic                      tail_ctrl_ready,
    input logic                [1:0] siso_mem_out_valid,
    input kfec_siso_out_pair_t [1:0] siso_mem_out
);

  // CHECK ENABLE
  bit checks_on;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  ()
  );

  localparam int unsigned HD_LATENCY = 3;
  localparam int unsigned TAIL_CYCLES = 4;
  // Pairs of a segment, the last window, the pipeline and its drain.
  localparam int unsigned HALF_ITER_CYCLES = MAX_K / 4 + WINDOW + 32;
  localparam int unsigned CYCLE_W = $clog2(HALF_ITER_CYCLES + 2);

  logic [        1:0] held_q;  // model of the copies the output unit holds
  logic               oldest_q;
  logic [        1:0] held_d;
  logic               oldest_d;
  logic               llr_owned_q;
  logic [   ITER_W:0] block_half_max_q;
  logic [CYCLE_W-1:0] run_cycles_q;

  // CODE-BLOCK STREAM
  a_cb_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ldr_dec_cb_valid_i && !dec_ldr_cb_ready_o |=> ldr_dec_cb_valid_i && $stable(
      ldr_dec_cb_i
  ))
  else $error("code-block record changed or dropped before it was accepted");

  a_cb_turbo :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ldr_dec_cb_valid_i |-> !ldr_dec_cb_i.conv)
  else $error("convolutional code block sent to the turbo decoder");

  a_cb_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ldr_dec_cb_valid_i |-> (ldr_dec_cb_i.k[2:0] == '0) && (ldr_dec_cb_i.k >= K_W'(K_MIN))
      && (ldr_dec_cb_i.k <= K_W'(MAX_K)) && (ldr_dec_cb_i.max_iter >= ITER_W'(1))
      && (ldr_dec_cb_i.max_iter <= ITER_W'(ITER_MAX)) && (ldr_dec_cb_i.f1 < ldr_dec_cb_i.k)
      && (ldr_dec_cb_i.f2 < ldr_dec_cb_i.k) && ldr_dec_cb_i.f1[0] && !ldr_dec_cb_i.f2[0])
  else $error("code-block record out of range: K %0d", ldr_dec_cb_i.k);

  // DECODED-BLOCK STREAM
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_out_valid_o && !out_dec_ready_i |=> dec_out_valid_o && $stable(
      dec_out_block_o
  ))
  else $error("decoded-block record changed or dropped before it was accepted");

  a_out_half_iters :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_out_valid_o |-> dec_out_block_o.half_iters <= HALF_ITER_W'(block_half_max_q))
  else $error("decoded block reports %0d half-iterations", dec_out_block_o.half_iters);

  a_hd_read_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    out_dec_hd_rd_en_i |-> ##HD_LATENCY dec_out_hd_rd_valid_o)
  else $error("hard-decision read data missing");

  a_hd_read_no_extra :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !out_dec_hd_rd_en_i |-> ##HD_LATENCY !dec_out_hd_rd_valid_o)
  else $error("hard-decision read data without a request");

  // HELD COPIES
  always_comb begin
    held_d   = held_q;
    oldest_d = oldest_q;
    if (out_dec_hd_release_i) begin
      held_d[oldest_q] = 1'b0;
      oldest_d         = !oldest_q;
    end
    if (dec_out_valid_o && out_dec_ready_i) begin
      if (held_d == '0) oldest_d = dec_out_block_o.copy;
      held_d[dec_out_block_o.copy] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      oldest_q <= 1'b0;
    end else begin
      held_q   <= held_d;
      oldest_q <= oldest_d;
    end
  end

  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    out_dec_hd_release_i |-> held_q != '0)
  else $error("release without a held copy");

  a_hand_out_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_out_valid_o |-> !held_q[dec_out_block_o.copy])
  else $error("copy %0d handed out while still held", dec_out_block_o.copy);

  a_output_reads_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    out_dec_hd_rd_en_i |-> held_q[out_dec_hd_rd_copy_i])
  else $error("output unit reads copy %0d it does not hold", out_dec_hd_rd_copy_i);

  a_write_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    (|siso_mem_out_valid) |-> !held_q[ctrl_dec_copy])
  else $error("decisions written into held copy %0d", ctrl_dec_copy);

  a_crc_reads_own_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    crc_mem_hd_rd_en |-> !held_q[crc_mem_hd_rd_copy] && !out_dec_hd_rd_en_i
      && !((|siso_mem_out_valid) && ctrl_dec_copy == crc_mem_hd_rd_copy))
  else $error("CRC check reads copy %0d while another unit uses it", crc_mem_hd_rd_copy);

  // BANKS
  // Lock-step engines write, per parity, opposite segment halves at one offset, so no bank
  // port sees two writes.
  a_engines_lock_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    siso_mem_out_valid[0] == siso_mem_out_valid[1])
  else $error("engines out of lock-step");

  for (genvar p = 0; p < PAIR; p++) begin : g_parity
    a_banks_disjoint :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      siso_mem_out_valid[0] |-> (siso_mem_out[0][p].half != siso_mem_out[1][p].half)
        && (siso_mem_out[0][p].offset == siso_mem_out[1][p].offset))
    else $error("both engines write parity %0d of half %0d", p, siso_mem_out[0][p].half);
  end

  // EXTRINSIC PORT CONFLICTS
  // A pair that passes the descriptor check without permuting reads a position twice in a
  // half-iteration, so a bank can read and write one offset in one cycle. The output is
  // then undefined, and only for such a pair the RAM checker of the extrinsic banks lets
  // the conflict pass. The flag comes from the interleaver checker's walk at each start.
  bit pair_permutes;

  assign pair_permutes = u_fetch.u_agen.u_qpp_agen_checker.pair_permutes_q;

  for (genvar bank = 0; bank < LLR_BANKS; bank++) begin : g_ext_waiver
    always_comb u_mem.g_ext_bank[bank].u_ext_ram.u_ram_checker.collision_waived = !pair_permutes;
  end

  // LLR HALF
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llr_owned_q      <= 1'b0;
      block_half_max_q <= '0;
    end else begin
      if (dec_llr_claim_o) begin
        llr_owned_q      <= 1'b1;
        block_half_max_q <= {ldr_dec_cb_i.max_iter, 1'b0};
      end else if (dec_llr_release_o) begin
        llr_owned_q <= 1'b0;
      end
    end
  end

  a_claim_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_llr_claim_o |-> !llr_owned_q)
  else $error("second LLR half claimed");

  a_release_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_llr_release_o |-> llr_owned_q)
  else $error("LLR half released without a claim");

  a_released_before_hand_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_out_valid_o |-> !llr_owned_q || dec_llr_release_o)
  else $error("decoded block offered while its LLR half is still claimed");

  // HALF-ITERATIONS
  a_start_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ctrl_dec_start |-> !dec_ctrl_busy)
  else $error("half-iteration started before the previous one drained");

  a_tail_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ctrl_dec_start |-> ##TAIL_CYCLES tail_ctrl_ready)
  else $error("tail start vector late");

  a_crc_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ctrl_crc_start |-> !crc_ctrl_busy)
  else $error("CRC check started while one runs");

  // The check of a copy runs while the next half-iteration runs, and must end before it
  // drains, unless hard-decision reads of the output unit took its read port.
  logic crc_delayed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_delayed_q <= 1'b0;
    end else if (ctrl_crc_start) begin
      crc_delayed_q <= 1'b0;
    end else if (crc_ctrl_busy && out_dec_hd_rd_en_i) begin
      crc_delayed_q <= 1'b1;
    end
  end

  a_crc_inside_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) $fell(
      dec_ctrl_busy
  ) |-> !crc_ctrl_busy || crc_delayed_q)
  else $error("CRC check still runs when the next half-iteration has drained");

  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !dec_busy_o |-> !dec_ctrl_busy && !crc_ctrl_busy)
  else $error("decoder idle with work in flight");

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_cycles_q <= '0;
    end else if (ctrl_dec_start || !dec_ctrl_busy) begin
      run_cycles_q <= '0;
    end else if (run_cycles_q != '1) begin
      run_cycles_q <= run_cycles_q + CYCLE_W'(1);
    end
  end

  a_half_iter_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    run_cycles_q <= CYCLE_W'(HALF_ITER_CYCLES))
  else $error("half-iteration runs past %0d cycles", HALF_ITER_CYCLES);

endmodule

bind kfec_turbo_dec kfec_turbo_dec_checker #(
    .MAX_K(MAX_K)
) u_turbo_dec_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .ldr_dec_cb_valid_i   (ldr_dec_cb_valid_i),
    .dec_ldr_cb_ready_o   (dec_ldr_cb_ready_o),
    .ldr_dec_cb_i         (ldr_dec_cb_i),
    .dec_out_valid_o      (dec_out_valid_o),
    .out_dec_ready_i      (out_dec_ready_i),
    .dec_out_block_o      (dec_out_block_o),
    .out_dec_hd_rd_en_i   (out_dec_hd_rd_en_i),
    .out_dec_hd_rd_copy_i (out_dec_hd_rd_copy_i),
    .dec_out_hd_rd_valid_o(dec_out_hd_rd_valid_o),
    .out_dec_hd_release_i (out_dec_hd_release_i),
    .dec_busy_o           (dec_busy_o),
    .dec_llr_claim_o      (dec_llr_claim_o),
    .dec_llr_release_o    (dec_llr_release_o),
    .ctrl_dec_start       (ctrl_dec_start),
    .ctrl_dec_copy        (ctrl_dec_copy),
    .dec_ctrl_busy        (dec_ctrl_busy),
    .ctrl_crc_start       (ctrl_crc_start),
    .crc_ctrl_busy        (crc_ctrl_busy),
    .crc_mem_hd_rd_en     (crc_mem_hd_rd_en),
    .crc_mem_hd_rd_copy   (crc_mem_hd_rd_copy),
    .tail_ctrl_ready      (tail_ctrl_ready),
    .siso_mem_out_valid   (siso_mem_out_valid),
    .siso_mem_out         (siso_mem_out)
);
