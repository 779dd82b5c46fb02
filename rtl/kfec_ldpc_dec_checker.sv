// Stream, table-ownership and decision-copy checks of the LDPC decoder, bound into kfec_ldpc_dec.
module kfec_ldpc_dec_checker
  import kfec_pkg::*;
#(
    parameter int unsigned MAX_Z = LDPC_Z_MAX
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_TAGS-1:0] job_kill_i,
    input logic [NUM_TAGS-1:0] job_retire_i,
    input logic fetch_ldpc_alloc_valid_i,
    input logic ldpc_fetch_alloc_ready_o,
    input logic [TAG_W-1:0] fetch_ldpc_alloc_tag_i,
    input logic [LDPC_TABLE_W-1:0] ldpc_fetch_alloc_index_o,
    input logic fetch_ldpc_entry_wr_en_i,
    input logic [LDPC_TABLE_W-1:0] fetch_ldpc_entry_wr_table_i,
    input logic fetch_ldpc_free_i,
    input logic [LDPC_TABLE_W-1:0] fetch_ldpc_free_index_i,
    input logic ldr_dec_cb_valid_i,
    input logic dec_ldr_cb_ready_o,
    input kfec_cb_t ldr_dec_cb_i,
    input logic dec_out_valid_o,
    input logic out_dec_ready_i,
    input kfec_dec_out_t dec_out_block_o,
    input logic out_dec_hd_rd_en_i,
    input logic out_dec_hd_rd_copy_i,
    input logic dec_out_hd_rd_valid_o,
    input logic out_dec_hd_release_i,
    input logic dec_busy_o,
    input logic dec_llr_claim_o,
    input logic dec_llr_claim_half_o,
    input logic dec_llr_release_o,
    input logic dec_llr_release_half_o,
    input logic dec_llr_rd_en_o,
    input logic dec_llr_rd_half_o,
    input logic [LDPC_TABLE_W-1:0] ctrl_table,
    input logic ctrl_chan_start,
    input logic chan_busy,  // reads issued or returning
    input logic ctrl_sched_start,
    input logic ctrl_table_done,
    input logic [TAG_W-1:0] ctrl_table_done_tag,
    input logic ctrl_crc_start,
    input logic ctrl_crc_copy,
    input logic crc_ctrl_busy,
    input logic crc_ctrl_done,
    input logic crc_ctrl_pass,
    input logic crc_hd_rd_en,
    input logic crc_hd_rd_copy,
    input logic sched_ctrl_busy,
    input logic hd_ctrl_busy,
    input logic hd_wr_valid,  // a decision write
    input logic hd_wr_copy,
    input logic sched_table_rd_en,
    input logic [LDPC_NUM_TABLES-1:0] table_owned_q,
    input logic [LDPC_NUM_TABLES-1:0][TAG_W-1:0] table_tag_q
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

  logic [       1:0] held_q;  // model of the copies the output unit holds
  logic              oldest_q;
  logic [       1:0] held_d;
  logic              oldest_d;
  logic              llr_owned_q;
  logic              block_open_q;  // a code block is in the decoder
  logic [ TAG_W-1:0] block_tag_q;
  logic [ITER_W-1:0] block_max_iter_q;
  logic              crc_open_q;  // a CRC check runs, of crc_copy_q
  logic              crc_copy_q;
  logic              killed_q;  // the block's tag was killed
  logic              cb_crc_mode;
  logic              block_crc_mode_q;  // CRC early termination
  logic              block_syndrome_q;  // zero-syndrome early termination
  logic              llr_half_q;  // half claimed
  logic              last_wr_copy_q;  // copy of the last decision write
  logic              passed_q;  // a CRC check passed, of passed_copy_q
  logic              passed_copy_q;

  // KNOWN CONTROLS
  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !$isunknown(
      {
        ldpc_fetch_alloc_ready_o,
        dec_ldr_cb_ready_o,
        dec_out_valid_o,
        dec_out_hd_rd_valid_o,
        dec_busy_o,
        dec_llr_claim_o,
        dec_llr_release_o,
        dec_llr_release_half_o,
        dec_llr_rd_en_o,
        dec_llr_rd_half_o,
        ldpc_fetch_alloc_index_o
      }
  ))
  else $error("LDPC decoder control output is unknown");

  a_out_block_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_out_valid_o |-> !$isunknown(
      dec_out_block_o
  ))
  else $error("decoded-block record is unknown");

  a_claim_half_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_llr_claim_o |-> !$isunknown(
      dec_llr_claim_half_o
  ))
  else $error("claimed LLR half is unknown");

  // UNIT ACTIVITY
  // The channel copy, the iterations and the CRC check never overlap where the block
  // control keeps them apart, and nothing runs once the block is offered.
  a_chan_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ctrl_chan_start |-> !chan_busy)
  else $error("channel copy started while one runs");

  a_chan_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    chan_busy |-> block_open_q && !sched_ctrl_busy && !hd_ctrl_busy && !crc_ctrl_busy
      && !dec_out_valid_o)
  else $error("channel copy runs beside an iteration, a CRC check or a hand-out");

  a_quiet_at_hand_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_out_valid_o |-> !sched_ctrl_busy && !hd_ctrl_busy && !crc_ctrl_busy && !crc_ctrl_done)
  else $error("decoded block offered with an iteration or a CRC check running");

  // CODE-BLOCK STREAM
  a_cb_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ldr_dec_cb_valid_i && !dec_ldr_cb_ready_o |=> ldr_dec_cb_valid_i && $stable(
      ldr_dec_cb_i
  ))
  else $error("code-block record changed or dropped before it was accepted");

  a_cb_ldpc :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ldr_dec_cb_valid_i |-> ldr_dec_cb_i.ldpc && !ldr_dec_cb_i.conv)
  else $error("code block of another decoder sent to the LDPC decoder");

  a_cb_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ldr_dec_cb_valid_i |-> (ldr_dec_cb_i.ldpc_code.z >= LDPC_Z_W'(LDPC_Z_MIN))
      && (ldr_dec_cb_i.ldpc_code.z <= LDPC_Z_W'(MAX_Z))
      && (ldr_dec_cb_i.ldpc_code.nb <= LDPC_NB_W'(LDPC_NB_MAX))
      && (ldr_dec_cb_i.ldpc_code.mb >= LDPC_MB_W'(LDPC_MB_MIN))
      && (ldr_dec_cb_i.ldpc_code.mb <= LDPC_MB_W'(LDPC_MB_MAX))
      && (LDPC_NB_W'(ldr_dec_cb_i.ldpc_code.mb) < ldr_dec_cb_i.ldpc_code.nb)
      && (ldr_dec_cb_i.ldpc_code.nb - LDPC_NB_W'(ldr_dec_cb_i.ldpc_code.mb)
        <= LDPC_NB_W'(LDPC_KB_MAX))
      && (ldr_dec_cb_i.ldpc_code.circulants != '0)
      && (ldr_dec_cb_i.ldpc_code.circulants <= LDPC_CIRC_W'(LDPC_CIRC_MAX))
      && (ldr_dec_cb_i.max_iter >= ITER_W'(1)) && (ldr_dec_cb_i.max_iter <= ITER_W'(ITER_MAX)))
  else $error("code-block record outside the code limits");

  // DECODED-BLOCK STREAM
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_out_valid_o && !out_dec_ready_i |=> dec_out_valid_o && $stable(
      dec_out_block_o
  ))
  else $error("decoded-block record changed or dropped before it was accepted");

  a_out_iterations :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_out_valid_o |-> dec_out_block_o.half_iters <= HALF_ITER_W'(block_max_iter_q))
  else $error("decoded block reports %0d iterations", dec_out_block_o.half_iters);

  a_out_iterations_min :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_out_valid_o && !killed_q && !job_kill_i[block_tag_q]
      |-> dec_out_block_o.half_iters >= HALF_ITER_W'(1))
  else $error("decoded block handed off before its first iteration");

  a_iterations_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_out_valid_o && !block_crc_mode_q && !block_syndrome_q && !killed_q
      && !job_kill_i[block_tag_q] |-> dec_out_block_o.half_iters == HALF_ITER_W'(block_max_iter_q))
  else
    $error(
        "block without early termination used %0d of %0d iterations",
        dec_out_block_o.half_iters,
        block_max_iter_q
    );

  a_pass_in_crc_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_out_valid_o && dec_out_block_o.et_crc_pass |-> block_crc_mode_q)
  else $error("CRC pass reported for a block outside CRC mode");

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

  // DECISION COPIES
  // A copy is never written while the output unit holds it or a CRC check reads it, and
  // each read port serves one reader per cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_open_q <= 1'b0;
      crc_copy_q <= 1'b0;
    end else if (ctrl_crc_start) begin
      crc_open_q <= 1'b1;
      crc_copy_q <= ctrl_crc_copy;
    end else if (!crc_ctrl_busy) begin
      crc_open_q <= 1'b0;
    end
  end

  a_write_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    hd_wr_valid |-> !held_q[hd_wr_copy])
  else $error("decisions written into held copy %0d", hd_wr_copy);

  a_write_not_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    hd_wr_valid && crc_open_q |-> hd_wr_copy != crc_copy_q)
  else $error("decisions written into copy %0d under its CRC check", hd_wr_copy);

  a_crc_reads_own_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    crc_hd_rd_en |-> !held_q[crc_hd_rd_copy] && !out_dec_hd_rd_en_i && crc_open_q
      && (crc_hd_rd_copy == crc_copy_q))
  else $error("CRC check reads copy %0d while another unit uses the port or copy", crc_hd_rd_copy);

  a_crc_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ctrl_crc_start |-> !crc_ctrl_busy)
  else $error("CRC check started while one runs");

  a_crc_start_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ctrl_crc_start |-> block_crc_mode_q && (ctrl_crc_copy == last_wr_copy_q))
  else $error("CRC check of copy %0d started, not the copy just written", ctrl_crc_copy);

  a_crc_done_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    crc_ctrl_done |-> crc_open_q)
  else $error("CRC verdict without a check");

  // The check reads a word over two cycles from its data register.
  a_crc_reads_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    crc_hd_rd_en |=> !crc_hd_rd_en)
  else $error("CRC check read two words in successive cycles");

  // A passing verdict hands out the copy that was checked, untouched since.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_wr_copy_q <= 1'b0;
      passed_q       <= 1'b0;
      passed_copy_q  <= 1'b0;
    end else begin
      if (hd_wr_valid) begin
        last_wr_copy_q <= hd_wr_copy;
      end
      if (crc_ctrl_done && crc_ctrl_pass) begin
        passed_q      <= 1'b1;
        passed_copy_q <= crc_copy_q;
      end else if ((dec_out_valid_o && out_dec_ready_i)
          || (ldr_dec_cb_valid_i && dec_ldr_cb_ready_o)) begin
        passed_q <= 1'b0;
      end
    end
  end

  a_pass_hands_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_out_valid_o && dec_out_block_o.et_crc_pass |-> passed_q
      && (dec_out_block_o.copy == passed_copy_q))
  else $error("passing block handed out in copy %0d, not the checked copy", dec_out_block_o.copy);

  a_passed_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    hd_wr_valid && passed_q |-> hd_wr_copy != passed_copy_q)
  else $error("decisions written into copy %0d after it passed its CRC check", hd_wr_copy);

  a_hand_out_last_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_out_valid_o && !dec_out_block_o.et_crc_pass && !killed_q && !job_kill_i[block_tag_q]
      |-> dec_out_block_o.copy == last_wr_copy_q)
  else
    $error(
        "block handed out in copy %0d, not the copy of its last iteration", dec_out_block_o.copy
    );

  // LLR HALF
  assign cb_crc_mode = (ldr_dec_cb_i.et_mode == ET_CRC) && (ldr_dec_cb_i.crc_sel != CRC_SEL_NONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llr_owned_q      <= 1'b0;
      block_open_q     <= 1'b0;
      block_tag_q      <= '0;
      block_max_iter_q <= '0;
      block_crc_mode_q <= 1'b0;
      block_syndrome_q <= 1'b0;
      llr_half_q       <= 1'b0;
      killed_q         <= 1'b0;
    end else begin
      if (dec_llr_claim_o) begin
        llr_owned_q <= 1'b1;
      end else if (dec_llr_release_o) begin
        llr_owned_q <= 1'b0;
      end
      if (ldr_dec_cb_valid_i && dec_ldr_cb_ready_o) begin
        block_open_q     <= 1'b1;
        block_tag_q      <= ldr_dec_cb_i.tag;
        block_max_iter_q <= ldr_dec_cb_i.max_iter;
        block_crc_mode_q <= cb_crc_mode;
        block_syndrome_q <= (ldr_dec_cb_i.et_mode == ET_HARD);
        llr_half_q       <= ldr_dec_cb_i.half;
        killed_q         <= 1'b0;
      end else if (dec_out_valid_o && out_dec_ready_i) begin
        block_open_q <= 1'b0;
      end
      if (block_open_q && job_kill_i[block_tag_q]) begin
        killed_q <= 1'b1;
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
    dec_out_valid_o |-> !llr_owned_q)
  else $error("decoded block offered while its LLR half is still claimed");

  a_llr_read_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_llr_rd_en_o |-> llr_owned_q && (dec_llr_rd_half_o == llr_half_q))
  else $error("LLR half %0d read without its claim", dec_llr_rd_half_o);

  a_release_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    dec_llr_release_o |-> dec_llr_release_half_o == llr_half_q)
  else $error("LLR half %0d released, not the half claimed", dec_llr_release_half_o);

  // The decoder drops a killed block only at its next step, and relies on the kill lasting
  // until the block is handed out.
  a_kill_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    block_open_q && killed_q |-> job_kill_i[block_tag_q])
  else $error("kill of tag %0d ended while its block is in the decoder", block_tag_q);

  a_iteration_after_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ctrl_sched_start |-> (!llr_owned_q || dec_llr_release_o) && !sched_ctrl_busy && !hd_ctrl_busy)
  else $error("iteration started before the channel copy or the last iteration finished");

  // TABLE BUFFERS
  // A buffer is claimed only when free, a free names a claimed buffer, the fetch writes only
  // claimed buffers, and a code block decodes from a buffer its own tag holds. Once the tag
  // is killed the buffer can be claimed again, and the decoder stops reading it.
  a_alloc_free_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_ldpc_alloc_valid_i && ldpc_fetch_alloc_ready_o
      |-> !table_owned_q[ldpc_fetch_alloc_index_o])
  else $error("table buffer %0d granted while held", ldpc_fetch_alloc_index_o);

  a_alloc_index_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ldpc_fetch_alloc_ready_o |-> !table_owned_q[ldpc_fetch_alloc_index_o])
  else $error("table buffer %0d offered while held", ldpc_fetch_alloc_index_o);

  a_table_done_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ctrl_table_done && !killed_q && !job_kill_i[block_tag_q]
      |-> table_owned_q[ctrl_table] && (table_tag_q[ctrl_table] == ctrl_table_done_tag)
      && (ctrl_table_done_tag == block_tag_q))
  else
    $error(
        "last code block of tag %0d frees table buffer %0d it does not hold",
        ctrl_table_done_tag,
        ctrl_table
    );

  a_alloc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_ldpc_alloc_valid_i && !ldpc_fetch_alloc_ready_o |=> fetch_ldpc_alloc_valid_i
      && $stable(
      fetch_ldpc_alloc_tag_i
  ))
  else $error("table buffer request changed or dropped before it was granted");

  a_free_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_ldpc_free_i |-> table_owned_q[fetch_ldpc_free_index_i])
  else $error("free of table buffer %0d that is not held", fetch_ldpc_free_index_i);

  a_entry_write_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_ldpc_entry_wr_en_i |-> table_owned_q[fetch_ldpc_entry_wr_table_i])
  else $error("entry written into table buffer %0d that is not held", fetch_ldpc_entry_wr_table_i);

  a_cb_table_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ldr_dec_cb_valid_i && dec_ldr_cb_ready_o && !job_kill_i[ldr_dec_cb_i.tag]
      |-> table_owned_q[ldr_dec_cb_i.ldpc_table]
      && (table_tag_q[ldr_dec_cb_i.ldpc_table] == ldr_dec_cb_i.tag))
  else
    $error(
        "code block of tag %0d decodes from table buffer %0d it does not hold",
        ldr_dec_cb_i.tag,
        ldr_dec_cb_i.ldpc_table
    );

  a_table_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    sched_table_rd_en && !killed_q && !job_kill_i[block_tag_q]
      |-> table_owned_q[ctrl_table] && (table_tag_q[ctrl_table] == block_tag_q))
  else $error("table buffer %0d read without its tag holding it", ctrl_table);

  a_table_read_killed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    sched_table_rd_en |-> !killed_q)
  else $error("table buffer read after the kill of its tag");

  a_table_not_rewritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    fetch_ldpc_entry_wr_en_i && block_open_q && !killed_q && !job_kill_i[block_tag_q]
      |-> fetch_ldpc_entry_wr_table_i != ctrl_table)
  else $error("table buffer %0d rewritten under its code block", ctrl_table);

  for (genvar i = 0; i < LDPC_NUM_TABLES; i++) begin : g_table
    a_freed_on_kill :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      table_owned_q[i] && (job_kill_i[table_tag_q[i]] || job_retire_i[table_tag_q[i]])
        |=> !table_owned_q[i] || $changed(
        table_tag_q[i]
    ))
    else $error("table buffer %0d outlives its tag", i);
  end

  // ITERATION BOUND
  // Every read waits at most for the write-back of the layer before, so an iteration
  // ends well within this bound whatever the table order.
  localparam int unsigned ITERATION_CYCLES_MAX = 1024;
  localparam int unsigned CYCLE_W = $clog2(ITERATION_CYCLES_MAX + 2);

  logic [CYCLE_W-1:0] run_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_cycles_q <= '0;
    end else if (ctrl_sched_start || !sched_ctrl_busy) begin
      run_cycles_q <= '0;
    end else if (run_cycles_q != '1) begin
      run_cycles_q <= run_cycles_q + CYCLE_W'(1);
    end
  end

  a_iteration_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    run_cycles_q <= CYCLE_W'(ITERATION_CYCLES_MAX))
  else $error("iteration runs past %0d cycles", ITERATION_CYCLES_MAX);

  // IDLE
  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !dec_busy_o |-> !sched_ctrl_busy && !hd_ctrl_busy && !crc_ctrl_busy && !block_open_q
      && (table_owned_q == '0))
  else $error("decoder idle with work in flight");

endmodule

bind kfec_ldpc_dec kfec_ldpc_dec_checker #(
    .MAX_Z(MAX_Z)
) u_ldpc_dec_checker (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .job_kill_i                 (job_kill_i),
    .job_retire_i               (job_retire_i),
    .fetch_ldpc_alloc_valid_i   (fetch_ldpc_alloc_valid_i),
    .ldpc_fetch_alloc_ready_o   (ldpc_fetch_alloc_ready_o),
    .fetch_ldpc_alloc_tag_i     (fetch_ldpc_alloc_tag_i),
    .ldpc_fetch_alloc_index_o   (ldpc_fetch_alloc_index_o),
    .fetch_ldpc_entry_wr_en_i   (fetch_ldpc_entry_wr_en_i),
    .fetch_ldpc_entry_wr_table_i(fetch_ldpc_entry_wr_table_i),
    .fetch_ldpc_free_i          (fetch_ldpc_free_i),
    .fetch_ldpc_free_index_i    (fetch_ldpc_free_index_i),
    .ldr_dec_cb_valid_i         (ldr_dec_cb_valid_i),
    .dec_ldr_cb_ready_o         (dec_ldr_cb_ready_o),
    .ldr_dec_cb_i               (ldr_dec_cb_i),
    .dec_out_valid_o            (dec_out_valid_o),
    .out_dec_ready_i            (out_dec_ready_i),
    .dec_out_block_o            (dec_out_block_o),
    .out_dec_hd_rd_en_i         (out_dec_hd_rd_en_i),
    .out_dec_hd_rd_copy_i       (out_dec_hd_rd_copy_i),
    .dec_out_hd_rd_valid_o      (dec_out_hd_rd_valid_o),
    .out_dec_hd_release_i       (out_dec_hd_release_i),
    .dec_busy_o                 (dec_busy_o),
    .dec_llr_claim_o            (dec_llr_claim_o),
    .dec_llr_claim_half_o       (dec_llr_claim_half_o),
    .dec_llr_release_o          (dec_llr_release_o),
    .dec_llr_release_half_o     (dec_llr_release_half_o),
    .dec_llr_rd_en_o            (dec_llr_rd_en_o),
    .dec_llr_rd_half_o          (dec_llr_rd_half_o),
    .ctrl_table                 (ctrl_table),
    .ctrl_chan_start            (ctrl_chan_start),
    .chan_busy                  (u_chan.active_q || (|u_chan.return_valid_q)),
    .ctrl_sched_start           (ctrl_sched_start),
    .ctrl_table_done            (ctrl_table_done),
    .ctrl_table_done_tag        (ctrl_table_done_tag),
    .ctrl_crc_start             (ctrl_crc_start),
    .ctrl_crc_copy              (ctrl_crc_copy),
    .crc_ctrl_busy              (crc_ctrl_busy),
    .crc_ctrl_done              (crc_ctrl_done),
    .crc_ctrl_pass              (crc_ctrl_pass),
    .crc_hd_rd_en               (crc_hd_rd_en),
    .crc_hd_rd_copy             (crc_hd_rd_copy),
    .sched_ctrl_busy            (sched_ctrl_busy),
    .hd_ctrl_busy               (hd_ctrl_busy),
    .hd_wr_valid                (u_hd.d2_valid_q),
    .hd_wr_copy                 (u_hd.d2_copy_q),
    .sched_table_rd_en          (sched_table_rd_en),
    .table_owned_q              (u_table.owned_q),
    .table_tag_q                (u_table.tag_q)
);
