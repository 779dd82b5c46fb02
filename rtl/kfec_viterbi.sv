// Tail-biting Viterbi decoder of convolutional code blocks, three wrap-around passes.
module kfec_viterbi
  import kfec_pkg::*;
  import kfec_viterbi_pkg::*;
#(
    parameter  int unsigned MAX_K       = CC_K_MAX,
    localparam int unsigned SYS_OFFSETS = 2          // one per parity bank
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic          [    NUM_TAGS-1:0]                   job_kill_i,
    // code blocks from the loader
    input  logic                                               ldr_vit_cb_valid_i,
    output logic                                               vit_ldr_cb_ready_o,
    input  kfec_cb_t                                           ldr_vit_cb_i,
    // LLR input buffer
    output logic                                               vit_llr_claim_o,
    output logic                                               vit_llr_claim_half_o,
    output logic                                               vit_llr_release_o,
    output logic                                               vit_llr_release_half_o,
    output logic                                               vit_llr_rd_en_o,
    output logic                                               vit_llr_rd_half_o,
    output logic          [ SYS_OFFSETS-1:0][LLR_OFFSET_W-1:0] vit_llr_rd_sys_offset_o,
    output logic          [LLR_OFFSET_W-1:0]                   vit_llr_rd_par_offset_o,
    input  logic          [   LLR_BANKS-1:0][       LLR_W-1:0] llr_vit_rd_sys_data_i,
    input  logic          [   LLR_BANKS-1:0][     2*LLR_W-1:0] llr_vit_rd_par_data_i,
    // decoded blocks to the output unit
    output logic                                               vit_out_valid_o,
    input  logic                                               out_vit_ready_i,
    output kfec_dec_out_t                                      vit_out_block_o,
    input  logic                                               out_vit_hd_rd_en_i,
    input  logic          [   HD_ADDR_W-1:0]                   out_vit_hd_rd_addr_i,
    output logic                                               vit_out_hd_rd_valid_o,
    output logic          [   HD_WORD_W-1:0]                   vit_out_hd_rd_data_o,
    input  logic                                               out_vit_hd_release_i,
    output logic                                               vit_busy_o
);

  localparam int unsigned POS_W = $clog2(MAX_K);
  localparam int unsigned OFFSET_W = $clog2((MAX_K + 1) / 2);
  localparam int unsigned LLR_BANK_W = $clog2(LLR_BANKS);
  localparam int unsigned SURV_DEPTH = MAX_K + VIT_TRACEBACK;
  localparam int unsigned SURV_ADDR_W = $clog2(SURV_DEPTH);
  localparam int unsigned HD_BIT_W = $clog2(HD_WORD_W);
  localparam int unsigned BITS_DEPTH = (MAX_K + HD_WORD_W - 1) / HD_WORD_W;
  localparam int unsigned BITS_ADDR_W = (BITS_DEPTH > 1) ? $clog2(BITS_DEPTH) : 1;
  localparam logic [POS_W-1:0] PASS3_LAST = POS_W'(VIT_TRACEBACK - 1);

  typedef enum logic [2:0] {
    VIT_IDLE,
    VIT_RUN,    // LLR reads of the three passes
    VIT_DRAIN,  // last steps in the branch-metric and ACS stages
    VIT_BEST,   // best-state search
    VIT_WAIT,   // until the output unit gives the bit memory back
    VIT_TRACE,
    VIT_HAND    // decoded block offered to the output unit
  } vit_state_e;

  typedef enum logic [1:0] {
    PASS_1,
    PASS_2,
    PASS_3
  } vit_pass_e;

  // CONTROL
  vit_state_e state_q;
  vit_state_e state_d;
  logic cb_accept;
  logic hand_accept;
  logic block_killed;
  logic abandon;
  logic abandon_q;  // killed since accept
  logic held_q;  // the output unit holds the bit memory

  // BLOCK
  kfec_dec_out_t block_q;
  logic block_half_q;
  logic [POS_W-1:0] k_last_q;  // K - 1
  logic [OFFSET_W-1:0] m_last_q;  // ceil(K/2) - 1
  logic [POS_W-1:0] pass3_last_q;  // min(K, 42) - 1
  logic [K_W-1:0] cb_k_minus1;

  // LLR READ ISSUE
  logic issue;
  logic issue_store;
  logic issue_last;
  vit_pass_e pass_q;
  logic [POS_W-1:0] pos_q;
  logic [OFFSET_W-1:0] index_q;  // index within the segment half
  logic bank_q;  // segment half
  logic [LLR_BANK_W-1:0] read_bank;
  logic [SURV_ADDR_W-1:0] surv_addr_q;
  logic llr_owned_q;
  logic release_d;
  logic release_q;

  // STEP PIPELINE
  logic step_valid_s1;
  logic [LLR_BANK_W-1:0] step_bank_s1;
  logic step_store_s1;
  logic step_last_s1;
  logic [SURV_ADDR_W-1:0] step_addr_s1;
  logic step_valid_s2;
  logic [LLR_BANK_W-1:0] step_bank_s2;
  logic step_store_s2;
  logic step_last_s2;
  logic [SURV_ADDR_W-1:0] step_addr_s2;
  logic step_valid_s3;
  logic step_store_s3;
  logic step_last_s3;
  logic [SURV_ADDR_W-1:0] step_addr_s3;
  logic step_valid_s4;
  logic step_store_s4;
  logic [SURV_ADDR_W-1:0] step_addr_s4;

  // BRANCH METRICS
  logic [LLR_W-1:0] step_ls;
  logic [2*LLR_W-1:0] step_par;
  logic [2:0][VIT_BM_W-1:0] step_llr_wide;
  kfec_vit_bm_vec_t step_bm;
  kfec_vit_bm_vec_t fetch_acs_bm_s3;

  // ACS AND TRACEBACK
  kfec_vit_metric_vec_t acs_trace_metric;
  kfec_vit_decision_t acs_surv_decision;
  logic best_go;
  logic ctrl_trace_best_q;
  logic ctrl_trace_start;
  logic trace_ctrl_best_done;
  logic trace_surv_rd_en;
  logic [SURV_ADDR_W-1:0] trace_surv_rd_addr;
  kfec_vit_decision_t surv_trace_rd_data;
  logic trace_bits_wr_en;
  logic [POS_W-1:0] trace_bits_wr_pos;
  logic trace_bits_wr_bit;
  logic trace_ctrl_done;
  logic trace_ctrl_busy;
  logic surv_wr_en;

  // BIT MEMORY
  logic [BITS_ADDR_W-1:0] bits_wr_addr;
  logic [HD_WORD_W-1:0] bits_wr_mask;
  logic [HD_WORD_W-1:0] bits_rd_data;
  logic [HD_ADDR_W-1:0] held_last_word_q;
  logic [HD_WORD_W-1:0] held_last_mask_q;
  logic [HD_BIT_W-1:0] block_last_bit;
  logic hd_valid_s1;
  logic accept_en_q;  // no record is taken in reset or the cycle it ends
  logic hd_valid_s2;
  logic hd_valid_s3;
  logic [HD_ADDR_W-1:0] hd_addr_s1;
  logic [HD_ADDR_W-1:0] hd_addr_s2;
  logic [HD_WORD_W-1:0] hd_word_s2;
  logic [HD_WORD_W-1:0] hd_mask_s2;
  logic [HD_WORD_W-1:0] hd_data_s3;

  // BLOCK ACCEPT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_en_q <= 1'b0;
    end else begin
      accept_en_q <= 1'b1;
    end
  end

  assign vit_ldr_cb_ready_o   = (state_q == VIT_IDLE) && accept_en_q;
  assign cb_accept            = ldr_vit_cb_valid_i && vit_ldr_cb_ready_o;
  assign vit_llr_claim_o      = cb_accept;
  assign vit_llr_claim_half_o = ldr_vit_cb_i.half;
  assign cb_k_minus1          = ldr_vit_cb_i.k - K_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q      <= '0;
      block_half_q <= 1'b0;
      k_last_q     <= '0;
      m_last_q     <= '0;
      pass3_last_q <= '0;
    end else if (cb_accept) begin
      block_q <= '{
          tag: ldr_vit_cb_i.tag,
          copy: 1'b0,
          k: ldr_vit_cb_i.k,
          filler: '0,
          crc_sel: CRC_SEL_NONE,
          et_crc_pass: 1'b0,
          half_iters: '0,
          cb_index: ldr_vit_cb_i.cb_index,
          first: ldr_vit_cb_i.first,
          last: ldr_vit_cb_i.last
      };
      block_half_q <= ldr_vit_cb_i.half;
      k_last_q <= POS_W'(cb_k_minus1);
      m_last_q <= OFFSET_W'(cb_k_minus1 >> 1);
      pass3_last_q <= (cb_k_minus1 > K_W'(PASS3_LAST)) ? PASS3_LAST : POS_W'(cb_k_minus1);
    end
  end

  // CONTROL
  assign block_killed = job_kill_i[block_q.tag];
  assign abandon = block_killed && ((state_q == VIT_RUN) || (state_q == VIT_DRAIN)
      || (state_q == VIT_BEST) || (state_q == VIT_TRACE));
  assign best_go = (state_q == VIT_DRAIN) && step_valid_s3 && step_last_s3 && !abandon;
  assign ctrl_trace_start = (state_q == VIT_WAIT) && !held_q && !abandon_q && !block_killed;
  assign hand_accept = vit_out_valid_o && out_vit_ready_i;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      VIT_IDLE: begin
        if (cb_accept) state_d = VIT_RUN;
      end
      VIT_RUN: begin
        if (issue && issue_last) state_d = VIT_DRAIN;
      end
      VIT_DRAIN: begin
        if (best_go) state_d = VIT_BEST;
      end
      VIT_BEST: begin
        if (trace_ctrl_best_done) state_d = VIT_WAIT;
      end
      VIT_WAIT: begin
        if (!held_q) state_d = (abandon_q || block_killed) ? VIT_HAND : VIT_TRACE;
      end
      VIT_TRACE: begin
        if (trace_ctrl_done) state_d = VIT_HAND;
      end
      VIT_HAND: begin
        if (out_vit_ready_i) state_d = VIT_IDLE;
      end
      default: begin
        state_d = VIT_IDLE;
      end
    endcase
    if (abandon) state_d = VIT_WAIT;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= VIT_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abandon_q <= 1'b0;
    end else if (cb_accept) begin
      abandon_q <= 1'b0;
    end else if (abandon) begin
      abandon_q <= 1'b1;
    end
  end

  // LLR READ ISSUE
  // Step n of the three passes reads trellis position n mod K. Position k lies in segment
  // half h = k >= M at index i = k - h M, in bank 2 h + i mod 2 at offset i >> 1.
  assign issue       = (state_q == VIT_RUN) && !abandon;
  assign issue_store = (pass_q != PASS_1);
  assign issue_last  = (pass_q == PASS_3) && (pos_q == pass3_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q      <= PASS_1;
      pos_q       <= '0;
      index_q     <= '0;
      bank_q      <= 1'b0;
      surv_addr_q <= '0;
    end else if (cb_accept) begin
      pass_q      <= PASS_1;
      pos_q       <= '0;
      index_q     <= '0;
      bank_q      <= 1'b0;
      surv_addr_q <= '0;
    end else if (issue) begin
      if (pos_q == k_last_q) begin
        pass_q  <= (pass_q == PASS_1) ? PASS_2 : PASS_3;
        pos_q   <= '0;
        index_q <= '0;
        bank_q  <= 1'b0;
      end else begin
        pos_q <= pos_q + POS_W'(1);
        if (!bank_q && (index_q == m_last_q)) begin
          index_q <= '0;
          bank_q  <= 1'b1;
        end else begin
          index_q <= index_q + OFFSET_W'(1);
        end
      end
      // Left at the last stored step, which is where the traceback starts.
      if (issue_store && !issue_last) surv_addr_q <= surv_addr_q + SURV_ADDR_W'(1);
    end
  end

  assign vit_llr_rd_en_o         = issue;
  assign vit_llr_rd_half_o       = block_half_q;
  assign vit_llr_rd_sys_offset_o = {SYS_OFFSETS{LLR_OFFSET_W'(index_q >> 1)}};
  assign vit_llr_rd_par_offset_o = LLR_OFFSET_W'(index_q >> 1);
  assign read_bank               = {bank_q, index_q[0]};

  // LLR HALF OWNERSHIP
  // The half goes back once the last read has returned, or at once on a kill.
  assign release_d               = llr_owned_q && ((step_valid_s2 && step_last_s2) || abandon);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llr_owned_q <= 1'b0;
      release_q   <= 1'b0;
    end else begin
      release_q <= release_d;
      if (cb_accept) begin
        llr_owned_q <= 1'b1;
      end else if (release_d) begin
        llr_owned_q <= 1'b0;
      end
    end
  end

  assign vit_llr_release_o      = release_q;
  assign vit_llr_release_half_o = block_half_q;

  // STEP PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_s1 <= 1'b0;
      step_valid_s2 <= 1'b0;
      step_valid_s3 <= 1'b0;
      step_valid_s4 <= 1'b0;
    end else begin
      step_valid_s1 <= issue;
      step_valid_s2 <= step_valid_s1 && !abandon;
      step_valid_s3 <= step_valid_s2 && !abandon;
      step_valid_s4 <= step_valid_s3 && !abandon;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      step_bank_s1  <= read_bank;
      step_store_s1 <= issue_store;
      step_last_s1  <= issue_last;
      step_addr_s1  <= surv_addr_q;
    end
    if (step_valid_s1) begin
      step_bank_s2  <= step_bank_s1;
      step_store_s2 <= step_store_s1;
      step_last_s2  <= step_last_s1;
      step_addr_s2  <= step_addr_s1;
    end
    if (step_valid_s2) begin
      step_store_s3 <= step_store_s2;
      step_last_s3  <= step_last_s2;
      step_addr_s3  <= step_addr_s2;
    end
    if (step_valid_s3) begin
      step_store_s4 <= step_store_s3;
      step_addr_s4  <= step_addr_s3;
    end
  end

  // BRANCH METRICS
  // Metric of triple (o2, o1, o0): the sum of the LLRs of the bits hypothesised 0.
  assign step_ls = llr_vit_rd_sys_data_i[step_bank_s2];
  assign step_par = llr_vit_rd_par_data_i[step_bank_s2];
  assign step_llr_wide[0] = VIT_BM_W'($signed(step_ls));
  assign step_llr_wide[1] = VIT_BM_W'($signed(step_par[LLR_W-1:0]));
  assign step_llr_wide[2] = VIT_BM_W'($signed(step_par[2*LLR_W-1:LLR_W]));

  always_comb begin
    for (int unsigned index = 0; index < VIT_BM_COUNT; index++) begin
      step_bm[index] = '0;
      for (int unsigned bit_index = 0; bit_index < 3; bit_index++) begin
        if (!index[bit_index]) step_bm[index] = step_bm[index] + step_llr_wide[bit_index];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_valid_s2) fetch_acs_bm_s3 <= step_bm;
  end

  // ADD-COMPARE-SELECT
  kfec_viterbi_acs u_acs (
      .clk_i           (clk_i),
      .ctrl_acs_clear_i(cb_accept),
      .ctrl_acs_step_i (step_valid_s3),
      .ctrl_acs_store_i(step_store_s3),
      .fetch_acs_bm_i  (fetch_acs_bm_s3),
      .acs_metric_o    (acs_trace_metric),
      .acs_decision_o  (acs_surv_decision)
  );

  // SURVIVOR MEMORY
  assign surv_wr_en = step_valid_s4 && step_store_s4;

  kfec_ram_2p #(
      .DEPTH(SURV_DEPTH),
      .WIDTH(VIT_STATES)
  ) u_survivor (
      .clk_i    (clk_i),
      .rd_en_i  (trace_surv_rd_en),
      .rd_addr_i(trace_surv_rd_addr),
      .rd_data_o(surv_trace_rd_data),
      .wr_en_i  (surv_wr_en),
      .wr_addr_i(step_addr_s4),
      .wr_data_i(acs_surv_decision),
      .wr_mask_i('1)
  );

  // TRACEBACK
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_trace_best_q <= 1'b0;
    end else begin
      ctrl_trace_best_q <= best_go;
    end
  end

  kfec_viterbi_trace #(
      .MAX_K(MAX_K)
  ) u_trace (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .ctrl_trace_clear_i    (abandon),
      .ctrl_trace_best_i     (ctrl_trace_best_q),
      .acs_trace_metric_i    (acs_trace_metric),
      .trace_ctrl_best_done_o(trace_ctrl_best_done),
      .ctrl_trace_start_i    (ctrl_trace_start),
      .ctrl_trace_last_addr_i(surv_addr_q),
      .ctrl_trace_k_i        (SURV_ADDR_W'(block_q.k)),
      .trace_surv_rd_en_o    (trace_surv_rd_en),
      .trace_surv_rd_addr_o  (trace_surv_rd_addr),
      .surv_trace_rd_data_i  (surv_trace_rd_data),
      .trace_bits_wr_en_o    (trace_bits_wr_en),
      .trace_bits_wr_pos_o   (trace_bits_wr_pos),
      .trace_bits_wr_bit_o   (trace_bits_wr_bit),
      .trace_ctrl_done_o     (trace_ctrl_done),
      .trace_ctrl_busy_o     (trace_ctrl_busy)
  );

  // BIT MEMORY
  assign bits_wr_addr = BITS_ADDR_W'(trace_bits_wr_pos >> HD_BIT_W);
  assign bits_wr_mask = HD_WORD_W'(1) << trace_bits_wr_pos[HD_BIT_W-1:0];

  kfec_ram_2p #(
      .DEPTH(BITS_DEPTH),
      .WIDTH(HD_WORD_W)
  ) u_bits (
      .clk_i    (clk_i),
      .rd_en_i  (out_vit_hd_rd_en_i),
      .rd_addr_i(BITS_ADDR_W'(out_vit_hd_rd_addr_i)),
      .rd_data_o(bits_rd_data),
      .wr_en_i  (trace_bits_wr_en),
      .wr_addr_i(bits_wr_addr),
      .wr_data_i({HD_WORD_W{trace_bits_wr_bit}}),
      .wr_mask_i(bits_wr_mask)
  );

  // HAND-OFF
  assign vit_out_valid_o = (state_q == VIT_HAND);
  assign vit_out_block_o = block_q;
  assign block_last_bit  = k_last_q[HD_BIT_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else if (hand_accept) begin
      held_q <= 1'b1;
    end else if (out_vit_hd_release_i) begin
      held_q <= 1'b0;
    end
  end

  // Kept apart from the block fields, which the next block overwrites while this one is held.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_last_word_q <= '0;
      held_last_mask_q <= '0;
    end else if (hand_accept) begin
      held_last_word_q <= HD_ADDR_W'(k_last_q >> HD_BIT_W);
      held_last_mask_q <= {HD_WORD_W{1'b1}} >> (HD_BIT_W'(HD_WORD_W - 1) - block_last_bit);
    end
  end

  // BIT MEMORY READ
  // Memory output registered once, then the bits at or above K are cleared.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hd_valid_s1 <= 1'b0;
      hd_valid_s2 <= 1'b0;
      hd_valid_s3 <= 1'b0;
    end else begin
      hd_valid_s1 <= out_vit_hd_rd_en_i;
      hd_valid_s2 <= hd_valid_s1;
      hd_valid_s3 <= hd_valid_s2;
    end
  end

  always_comb begin
    if (hd_addr_s2 < held_last_word_q) begin
      hd_mask_s2 = '1;
    end else if (hd_addr_s2 == held_last_word_q) begin
      hd_mask_s2 = held_last_mask_q;
    end else begin
      hd_mask_s2 = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_vit_hd_rd_en_i) hd_addr_s1 <= out_vit_hd_rd_addr_i;
    if (hd_valid_s1) begin
      hd_addr_s2 <= hd_addr_s1;
      hd_word_s2 <= bits_rd_data;
    end
    if (hd_valid_s2) hd_data_s3 <= hd_word_s2 & hd_mask_s2;
  end

  assign vit_out_hd_rd_valid_o = hd_valid_s3;
  assign vit_out_hd_rd_data_o = hd_data_s3;
  assign vit_busy_o = (state_q != VIT_IDLE) || held_q || release_q || trace_ctrl_busy
      || hd_valid_s1 || hd_valid_s2 || hd_valid_s3;

endmodule
