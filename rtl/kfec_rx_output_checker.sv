// Block, copy and job checks of the decode output, bound into kfec_rx_output.
// The records are passed whole, and only some of their fields are checked.
// verilator lint_off UNUSEDSIGNAL
module kfec_rx_output_checker
  import kfec_pkg::*;
  import kfec_rx_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic              [NUM_TAGS-1:0] job_kill_i,
    input logic              [NUM_TAGS-1:0] ldr_out_drop_i,
    input logic                             ldr_out_job_valid_i,
    input kfec_rx_job_info_t                ldr_out_job_i,
    input logic                             src_conv,
    input logic                             src_ldpc,
    input kfec_dec_out_t                    src_block,
    input logic                             out_dec_ready_o,
    input logic                             out_vit_ready_o,
    input logic                             out_dec_hd_rd_en_o,
    input logic                             out_vit_hd_rd_en_o,
    input logic                             out_dec_hd_release_o,
    input logic                             out_vit_hd_release_o,
    input logic                             out_ldpc_ready_o,
    input logic                             out_ldpc_hd_rd_en_o,
    input logic                             out_ldpc_hd_release_o,
    input logic                             blk_conv_q,
    input logic                             blk_ldpc_q,
    input kfec_rx_job_info_t                job_q,
    input logic                             block_accept,
    input logic                             rx_sched_result_valid_o,
    input kfec_result_t                     rx_sched_result_o,
    input logic                             slot_valid_q,
    input logic                             req_accepted_q
);

  localparam int unsigned HELD_W = 2;

  // CHECK ENABLE
  bit   checks_on;
  logic check_q;

  kfec_check_enable u_check_enable (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .checks_on_o(checks_on),
      .started_o  (check_q)
  );

  // JOBS AND BLOCKS
  a_first_block_has_job :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    block_accept && src_block.first |-> ldr_out_job_valid_i
      && (ldr_out_job_i.tag == src_block.tag) && (src_block.cb_index == '0)
      && (ldr_out_job_i.conv == src_conv) && (ldr_out_job_i.ldpc == src_ldpc))
  else $error("first decoded block of tag %0d without its job", src_block.tag);

  a_block_of_job :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    block_accept && !src_block.first |-> (job_q.tag == src_block.tag)
      && (src_block.cb_index < job_q.c) && (job_q.conv == src_conv)
      && (job_q.ldpc == src_ldpc))
  else $error("decoded block of tag %0d inside a job of tag %0d", src_block.tag, job_q.tag);

  a_cc_block :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    block_accept && src_conv |-> src_block.first && src_block.last && (src_block.filler == '0)
      && (src_block.half_iters == '0))
  else $error("convolutional decoded block out of range");

  a_one_decoder :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q) ($countones(
      {out_dec_ready_o, out_vit_ready_o, out_ldpc_ready_o}
  ) <= 1) && ($countones(
      {out_dec_hd_rd_en_o, out_vit_hd_rd_en_o, out_ldpc_hd_rd_en_o}
  ) <= 1) && ($countones(
      {out_dec_hd_release_o, out_vit_hd_release_o, out_ldpc_hd_release_o}
  ) <= 1) && !(src_conv && src_ldpc) && !(blk_conv_q && blk_ldpc_q) &&
      (out_vit_hd_rd_en_o || out_vit_hd_release_o -> blk_conv_q) &&
      (out_ldpc_hd_rd_en_o || out_ldpc_hd_release_o -> blk_ldpc_q) &&
      (out_dec_hd_rd_en_o || out_dec_hd_release_o -> !blk_conv_q && !blk_ldpc_q))
  else $error("output unit serves two decoders at once");

  // An LDPC block reports full iterations, at most the job's maximum.
  a_ldpc_block :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    block_accept && src_ldpc |-> (src_block.k <= K_W'(LDPC_K_MAX))
      && (src_block.half_iters <= HALF_ITER_W'(ITER_MAX)))
  else $error("LDPC decoded block out of range");

  // COPIES
  // Every accepted block gives its copy back exactly once, before the next
  // block is taken.
  logic [HELD_W-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + HELD_W'(block_accept)
          - HELD_W'(out_dec_hd_release_o || out_vit_hd_release_o || out_ldpc_hd_release_o);
    end
  end

  a_release_held :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    out_dec_hd_release_o || out_vit_hd_release_o || out_ldpc_hd_release_o |->
      (held_q == HELD_W'(1)) && !block_accept)
  else $error("copy released without a block");

  a_read_held :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    out_dec_hd_rd_en_o || out_vit_hd_rd_en_o || out_ldpc_hd_rd_en_o |-> (held_q == HELD_W'(1)))
  else $error("hard decisions read without a held copy");

  a_accept_one :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    block_accept |-> (held_q == '0))
  else $error("block taken while the copy of the previous one is held");

  // BEATS
  a_beat_after_request :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    slot_valid_q |-> req_accepted_q)
  else $error("hard-bit beat before its request was taken");

  a_result_without_copy :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    rx_sched_result_valid_o |-> (held_q == '0))
  else $error("result while a copy is held");

  // ENTRY COUNTS
  // The entry counts the blocks taken before the first kill or loader drop of
  // the job, with their half-iterations. A job never dropped has all C blocks.
  logic [TAG_W-1:0] count_tag;
  logic             count_drop;
  logic             job_first;
  logic             job_dropped_q;
  logic [      7:0] job_blocks_q;
  logic [      7:0] kept_blocks_q;
  logic [     15:0] kept_half_q;

  assign job_first  = block_accept && src_block.first;
  assign count_tag  = job_first ? ldr_out_job_i.tag : job_q.tag;
  assign count_drop = job_kill_i[count_tag] || ldr_out_drop_i[count_tag];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_dropped_q <= 1'b0;
      job_blocks_q  <= '0;
      kept_blocks_q <= '0;
      kept_half_q   <= '0;
    end else if (job_first) begin
      job_dropped_q <= count_drop;
      job_blocks_q  <= 8'd1;
      kept_blocks_q <= count_drop ? 8'd0 : 8'd1;
      kept_half_q   <= count_drop ? 16'd0 : 16'(src_block.half_iters);
    end else begin
      if (count_drop) job_dropped_q <= 1'b1;
      if (block_accept) job_blocks_q <= job_blocks_q + 8'd1;
      if (block_accept && !job_dropped_q && !count_drop) begin
        kept_blocks_q <= kept_blocks_q + 8'd1;
        kept_half_q   <= kept_half_q + 16'(src_block.half_iters);
      end
    end
  end

  a_entry_counts :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    rx_sched_result_valid_o |-> (rx_sched_result_o.cb_count == kept_blocks_q)
      && (rx_sched_result_o.half_iters == kept_half_q) && (kept_blocks_q <= 8'(job_q.c)))
  else
    $error(
        "entry of tag %0d reports %0d blocks and %0d half-iterations, expected %0d and %0d",
        job_q.tag,
        rx_sched_result_o.cb_count,
        rx_sched_result_o.half_iters,
        kept_blocks_q,
        kept_half_q
    );

  a_entry_whole_job :
  assert property (@(posedge clk_i) disable iff (!checks_on || !rst_ni || !check_q)
    rx_sched_result_valid_o && !job_dropped_q |-> (job_blocks_q == 8'(job_q.c))
      && (rx_sched_result_o.cb_count == 8'(job_q.c)))
  else $error("job of tag %0d never dropped, %0d of %0d blocks", job_q.tag, job_blocks_q, job_q.c);

endmodule

bind kfec_rx_output kfec_rx_output_checker u_rx_output_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .job_kill_i             (job_kill_i),
    .ldr_out_drop_i         (ldr_out_drop_i),
    .ldr_out_job_valid_i    (ldr_out_job_valid_i),
    .ldr_out_job_i          (ldr_out_job_i),
    .src_conv               (src_conv),
    .src_ldpc               (src_ldpc),
    .src_block              (src_block),
    .out_dec_ready_o        (out_dec_ready_o),
    .out_vit_ready_o        (out_vit_ready_o),
    .out_dec_hd_rd_en_o     (out_dec_hd_rd_en_o),
    .out_vit_hd_rd_en_o     (out_vit_hd_rd_en_o),
    .out_dec_hd_release_o   (out_dec_hd_release_o),
    .out_vit_hd_release_o   (out_vit_hd_release_o),
    .out_ldpc_ready_o       (out_ldpc_ready_o),
    .out_ldpc_hd_rd_en_o    (out_ldpc_hd_rd_en_o),
    .out_ldpc_hd_release_o  (out_ldpc_hd_release_o),
    .blk_conv_q             (blk_conv_q),
    .blk_ldpc_q             (blk_ldpc_q),
    .job_q                  (job_q),
    .block_accept           (block_accept),
    .rx_sched_result_valid_o(rx_sched_result_valid_o),
    .rx_sched_result_o      (rx_sched_result_o),
    .slot_valid_q           (slot_valid_q),
    .req_accepted_q         (req_accepted_q)
);
