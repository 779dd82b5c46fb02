// Half-iteration sequencing, early termination and hand-off of the turbo decoder.
module kfec_iter_ctrl
  import kfec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_TAGS-1:0] job_kill_i,
    // code blocks
    input logic ldr_dec_cb_valid_i,
    output logic dec_ldr_cb_ready_o,
    input kfec_cb_t ldr_dec_cb_i,
    // decoded blocks
    output logic dec_out_valid_o,
    input logic out_dec_ready_i,
    output kfec_dec_out_t dec_out_block_o,
    input logic out_dec_hd_release_i,
    output logic dec_busy_o,
    // LLR buffer ownership
    output logic dec_llr_claim_o,
    output logic dec_llr_claim_half_o,
    output logic dec_llr_release_o,
    output logic dec_llr_release_half_o,
    // block parameters, held while the block runs
    output logic [K_W-1:0] ctrl_dec_k_o,
    output logic [K_W-1:0] ctrl_dec_f1_o,
    output logic [K_W-1:0] ctrl_dec_f2_o,
    output logic ctrl_dec_half_o,
    output logic [F_W-1:0] ctrl_dec_filler_o,
    output logic [CRC_W-1:0] ctrl_dec_crc_poly_o,
    output kfec_logmap_t ctrl_dec_logmap_o,
    // half-iteration control
    output logic ctrl_dec_start_o,  // pulse: start half-iteration h_q + 1
    output logic ctrl_dec_clear_o,  // pulse: abandon the running half-iteration
    output logic ctrl_dec_code_o,  // 0: code 1, 1: code 2
    output logic ctrl_dec_first_o,  // first half-iteration, no a-priori values
    output logic ctrl_dec_nii_valid_o,  // NII vectors of this code were stored
    output logic ctrl_dec_copy_o,  // hard-decision copy written
    input logic dec_ctrl_busy_i,  // fetch or engines hold work
    input logic dec_ctrl_changed_i,  // a decision differs from its reference
    // early-termination CRC
    output logic ctrl_crc_start_o,
    output logic ctrl_crc_clear_o,
    output logic ctrl_crc_copy_o,
    input logic crc_ctrl_done_i,
    input logic crc_ctrl_pass_i
);

  localparam int unsigned HARD_MIN_HALF = 4;  // first unchanged-decision check, iteration 2

  typedef enum logic [1:0] {
    CTRL_IDLE,
    CTRL_NEXT,  // at a half-iteration boundary
    CTRL_RUN,   // a half-iteration runs or drains
    CTRL_HAND   // decoded block offered to the output unit
  } ctrl_state_e;

  ctrl_state_e                     state_q;
  ctrl_state_e                     state_d;
  // The conv flag of the record is only checked, never used.
  /* verilator lint_off UNUSEDSIGNAL */
  kfec_cb_t                        cb_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [HALF_ITER_W-1:0] half_done_q;  // half-iterations completed
  logic          [HALF_ITER_W-1:0] half_max;
  logic                            last_copy_q;  // copy of the last completed half-iteration
  logic                            run_copy_q;  // copy of the running half-iteration
  logic                            changed_q;
  logic                            crc_open_q;  // a CRC check of the last completed copy runs
  logic                            crc_mode;
  logic                            cb_accept;
  logic                            accept_en_q;  // no record is taken in reset or the cycle it ends
  logic                            kill;

  // Copies held by the output unit, released in hand-out order.
  logic          [            1:0] held_q;
  logic                            oldest_q;
  logic          [            1:0] held_d;
  logic                            oldest_d;
  logic                            hand_accept;

  logic                            free_copy_valid;
  logic                            free_copy;
  logic                            next_copy;
  logic                            next_copy_free;
  logic                            hard_stop;
  logic                            crc_pass_now;
  logic                            crc_wait;
  logic                            run_drained;
  logic                            start;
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
      cb_q <= '0;
    end else if (cb_accept) begin
      cb_q <= ldr_dec_cb_i;
    end
  end

  assign half_max = {cb_q.max_iter, 1'b0};
  assign crc_mode = (cb_q.et_mode == ET_CRC) && (cb_q.crc_sel != CRC_SEL_NONE);
  assign kill = job_kill_i[cb_q.tag];

  // COPY SELECTION
  assign free_copy_valid = !(held_q[0] && held_q[1]);
  assign free_copy = held_q[0];
  assign next_copy = (half_done_q == '0) ? free_copy : !last_copy_q;
  assign next_copy_free = (half_done_q == '0) ? free_copy_valid : !held_q[!last_copy_q];

  // BOUNDARY DECISIONS
  assign crc_pass_now = crc_ctrl_done_i && crc_ctrl_pass_i;
  assign crc_wait = crc_open_q && !crc_ctrl_done_i;
  assign hard_stop    = (cb_q.et_mode == ET_HARD) && !half_done_q[0]
      && (half_done_q >= HALF_ITER_W'(HARD_MIN_HALF)) && !changed_q;
  assign run_drained = !dec_ctrl_busy_i && !crc_wait;

  always_comb begin
    state_d     = state_q;
    start       = 1'b0;
    finish      = 1'b0;
    finish_copy = last_copy_q;
    finish_pass = 1'b0;
    unique case (state_q)
      CTRL_IDLE: begin
        if (cb_accept) begin
          state_d = CTRL_NEXT;
        end
      end
      CTRL_NEXT: begin
        if (crc_pass_now) begin
          finish      = 1'b1;
          finish_pass = 1'b1;
        end else if (kill) begin
          if (half_done_q != '0) begin
            finish = 1'b1;
          end else if (free_copy_valid) begin
            finish      = 1'b1;
            finish_copy = free_copy;
          end
        end else if (half_done_q == half_max) begin
          finish = !crc_wait;
        end else if (hard_stop) begin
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

  // HALF-ITERATION STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_done_q <= '0;
      last_copy_q <= 1'b0;
      run_copy_q  <= 1'b0;
    end else if (cb_accept) begin
      half_done_q <= '0;
    end else if (start) begin
      run_copy_q <= next_copy;
    end else if ((state_q == CTRL_RUN) && (state_d == CTRL_NEXT)) begin
      half_done_q <= half_done_q + HALF_ITER_W'(1);
      last_copy_q <= run_copy_q;
    end
  end

  // Decisions are compared only in interleaved half-iterations from iteration 2 on; before
  // that the reference bits were never written.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      changed_q <= 1'b0;
    end else if (start) begin
      changed_q <= 1'b0;
    end else if ((state_q == CTRL_RUN) && half_done_q[0]
        && (half_done_q >= HALF_ITER_W'(HARD_MIN_HALF - 1))) begin
      changed_q <= changed_q || dec_ctrl_changed_i;
    end
  end

  // EARLY-TERMINATION CRC
  // The copy just completed is checked while the next half-iteration runs.
  assign ctrl_crc_start_o = crc_mode && (state_q == CTRL_RUN) && (state_d == CTRL_NEXT);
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
      release_q <= finish;
      if (finish) begin
        out_q <= '{
            tag: cb_q.tag,
            copy: finish_copy,
            k: cb_q.k,
            filler: cb_q.filler,
            crc_sel: cb_q.crc_sel,
            et_crc_pass: finish_pass,
            half_iters: half_done_q,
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
  assign dec_busy_o             = (state_q != CTRL_IDLE);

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

  // HALF-ITERATION OUTPUTS
  assign ctrl_dec_k_o         = cb_q.k;
  assign ctrl_dec_f1_o        = cb_q.f1;
  assign ctrl_dec_f2_o        = cb_q.f2;
  assign ctrl_dec_half_o      = cb_q.half;
  assign ctrl_dec_filler_o    = cb_q.filler;
  assign ctrl_dec_crc_poly_o  = cb_q.crc_poly;
  assign ctrl_dec_logmap_o    = cb_q.logmap;
  assign ctrl_dec_start_o     = start;
  assign ctrl_dec_clear_o     = finish && (state_q == CTRL_RUN);
  assign ctrl_dec_code_o      = half_done_q[0];
  assign ctrl_dec_first_o     = (half_done_q == '0);
  assign ctrl_dec_nii_valid_o = (half_done_q >= HALF_ITER_W'(2));
  assign ctrl_dec_copy_o      = run_copy_q;

endmodule
