// Stream, ownership, address and metric-spread checks of the Viterbi decoder, bound into kfec_viterbi.
module kfec_viterbi_checker
  import kfec_pkg::*;
  import kfec_viterbi_pkg::*;
#(
    parameter  int unsigned MAX_K       = CC_K_MAX,
    localparam int unsigned POS_W       = $clog2(MAX_K),
    localparam int unsigned SURV_ADDR_W = $clog2(MAX_K + VIT_TRACEBACK)
) (
    input logic                                                      clk_i,
    input logic                                                      rst_ni,
    input logic                                                      ldr_vit_cb_valid_i,
    input logic                                                      vit_ldr_cb_ready_o,
    input kfec_cb_t                                                  ldr_vit_cb_i,
    input logic                                                      vit_llr_claim_o,
    input logic                                                      vit_llr_claim_half_o,
    input logic                                                      vit_llr_release_o,
    input logic                                                      vit_llr_release_half_o,
    input logic                                                      vit_llr_rd_en_o,
    input logic                                                      vit_llr_rd_half_o,
    input logic                 [             1:0][LLR_OFFSET_W-1:0] vit_llr_rd_sys_offset_o,
    input logic                 [LLR_OFFSET_W-1:0]                   vit_llr_rd_par_offset_o,
    input logic                                                      vit_out_valid_o,
    input logic                                                      out_vit_ready_i,
    input kfec_dec_out_t                                             vit_out_block_o,
    input logic                                                      out_vit_hd_rd_en_i,
    input logic                                                      vit_out_hd_rd_valid_o,
    input logic                                                      out_vit_hd_release_i,
    input logic                                                      held_q,
    input logic                                                      abandon,
    input logic                                                      step_valid_s3,
    input logic                                                      ctrl_trace_best_q,
    input kfec_vit_metric_vec_t                                      acs_trace_metric,
    input logic                                                      surv_wr_en,
    input logic                 [ SURV_ADDR_W-1:0]                   step_addr_s4,
    input logic                                                      trace_surv_rd_en,
    input logic                 [ SURV_ADDR_W-1:0]                   trace_surv_rd_addr,
    input logic                                                      trace_bits_wr_en,
    input logic                 [       POS_W-1:0]                   trace_bits_wr_pos
);

  localparam int unsigned HD_LATENCY = 3;
  localparam int unsigned KILL_HAND_CYCLES = 3;

  logic           owned_q;  // model of the LLR half the decoder holds
  logic           owned_half_q;
  logic [K_W-1:0] block_k;
  logic [K_W-1:0] block_steps;  // decisions stored, K + min(K, 42)

  // CHECK ENABLE
  bit             checks_on;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  ()
  );

  assign block_k     = vit_out_block_o.k;
  assign block_steps = block_k + ((block_k > K_W'(VIT_TRACEBACK)) ? K_W'(VIT_TRACEBACK) : block_k);

  // Every metric relative to state 0, as an exact signed difference.
  function automatic logic spread_ok(kfec_vit_metric_vec_t metric);
    logic [VIT_PM_W-1:0] difference;
    logic ok;
    ok = 1'b1;
    for (int unsigned s = 1; s < VIT_STATES; s++) begin
      difference = metric[s] - metric[0];
      if ($signed(
              difference
          ) > $signed(
              VIT_PM_W'(VIT_SPREAD_MAX)
          ) || $signed(
              difference
          ) < -$signed(
              VIT_PM_W'(VIT_SPREAD_MAX)
          )) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // CODE-BLOCK STREAM
  a_cb_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ldr_vit_cb_valid_i && !vit_ldr_cb_ready_o |=> ldr_vit_cb_valid_i && $stable(
      ldr_vit_cb_i
  ))
  else $error("code-block record changed or dropped before it was accepted");

  a_cb_conv :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    ldr_vit_cb_valid_i |-> ldr_vit_cb_i.conv && (ldr_vit_cb_i.k >= K_W'(CC_K_MIN))
      && (ldr_vit_cb_i.k <= K_W'(MAX_K)))
  else $error("code block for the Viterbi decoder out of range: K %0d", ldr_vit_cb_i.k);

  // DECODED-BLOCK STREAM
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    vit_out_valid_o && !out_vit_ready_i |=> vit_out_valid_o && $stable(
      vit_out_block_o
  ))
  else $error("decoded-block record changed or dropped before it was accepted");

  a_out_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) vit_out_valid_o |-> !held_q)
  else $error("decoded block offered while the bit memory is still held");

  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    out_vit_hd_release_i |-> held_q)
  else $error("bit memory released while not held");

  a_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    out_vit_hd_rd_en_i |-> held_q)
  else $error("bit memory read while not held");

  a_hd_read_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    out_vit_hd_rd_en_i |-> ##HD_LATENCY vit_out_hd_rd_valid_o)
  else $error("hard-decision read data missing");

  a_hd_read_no_extra :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    !out_vit_hd_rd_en_i |-> ##HD_LATENCY !vit_out_hd_rd_valid_o)
  else $error("hard-decision read data without a request");

  a_kill_hand_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    abandon && !held_q |-> ##[1:KILL_HAND_CYCLES] vit_out_valid_o)
  else $error("killed block not handed out");

  // LLR HALF OWNERSHIP
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q      <= 1'b0;
      owned_half_q <= 1'b0;
    end else if (vit_llr_claim_o) begin
      owned_q      <= 1'b1;
      owned_half_q <= vit_llr_claim_half_o;
    end else if (vit_llr_release_o) begin
      owned_q <= 1'b0;
    end
  end

  a_claim_on_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    vit_llr_claim_o == (ldr_vit_cb_valid_i && vit_ldr_cb_ready_o)
      && (!vit_llr_claim_o || vit_llr_claim_half_o == ldr_vit_cb_i.half))
  else $error("LLR half claim does not match the accepted record");

  a_claim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    vit_llr_claim_o |-> !owned_q)
  else $error("LLR half claimed before the previous one was released");

  a_read_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    vit_llr_rd_en_o |-> owned_q && (vit_llr_rd_half_o == owned_half_q))
  else $error("LLR read of a half the decoder does not own");

  a_read_offset :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    vit_llr_rd_en_o |-> (vit_llr_rd_sys_offset_o[0] == vit_llr_rd_par_offset_o)
      && (vit_llr_rd_sys_offset_o[1] == vit_llr_rd_par_offset_o)
      && (K_W'(vit_llr_rd_par_offset_o) <= ((block_k - K_W'(1)) >> 2)))
  else $error("LLR read offset %0d out of range", vit_llr_rd_par_offset_o);

  a_release_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    vit_llr_release_o |-> owned_q && (vit_llr_release_half_o == owned_half_q)
      && !vit_llr_claim_o)
  else $error("LLR half released twice or not owned");

  a_released_before_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    vit_out_valid_o |-> !owned_q)
  else $error("decoded block handed out before its LLR half was released");

  // SURVIVOR AND BIT ADDRESSES
  a_surv_write_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    surv_wr_en |-> K_W'(step_addr_s4) < block_steps)
  else $error("survivor write address %0d out of range", step_addr_s4);

  a_surv_read_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    trace_surv_rd_en |-> K_W'(trace_surv_rd_addr) < block_steps)
  else $error("survivor read address %0d out of range", trace_surv_rd_addr);

  a_bits_write_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    trace_bits_wr_en |-> K_W'(trace_bits_wr_pos) < block_k)
  else $error("decoded bit %0d at or above K", trace_bits_wr_pos);

  a_bits_write_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    trace_bits_wr_en |-> !held_q)
  else $error("bit memory written while held");

  // METRIC SPREAD
  a_metric_spread :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
    step_valid_s3 || ctrl_trace_best_q |-> !$isunknown(
      acs_trace_metric
  ) && spread_ok(
      acs_trace_metric
  ))
  else $error("path metrics spread beyond %0d", VIT_SPREAD_MAX);

