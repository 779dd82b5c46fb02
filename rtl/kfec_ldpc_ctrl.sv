// Block and iteration control of the LDPC decoder: channel copy, iterations, early termination and hand-off.
module kfec_ldpc_ctrl
  import kfec_pkg::*;
#(
    parameter int unsigned MAX_Z = LDPC_Z_MAX
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic          [    NUM_TAGS-1:0] job_kill_i,
    // code blocks
    input  logic                             ldr_dec_cb_valid_i,
    output logic                             dec_ldr_cb_ready_o,
    input  kfec_cb_t                         ldr_dec_cb_i,
    // decoded blocks
    output logic                             dec_out_valid_o,
    input  logic                             out_dec_ready_i,
    output kfec_dec_out_t                    dec_out_block_o,
    input  logic                             out_dec_hd_release_i,
    output logic                             ctrl_busy_o,
    // LLR buffer ownership
    output logic                             dec_llr_claim_o,
    output logic                             dec_llr_claim_half_o,
    output logic                             dec_llr_release_o,
    output logic                             dec_llr_release_half_o,
    // block parameters, held while the block runs
    output logic          [    LDPC_Z_W-1:0] ctrl_z_o,
    output logic          [   LDPC_NB_W-1:0] ctrl_nb_o,
    output logic          [ LDPC_CIRC_W-1:0] ctrl_count_o,
    output logic          [   LDPC_NB_W-1:0] ctrl_kb_o,
    output logic          [       MAX_Z-1:0] ctrl_lane_mask_o,
    output logic          [LDPC_TABLE_W-1:0] ctrl_table_o,
    output logic                             ctrl_half_o,
    output logic          [         K_W-1:0] ctrl_k_o,
    output logic          [         F_W-1:0] ctrl_filler_o,
    output logic          [       CRC_W-1:0] ctrl_crc_poly_o,
    // channel copy
    output logic                             ctrl_chan_start_o,
    input  logic                             chan_ctrl_done_i,
    // iterations
    output logic                             ctrl_sched_start_o,
    output logic                             ctrl_sched_flush_o,
    output logic                             ctrl_first_iter_o,
    output logic                             ctrl_copy_o,             // decision copy written
    input  logic                             sched_ctrl_busy_i,
    input  logic                             hd_ctrl_busy_i,
    input  logic                             cnu_ctrl_parity_fail_i,
    input  logic                             cnu_ctrl_sign_change_i,
    // early-termination CRC
    output logic                             ctrl_crc_start_o,
    output logic                             ctrl_crc_clear_o,
    output logic                             ctrl_crc_copy_o,
    input  logic                             crc_ctrl_done_i,
    input  logic                             crc_ctrl_pass_i,
    // table buffer of a job whose last code block is handed off
    output logic                             ctrl_table_done_o,
    output logic          [       TAG_W-1:0] ctrl_table_done_tag_o
);

  typedef enum logic [2:0] {
    CTRL_IDLE,
    CTRL_COPY,  // channel LLRs into the APP memory
    CTRL_NEXT,  // at an iteration boundary
    CTRL_RUN,   // an iteration runs or drains
    CTRL_HAND   // decoded block offered to the output unit
  } ctrl_state_e;

  ctrl_state_e                     state_q;
  ctrl_state_e                     state_d;
  // Turbo and convolutional fields of the record are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  kfec_cb_t                        cb_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [      MAX_Z-1:0] lane_mask_q;
  logic          [HALF_ITER_W-1:0] iter_done_q;  // iterations completed
  logic                            last_copy_q;  // copy of the last completed iteration
  logic                            run_copy_q;  // copy of the running iteration
  logic                            parity_fail_q;
  logic                            sign_change_q;
  logic                            crc_open_q;  // a CRC check of the last completed copy runs
  logic                            crc_mode;
  logic                            cb_accept;
  logic                            accept_en_q;  // no record is taken in reset or the cycle it ends
  logic                            kill;

  // Copies held by the output unit, released in hand-out order
  logic          [            1:0] held_q;
  logic                            oldest_q;
  logic          [            1:0] held_d;
  logic                            oldest_d;
  logic                            hand_accept;

  logic                            free_copy_valid;
  logic                            free_copy;
  logic                            next_copy;
  logic                            next_copy_free;
  logic                            syndrome_stop;
  logic                            crc_pass_now;
  logic                            crc_wait;
  logic                            run_drained;
  logic                            start;
  logic                            flush;
  logic                            finish;
  logic                            finish_copy;
  logic                            finish_pass;
  logic                            release_q;
  kfec_dec_out_t                   out_q;

  // BLOCK ACCEPT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_en_q <= 1'b0;
    end else begin
      accept_en_q <= 1'b1;
    end
  end

  assign dec_ldr_cb_ready_o   = (state_q == CTRL_IDLE) && accept_en_q;
  assign cb_accept            = ldr_dec_cb_valid_i && dec_ldr_cb_ready_o;
  assign dec_llr_claim_o      = cb_accept;
  assign dec_llr_claim_half_o = ldr_dec_cb_i.half;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_q        <= '0;
      lane_mask_q <= '0;
    end else if (cb_accept) begin
      cb_q <= ldr_dec_cb_i;
      for (int unsigned r = 0; r < MAX_Z; r++) begin
        lane_mask_q[r] <= (LDPC_Z_W'(r) < ldr_dec_cb_i.ldpc_code.z);
      end
    end
  end

  assign crc_mode = (cb_q.et_mode == ET_CRC) && (cb_q.crc_sel != CRC_SEL_NONE);
  assign kill = job_kill_i[cb_q.tag];

  // COPY SELECTION
  assign free_copy_valid = !(held_q[0] && held_q[1]);
  assign free_copy = held_q[0];
  assign next_copy = (iter_done_q == '0) ? free_copy : !last_copy_q;
  assign next_copy_free = (iter_done_q == '0) ? free_copy_valid : !held_q[!last_copy_q];

  // BOUNDARY DECISIONS
  // The check of the copy of iteration t runs during iteration t + 1, which drains only
  // once the check is done, so iteration t + 2 never writes a copy under check.
  assign crc_pass_now = crc_ctrl_done_i && crc_ctrl_pass_i;
  assign crc_wait = crc_open_q && !crc_ctrl_done_i;
  assign syndrome_stop = (cb_q.et_mode == ET_HARD) && (iter_done_q != '0) && !parity_fail_q
      && !sign_change_q;
  assign run_drained = !sched_ctrl_busy_i && !hd_ctrl_busy_i && !crc_wait;

  always_comb begin
    state_d     = state_q;
    start       = 1'b0;
    flush       = 1'b0;
    finish      = 1'b0;
    finish_copy = last_copy_q;
    finish_pass = 1'b0;
    unique case (state_q)
      CTRL_IDLE: begin
        if (cb_accept) begin
          state_d = CTRL_COPY;
        end
      end
      CTRL_COPY: begin
        if (chan_ctrl_done_i) begin
          state_d = CTRL_NEXT;
        end
      end
      CTRL_NEXT: begin
        if (crc_pass_now) begin
          finish      = 1'b1;
          finish_pass = 1'b1;
        end else if (kill) begin
          if (iter_done_q != '0) begin
            finish = 1'b1;
          end else if (free_copy_valid) begin
            finish      = 1'b1;
            finish_copy = free_copy;
          end
        end else if (iter_done_q == HALF_ITER_W'(cb_q.max_iter)) begin
          finish = !crc_wait;
        end else if (syndrome_stop) begin
          finish = 1'b1;
        end else if (next_copy_free) begin
          start   = 1'b1;
          state_d = CTRL_RUN;
        end
      end
      CTRL_RUN: begin
        if (crc_pass_now) begin
          finish      = 1'b1;
          finish_pass = 1'b1;
          flush       = 1'b1;
        end else if (kill) begin
          // The table buffer of a killed job can be claimed again at once, so its iteration
          // stops reading the table here.
          flush   = 1'b1;
          state_d = CTRL_NEXT;
        end else if (run_drained) begin
          state_d = CTRL_NEXT;
        end
      end
      CTRL_HAND: begin
        if (out_dec_ready_i) begin
          state_d = CTRL_IDLE;
        end
      end
      default: begin
        state_d = CTRL_IDLE;
      end
    endcase
    if (finish) begin
      state_d = CTRL_HAND;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CTRL_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // ITERATION STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iter_done_q <= '0;
      last_copy_q <= 1'b0;
      run_copy_q  <= 1'b0;
    end else if (cb_accept) begin
      iter_done_q <= '0;
    end else if (start) begin
      run_copy_q <= next_copy;
    end else if ((state_q == CTRL_RUN) && (state_d == CTRL_NEXT) && !flush) begin
      iter_done_q <= iter_done_q + HALF_ITER_W'(1);
      last_copy_q <= run_copy_q;
    end
  end

  // Zero-syndrome flags of the running iteration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_fail_q <= 1'b0;
      sign_change_q <= 1'b0;
    end else if (start) begin
      parity_fail_q <= 1'b0;
      sign_change_q <= 1'b0;
    end else begin
      if (cnu_ctrl_parity_fail_i) parity_fail_q <= 1'b1;
      if (cnu_ctrl_sign_change_i) sign_change_q <= 1'b1;
    end
  end

  // EARLY-TERMINATION CRC
  // The copy just completed is checked while the next iteration runs.
  assign ctrl_crc_start_o = crc_mode && (state_q == CTRL_RUN) && (state_d == CTRL_NEXT) && !flush;
  assign ctrl_crc_copy_o  = run_copy_q;
  assign ctrl_crc_clear_o = finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_open_q <= 1'b0;
    end else if (ctrl_crc_start_o) begin
      crc_open_q <= 1'b1;
    end else if (finish || crc_ctrl_done_i) begin
      crc_open_q <= 1'b0;
    end
  end

  // HAND-OFF
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q     <= '0;
      release_q <= 1'b0;
    end else begin
      release_q <= (state_q == CTRL_COPY) && chan_ctrl_done_i;
      if (finish) begin
        out_q <= '{
            tag: cb_q.tag,
            copy: finish_copy,
            k: cb_q.k,
            filler: cb_q.filler,
            crc_sel: cb_q.crc_sel,
            et_crc_pass: finish_pass,
            half_iters: iter_done_q,
            cb_index: cb_q.cb_index,
            first: cb_q.first,
            last: cb_q.last
        };
      end
    end
  end

  assign dec_out_valid_o        = (state_q == CTRL_HAND);
  assign dec_out_block_o        = out_q;
  assign dec_llr_release_o      = release_q;
  assign dec_llr_release_half_o = cb_q.half;
  assign ctrl_busy_o            = (state_q != CTRL_IDLE) || release_q;

  // HELD COPIES
  assign hand_accept            = dec_out_valid_o && out_dec_ready_i;

  always_comb begin
    held_d   = held_q;
    oldest_d = oldest_q;
    if (out_dec_hd_release_i) begin
      held_d[oldest_q] = 1'b0;
      oldest_d         = !oldest_q;
    end
    if (hand_accept) begin
      if (held_d == '0) begin
        oldest_d = out_q.copy;
      end
      held_d[out_q.copy] = 1'b1;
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

  assign ctrl_table_done_o     = hand_accept && cb_q.last;
  assign ctrl_table_done_tag_o = cb_q.tag;

  // BLOCK OUTPUTS
  assign ctrl_z_o              = cb_q.ldpc_code.z;
  assign ctrl_nb_o             = cb_q.ldpc_code.nb;
  assign ctrl_count_o          = cb_q.ldpc_code.circulants;
  assign ctrl_kb_o             = cb_q.ldpc_code.nb - LDPC_NB_W'(cb_q.ldpc_code.mb);
  assign ctrl_lane_mask_o      = lane_mask_q;
  assign ctrl_table_o          = cb_q.ldpc_table;
  assign ctrl_half_o           = cb_q.half;
  assign ctrl_k_o              = cb_q.k;
  assign ctrl_filler_o         = cb_q.filler;
  assign ctrl_crc_poly_o       = cb_q.crc_poly;
  assign ctrl_chan_start_o     = cb_accept;
  assign ctrl_sched_start_o    = start;
  assign ctrl_sched_flush_o    = flush;
  assign ctrl_first_iter_o     = (iter_done_q == '0);
  assign ctrl_copy_o           = run_copy_q;

endmodule
