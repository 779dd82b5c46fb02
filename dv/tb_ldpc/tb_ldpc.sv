module tb_ldpc
  import kfec_pkg::*;
  import tb_ldpc_pkg::*;
#(
    parameter int unsigned MAX_Z = LDPC_Z_MAX  // lanes of the decoder
);

  localparam realtime CLOCK_PERIOD = 10ns;
  localparam int unsigned PAIR = 2;

  logic clk = 1'b0;
  longint unsigned cycle_count = 0;
  longint unsigned cycle_limit;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  always @(posedge clk) cycle_count <= cycle_count + 1;

  tb_ldpc_if tb_if (.clk_i(clk));

  assign tb_if.cycle = cycle_count;

  // LLR BUFFER TO DECODER
  logic dec_llr_claim;
  logic dec_llr_claim_half;
  logic dec_llr_release;
  logic dec_llr_release_half;
  logic dec_llr_rd_en;
  logic dec_llr_rd_half;
  logic [PAIR-1:0][LLR_OFFSET_W-1:0] dec_llr_rd_sys_offset;
  logic [LLR_OFFSET_W-1:0] dec_llr_rd_par_offset;
  logic [LLR_BANKS-1:0][LLR_W-1:0] llr_dec_rd_sys_data;
  logic [LLR_BANKS-1:0][2*LLR_W-1:0] llr_dec_rd_par_data;
  logic [TAIL_LLRS-1:0][LLR_W-1:0] llr_dec_tail;

  assign tb_if.dec_llr_claim = dec_llr_claim;
  assign tb_if.dec_llr_claim_half = dec_llr_claim_half;
  assign tb_if.dec_llr_release = dec_llr_release;
  assign tb_if.dec_llr_release_half = dec_llr_release_half;
  assign tb_if.dec_llr_rd_en = dec_llr_rd_en;

  // LLR INPUT BUFFER
  kfec_llr_buf u_llr_buf (
      .clk_i                  (clk),
      .rst_ni                 (tb_if.rst_ni),
      .ldr_llr_req_i          (tb_if.ldr_llr_req),
      .llr_ldr_rsp_o          (tb_if.llr_ldr_rsp),
      .dec_llr_claim_i        (dec_llr_claim),
      .dec_llr_claim_half_i   (dec_llr_claim_half),
      .dec_llr_release_i      (dec_llr_release),
      .dec_llr_release_half_i (dec_llr_release_half),
      .dec_llr_rd_en_i        (dec_llr_rd_en),
      .dec_llr_rd_half_i      (dec_llr_rd_half),
      .dec_llr_rd_sys_offset_i(dec_llr_rd_sys_offset),
      .dec_llr_rd_par_offset_i(dec_llr_rd_par_offset),
      .llr_dec_rd_sys_data_o  (llr_dec_rd_sys_data),
      .llr_dec_rd_par_data_o  (llr_dec_rd_par_data),
      .llr_dec_tail_o         (llr_dec_tail)
  );

  // DESIGN
  kfec_ldpc_dec #(
      .MAX_Z(MAX_Z)
  ) u_dec (
      .clk_i                       (clk),
      .rst_ni                      (tb_if.rst_ni),
      .job_kill_i                  (tb_if.job_kill),
      .job_retire_i                (tb_if.job_retire),
      .fetch_ldpc_alloc_valid_i    (tb_if.fetch_ldpc_alloc_valid),
      .ldpc_fetch_alloc_ready_o    (tb_if.ldpc_fetch_alloc_ready),
      .fetch_ldpc_alloc_tag_i      (tb_if.fetch_ldpc_alloc_tag),
      .ldpc_fetch_alloc_index_o    (tb_if.ldpc_fetch_alloc_index),
      .fetch_ldpc_entry_wr_en_i    (tb_if.fetch_ldpc_entry_wr_en),
      .fetch_ldpc_entry_wr_table_i (tb_if.fetch_ldpc_entry_wr_table),
      .fetch_ldpc_entry_wr_index_i (tb_if.fetch_ldpc_entry_wr_index),
      .fetch_ldpc_entry_wr_i       (tb_if.fetch_ldpc_entry_wr),
      .fetch_ldpc_free_i           (tb_if.fetch_ldpc_free),
      .fetch_ldpc_free_index_i     (tb_if.fetch_ldpc_free_index),
      .ldr_dec_cb_valid_i          (tb_if.ldr_dec_cb_valid),
      .dec_ldr_cb_ready_o          (tb_if.dec_ldr_cb_ready),
      .ldr_dec_cb_i                (tb_if.ldr_dec_cb),
      .dec_out_valid_o             (tb_if.dec_out_valid),
      .out_dec_ready_i             (tb_if.out_dec_ready),
      .dec_out_block_o             (tb_if.dec_out_block),
      .out_dec_hd_rd_en_i          (tb_if.out_dec_hd_rd_en),
      .out_dec_hd_rd_copy_i        (tb_if.out_dec_hd_rd_copy),
      .out_dec_hd_rd_addr_i        (tb_if.out_dec_hd_rd_addr),
      .dec_out_hd_rd_valid_o       (tb_if.dec_out_hd_rd_valid),
      .dec_out_hd_rd_data_o        (tb_if.dec_out_hd_rd_data),
      .out_dec_hd_release_i        (tb_if.out_dec_hd_release),
      .dec_busy_o                  (tb_if.dec_busy),
      .dec_llr_claim_o             (dec_llr_claim),
      .dec_llr_claim_half_o        (dec_llr_claim_half),
      .dec_llr_release_o           (dec_llr_release),
      .dec_llr_release_half_o      (dec_llr_release_half),
      .dec_llr_rd_en_o             (dec_llr_rd_en),
      .dec_llr_rd_half_o           (dec_llr_rd_half),
      .dec_llr_rd_sys_offset_o     (dec_llr_rd_sys_offset),
      .dec_llr_rd_par_offset_o     (dec_llr_rd_par_offset),
      .llr_dec_rd_sys_data_i       (llr_dec_rd_sys_data),
      .llr_dec_rd_par_data_i       (llr_dec_rd_par_data)
  );

  // HANDSHAKE RULES SEEN AT THE PORTS
  property stable_until_ready(logic valid, logic ready, logic [63:0] payload);
    @(posedge clk) disable iff (!tb_if.rst_ni) valid && !ready |=> valid && $stable(payload);
  endproperty

  assert property (stable_until_ready(
      tb_if.dec_out_valid, tb_if.out_dec_ready, 64'(tb_if.dec_out_block)
  ))
  else $error("dec_out_valid_o dropped or its record changed before out_dec_ready_i");

  assert property (@(posedge clk) disable iff (!tb_if.rst_ni)
      tb_if.fetch_ldpc_alloc_valid && tb_if.ldpc_fetch_alloc_ready |->
          !$isunknown(tb_if.ldpc_fetch_alloc_index))
  else $error("ldpc_fetch_alloc_index_o unknown at a grant");

  assert property (@(posedge clk) disable iff (!tb_if.rst_ni)
      dec_llr_claim |-> tb_if.ldr_dec_cb_valid && tb_if.dec_ldr_cb_ready &&
                        dec_llr_claim_half == tb_if.ldr_dec_cb.half)
  else $error("LLR half claimed outside a code-block handshake or for the wrong half");

  assert property (@(posedge clk) disable iff (!tb_if.rst_ni)
      tb_if.ldr_dec_cb_valid && tb_if.dec_ldr_cb_ready |-> dec_llr_claim)
  else $error("code-block record accepted without a claim of its half");

  assert property (@(posedge clk) disable iff (!tb_if.rst_ni)
      !$isunknown({tb_if.dec_out_valid, tb_if.dec_ldr_cb_ready, tb_if.ldpc_fetch_alloc_ready,
                   tb_if.dec_out_hd_rd_valid, tb_if.dec_busy, dec_llr_claim, dec_llr_release,
                   dec_llr_rd_en}))
  else $error("a control output of the decoder is unknown");

  // NO TRANSFER IN RESET
  // Counted rather than asserted, so that only the reset test fails on them.
  always @(posedge clk) begin
    if (tb_if.rst_ni === 1'b0) begin
      if (tb_if.dec_ldr_cb_ready !== 1'b0 || tb_if.ldpc_fetch_alloc_ready !== 1'b0) begin
        if (tb_if.reset_violations == 0) begin
          $display("[%0t] in reset: dec_ldr_cb_ready_o %b, ldpc_fetch_alloc_ready_o %b", $time,
                   tb_if.dec_ldr_cb_ready, tb_if.ldpc_fetch_alloc_ready);
        end
        tb_if.reset_violations++;
      end
      if (tb_if.dec_out_valid !== 1'b0 || tb_if.dec_out_hd_rd_valid !== 1'b0) begin
        if (tb_if.reset_violations == 0) begin
          $display("[%0t] in reset: dec_out_valid_o %b, dec_out_hd_rd_valid_o %b", $time,
                   tb_if.dec_out_valid, tb_if.dec_out_hd_rd_valid);
        end
        tb_if.reset_violations++;
      end
    end
  end

  // LLR HALF OWNERSHIP
  logic [1:0] llr_owned;
  logic running_half;

  for (genvar h = 0; h < 2; h++) begin : g_half
    assert property (@(posedge clk) disable iff (!tb_if.rst_ni)
        dec_llr_release && dec_llr_release_half == h |-> llr_owned[h])
    else $error("LLR half %0d released while not claimed", h);
  end

  assert property (@(posedge clk) disable iff (!tb_if.rst_ni)
      dec_llr_rd_en |-> llr_owned[dec_llr_rd_half])
  else $error("decoder reads LLR half %0d, which it has not claimed", dec_llr_rd_half);

  always_ff @(posedge clk or negedge tb_if.rst_ni) begin
    if (!tb_if.rst_ni) begin
      llr_owned <= '0;
      running_half <= 1'b0;
    end else begin
      if (dec_llr_claim) begin
        llr_owned[dec_llr_claim_half] <= 1'b1;
        running_half <= dec_llr_claim_half;
      end
      if (dec_llr_release) llr_owned[dec_llr_release_half] <= 1'b0;
    end
  end

  // The channel values are copied at the start of a block, so its half is free again
  // before the block is handed out.
  assert property (@(posedge clk) disable iff (!tb_if.rst_ni) $rose(
      tb_if.dec_out_valid
  ) |-> !llr_owned[running_half] || (dec_llr_release && dec_llr_release_half == running_half))
  else $error("decoded block handed out before its LLR half was released");

  // INTERNAL PROBES
  // Counts of the cases that crc_overlap and stall_mixed aim at, read by hierarchical
  // reference. Those tests require minimum counts, and every check of results stays on the
  // model and the ports. An iteration is tracked from the control's outputs rather than its
  // state register, because Verilator 5.052 reads a hierarchical enum constant as zero.
  logic iteration_open_q;  // from an iteration's start to the check of its copy or the end
  logic crc_hold;
  logic crc_hold_q;
  logic s2_stall;
  logic s2_stall_q;

  assign crc_hold = iteration_open_q && !u_dec.u_ctrl.sched_ctrl_busy_i &&
      !u_dec.u_ctrl.hd_ctrl_busy_i && u_dec.u_crc_chk.crc_ctrl_busy_o;
  assign s2_stall = u_dec.u_sched.s2_valid_q && u_dec.u_sched.s1_valid_q &&
      !u_dec.u_sched.advance && !u_dec.u_sched.ctrl_sched_flush_i;

  always @(posedge clk) begin
    if (tb_if.rst_ni !== 1'b1) begin
      iteration_open_q <= 1'b0;
      crc_hold_q <= 1'b0;
      s2_stall_q <= 1'b0;
    end else begin
      if (u_dec.u_ctrl.ctrl_sched_start_o) iteration_open_q <= 1'b1;
      else if (u_dec.u_ctrl.ctrl_crc_start_o || u_dec.u_ctrl.ctrl_crc_clear_o ||
               u_dec.u_ctrl.ctrl_sched_flush_o) iteration_open_q <= 1'b0;
      crc_hold_q <= crc_hold;
      s2_stall_q <= s2_stall;
      if (crc_hold) tb_if.crc_hold_cycles++;
      if (crc_hold && !crc_hold_q) tb_if.crc_holds++;
      if (s2_stall) tb_if.s2_stall_cycles++;
      if (s2_stall && !s2_stall_q) tb_if.s2_stalls++;
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle_count == cycle_limit) begin
      $display("TEST FAILED: watchdog, %0d cycles", cycle_limit);
      $fatal(1, "cycle limit reached");
    end
  end

  initial begin
    tb_env env;
    if (!$value$plusargs("max_cycles=%d", cycle_limit)) cycle_limit = 5_000_000;
    env = new(tb_if);
    env.run();
    $finish;
  end
endmodule