endmodule

bind kfec_viterbi kfec_viterbi_checker #(
    .MAX_K(MAX_K)
) u_viterbi_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .ldr_vit_cb_valid_i     (ldr_vit_cb_valid_i),
    .vit_ldr_cb_ready_o     (vit_ldr_cb_ready_o),
    .ldr_vit_cb_i           (ldr_vit_cb_i),
    .vit_llr_claim_o        (vit_llr_claim_o),
    .vit_llr_claim_half_o   (vit_llr_claim_half_o),
    .vit_llr_release_o      (vit_llr_release_o),
    .vit_llr_release_half_o (vit_llr_release_half_o),
    .vit_llr_rd_en_o        (vit_llr_rd_en_o),
    .vit_llr_rd_half_o      (vit_llr_rd_half_o),
    .vit_llr_rd_sys_offset_o(vit_llr_rd_sys_offset_o),
    .vit_llr_rd_par_offset_o(vit_llr_rd_par_offset_o),
    .vit_out_valid_o        (vit_out_valid_o),
    .out_vit_ready_i        (out_vit_ready_i),
    .vit_out_block_o        (vit_out_block_o),
    .out_vit_hd_rd_en_i     (out_vit_hd_rd_en_i),
    .vit_out_hd_rd_valid_o  (vit_out_hd_rd_valid_o),
    .out_vit_hd_release_i   (out_vit_hd_release_i),
    .held_q                 (held_q),
    .abandon                (abandon),
    .step_valid_s3          (step_valid_s3),
    .ctrl_trace_best_q      (ctrl_trace_best_q),
    .acs_trace_metric       (acs_trace_metric),
    .surv_wr_en             (surv_wr_en),
    .step_addr_s4           (step_addr_s4),
    .trace_surv_rd_en       (trace_surv_rd_en),
    .trace_surv_rd_addr     (trace_surv_rd_addr),
    .trace_bits_wr_en       (trace_bits_wr_en),
    .trace_bits_wr_pos      (trace_bits_wr_pos)
);
